// Receiver time base

module mrl_time
  import mrl_pkg::*;
  import mrl_time_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // sample frame
    input  logic                 i_sample_accept,
    input  logic                 i_bb_valid,
    output sample_index_t        o_bb_index,
    // epoch latch
    input  logic                 i_latch_busy,
    input  logic                 i_meas_room,
    output logic                 o_epoch,
    output logic                 o_epoch_dropped,
    output sample_index_t        o_epoch_index,
    output cycle_t               o_epoch_stamp,
    output logic          [31:0] o_epoch_sequence,
    output logic          [31:0] o_epoch_drop_count,
    // pps and event pins
    output logic                 o_pps,
    output logic                 o_pps_edge,
    input  logic                 i_event,
    output logic                 o_event_push,
    output cycle_t               o_event_stamp,
    output logic          [ 7:0] o_event_merged,
    output logic                 o_event_merge,
    // register port, 0x100 to 0x17F
    input  logic                 i_reg_sel,
    input  logic                 i_reg_write,
    input  logic          [11:0] i_reg_addr,
    input  logic          [31:0] i_reg_wdata,
    output logic          [31:0] o_reg_rdata,
    output logic                 o_reg_ready,
    output logic                 o_reg_error
);

  cycle_t        cycle;
  logic          access_done;
  logic          reg_write;
  logic          reg_read;
  logic          reg_refused;
  logic          reg_known;
  logic          reg_read_only;
  logic          base_refused;
  logic          pps_refused;
  logic          pps_hold;
  logic   [31:0] base_rdata;
  logic   [31:0] pps_rdata;

  // Decode the register access
  assign o_reg_ready = i_reg_sel && !pps_hold;
  assign access_done = i_reg_sel && o_reg_ready;

  always_comb begin
    reg_known = 1'b1;
    reg_read_only = 1'b0;
    case (i_reg_addr)
      ADDR_CYCLE_LO, ADDR_CYCLE_HI, ADDR_SAMPLE_LO, ADDR_SAMPLE_HI, ADDR_EPOCH_SEQUENCE,
          ADDR_EPOCH_DROPPED, ADDR_EPOCH_NEXT_LO, ADDR_EPOCH_NEXT_HI, ADDR_PPS_STATUS,
          ADDR_PPS_NEXT_FRAC, ADDR_PPS_NEXT_LO, ADDR_PPS_NEXT_HI, ADDR_PPS_EDGE_LO,
          ADDR_PPS_EDGE_HI, ADDR_PPS_RESIDUAL:
      reg_read_only = 1'b1;
      ADDR_EPOCH_CONTROL, ADDR_EPOCH_PERIOD, ADDR_EPOCH_FIRST_LO, ADDR_EPOCH_FIRST_HI,
          ADDR_EPOCH_ONESHOT_LO, ADDR_EPOCH_ONESHOT_HI, ADDR_PPS_CONTROL, ADDR_PPS_WIDTH,
          ADDR_PPS_GUARD, ADDR_PPS_START_LO, ADDR_PPS_START_HI, ADDR_PPS_PERIOD_LO,
          ADDR_PPS_PERIOD_HI, ADDR_PPS_OFFSET_LO, ADDR_PPS_OFFSET_HI:
      ;
      default: reg_known = 1'b0;
    endcase
  end

  // Judge the register rules
  always_comb begin
    reg_refused = 1'b0;
    if (!reg_known) begin
      reg_refused = 1'b1;
    end else if (i_reg_write) begin
      reg_refused = reg_read_only || base_refused || pps_refused;
    end
  end

  assign o_reg_error = o_reg_ready && reg_refused;
  assign reg_write = access_done && i_reg_write && !reg_refused;
  assign reg_read = access_done && !i_reg_write && !reg_refused;

  // Return read data
  assign o_reg_rdata = (i_reg_sel && !i_reg_write && !reg_refused) ? base_rdata | pps_rdata : '0;

  // Counters and epochs
  mrl_time_base u_base (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sample_accept   (i_sample_accept),
      .i_bb_valid        (i_bb_valid),
      .o_bb_index        (o_bb_index),
      .o_cycle           (cycle),
      .i_latch_busy      (i_latch_busy),
      .i_meas_room       (i_meas_room),
      .o_epoch           (o_epoch),
      .o_epoch_dropped   (o_epoch_dropped),
      .o_epoch_index     (o_epoch_index),
      .o_epoch_stamp     (o_epoch_stamp),
      .o_epoch_sequence  (o_epoch_sequence),
      .o_epoch_drop_count(o_epoch_drop_count),
      .i_reg_write       (i_reg_write),
      .i_reg_addr        (i_reg_addr),
      .i_reg_wdata       (i_reg_wdata),
      .i_write           (reg_write),
      .i_read            (reg_read),
      .o_refused         (base_refused),
      .o_rdata           (base_rdata)
  );

  // PPS
  mrl_time_pps u_pps (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cycle    (cycle),
      .o_pps      (o_pps),
      .o_pps_edge (o_pps_edge),
      .i_reg_sel  (i_reg_sel),
      .i_reg_write(i_reg_write),
      .i_reg_addr (i_reg_addr),
      .i_reg_wdata(i_reg_wdata),
      .i_write    (reg_write),
      .i_read     (reg_read),
      .o_hold     (pps_hold),
      .o_refused  (pps_refused),
      .o_rdata    (pps_rdata)
  );

  // Event timestamps
  mrl_time_event u_event (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cycle       (cycle),
      .i_event       (i_event),
      .o_event_push  (o_event_push),
      .o_event_stamp (o_event_stamp),
      .o_event_merged(o_event_merged),
      .o_event_merge (o_event_merge)
  );

`ifdef FORMAL
  logic formal_past_valid = 1'b0;

  always @(posedge i_clk) begin
    formal_past_valid <= 1'b1;
  end

  // Start from reset and drive the register port as mrl_csr does: a setup cycle after every
  // completed access, and held inputs during a wait state
  always @(posedge i_clk) begin
    if (!formal_past_valid) begin
      assume (!i_rst_n);
    end
    if (formal_past_valid && $past(i_rst_n) && $past(i_reg_sel) && $past(o_reg_ready)) begin
      assume (!i_reg_sel);
    end
    if (formal_past_valid && $past(i_rst_n) && $past(i_reg_sel) && !$past(o_reg_ready)) begin
      assume (i_reg_sel && i_reg_addr == $past(i_reg_addr) && i_reg_write == $past(i_reg_write) &&
              i_reg_wdata == $past(i_reg_wdata));
    end
  end
`else
`ifndef SYNTHESIS
  // Register port
  property p_error_with_ready;
    @(posedge i_clk) disable iff (!i_rst_n) o_reg_error |-> o_reg_ready;
  endproperty
  assert property (p_error_with_ready);
`endif
`endif

endmodule
