// Servo unit testbench

`timescale 1ns / 1ps

module servo_tb;
  import mrl_tts_pkg::*;
  import servo_bench_pkg::*;

  logic clk;
  initial clk = 1'b0;
  always #4 clk = ~clk;

  servo_if bus (.clk(clk));

  mrl_tts_servo dut (
      .i_clk              (clk),
      .i_rst_n            (bus.rst_n),
      .i_reg              (bus.reg_req),
      .i_setup            (bus.reg_setup),
      .o_rsp              (bus.reg_rsp),
      .i_dmtd_valid       (bus.dmtd_valid),
      .i_dmtd_result      (bus.dmtd_result),
      .i_dmtd_lost        (bus.dmtd_lost),
      .i_dmtd_mismatch    (bus.dmtd_mismatch),
      .i_pulse_valid      (bus.pulse_valid),
      .i_pulse_stamp      (bus.pulse_stamp),
      .i_second           (bus.second),
      .i_second_write     (bus.second_write),
      .i_second_wdata     (bus.second_wdata),
      .o_step_valid       (bus.step_valid),
      .o_step_offset      (bus.step_offset),
      .o_rate             (bus.rate),
      .o_rate_enable      (bus.rate_enable),
      .o_dco_word         (bus.dco_word),
      .o_dco_valid        (bus.dco_valid),
      .o_irq_state        (bus.irq[EV_STATE]),
      .o_irq_lock_gained  (bus.irq[EV_LOCK_GAINED]),
      .o_irq_lock_lost    (bus.irq[EV_LOCK_LOST]),
      .o_irq_hold_entered (bus.irq[EV_HOLD_ENTERED]),
      .o_irq_hold_left    (bus.irq[EV_HOLD_LEFT]),
      .o_irq_pulse_missing(bus.irq[EV_PULSE_MISSING]),
      .o_irq_step         (bus.irq[EV_STEP])
  );

  // Stop a hung test
  longint unsigned watchdog_limit;
  longint unsigned cycles;
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 64'd20_000_000;
    cycles = 0;
  end
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == watchdog_limit) begin
      $display("FAIL tts_servo.watchdog: no end after %0d cycles", watchdog_limit);
      $finish;
    end
  end

  initial begin
    ServoTests tests;
    string test;
    if (!$value$plusargs("test=%s", test)) test = "registers";
    tests = new(bus);
    tests.run(test);
    $finish;
  end
endmodule
