// End-to-end bench environment

`timescale 1ns / 1ps

package mrl_e2e_env_pkg;
  import mrl_pkg::*;
  import mrl_signal_pkg::*;
  import mrl_apb_pkg::*;
  import mrl_reg_pkg::*;
  import mrl_e2e_obs_pkg::*;

  localparam real NCO_UNITS_PER_HZ = 4294967296.0 / SAMPLE_RATE_HZ;
  localparam bit [31:0] IF_STEP = 32'h4000_0000;
  localparam int FE_LATENCY = 2;

  typedef struct {
    bit valid;
    bit detected;
    bit refined;
    bit xcorr;
    int bin;
    int exponent;
    int code_phase;
    int frequency;
    longint peak;
    longint second_peak;
    longint start_index;
  } acq_entry_t;

  class mrl_e2e_env;
    virtual mrl_e2e_if pins;
    mrl_apb_driver apb;
    mrl_reg_layer regs;
    mrl_rng rng;
    mrl_rf_model rf;

    string test_name;
    int errors;
    int checks;
    string first_error;

    // Stream state: DUT sample k is generator sample gen_base + k
    bit stream_on;
    int reset_cycles_left;
    int strobe_phase;
    longint strobes;
    longint gen_base;
    longint release_cycle;

    // Satellite on each channel, -1 for none
    int channel_satellite[NUM_CHANNELS];

    function new(virtual mrl_e2e_if top_pins, virtual mrl_apb_if apb_pins, bit [63:0] seed);
      pins = top_pins;
      apb = new(apb_pins);
      regs = new(apb);
      rng = new(seed);
      rf = new(seed ^ 64'h5A5A_0F0F_1234_8765);
      rf.if_hz = 4.092e6;
      stream_on = 0;
      reset_cycles_left = 0;
      strobe_phase = 0;
      strobes = 0;
      gen_base = 0;
      foreach (channel_satellite[ch]) channel_satellite[ch] = -1;
      fork
        drive_pins();
      join_none
    endfunction

    // Reset and sample stream, one decision per falling edge
    task drive_pins();
      forever begin
        @(negedge pins.clk);
        if (reset_cycles_left > 0) begin
          pins.rst_n = 0;
          pins.sample_valid = 0;
          reset_cycles_left--;
          if (reset_cycles_left == 0) begin
            pins.rst_n = 1;
            strobe_phase = 0;
            strobes = 0;
            release_cycle = bench_cycle + 1;
            clear();
          end
        end else if (stream_on && strobe_phase == 0) begin
          bit [1:0] raw_i, raw_q;
          if (strobes == 0) gen_base = rf.sample_number;
          rf.next(raw_i, raw_q);
          pins.sample_i = raw_i;
          pins.sample_q = raw_q;
          pins.sample_valid = 1;
          strobes++;
          strobe_phase = 4;
        end else begin
          pins.sample_valid = 0;
          if (stream_on) strobe_phase--;
        end
      end
    endtask

    // Bookkeeping

    function void fail(string message);
      errors++;
      if (errors == 1) first_error = message;
      if (errors <= 20) $display("  error at sample %0d: %s", strobes, message);
    endfunction

    function void check(bit condition, string message);
      checks++;
      if (!condition) fail(message);
    endfunction

    function longint dut_cycle();
      return bench_cycle - release_cycle;
    endfunction

    function void begin_test(string name);
      test_name = name;
      errors = 0;
      checks = 0;
      first_error = "";
      $display("  e2e.%s: start", name);
    endfunction

    // Every track dump after bit sync must lie inside one bit, by its own counters and by the truth
    function void check_bit_edges();
      longint last_end[string];
      int synced;
      synced = 0;
      foreach (dumps[k]) begin
        int ch, s;
        string run;
        dump_t dump;
        ch = dumps[k].channel;
        dump = dumps[k].dump;
        run = $sformatf("%0d.%0d", ch, dump.tag);
        s = channel_satellite[ch];
        if (dump.bit_synced && dump.mode == MODE_TRACK) begin
          synced++;
          check(int'(dump.ms_in_bit) + int'(dump.length_ms) <= MS_PER_BIT,
                $sformatf("channel %0d dump at sample %0d straddles a bit edge (ms %0d, length %0d)", ch,
                          dump.sample_index, dump.ms_in_bit, dump.length_ms));

          // Allow two samples of code tracking error at either end
          if (s >= 0 && last_end.exists(run)) begin
            real first_chips, last_chips;
            first_chips = chips_at(s, last_end[run] + 3);
            last_chips = chips_at(s, longint'(dump.sample_index) - 2);
            check($floor(first_chips / real'(CODE_LENGTH * MS_PER_BIT)) ==
                  $floor(last_chips / real'(CODE_LENGTH * MS_PER_BIT)),
                  $sformatf("channel %0d dump of samples %0d to %0d holds a bit edge of its satellite", ch,
                            last_end[run] + 1, dump.sample_index));
          end
        end
        last_end[run] = longint'(dump.sample_index);
      end
      $display("  e2e.%s: %0d dumps, %0d after bit sync, checked against the bit edges", test_name,
               dumps.size(), synced);
    endfunction

    function void end_test();
      check_bit_edges();
      checks++;
      if (lane_errors != 0 || repeat_errors != 0)
        fail($sformatf("visit order: %0d lane and %0d repeat errors, first: %s", lane_errors,
                       repeat_errors, first_visit_error));
      if (regs.missing.size() != 0) fail("register names missing from the header");
      if (errors == 0) $display("PASS e2e.%s (%0d checks)", test_name, checks);
      else $display("FAIL e2e.%s: %0d errors, first: %s", test_name, errors, first_error);
    endfunction

    task reset_dut(int cycles);
      reset_cycles_left = cycles;
      wait (reset_cycles_left == 0);
    endtask

    task wait_cycles(int cycles);
      repeat (cycles) @(posedge pins.clk);
    endtask

    task wait_sample(longint index);
      while (strobes <= index) @(posedge pins.clk);
    endtask

    task wait_ms(real ms);
      wait_sample(strobes + longint'(ms * real'(SAMPLES_PER_MS)));
    endtask

    // Register access

    task wr(string name, bit [31:0] data);
      bit error;
      regs.write(name, data, error);
      check(!error, $sformatf("write of %s refused", name));
    endtask

    task rd(string name, output bit [31:0] data);
      bit error;
      regs.read(name, data, error);
      check(!error, $sformatf("read of %s refused", name));
    endtask

    task wr_at(bit [11:0] address, bit [31:0] data);
      bit error;
      apb.write(address, data, error);
      check(!error, $sformatf("write of 0x%03h refused", address));
    endtask

    task rd_at(bit [11:0] address, output bit [31:0] data);
      bit error;
      apb.read(address, data, error);
      check(!error, $sformatf("read of 0x%03h refused", address));
    endtask

    function bit [31:0] field(string name, bit [31:0] value);
      return regs.put_field(name, value);
    endfunction

    function bit [31:0] get(string name, bit [31:0] word);
      return regs.get_field(name, word);
    endfunction

    function bit [11:0] ch_status_address(int ch);
      return regs.indexed("CH_STATUS", ch);
    endfunction

    function bit [11:0] ho_status_address(int ch);
      return regs.indexed("HO_CH_STATUS", ch);
    endfunction

    // Satellite truth

    function real chips_at(int satellite, longint index);
      return rf.satellites[satellite].chips_at(index + gen_base);
    endfunction

    function real rate_of(int satellite);
      return (CHIP_RATE_HZ + rf.satellites[satellite].doppler_hz / CARRIER_TO_CODE) / SAMPLE_RATE_HZ;
    endfunction

    // First DUT sample at or after which the code position reaches the given chip count
    function longint sample_reaching(int satellite, real chips);
      real position;
      position = (chips - rf.satellites[satellite].code_phase_chips) / rate_of(satellite);
      return longint'($ceil(position)) - gen_base;
    endfunction

    function real doppler_units(int satellite);
      return rf.satellites[satellite].doppler_hz * NCO_UNITS_PER_HZ;
    endfunction

    static function real wrap(real value, real period);
      real result;
      result = value - period * $floor(value / period + 0.5);
      return result;
    endfunction

    // Common set-up

    task set_front_end();
      wr("FE_CONFIG", 0);
      wr("FE_IF_STEP", IF_STEP);
    endtask

    static function bit [31:0] coef_word(mrl_reg_layer layer, real gain);
      int shift;
      shift = 31;
      while (shift > 0 && gain * (2.0 ** shift) > 65535.0) shift--;
      return layer.put_field("LOOP_COEF_MANT", 32'(longint'(gain * (2.0 ** shift)))) |
             layer.put_field("LOOP_COEF_SHIFT", 32'(shift));
    endfunction

    // First-order PLL with a first-order FLL into the frequency integrator, first-order DLL.
    // A wide first-order PLL pulls a random start phase in within a few ms, which the 60 ms runs need.
    task write_profile(int p, int dump_ms, real pll_hz, real fll_hz, real dll_hz);
      real phase_unit, freq_unit;
      phase_unit = 65536.0 / SAMPLE_RATE_HZ;
      freq_unit = 4294967296.0 / SAMPLE_RATE_HZ / (32768.0 * 3.14159265358979 * 1.0e-3);
      wr_at(regs.indexed("LOOP_PROFILE_ORDER", p),
            field("LOOP_PROFILE_ORDER_PLL_ORDER", 1) | field("LOOP_PROFILE_ORDER_FLL_ORDER", 1) |
            field("LOOP_PROFILE_ORDER_DLL_ORDER", 1) | field("LOOP_PROFILE_ORDER_DUMP_MS", dump_ms));
      wr_at(regs.indexed("LOOP_PROFILE_PLL_C0", p), coef_word(regs, 4.0 * pll_hz * phase_unit));
      wr_at(regs.indexed("LOOP_PROFILE_FLL_C1", p), coef_word(regs, 4.0 * fll_hz * 1.0e-3 * freq_unit));
      wr_at(regs.indexed("LOOP_PROFILE_DLL_C0", p), coef_word(regs, 4.0 * dll_hz * 131072.0 / SAMPLE_RATE_HZ));
    endtask

    task program_loops();
      write_profile(0, 1, 50.0, 10.0, 2.0);
      write_profile(1, 1, 40.0, 8.0, 1.0);
      write_profile(2, 2, 50.0, 10.0, 2.0);
      write_profile(3, 1, 50.0, 10.0, 2.0);
      wr("LOOP_PROFILE_COMMIT", 1);
      wr("LOOP_LOCK_CONFIG", field("LOOP_LOCK_CONFIG_LOCK_WINDOW", 10) |
                             field("LOOP_LOCK_CONFIG_LOCK_THRESHOLD", 16384));
      wr("LOOP_CN0_CONFIG", field("LOOP_CN0_CONFIG_CN0_WINDOW", 10) |
                            field("LOOP_CN0_CONFIG_CN0_THRESHOLD", 57344));
      wr("LOOP_BITSYNC_CONFIG", field("LOOP_BITSYNC_CONFIG_THRESHOLD", 1) |
                                field("LOOP_BITSYNC_CONFIG_MARGIN", 1));
    endtask

    // Start the stream with the front end set, so that sample 0 is mixed at IF phase 0
    task cold_boot();
      stream_on = 0;
      reset_dut(4);
      set_front_end();
      program_loops();
      stream_on = 1;
      wait_cycles(10);
    endtask

    function void add_satellite(int prn, real cn0, real doppler, real code_phase_chips);
      rf.add_satellite(prn, cn0, doppler, code_phase_chips);
    endfunction

    // Channel commands

    task issue(int ch, int op, output bit refused);
      apb.write(regs.address("CMD_ISSUE"),
                field("CMD_ISSUE_CHANNEL", ch) | field("CMD_ISSUE_OP", op), refused);
    endtask

    // Start a channel in track on a satellite at its first code epoch after the given sample
    task firmware_start(int ch, int satellite, longint earliest, int spacing, int profile,
                        output longint start_index);
      real chips, code_phase;
      longint epoch_count;
      bit [31:0] code_step, carrier_step;
      bit refused;
      chips = chips_at(satellite, earliest);
      epoch_count = longint'($ceil(chips / real'(CODE_LENGTH)));
      start_index = sample_reaching(satellite, real'(epoch_count * CODE_LENGTH));
      code_phase = chips_at(satellite, start_index) - real'(epoch_count * CODE_LENGTH);
      code_step = 32'(longint'(rate_of(satellite) * 4294967296.0 + 0.5));
      carrier_step = 32'(longint'($floor(doppler_units(satellite) + 0.5)));
      wr("CMD_SEED", 32'(g2_seed(5'(rf.satellites[satellite].prn - 1))));
      wr("CMD_START_LO", start_index[31:0]);
      wr("CMD_START_HI", start_index[63:32]);
      wr("CMD_CODE_PHASE", 32'(longint'(code_phase * 4294967296.0)));
      wr("CMD_CODE_STEP", code_step);
      wr("CMD_CARRIER_STEP", carrier_step);
      wr("CMD_CARRIER_PHASE", 0);
      wr("CMD_CONFIG", field("CMD_CONFIG_MODE", MODE_TRACK) | field("CMD_CONFIG_SPACING", spacing) |
                       field("CMD_CONFIG_PROFILE", profile));
      issue(ch, int'(CMD_START), refused);
      check(!refused, $sformatf("start of channel %0d refused", ch));
      wr("LOOP_INIT_CARRIER_STEP", carrier_step);
      wr("LOOP_INIT_CODE_STEP", code_step);
      wr("LOOP_INIT_COMMIT", field("LOOP_INIT_COMMIT_CHANNEL", ch));
      channel_satellite[ch] = satellite;
    endtask

    task idle_channel(int ch);
      bit refused;
      issue(ch, int'(CMD_IDLE), refused);
      check(!refused, $sformatf("idle of channel %0d refused", ch));
    endtask

    task channel_status(int ch, output bit [31:0] status);
      rd_at(ch_status_address(ch), status);
    endtask

    // Acquisition

    task configure_search(bit [31:0] prn_mask, bit refine);
      wr("ACQ_PRN_MASK", prn_mask);
      wr("ACQ_CONFIG", field("ACQ_CONFIG_COHERENT", 0) | field("ACQ_CONFIG_DOPPLER_STEP", 2) |
                       field("ACQ_CONFIG_NONCOHERENT_MINUS_ONE", 0) |
                       field("ACQ_CONFIG_BIN_HALF_COUNT", 10) |
                       field("ACQ_CONFIG_REFINE_ENABLE", refine) |
                       field("ACQ_CONFIG_XCORR_ENABLE", 1));
      wr("ACQ_CENTER", 0);
      wr("ACQ_DETECT", field("ACQ_DETECT_DETECT_RATIO", 64) | field("ACQ_DETECT_GUARD_STEPS", 4) |
                       field("ACQ_DETECT_XCORR_MARGIN", 32));
    endtask

    task start_search(output longint start_cycle);
      apb_transfer_t item;
      wr("INT_STATUS", regs.value("INT_ACQ_DONE_MASK"));
      wr("INT_ENABLE", regs.value("INT_ACQ_DONE_MASK"));
      item = '{write: 1, address: regs.address("ACQ_CONTROL"),
               data: field("ACQ_CONTROL_START", 1), strobe: 4'hF, default: 0};
      apb.transfer(item);
      check(!item.error, "search start refused");
      start_cycle = item.end_cycle;
    endtask

    // Wait for ACQ_DONE on o_irq; returns the cycle in which o_irq rose, or -1
    task wait_search(longint limit_cycles, output longint done_cycle);
      longint stop;
      stop = bench_cycle + limit_cycles;
      done_cycle = -1;
      while (bench_cycle < stop) begin
        @(posedge pins.clk);
        if (pins.irq === 1'b1) begin
          done_cycle = bench_cycle;
          break;
        end
      end
      wr("INT_ENABLE", 0);
      wr("INT_STATUS", regs.value("INT_ACQ_DONE_MASK"));
    endtask

    task read_entry(int prn, output acq_entry_t entry);
      bit [31:0] flags, word, low, high;
      wr("ACQ_RESULT_PRN", prn - 1);
      rd("ACQ_RESULT_FLAGS", flags);
      entry.valid = get("ACQ_RESULT_FLAGS_VALID", flags);
      entry.detected = get("ACQ_RESULT_FLAGS_DETECTED", flags);
      entry.refined = get("ACQ_RESULT_FLAGS_REFINED", flags);
      entry.xcorr = get("ACQ_RESULT_FLAGS_XCORR", flags);
      entry.bin = get("ACQ_RESULT_FLAGS_BIN", flags);
      entry.exponent = get("ACQ_RESULT_FLAGS_EXPONENT", flags);
      rd("ACQ_RESULT_CODE", word);
      entry.code_phase = int'(word & 32'(regs.value("ACQ_RESULT_CODE_MASK")));
      rd("ACQ_RESULT_FREQ", word);
      entry.frequency = int'($signed(word));
      rd("ACQ_RESULT_PEAK", word);
      entry.peak = longint'(word);
      rd("ACQ_RESULT_SECOND", word);
      entry.second_peak = longint'(word);
      rd("ACQ_RESULT_START_LO", low);
      rd("ACQ_RESULT_START_HI", high);
      entry.start_index = longint'({high, low});
    endtask

    // Expected code phase of an entry in 2.048 Msps samples, from the first epoch after the snapshot start
    function real expected_code_phase(int satellite, longint start_index);
      real chips, to_epoch;
      chips = chips_at(satellite, start_index);
      to_epoch = (real'(CODE_LENGTH) - (chips - real'(CODE_LENGTH) * $floor(chips / real'(CODE_LENGTH)))) /
                 rate_of(satellite);
      return to_epoch * 2048.0 / 16368.0;
    endfunction

    // Handover

    task request_handover(int prn, int ch, int spacing, int profile, output bit accepted,
                          output int refusal);
      bit error;
      bit [31:0] status;
      wr("HO_TARGET", field("HO_TARGET_PRN", prn - 1) | field("HO_TARGET_CHANNEL", ch) |
                      field("HO_TARGET_SPACING", spacing) | field("HO_TARGET_PROFILE", profile));
      accepted = 0;
      refusal = 0;
      for (int attempt = 0; attempt < 40; attempt++) begin
        apb.write(regs.address("HO_REQUEST"), field("HO_REQUEST_START", 1), error);
        if (!error) begin
          accepted = 1;
          return;
        end
        rd("HO_STATUS", status);
        refusal = int'(get("HO_STATUS_REFUSAL", status));
        if (refusal != int'(regs.value("REFUSE_START_BUSY"))) return;
        wait_cycles(20);
      end
    endtask

    // Poll a channel's handover until it ends; returns the outcome or -1 on timeout
    task wait_handover(int ch, real limit_ms, output int outcome);
      bit [31:0] status;
      longint stop;
      stop = strobes + longint'(limit_ms * real'(SAMPLES_PER_MS));
      outcome = -1;
      while (strobes < stop) begin
        rd_at(ho_status_address(ch), status);
        if (get("HO_CH_STATUS_STATE", status) == 0) begin
          outcome = int'(get("HO_CH_STATUS_OUTCOME", status));
          return;
        end
        wait_cycles(500);
      end
    endtask

    // Measurement records

    task take_oneshot(longint index);
      wr("EPOCH_ONESHOT_LO", index[31:0]);
      wr("EPOCH_ONESHOT_HI", index[63:32]);
      wr("EPOCH_CONTROL", field("EPOCH_CONTROL_ONESHOT", 1));
    endtask

    task read_record(int limit_cycles, output bit [31:0] words[$], output bit complete);
      bit [31:0] level, word;
      longint stop;
      stop = bench_cycle + limit_cycles;
      words.delete();
      complete = 0;
      do begin
        rd("MEAS_LEVEL", level);
        if (level >= 32'(regs.value("REC_WORDS"))) break;
        wait_cycles(50);
      end while (bench_cycle < stop);
      if (level < 32'(regs.value("REC_WORDS"))) return;
      for (int k = 0; k < int'(regs.value("REC_WORDS")); k++) begin
        rd("MEAS_DATA", word);
        words.push_back(word);
      end
      complete = 1;
    endtask

    // Lock flags of a set of channels through CH_STATUS, and the loss-of-lock bits
    task read_locks(bit [NUM_CHANNELS-1:0] channels, output bit [NUM_CHANNELS-1:0] locked,
                    output bit [NUM_CHANNELS-1:0] lost);
      bit [31:0] status, lost_word;
      locked = 0;
      for (int ch = 0; ch < NUM_CHANNELS; ch++)
        if (channels[ch]) begin
          channel_status(ch, status);
          locked[ch] = get("CH_STATUS_CODE_LOCK", status) && get("CH_STATUS_CARRIER_LOCK", status);
        end
      rd("CH_LOCK_LOST", lost_word);
      lost = lost_word[NUM_CHANNELS-1:0];
    endtask

    // Visits: every watched channel must hold one unbroken run over [first, last]
    function void check_unbroken(bit [NUM_CHANNELS-1:0] channels, longint first, longint last);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (!channels[ch]) continue;
        check(runs_in(ch, first, last) == 1 && covers(ch, first, last),
              $sformatf("channel %0d lost a sample between %0d and %0d (%0d runs)", ch, first, last,
                        runs_in(ch, first, last)));
      end
    endfunction

    function bit covers(int ch, longint first, longint last);
      foreach (runs[r])
        if (runs[r].channel == ch && runs[r].first_index <= first && runs[r].last_index >= last)
          return 1;
      return 0;
    endfunction
  endclass
endpackage
