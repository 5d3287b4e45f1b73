// Loop unit testbench

`timescale 1ns / 1ps

module loop_tb;
  import mrl_pkg::*;
  import loop_bench_pkg::*;

  logic clk;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  loop_if bus (.clk(clk));

  mrl_loop dut (
      .i_clk(clk),
      .i_rst_n(bus.rst_n),
      .i_cfg(bus.cfg),
      .i_mbox_track(bus.mbox_track),
      .o_mbox_sel(bus.mbox_sel),
      .i_mbox(bus.mbox),
      .o_mbox_pop(bus.mbox_pop),
      .i_ch_status(bus.ch_status),
      .i_went_idle(bus.went_idle),
      .o_upd_valid(bus.upd_valid),
      .o_upd(bus.upd),
      .i_init_valid(bus.init_valid),
      .i_init(bus.init),
      .o_code_lock(bus.code_lock),
      .o_carrier_lock(bus.carrier_lock),
      .o_lock_lost(bus.lock_lost),
      .i_stat_req(bus.stat_req),
      .o_stat(bus.stat),
      .i_bit_pop(bus.bit_pop),
      .i_bit_flush(bus.bit_flush),
      .o_bit_valid(bus.bit_valid),
      .o_bit(bus.bit_entry),
      .o_bit_level(bus.bit_level),
      .o_bit_overflow(bus.bit_overflow)
  );

  // Stop a hung test
  longint unsigned watchdog_limit;
  longint unsigned cycles;
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 64'd10_000_000;
    cycles = 0;
  end
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == watchdog_limit) begin
      $display("FAIL loop.watchdog: no end after %0d cycles", watchdog_limit);
      $finish;
    end
  end

  initial begin
    LoopBench bench;
    string test;
    if (!$value$plusargs("test=%s", test)) test = "all";
    bench = new(bus);
    bench.run(test);
    $finish;
  end
endmodule
