// Servo inputs of the time of day

module tts_probe (
    input logic        i_servo_rate_enable,
    input logic [31:0] i_servo_rate,
    input logic        i_step_valid,
    input logic [47:0] i_step_offset
);
  initial tts_tb.pins.probe_bound = 1'b1;

  // The rate counts in the addend only while the servo drives the rate actuator
  always_comb begin
    tts_tb.pins.servo_rate = i_servo_rate_enable ? i_servo_rate : 32'h0;
    tts_tb.pins.servo_step = i_step_valid;
    tts_tb.pins.servo_step_offset = i_step_offset;
  end
endmodule

bind mrl_tts_tod tts_probe u_tts_probe (
    .i_servo_rate_enable(i_servo_rate_enable),
    .i_servo_rate(i_servo_rate),
    .i_step_valid(i_step_valid),
    .i_step_offset(i_step_offset)
);
