// Time-transfer core testbench

`timescale 1ns / 1fs

module tts_tb;
  import tts_bench_pkg::*;

  tts_if pins ();
  mrl_apb_if apb (.clk(pins.clk));

  always @(posedge pins.clk) mrl_apb_pkg::bench_cycle <= mrl_apb_pkg::bench_cycle + 1;

  mrl_tts u_dut (
      .i_clk(pins.clk),
      .i_rst_n(pins.rst_n),
      .i_clk_dmtd(pins.clk_dmtd),
      .i_dmtd_rst_n(pins.dmtd_rst_n),
      .i_clk_ref(pins.clk_ref),
      .i_ref_rst_n(pins.ref_rst_n),
      .i_psel(apb.psel),
      .i_penable(apb.penable),
      .i_pwrite(apb.pwrite),
      .i_paddr(apb.paddr),
      .i_pwdata(apb.pwdata),
      .i_pstrb(apb.pstrb),
      .i_pprot(apb.pprot),
      .o_prdata(apb.prdata),
      .o_pready(apb.pready),
      .o_pslverr(apb.pslverr),
      .o_irq(pins.irq),
      .i_tx_mark(pins.tx_mark),
      .i_rx_mark(pins.rx_mark),
      .i_pps_in(pins.pps_in),
      .o_pps(pins.pps),
      .o_pps_fine(pins.pps_fine),
      .o_tod_sec(pins.tod_sec),
      .o_tod_ns(pins.tod_ns),
      .o_tod_valid(pins.tod_valid),
      .o_dco_word(pins.dco_word),
      .o_dco_valid(pins.dco_valid)
  );

  TtsTest test;

  // Print every change of the bus handshake when asked
  bit trace_bus;
  initial trace_bus = $test$plusargs("trace_bus");
  always @(apb.psel or apb.penable or apb.pready or apb.pslverr)
    if (trace_bus)
      $display(
          "  bus at %.3f ns: psel %b penable %b pwrite %b paddr 0x%03h pready %b pslverr %b prdata 0x%08h",
          $realtime,
          apb.psel,
          apb.penable,
          apb.pwrite,
          apb.paddr,
          apb.pready,
          apb.pslverr,
          apb.prdata
      );

  // Run the model on every core cycle
  always @(posedge pins.clk) if (test != null) test.core_edge();

  // Stop a test that runs past its simulated time
  real limit_ms;
  initial begin
    if (!$value$plusargs("limit_ms=%f", limit_ms)) limit_ms = 60.0;
    #(limit_ms * 1.0e6);
    $display("FAIL tts.%s: no end within %.0f ms of simulated time", test.test_name, limit_ms);
    $finish;
  end

  initial begin
    string name;
    longint unsigned seed;
    if (!$value$plusargs("test=%s", name)) name = "reg_reset";
    if (!$value$plusargs("seed=%d", seed)) seed = 64'd20261220;
    mrl_apb_pkg::bench_cycle = 0;
    test = new(pins, apb, seed);
    test.run(name);
    $finish;
  end
endmodule
