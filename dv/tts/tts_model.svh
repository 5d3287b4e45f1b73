// Time-of-day, PPS and register model

localparam longint unsigned TWO_32 = 64'h1_0000_0000;
localparam longint unsigned ADDEND_MASK = (64'h1 << 38) - 1;

// Cycles after a servo update's strobe in which it is in flight, from the servo design document
localparam longint SERVO_IN_FLIGHT = 18;

typedef struct {
  bit [47:0] sec;
  bit [29:0] ns;
  bit [31:0] frac;
} tod_t;

// A stamp as the FIFO holds it
typedef struct {
  bit [1:0] source;
  bit fine;
  bit [7:0] seq;
  bit [47:0] sec;
  bit [29:0] ns;
  bit [15:0] frac;
} stamp_t;

// A time in local time, nanoseconds with a real fraction
typedef struct {
  longint sec;
  real ns;
} local_time_t;

// Pins of one core cycle, sampled at the edge that ends it
typedef struct {
  bit rst_n;
  bit psel;
  bit penable;
  bit pwrite;
  bit [11:0] paddr;
  bit [31:0] pwdata;
  bit [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  bit tx_mark;
  logic pps;
  logic [19:0] pps_fine;
  logic [47:0] tod_sec;
  logic [29:0] tod_ns;
  logic tod_valid;
  logic irq;
  logic signed [23:0] dco_word;
  logic dco_valid;
  bit probe_bound;
  logic signed [31:0] servo_rate;
  logic servo_step;
  logic signed [47:0] servo_step_offset;
} core_sample_t;

// A transmit mark waiting for its stamp
typedef struct {
  tod_t time_of_day;
  longint cycle;
  bit [31:0] delay;
} tx_mark_t;

// One completed APB transfer as the bus monitor saw it
typedef struct {
  bit write;
  bit [11:0] address;
  bit [31:0] data;
  bit error;
  longint cycle;
} bus_event_t;

class TtsModel;
  // Registers held in the current cycle
  // Indexed by byte address, which keeps the per-cycle lookups cheap
  bit [31:0] regs[4096];
  bit mapped[4096];
  access_e access_of[4096];
  bit [31:0] mask_of[4096];
  bit [31:0] reset_of[4096];

  // Time of day, addend and slew of the current cycle
  tod_t now;
  bit [37:0] addend;
  longint slew_remain;
  bit tod_valid;

  // Commit and servo step waiting for the transition after next
  bit set_pending;
  bit step_pending;
  bit servo_pending;
  tod_t shadow_pending;
  longint servo_offset_pending;

  // PPS output
  bit pps;
  longint pps_left;
  bit [19:0] residual;
  bit [47:0] pps_sec;
  bit [31:0] pps_count;
  bit [15:0] pps_skipped;
  bit carry_last;

  // Holding registers
  bit [47:0] tod_hold_sec;
  bit [31:0] tod_hold_frac;
  bit [47:0] pps_hold_sec;

  // Read in flight
  bit in_access;
  bit read_known;
  bit [31:0] read_value;
  bit read_refused;

  // Bookkeeping
  longint cycle_index;
  bit state_in_reset;
  bit pulse_corr_known;
  int tx_seq;
  tx_mark_t tx_marks[$];
  stamp_t tx_expected[$];
  bus_event_t bus_events[$];
  longint pps_rise_cycles[$];
  bit [19:0] residuals[$];
  longint slew_done_cycles[$];
  string errors[$];
  int mismatches;
  int unreported;
  longint tod_checks;
  longint pps_checks;
  longint bus_checks;
  longint write_count;
  longint refused_count;
  bit check_outputs;
  bit use_probe;
  bit servo_step_now;

  // A servo step that a test predicts from its stimulus, used in place of the probe
  longint planned_step_cycle;
  longint planned_step_offset;
  bit [31:0] pps_count_shown;
  bit [15:0] pps_skipped_shown;
  longint firmware_update_cycle;
  function new();
    foreach (REG_TABLE[i]) begin
      mapped[REG_TABLE[i].address] = 1;
      access_of[REG_TABLE[i].address] = REG_TABLE[i].access;
      mask_of[REG_TABLE[i].address] = REG_TABLE[i].mask;
      reset_of[REG_TABLE[i].address] = REG_TABLE[i].reset;
    end
    check_outputs = 1;
    use_probe = 1;
    planned_step_cycle = -1;
    cycle_index = 0;
    tod_checks = 0;
    pps_checks = 0;
    bus_checks = 0;
    write_count = 0;
    refused_count = 0;
    in_access = 0;
    reset_state();
  endfunction

  // Take the reset values of every core register
  function void reset_state();
    foreach (REG_TABLE[i]) regs[REG_TABLE[i].address] = REG_TABLE[i].reset;
    now = '{default: 0};

    // Hold the time in the first cycle after the reset
    addend = 0;
    slew_remain = 0;
    tod_valid = 0;
    set_pending = 0;
    step_pending = 0;
    servo_pending = 0;
    pps = 0;
    pps_left = 0;
    residual = 0;
    pps_sec = 0;
    pps_count = 0;
    pps_skipped = 0;
    pps_count_shown = 0;
    pps_skipped_shown = 0;
    tod_hold_sec = 0;
    tod_hold_frac = 0;
    pps_hold_sec = 0;
    tx_seq = 0;
    tx_marks.delete();
    firmware_update_cycle = -1000;
    pulse_corr_known = 1;
    state_in_reset = 1;
  endfunction

  function void error(string text);
    errors.push_back($sformatf("cycle %0d: %s", cycle_index, text));
  endfunction

  // Count a mismatch, and format only the first ones, which keeps a broken run fast
  function bit report();
    mismatches++;
    if (mismatches <= 40) return 1;
    unreported++;
    return 0;
  endfunction

  // Fields

  function longint second_length();
    return longint'(regs[TOD_SECOND][29:0]);
  endfunction

  function longint unsigned increment();
    return (longint'(regs[TOD_INCR_NS][3:0]) << 32) | longint'(regs[TOD_INCR_FRAC]);
  endfunction

  function bit servo_idle();
    return regs[SERVO_CTRL][4] == 0;
  endfunction

  function bit slew_busy();
    return slew_remain != 0;
  endfunction

  static function longint sign_extend(longint value, int width);
    return (value << (64 - width)) >>> (64 - width);
  endfunction

  // Whether the planned step is strobed in this cycle and passes the range test on the S held in it
  function bit planned_step_made();
    longint limit;
    limit = second_length() << 16;
    return !use_probe && cycle_index == planned_step_cycle && planned_step_offset < limit &&
        planned_step_offset > -limit;
  endfunction

  // Refusal of a write held against the registers of this cycle
  function bit write_refused(bit [11:0] address, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] old;
    longint rate;
    address = {address[11:2], 2'b00};
    if (!mapped[address]) return 1;
    if (access_of[address] == ACCESS_R) return 1;
    if (strobe != 4'hF) return 1;
    old = regs[address];
    case (address)
      TOD_INCR_NS: return data[3:0] == 0;
      TOD_SECOND: return data[29:0] < 1000 || data[29:0] > 1_000_000_000 || servo_step_now;
      TOD_COMMIT:
      return data[1:0] == 2'b00 || data[1:0] == 2'b11 || longint'(regs[TOD_SHADOW_NS][29:0]) >= second_length() ||
          slew_busy();
      TOD_SLEW_COMMIT: begin
        if (data[1:0] == 2'b11) return 1;
        if (data[0]) begin
          rate = longint'(regs[TOD_SLEW_RATE]);
          if (slew_busy() || rate == 0 || 2 * rate > longint'(increment())) return 1;
        end
        return 0;
      end
      PPS_WIDTH: return data == 0;
      TS_CTRL: return data[12:8] == 0 || data[12:8] > 16;
      SERVO_CTRL:
      return data[1:0] == 2'b11 || (!servo_idle() && (data[1:0] != old[1:0] || data[2] != old[2]));
      SERVO_COUNTS: return data[7:0] == 0 || data[15:8] == 0;
      SERVO_FW_ERROR_HI:
      return regs[SERVO_CTRL][1:0] != 2'd2 || cycle_index - firmware_update_cycle <= SERVO_IN_FLIGHT;
      DMTD_CTRL: begin
        if (data[8:4] < 10 || data[8:4] > 16 || data[15:12] > 8 || data[23:16] == 0) return 1;
        return (old[0] || data[0]) && (data & 32'h00FF_F1F0) != (old & 32'h00FF_F1F0);
      end
      default: return 0;
    endcase
  endfunction

  // Whether the model predicts the value of a register
  function bit knows(bit [11:0] address);
    address = {address[11:2], 2'b00};
    if (!mapped[address]) return 1;
    if (address == PULSE_CORR) return pulse_corr_known;
    case (address)
      TOD_NS, TOD_SEC_LO, TOD_SEC_HI, TOD_FRAC, TOD_STATUS, TOD_SLEW_REMAIN, PPS_RESIDUAL, PPS_SEC_LO, PPS_SEC_HI,
          PPS_COUNT, PPS_SKIPPED, ID, VERSION:
      return 1;
      default: return access_of[address] == ACCESS_RW || access_of[address] == ACCESS_W;
    endcase
  endfunction

  // Value a read takes in this cycle, and whether the model knows it
  function void read_now(bit [11:0] address, output bit known, output bit [31:0] value,
                         output bit refused);
    address = {address[11:2], 2'b00};
    known   = 1;
    value   = 0;
    refused = 0;
    if (!mapped[address]) begin
      refused = 1;
      return;
    end
    case (address)
      TOD_NS: begin
        value = 32'(now.ns);
        tod_hold_sec = now.sec;
        tod_hold_frac = now.frac;
      end
      TOD_SEC_LO: value = tod_hold_sec[31:0];
      TOD_SEC_HI: value = 32'(tod_hold_sec[47:32]);
      TOD_FRAC: value = tod_hold_frac;
      TOD_STATUS: value = {29'h0, pps, slew_busy(), tod_valid};
      TOD_SLEW_REMAIN: value = saturate32(slew_remain >>> 16);
      PPS_RESIDUAL: begin
        value = 32'(residual);
        pps_hold_sec = pps_sec;
      end
      PPS_SEC_LO: value = pps_hold_sec[31:0];
      PPS_SEC_HI: value = 32'(pps_hold_sec[47:32]);
      PPS_COUNT: value = pps_count_shown;
      PPS_SKIPPED: value = 32'(pps_skipped_shown);
      PULSE_CORR: begin
        known = pulse_corr_known;
        value = regs[address];
      end
      default: begin
        case (access_of[address])
          ACCESS_RW: value = regs[address];
          ACCESS_W:  value = 0;
          default:   known = address == ID || address == VERSION;
        endcase
        if (address == ID || address == VERSION) value = reset_of[address];
      end
    endcase
  endfunction

  static function bit [31:0] saturate32(longint value);
    if (value > 64'sh7FFF_FFFF) return 32'h7FFF_FFFF;
    if (value < -64'sh8000_0000) return 32'h8000_0000;
    return 32'(value);
  endfunction

  // Apply a write that was not refused; it holds from the next cycle
  function void apply_write(bit [11:0] address, bit [31:0] data);
    address = {address[11:2], 2'b00};
    case (access_of[address])
      ACCESS_RW: regs[address] = data & mask_of[address];
      default:   ;
    endcase
    case (address)
      PULSE_CORR: pulse_corr_known = 1;

      // A firmware error taken by a running servo keeps the next one out for the servo's latency
      SERVO_FW_ERROR_HI:
      if (regs[SERVO_CTRL][4] && !regs[SERVO_CTRL][5]) firmware_update_cycle = cycle_index;
      TOD_COMMIT: begin
        shadow_pending.sec = {regs[TOD_SHADOW_SEC_HI][15:0], regs[TOD_SHADOW_SEC_LO]};
        shadow_pending.ns = regs[TOD_SHADOW_NS][29:0];
        shadow_pending.frac = {regs[TOD_SHADOW_FRAC][15:0], 16'h0};
        set_pending = data[0];
        step_pending = data[1];
      end
      default: ;
    endcase
  endfunction

  // Nanoseconds and fraction as one count of 2^-32 ns
  static function longint unsigned packed_time(tod_t t);
    return (longint'(t.ns) << 32) | longint'(t.frac);
  endfunction

  // Add a signed offset in 2^-32 ns and one second count, with one carry or borrow
  function tod_t offset_time(tod_t t, longint delta, bit [47:0] seconds);
    longint value;
    longint limit;
    tod_t   result;
    limit = second_length() << 32;
    value = longint'(packed_time(t)) + delta;
    result.sec = t.sec + seconds;
    if (value >= limit) begin
      value -= limit;
      result.sec += 1;
    end else if (value < 0) begin
      value += limit;
      result.sec -= 1;
    end
    result.ns   = 30'(value >> 32);
    result.frac = 32'(value);
    return result;
  endfunction

  // Residual of an edge in this time
  static function bit [19:0] residual_of(tod_t t);
    if (t.ns >= 16) return 20'hF_FFFF;
    return {t.ns[3:0], t.frac[31:16]};
  endfunction

  // Stamp this time with a signed delay in 2^-16 ns
  function stamp_t stamp_of(tod_t t, bit [31:0] delay);
    longint value;
    longint limit;
    stamp_t result;
    limit = second_length() << 16;
    value = (longint'(t.ns) << 16) + longint'(t.frac[31:16]) + sign_extend(longint'(delay), 32);
    result.sec = t.sec;
    if (value >= limit) begin
      value -= limit;
      result.sec += 1;
    end else if (value < 0) begin
      value += limit;
      result.sec -= 1;
    end
    result.ns   = 30'(value >> 16);
    result.frac = 16'(value);
    result.fine = 1;
    return result;
  endfunction

  // Local time in this cycle at a fraction of the cycle
  function local_time_t local_time(real cycle_fraction);
    local_time_t result;
    result.sec = longint'(now.sec);
    result.ns = real'(now.ns) + real'(now.frac) / 4294967296.0 +
        cycle_fraction * real'(addend) / 4294967296.0;
    return result;
  endfunction

  function real addend_ns();
    return real'(addend) / 4294967296.0;
  endfunction

  // Compare the outputs of this cycle with the model
  function void check_cycle_outputs(core_sample_t s);
    bit reset_unsampled;
    if (!check_outputs) return;

    // A transfer held across a reset completes in r0, so o_pready is judged by the pin alone
    if ((!s.rst_n && s.pready !== 1'b0) && report())
      error($sformatf("o_pready %b in a reset cycle", s.pready));
    reset_unsampled = !s.rst_n && !state_in_reset;
    if (reset_unsampled) return;
    tod_checks++;
    if ((s.tod_sec !== now.sec || s.tod_ns !== now.ns) && report())
      error($sformatf(
            "time of day %0d s %0d ns, model %0d s %0d ns", s.tod_sec, s.tod_ns, now.sec, now.ns));
    if ((s.tod_valid !== tod_valid) && report())
      error($sformatf("o_tod_valid %b, model %b", s.tod_valid, tod_valid));
    if ((s.pps !== pps) && report()) error($sformatf("o_pps %b, model %b", s.pps, pps));
    if ((s.pps_fine !== residual) && report())
      error($sformatf("o_pps_fine 0x%05h, model 0x%05h", s.pps_fine, residual));
    if (pps) pps_checks++;
    if ((state_in_reset && (s.irq !== 1'b0 || s.dco_valid !== 1'b0)) && report())
      error($sformatf("in reset: o_irq %b o_dco_valid %b", s.irq, s.dco_valid));
  endfunction

  // Check the bus of this cycle against the registers held in it
  bit write_ok;
  bit [11:0] write_address;
  bit [31:0] write_data;

  function void bus_cycle(core_sample_t s);
    bit refused;
    bit first;
    write_ok = 0;
    if (!(s.psel && s.penable)) begin
      in_access = 0;
      if ((s.pready === 1'b1 && s.psel) && report()) error("o_pready high in a setup phase");
      if ((s.prdata !== 32'h0) && report())
        error($sformatf("o_prdata 0x%08h outside a read", s.prdata));
      return;
    end
    first = !in_access;
    in_access = 1;
    if (s.pwrite) begin
      if (s.pready !== 1'b1) begin
        error($sformatf("write to 0x%03h has a wait state", s.paddr));
        return;
      end
      bus_checks++;
      write_count++;
      refused = write_refused(s.paddr, s.pwdata, s.pstrb);
      if ((s.pslverr !== refused) && report())
        error(
            $sformatf(
            "write 0x%08h to 0x%03h: o_pslverr %b, model %b", s.pwdata, s.paddr, s.pslverr, refused
            ));
      if (!refused) begin
        write_ok = 1;
        write_address = s.paddr;
        write_data = s.pwdata;
      end else refused_count++;
      bus_events.push_back('{1, s.paddr, s.pwdata, s.pslverr === 1'b1, cycle_index});
      in_access = 0;
      return;
    end

    // A read takes its value in the first access cycle and completes in the second
    if (first) begin
      if ((s.pready === 1'b1) && report())
        error($sformatf("read of 0x%03h has no wait state", s.paddr));
      if ((s.prdata !== 32'h0) && report())
        error($sformatf("o_prdata 0x%08h in the first access cycle", s.prdata));
      if ((s.pslverr === 1'b1) && report())
        error($sformatf("o_pslverr in the first access cycle of 0x%03h", s.paddr));
      read_now(s.paddr, read_known, read_value, read_refused);
      if (read_refused) read_value = 0;
      return;
    end
    if (s.pready !== 1'b1) begin
      error($sformatf("read of 0x%03h has more than one wait state", s.paddr));
      return;
    end
    bus_checks++;
    if ((s.pslverr !== read_refused) && report())
      error($sformatf("read of 0x%03h: o_pslverr %b, model %b", s.paddr, s.pslverr, read_refused));
    if (((read_known || read_refused) && s.prdata !== read_value) && report())
      error($sformatf("read of 0x%03h: 0x%08h, model 0x%08h", s.paddr, s.prdata, read_value));
    bus_events.push_back('{0, s.paddr, s.prdata, s.pslverr === 1'b1, cycle_index});
    in_access = 0;
  endfunction

  // Advance the time of day, slew and PPS to the next cycle
  function void advance(core_sample_t s);
    tod_t next;
    longint slew_amount;
    longint rate;
    longint servo_rate;
    bit carry;
    bit rising;
    longint unsigned value;
    longint unsigned limit;
    longint next_addend;

    // Time of day
    limit = longint'(second_length()) << 32;
    carry = 0;
    if (set_pending || step_pending || servo_pending) begin
      next = now;
      if (servo_pending)
        next = offset_time(now, longint'(addend) + (servo_offset_pending <<< 16), 0);
      if (step_pending)
        next = offset_time(
            servo_pending ? next : now,
            (servo_pending ? 0 : longint'(addend)) + longint'(packed_time(
                shadow_pending
            )),
            shadow_pending.sec
        );
      if (set_pending) begin
        next = shadow_pending;
        tod_valid = 1;
      end
    end else begin
      value = packed_time(now) + longint'(addend);
      next.sec = now.sec;
      if (value >= limit) begin
        value -= limit;
        next.sec += 1;
        carry = 1;
      end
      next.ns   = 30'(value >> 32);
      next.frac = 32'(value);
    end

    // Slew amount of this cycle
    rate = longint'(regs[TOD_SLEW_RATE]);
    if (slew_remain > 0) slew_amount = slew_remain < rate ? slew_remain : rate;
    else if (slew_remain < 0) slew_amount = -slew_remain < rate ? slew_remain : -rate;
    else slew_amount = 0;

    // Addend of the next cycle
    servo_rate = 0;
    if (use_probe && s.probe_bound && !$isunknown(s.servo_rate))
      servo_rate = longint'(s.servo_rate);
    next_addend = longint'(increment()) + sign_extend(longint'(regs[TOD_RATE]), 32) + servo_rate +
        slew_amount;

    // A negative sum gives an addend of 0, so time never runs backward
    addend = next_addend < 0 ? 38'h0 : 38'(next_addend & longint'(ADDEND_MASK));
    if (slew_remain != 0) begin
      slew_remain -= slew_amount;
      if (slew_remain == 0) slew_done_cycles.push_back(cycle_index + 1);
    end

    // The counters show an edge or a skipped carry from the cycle after it
    pps_count_shown = pps_count;
    pps_skipped_shown = pps_skipped;

    // PPS edge, width and skipped carries
    rising = carry && regs[PPS_CTRL][0] && !pps;
    // A carry counts as skipped only when it would otherwise have made an edge
    if (carry && regs[PPS_CTRL][0] && pps && pps_skipped != 16'hFFFF) pps_skipped++;
    if (pps) begin
      if (pps_left > 1) pps_left--;
      else pps = 0;
    end
    if (rising) begin
      pps = 1;
      pps_left = longint'(regs[PPS_WIDTH]);
      residual = residual_of(next);
      pps_sec = next.sec;
      pps_count++;
      pps_rise_cycles.push_back(cycle_index + 1);
      residuals.push_back(residual);
    end
    now = next;

    // A servo step of this cycle acts on the transition after next
    set_pending = 0;
    step_pending = 0;
    servo_pending = 0;
    if (servo_step_now) begin
      servo_pending = 1;
      servo_offset_pending = use_probe ? longint'(s.servo_step_offset) : planned_step_offset;
    end
  endfunction

  // One core cycle, from the pins sampled at the edge that ends it
  function void cycle(core_sample_t s);
    bit slew_start;
    bit slew_cancel;
    longint offset;
    check_cycle_outputs(s);
    if (!s.rst_n) begin
      reset_state();
      in_access = 0;
      cycle_index++;
      return;
    end
    state_in_reset = 0;
    servo_step_now = use_probe ? s.probe_bound && s.servo_step === 1'b1 : planned_step_made();


    // A transmit mark is stamped with T of its cycle c and TX_DELAY as held in c + 1, and enters
    // the FIFO if TS_CTRL enables the source in c + 2
    if (s.tx_mark) tx_marks.push_back('{now, cycle_index, 0});
    while (tx_marks.size() > 0 && tx_marks[0].cycle + 2 == cycle_index) begin
      stamp_t stamp;
      if (regs[TS_CTRL][0]) begin
        stamp = stamp_of(tx_marks[0].time_of_day, tx_marks[0].delay);
        stamp.source = 2'd0;
        stamp.seq = 8'(tx_seq);
        tx_expected.push_back(stamp);
        tx_seq++;
      end
      void'(tx_marks.pop_front());
    end

    // Judge the bus on this cycle's registers, then advance, then let the write take hold
    bus_cycle(s);
    slew_start  = 0;
    slew_cancel = 0;
    if (write_ok && {write_address[11:2], 2'b00} == TOD_SLEW_COMMIT) begin
      slew_start = write_data[0];
      slew_cancel = write_data[1];
      offset = sign_extend({regs[TOD_SLEW_HI][15:0], regs[TOD_SLEW_LO]}, 48);
    end
    advance(s);
    if (write_ok) apply_write(write_address, write_data);
    foreach (tx_marks[i]) if (tx_marks[i].cycle == cycle_index) tx_marks[i].delay = regs[TX_DELAY];
    if (slew_start) slew_remain = offset <<< 16;
    if (slew_cancel) slew_remain = 0;
    cycle_index++;
  endfunction
endclass
