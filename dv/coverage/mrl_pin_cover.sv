// Pin-level cover points

module mrl_pin_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_sample_valid,
    input logic i_psel,
    input logic i_penable,
    input logic o_pps
);
  import mrl_cover_pkg::*;

  logic rst_n_q = 1'b0;
  logic rst_n_qq = 1'b0;
  logic pps_q = 1'b0;

  initial open();

  // Sample resets against the APB phase, the PPS pulse and the first cycle after release.
  // The release is seen at the edge that starts cycle 0, so cycle 0 is judged one edge later.
  always @(posedge i_clk) begin
    if (!i_rst_n && i_psel && i_penable) hit(RESET_IN_ACCESS);
    if (!i_rst_n && rst_n_q && pps_q) hit(RESET_DURING_PULSE);
    if (rst_n_q && !rst_n_qq && i_psel && !i_penable && i_sample_valid) hit(ACCESS_AND_STROBE_IN_CYCLE_0);
    rst_n_q <= i_rst_n;
    rst_n_qq <= rst_n_q;
    pps_q <= o_pps;
  end
endmodule

bind mrl_top mrl_pin_cover u_pin_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_sample_valid(i_sample_valid),
    .i_psel(i_psel),
    .i_penable(i_penable),
    .o_pps(o_pps)
);
