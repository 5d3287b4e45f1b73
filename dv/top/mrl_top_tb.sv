// Top-level testbench

`timescale 1ns / 1ps

module mrl_top_tb;
  import mrl_top_test_pkg::*;

  localparam longint WATCHDOG_CYCLES = 64'd6_000_000;

  logic clk = 0;

  mrl_top_if pins (.clk(clk));
  mrl_apb_if apb (.clk(clk));

  // Clock at a 10 ns period; only the cycle count matters to the checks
  always #5 clk = ~clk;

  always @(posedge clk) mrl_apb_pkg::bench_cycle <= mrl_apb_pkg::bench_cycle + 1;

  mrl_top u_top (
      .i_clk(clk),
      .i_rst_n(pins.rst_n),
      .i_sample_valid(pins.sample_valid),
      .i_sample_i(pins.sample_i),
      .i_sample_q(pins.sample_q),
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
      .o_pps(pins.pps),
      .i_event(pins.event_in)
  );

  mrl_top_test test;

  // Stop a hung test
  always @(posedge clk)
    if (test != null && mrl_apb_pkg::bench_cycle - test.begin_cycle >= WATCHDOG_CYCLES) begin
      $display("FAIL top.watchdog: %s did not finish within %0d cycles", test.test_name, WATCHDOG_CYCLES);
      $finish;
    end

  initial begin
    string names;
    bit [63:0] seed;

    // Hold the pins quiet until the test takes them
    pins.rst_n = 0;
    pins.sample_valid = 0;
    pins.sample_i = 0;
    pins.sample_q = 0;
    pins.event_in = 0;
    apb.psel = 0;
    apb.penable = 0;
    apb.pwrite = 0;
    apb.paddr = 0;
    apb.pwdata = 0;
    apb.pstrb = 0;
    apb.pprot = 0;
    mrl_apb_pkg::bench_cycle = 0;

    if (!$value$plusargs("test=%s", names)) names = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 64'd20261220;
    test = new(pins, apb, seed);
    test.run_named(names);
    $finish;
  end
endmodule
