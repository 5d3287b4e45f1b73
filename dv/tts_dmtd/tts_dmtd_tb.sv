// DDMTD unit testbench

module tts_dmtd_tb;
  import mrl_tts_pkg::*;
  import tts_dmtd_bench_pkg::*;

  timeunit 1ns; timeprecision 1fs;

  tts_dmtd_if bus ();

  mrl_tts_dmtd dut (
      .i_clk         (bus.clk),
      .i_rst_n       (bus.rst_n),
      .i_clk_dmtd    (bus.clk_dmtd),
      .i_dmtd_rst_n  (bus.dmtd_rst_n),
      .i_clk_ref     (bus.clk_ref),
      .i_reg         (bus.reg_req),
      .i_setup       (bus.reg_setup),
      .o_rsp         (bus.reg_rsp),
      .o_result_valid(bus.result_valid),
      .o_result      (bus.result),
      .o_enabled     (bus.enabled),
      .o_k           (bus.k),
      .o_lost        (bus.lost),
      .o_mismatch    (bus.mismatch),
      .o_irq_ref_lost(bus.irq_ref_lost),
      .o_irq_mismatch(bus.irq_mismatch)
  );

  assign bus.probe_request = dut.u_crossing.req_r;
  assign bus.probe_edge    = dut.u_ref_beat.edge_r;
  assign bus.hs_ready      = u_handshake_check.src_ready;
  assign bus.hs_dst_valid  = u_handshake_check.dst_valid;
  assign bus.hs_dst_data   = u_handshake_check.dst_item;

  // Handshake crossing with the properties of its proof
  mrl_cdc_handshake_check u_handshake_check (
      .i_gclk     (bus.hs_gclk),
      .i_src_clk  (bus.hs_src_clk),
      .i_src_rst_n(bus.hs_src_rst_n),
      .i_dst_clk  (bus.hs_dst_clk),
      .i_dst_rst_n(bus.hs_dst_rst_n),
      .i_src_valid(bus.hs_valid),
      .i_payload  (bus.hs_payload),
      .i_pick     (bus.hs_pick)
  );

  initial begin
    DmtdBench bench;
    string test;
    if (!$value$plusargs("test=%s", test)) test = "phase_sweep";
    bench = new(bus);
    bench.run(test);
    $finish;
  end
endmodule
