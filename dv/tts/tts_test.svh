// Tests and their common steps

localparam int DEFAULT_K = 10;
localparam int DEFAULT_GLITCH = 8;
localparam real DCO_GAIN = 1.0e-10;
localparam real RX_LIMIT_NS = 1.0;

// Pins of one cycle with the model's time, addend and second length held in it
typedef struct {
  core_sample_t pins;
  tod_t now;
  longint unsigned addend;
  longint second;
} watch_t;

class TtsTest extends TtsEnv;
  string figures[$];
  bit needs_probe;
  bit stop_traffic;
  bit stop_receive;
  real probe_times[$];
  local_time_t probe_results[$];
  bit watching;
  watch_t watched[longint];

  function new(virtual tts_if pins, virtual mrl_apb_if apb_pins, longint unsigned seed);
    super.new(pins, apb_pins, seed);
    osc.gain = DCO_GAIN;
    needs_probe = 0;
    watching = 0;
  endfunction

  function void figure(string text);
    figures.push_back(text);
    note(text);
  endfunction

  // Run one test by name and print its result line
  task run(string name);
    test_name = name;
    start();
    begin_cycle = 0;
    begin_time  = $realtime;
    $display("-- tts.%s starts", name);
    case (name)
      "reg_reset": test_reg_reset();
      "reg_readback": test_reg_readback();
      "reg_refusal": test_reg_refusal();
      "reg_wide": test_reg_wide();
      "fifo": test_fifo();
      "interrupts": test_interrupts();
      "pps_seconds": test_pps_seconds();
      "pps_step_slew": test_pps_step_slew();
      "dmtd_sweep": test_dmtd_sweep();
      "dmtd_average": test_dmtd_average();
      "pull_in": test_pull_in(10, 10.0, 50.0);
      "pull_in_long": test_pull_in(14, 10.0, 200.0);
      "helper_mismatch": test_helper_mismatch();
      "locked_phase": test_locked_phase();
      "stamps": test_stamps();
      "stamps_rate": test_stamps_rate();
      "stamps_coarse": test_stamps_coarse();
      "pulse_stamps": test_pulse_stamps();
      "pulse_loop": test_pulse_loop();
      "two_way": test_two_way();
      "hold_firmware": test_hold_firmware();
      "hold_dmtd": test_hold_dmtd();
      "hold_pulse": test_hold_pulse();
      "reset_core": test_reset_core();
      "reset_helper": test_reset_helper();
      "reset_ref": test_reset_ref();
      "reset_held_write": test_reset_held_write();
      "servo_step": test_servo_step();
      "step_second_write": test_step_second_write();
      "step_second_range": test_step_second_range();
      "step_commit": test_step_commit();
      default: fail($sformatf("unknown test %s", name));
    endcase
    finish_test();
  endtask

  // Empty the FIFO, check that every expected stamp came out, and print the result line
  task finish_test();
    if (model.regs[TS_CTRL][2:0] != 0 && vif.rst_n === 1'b1) begin
      wait_cycles(200);
      fw.drain();
    end
    collect();
    for (int source = 0; source < 3; source++)
      if (board.expected[source].size() > 0)
        fail($sformatf(
             "%0d %s stamps never came out, the first with seq %0d",
             board.expected[source].size(),
             TtsStampBoard::source_name(
                 2'(source)
             ),
             board.expected[source][0].seq
             ));
    if (model.unreported > 0)
      fail($sformatf("%0d further model mismatches not shown", model.unreported));
    if (needs_probe && vif.probe_bound !== 1'b1)
      fail(
          "no probe on the time-of-day servo inputs, so the model cannot follow the servo rate and step");
    note($sformatf(
         "%0d model cycles, %0d time checks, %0d bus checks (%0d writes, %0d refused), %0d stamps scored, %.3f ms simulated",
         model.cycle_index,
         model.tod_checks,
         model.bus_checks,
         model.write_count,
         model.refused_count,
         board.scored[0] + board.scored[1] + board.scored[2],
         ($realtime - begin_time) / 1.0e6
         ));
    if (errors == 0) $display("PASS tts.%s", test_name);
    else $display("FAIL tts.%s: %0d errors, the first above", test_name, errors);
  endtask

  // Common set-up

  // Start with the chosen clocks running and every reset applied
  task bring_up(bit ref_on = 1, bit helper_on = 1);
    if (!ref_on) ref_clock.stop();
    if (!helper_on) helper.stop();
    reset_all();
  endtask

  // Cycles until the next carry at the present addend, counting this cycle as 0
  function longint cycles_to_carry();
    longint unsigned remaining;
    remaining = (longint'(model.second_length()) << 32) - TtsModel::packed_time(model.now);
    return longint'((remaining + longint'(model.addend) - 1) / longint'(model.addend));
  endfunction

  // Run a write so that it completes in a given cycle; the bus must be free
  task write_at(longint target, bit [11:0] address, bit [31:0] data, output bit error);
    fw.bus.get(1);
    if (cycle < target - 1) wait_cycles(target - 1 - cycle);
    if (cycle != target - 1)
      fail($sformatf(
           "write to 0x%03h could not be placed in cycle %0d from cycle %0d", address, target, cycle
           ));
    fw.apb.write(address, data, error);
    fw.bus.put(1);
  endtask

  // Set the time of day through the shadow
  task set_time(bit [47:0] seconds, bit [29:0] nanoseconds, bit [15:0] fraction = 0);
    tod_t t;
    bit   error;
    t.sec  = seconds;
    t.ns   = nanoseconds;
    t.frac = {fraction, 16'h0};
    fw.commit_time(t, 2'b01, error);
    if (error) fail("time set refused");
  endtask

  // Program the servo loop; the run bit is written separately
  task configure_servo(int source, bit rate_actuator, int kp, int kp_shift, int ki, int ki_shift,
                       longint lock_threshold, longint unlock_threshold, int lock_count,
                       int resume_count, int average_shift);
    fw.set(SERVO_CTRL, {25'h0, 3'b000, 1'b0, rate_actuator, 2'(source)});
    fw.set(SERVO_KP, {10'h0, 6'(kp_shift), 16'(kp)});
    fw.set(SERVO_KI, {10'h0, 6'(ki_shift), 16'(ki)});
    fw.set(SERVO_LOCK_THRESHOLD, 32'(lock_threshold));
    fw.set(SERVO_UNLOCK_THRESHOLD, 32'(unlock_threshold));
    fw.set(SERVO_COUNTS, {12'h0, 4'(average_shift), 8'(resume_count), 8'(lock_count)});
  endtask

  // Write SERVO_CTRL keeping source and actuator
  task servo_control(bit run_bit, bit hold_bit = 0, bit step_bit = 0);
    bit [31:0] value;
    value = model.regs[SERVO_CTRL];
    value[4] = run_bit;
    value[5] = hold_bit;
    value[6] = step_bit;
    fw.set(SERVO_CTRL, value);
    if (run_bit && servo.state == STATE_IDLE) servo.start();
    if (!run_bit) servo.stop();
  endtask

  // Poll SERVO_STATE until its state field is one of a set, or time out
  task wait_state(bit [3:0] states, real limit_ns, output bit reached, output real elapsed_ns,
                  input int poll_cycles = 64);
    bit [31:0] value;
    real start;
    start   = $realtime;
    reached = 0;
    do begin
      fw.get(SERVO_STATE, value);
      if (states[value[1:0]]) begin
        reached = 1;
        break;
      end
      wait_cycles(poll_cycles);
    end while ($realtime - start < limit_ns);
    elapsed_ns = $realtime - start;
  endtask

  // Local time at a bench time that has already passed or will pass within a cycle
  function void probe_at(real t);
    probe_times.push_back(t);
  endfunction

  function void resolve_probes(real t_start, real t_end);
    for (int i = 0; i < probe_times.size(); i++)
    if (probe_times[i] >= t_start && probe_times[i] < t_end) begin
      probe_results.push_back(model.local_time((probe_times[i] - t_start) / (t_end - t_start)));
      probe_times.delete(i);
      i--;
    end
  endfunction

  // Extend the per-cycle monitor with the time probes
  virtual function void core_edge();
    longint rising;
    rising = osc.edges - 1;
    if (rising >= 1 && probe_times.size() > 0)
      resolve_probes(osc.rise_of(rising - 1), osc.rise_of(rising));
    if (watching && rising >= 1)
      watched[rising-1] = '{sample(), model.now, longint'(model.addend), model.second_length()};
    super.core_edge();
  endfunction

  // Figures of a list of values in ps
  function void report_ps(string what, real values_ns[$]);
    real mean;
    real rms;
    real worst;
    statistics(values_ns, mean, rms, worst);
    figure($sformatf(
           "%s: %0d values, mean %.1f ps, RMS %.1f ps, worst %.1f ps",
           what,
           values_ns.size(),
           mean * 1000.0,
           rms * 1000.0,
           worst * 1000.0
           ));
  endfunction

  `include "tts_tests_regs.svh"
  `include "tts_tests_time.svh"
  `include "tts_tests_dmtd.svh"
  `include "tts_tests_system.svh"
  `include "tts_tests_step.svh"
endclass
