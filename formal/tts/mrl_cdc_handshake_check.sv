// Handshake crossing proof harness

// Ghost state runs on the formal global clock, or on i_gclk in simulation
`ifdef FORMAL
`define MRL_GHOST_EDGE $global_clock
`else
`define MRL_GHOST_EDGE posedge i_gclk
`endif

module mrl_cdc_handshake_check #(
    parameter int PAYLOAD_W = 30,
    parameter int AGE_MAX   = 6
) (
    input logic                 i_gclk,
    input logic                 i_src_clk,
    input logic                 i_src_rst_n,
    input logic                 i_dst_clk,
    input logic                 i_dst_rst_n,
    input logic                 i_src_valid,
    input logic [PAYLOAD_W-1:0] i_payload,
    input logic                 i_pick
);

  typedef struct packed {
    logic                 marker;
    logic                 after;
    logic [PAYLOAD_W-1:0] payload;
  } item_t;

  item_t                 src_item;
  item_t                 dst_item;
  logic                  src_ready;
  logic                  dst_valid;

  // Tracked item, chosen by i_pick at its acceptance
  logic                  picked_r = 1'b0;
  logic  [PAYLOAD_W-1:0] picked_payload_r = '0;

  assign src_item.marker  = i_pick && !picked_r;
  assign src_item.after   = picked_r;
  assign src_item.payload = i_payload;

  always @(posedge i_src_clk) begin
    if (i_src_rst_n && i_src_valid && src_ready && src_item.marker) begin
      picked_r         <= 1'b1;
      picked_payload_r <= i_payload;
    end
  end

  // The handshake is instantiated without a width, because the proof reads it with read_slang,
  // which takes its width from the command line (WIDTH = PAYLOAD_W + 2), and read_verilog cannot
  // set it from here. The simulation uses the default width of 32 bits with PAYLOAD_W = 30.
  mrl_cdc_handshake u_handshake (
      .i_src_clk  (i_src_clk),
      .i_src_rst_n(i_src_rst_n),
      .i_src_valid(i_src_valid),
      .i_src_data (src_item),
      .o_src_ready(src_ready),
      .i_dst_clk  (i_dst_clk),
      .i_dst_rst_n(i_dst_rst_n),
      .o_dst_valid(dst_valid),
      .o_dst_data (dst_item)
  );

  // Values of the previous global step
  logic  src_clk_q = 1'b0;
  logic  dst_clk_q = 1'b0;
  logic  src_rst_q = 1'b0;
  logic  dst_rst_q = 1'b0;
  logic  src_valid_q = 1'b0;
  logic  src_ready_q = 1'b0;
  logic  dst_valid_q = 1'b0;
  item_t dst_item_q = '0;
  logic  picked_q = 1'b0;

  always @(`MRL_GHOST_EDGE) begin
    src_clk_q   <= i_src_clk;
    dst_clk_q   <= i_dst_clk;
    src_rst_q   <= i_src_rst_n;
    dst_rst_q   <= i_dst_rst_n;
    src_valid_q <= i_src_valid;
    src_ready_q <= src_ready;
    dst_valid_q <= dst_valid;
    dst_item_q  <= dst_item;
    picked_q    <= picked_r;
  end

  // Events of this step. A flop clocked in this step took the values of the previous one.
  logic src_rise;
  logic dst_rise;
  logic src_reset_edge;
  logic dst_reset_edge;
  logic load;
  logic deliver;
  logic accept_tracked;

  assign src_rise       = i_src_clk && !src_clk_q;
  assign dst_rise       = i_dst_clk && !dst_clk_q;
  assign src_reset_edge = src_rise && !src_rst_q;
  assign dst_reset_edge = dst_rise && !dst_rst_q;
  assign load           = src_rise && src_rst_q && src_valid_q && src_ready_q;
  assign deliver        = dst_rise && dst_rst_q && dst_valid_q;
  assign accept_tracked = picked_r && !picked_q;

  // Power up with both clocks low in the first step, and both resets asserted until each clock
  // has risen three times in reset after the other side's first reset edge
  logic       first_step = 1'b1;
  logic       src_reset_once = 1'b0;
  logic       dst_reset_once = 1'b0;
  logic [1:0] src_reset_cycles = '0;
  logic [1:0] dst_reset_cycles = '0;
  logic       started;

  assign started = src_reset_cycles == 2'd3 && dst_reset_cycles == 2'd3;

  always @(`MRL_GHOST_EDGE) begin
    first_step <= 1'b0;
    if (src_reset_edge) src_reset_once <= 1'b1;
    if (dst_reset_edge) dst_reset_once <= 1'b1;
    if (src_reset_edge && dst_reset_once && src_reset_cycles != 2'd3) begin
      src_reset_cycles <= src_reset_cycles + 1'b1;
    end
    if (dst_reset_edge && src_reset_once && dst_reset_cycles != 2'd3) begin
      dst_reset_cycles <= dst_reset_cycles + 1'b1;
    end
  end

  // Resets after power-up, for the reachability covers
  logic src_reset_later = 1'b0;
  logic dst_reset_later = 1'b0;

  always @(`MRL_GHOST_EDGE) begin
    if (started && src_reset_edge) src_reset_later <= 1'b1;
    if (started && dst_reset_edge) dst_reset_later <= 1'b1;
  end

  // Follow the tracked item. It is clean when accepted with the destination out of reset and
  // neither side has reset since.
  logic       tracked_in = 1'b0;
  logic       tracked_done = 1'b0;
  logic       clean = 1'b0;
  logic [3:0] age = '0;
  logic       loaded = 1'b0;

  always @(`MRL_GHOST_EDGE) begin
    if (accept_tracked) begin
      tracked_in <= 1'b1;
      clean      <= dst_rst_q && !dst_reset_edge;
      age        <= '0;
    end else begin
      if (src_reset_edge || dst_reset_edge) clean <= 1'b0;
      if (tracked_in && deliver && dst_item_q.marker) begin
        tracked_in   <= 1'b0;
        tracked_done <= 1'b1;
      end
      if (tracked_in && dst_rise && age != '1) age <= age + 1'b1;
    end
    loaded <= dst_rise ? 1'b0 : loaded || load;
  end

  // Source rises since the destination last rose, counting this step
  logic [1:0] src_run_r = '0;
  logic [1:0] src_rises_between;

  assign src_rises_between = (dst_rise ? 2'd0 : src_run_r) + {1'b0, src_rise};

  always @(`MRL_GHOST_EDGE) begin
    src_run_r <= src_rises_between == 2'd3 ? 2'd2 : src_rises_between;
  end

  // Property terms
  logic once_ok;
  logic data_ok;
  logic order_later_ok;
  logic order_earlier_ok;
  logic delivered_in_time;
  logic capture_stable;

  assign once_ok = !(deliver && dst_item_q.marker) || tracked_in;
  assign data_ok = !(deliver && dst_item_q.marker) || dst_item_q.payload == picked_payload_r;
  assign order_later_ok = !(deliver && dst_item_q.after) || !(tracked_in && clean);
  assign order_earlier_ok = !(deliver && !dst_item_q.marker && !dst_item_q.after) || !tracked_done;
  assign delivered_in_time = !(tracked_in && clean) || age <= AGE_MAX;
  assign capture_stable = !(dst_rise && dst_valid) || !(loaded || load);

`ifdef FORMAL
  always @* begin
    // Power-up
    if (first_step) assume (!i_src_clk && !i_dst_clk);
    if (!started) assume (!i_src_rst_n && !i_dst_rst_n);

    // Source clock at most twice the destination clock
`ifdef MRL_RATIO_BOUND
    assume (src_rises_between <= 2'd2);
`endif

    // Source reset at power-up only
`ifdef MRL_SOURCE_RESET_ONCE
    if (started) assume (i_src_rst_n);
`endif

    assert (once_ok);
    assert (data_ok);
    assert (order_later_ok);
    assert (order_earlier_ok);
    assert (delivered_in_time);
    assert (capture_stable);
    cover (deliver && dst_item_q.marker && clean);
    cover (deliver && dst_item_q.marker && clean && src_reset_later);
    cover (deliver && dst_item_q.marker && clean && dst_reset_later);
    cover (deliver && dst_item_q.marker && !clean);
  end
`else
  // A tracked item is delivered once and only after its acceptance
  property p_delivered_once;
    @(posedge i_gclk) deliver && dst_item_q.marker |-> tracked_in;
  endproperty
  a_delivered_once :
  assert property (p_delivered_once);

  // Delivered data equals the accepted data
  property p_data_equal;
    @(posedge i_gclk) deliver && dst_item_q.marker |-> dst_item_q.payload == picked_payload_r;
  endproperty
  a_data_equal :
  assert property (p_data_equal);

  // No later item overtakes a clean tracked item
  property p_no_overtake;
    @(posedge i_gclk) deliver && dst_item_q.after |-> !(tracked_in && clean);
  endproperty
  a_no_overtake :
  assert property (p_no_overtake);

  // No earlier item follows the tracked item
  property p_no_late_earlier;
    @(posedge i_gclk) deliver && !dst_item_q.marker && !dst_item_q.after |-> !tracked_done;
  endproperty
  a_no_late_earlier :
  assert property (p_no_late_earlier);

  // A clean item arrives within AGE_MAX destination cycles
  property p_delivered_in_time;
    @(posedge i_gclk) tracked_in && clean |-> age <= AGE_MAX;
  endproperty
  a_delivered_in_time :
  assert property (p_delivered_in_time);

  // The source data did not change in the destination cycle that ends with its capture
  property p_capture_stable;
    @(posedge i_gclk) dst_rise && dst_valid |-> !(loaded || load);
  endproperty
  a_capture_stable :
  assert property (p_capture_stable);
`endif

endmodule
