// Request and acknowledge crossing

module mrl_cdc_handshake #(
    parameter int WIDTH    = 32,
    parameter int SETTLE_W = 3
) (
    // source domain
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,
    input  logic             i_src_valid,
    input  logic [WIDTH-1:0] i_src_data,
    output logic             o_src_ready,
    // destination domain
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,
    output logic             o_dst_valid,
    output logic [WIDTH-1:0] o_dst_data
);

  // Source side
  logic                req_r;
  logic [   WIDTH-1:0] data_r;
  logic                ack_sync;
  logic                src_take;
  logic [SETTLE_W-1:0] settle_r;

  // Destination side
  logic                ack_r;
  logic                req_sync;
  logic                dst_valid_r;
  logic [   WIDTH-1:0] dst_data_r;
  logic                dst_take;

  // Bring the acknowledge into the source domain
  mrl_sync u_ack_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_async(ack_r),
      .o_sync (ack_sync)
  );

  // Wait seven cycles after a source reset before accepting again. A request raised before the
  // reset may still sit in the destination's synchronizer and be taken after it, and its
  // acknowledge must reach the source first. The wait covers a destination clock down to half the
  // source clock.
  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      settle_r <= '0;
    end else if (settle_r != '1) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  // Accept only when the last transfer has closed
  assign o_src_ready = settle_r == '1 && !req_r && !ack_sync;
  assign src_take    = i_src_valid && o_src_ready;

  // Raise the request and hold it until acknowledged
  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      req_r <= 1'b0;
    end else if (req_r && ack_sync) begin
      req_r <= 1'b0;
    end else if (src_take) begin
      req_r <= 1'b1;
    end
  end

  // Hold the data from the request until it closes. The data flops are not reset, so a request
  // that is already inside the destination's synchronizer when the source resets still carries
  // whole data.
  always_ff @(posedge i_src_clk) begin
    if (i_src_rst_n && src_take) begin
      data_r <= i_src_data;
    end
  end

  // Bring the request into the destination domain. This synchronizer is not reset, so it shows the
  // real request as soon as a destination reset ends. Both sides must be reset together at power-up,
  // so that it holds a real request before the destination first leaves reset.
  mrl_sync u_req_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(1'b1),
      .i_async(req_r),
      .o_sync (req_sync)
  );

  // Take a request once, and clear the acknowledge when the request falls
  assign dst_take = req_sync && !ack_r;

  // Acknowledge and drop every request seen during a destination reset. A request taken before
  // the reset keeps its acknowledge while it stays up, so it is never taken twice, and a request
  // in flight is dropped whole.
  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      ack_r       <= req_sync;
      dst_valid_r <= 1'b0;
    end else begin
      dst_valid_r <= dst_take;
      if (!req_sync) begin
        ack_r <= 1'b0;
      end else if (dst_take) begin
        ack_r <= 1'b1;
      end
    end
  end

  // Capture the data of a delivered request only, so the output holds the latest delivered data
  always_ff @(posedge i_dst_clk) begin
    if (i_dst_rst_n && dst_take) begin
      dst_data_r <= data_r;
    end
  end

  assign o_dst_valid = dst_valid_r;
  assign o_dst_data  = dst_data_r;

`ifndef SYNTHESIS
  // Source data stays stable while the request is up
  property p_data_stable;
    @(posedge i_src_clk) disable iff (!i_src_rst_n) req_r && $past(
        req_r
    ) |-> $stable(
        data_r
    );
  endproperty
  a_data_stable :
  assert property (p_data_stable);

  // The destination takes a request once
  property p_take_once;
    @(posedge i_dst_clk) disable iff (!i_dst_rst_n) dst_take |=> !dst_take;
  endproperty
  a_take_once :
  assert property (p_take_once);

  // No acknowledge without a request having been seen
  property p_ack_needs_req;
    @(posedge i_dst_clk) disable iff (!i_dst_rst_n) ack_r && !$past(
        ack_r
    ) |-> $past(
        req_sync
    );
  endproperty
  a_ack_needs_req :
  assert property (p_ack_needs_req);
`endif

endmodule
