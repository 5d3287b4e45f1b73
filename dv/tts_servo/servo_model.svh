// Fixed-point servo model

class ServoModel;
  // Settings
  bit              [ 1:0] source;
  bit                     actuator_rate;
  bit                     run;
  bit                     hold;
  bit                     step_enable;
  bit              [21:0] kp;
  bit              [21:0] ki;
  bit              [30:0] out_limit;
  bit              [30:0] int_limit;
  bit              [31:0] setpoint;
  bit              [31:0] setpoint_slew;
  bit              [31:0] step_threshold;
  bit              [31:0] lock_threshold;
  bit              [31:0] unlock_threshold;
  bit              [ 7:0] lock_limit;
  bit              [ 7:0] resume_limit;
  bit              [ 3:0] average_shift;
  bit              [31:0] preset;
  bit              [31:0] fw_error_lo;
  bit              [15:0] fw_error_hi;
  bit              [31:0] fw_timeout;
  bit              [31:0] pulse_timeout;
  bit              [31:0] dmtd_timeout;

  // Loop state
  int                     state;
  int                     lock_count;
  int                     good_count;
  bit                     align;
  bit                     step_used;
  bit                     step_range;
  longint                 target;
  longint                 cycles;
  longint                 integ;
  longint                 average;
  longint                 out;
  longint                 error_sat;
  bit              [31:0] updates;
  longint unsigned        dmtd_age;
  longint unsigned        pulse_age;
  longint unsigned        fw_age;
  bit                     pulse_fault_last;

  // Control and firmware writes, acted on in the next cycle
  bit                     start_pending;
  bit                     stop_pending;
  bit                     ctrl_written;
  bit                     preset_written;
  bit                     fw_update_pending;

  // Update in flight
  bit                     pending;
  int                     pending_age;
  int                     pending_source;
  bit                     pending_align;
  longint                 pending_measure;

  // Outputs
  longint                 dco_word;
  bit                     dco_valid;
  bit                     step_valid;
  longint                 step_offset;
  bit              [ 6:0] irq;

  // What the tests inspect
  servo_result_t          last;
  longint                 last_commit_cycle;
  longint                 accepted;
  longint                 dropped;
  longint                 cancelled;
  int                     state_changes;

  function new();
    reset();
    accepted = 0;
    dropped = 0;
    cancelled = 0;
    state_changes = 0;
  endfunction

  function void reset();
    source = SRC_DMTD;
    actuator_rate = 0;
    run = 0;
    hold = 0;
    step_enable = 0;
    kp = 0;
    ki = 0;
    out_limit = 31'h007F_FFFF;
    int_limit = 31'h007F_FFFF;
    setpoint = 0;
    setpoint_slew = 0;
    step_threshold = 32'hFFFF_FFFF;
    lock_threshold = 0;
    unlock_threshold = 0;
    lock_limit = 8;
    resume_limit = 8;
    average_shift = 8;
    preset = 0;
    fw_error_lo = 0;
    fw_error_hi = 0;
    fw_timeout = 125_000_000;
    pulse_timeout = 137_500_000;
    dmtd_timeout = 262_144;
    state = ST_IDLE;
    lock_count = 0;
    good_count = 0;
    align = 0;
    step_used = 0;
    step_range = 0;
    target = 0;
    cycles = 0;
    integ = 0;
    average = 0;
    out = 0;
    error_sat = 0;
    updates = 0;
    dmtd_age = 1;
    pulse_age = 1;
    fw_age = 1;
    pulse_fault_last = 0;
    start_pending = 0;
    stop_pending = 0;
    ctrl_written = 0;
    preset_written = 0;
    fw_update_pending = 0;
    pending = 0;
    pending_age = 0;
    dco_word = 0;
    dco_valid = 0;
    step_valid = 0;
    step_offset = 0;
    irq = '0;
    last_commit_cycle = -1;
  endfunction

  // Arithmetic helpers
  static function longint wrap48(longint value);
    return (value <<< 16) >>> 16;
  endfunction

  static function longint clamp(longint value, longint low, longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  static function longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  // Evaluate the update in flight as the specification defines it
  function servo_result_t evaluate(bit [29:0] second);
    servo_result_t r;
    longint scaled_second;
    longint set;
    longint goal;
    longint diff;
    longint x;
    longint mag;
    longint proportional;
    longint sum;
    longint limit;

    scaled_second = longint'(second) <<< 16;
    set = longint'($signed(setpoint));
    r = '{default: 0};
    r.target = target;
    r.cycles = cycles;

    // Error
    case (pending_source)
      SRC_DMTD: begin
        if (pending_align) begin
          r.cycles = wrap48(pending_measure - set + (64'sd1 <<< 15)) >>> 16;
          r.target = pending_measure;
        end else begin
          goal = wrap48(set + (cycles <<< 16));
          diff = wrap48(goal - target);
          if (setpoint_slew == 0 || magnitude(diff) <= longint'(setpoint_slew)) r.target = goal;
          else if (diff > 0) r.target = wrap48(target + longint'(setpoint_slew));
          else r.target = wrap48(target - longint'(setpoint_slew));
        end
        r.error = wrap48(r.target - pending_measure);
      end
      SRC_PULSE: begin
        x = pending_measure;
        if (x >= (longint'(second) <<< 15)) x -= scaled_second;
        r.error = -x;
      end
      default: r.error = pending_measure;
    endcase
    r.error_sat = clamp(r.error, -(64'sd1 <<< 31), (64'sd1 <<< 31) - 1);

    // Tests of |e|
    mag = magnitude(r.error);
    r.step_over = mag > longint'(step_threshold);
    r.in_range = mag < scaled_second;
    r.lock_in = mag <= longint'(lock_threshold);
    r.unlock = mag > longint'(unlock_threshold);

    // Filter
    proportional = (longint'($signed(kp[15:0])) * r.error_sat) >>> kp[21:16];
    sum = integ + ((longint'($signed(ki[15:0])) * r.error_sat) >>> ki[21:16]);
    limit = longint'(int_limit);
    if ((sum >>> 16) > limit) sum = limit <<< 16;
    else if ((sum >>> 16) < -limit) sum = -(limit <<< 16);
    r.integ = sum;
    r.y = proportional + (sum >>> 16);
    limit = longint'(out_limit);
    r.out = clamp(r.y, -limit, limit);
    r.clamped = r.out != r.y;
    r.average = average + (((r.out <<< 16) - average) >>> average_shift);
    return r;
  endfunction

  // Fault levels of one cycle
  function void faults(servo_in_t in, bit fw_event, output bit dmtd_fault, output bit pulse_fault,
                       output bit fw_fault);
    dmtd_fault = in.dmtd_lost || in.dmtd_mismatch ||
        (!in.dmtd_valid && dmtd_age >= longint'(dmtd_timeout));
    pulse_fault = !in.pulse_valid && pulse_age >= longint'(pulse_timeout);
    fw_fault = !fw_event && fw_age >= longint'(fw_timeout);
  endfunction

  function bit selected_fault(servo_in_t in, bit fw_event);
    bit dmtd_fault;
    bit pulse_fault;
    bit fw_fault;
    faults(in, fw_event, dmtd_fault, pulse_fault, fw_fault);
    case (source)
      SRC_PULSE:    return pulse_fault;
      SRC_FIRMWARE: return fw_fault;
      default:      return dmtd_fault;
    endcase
  endfunction

  // Judge a register access
  function bit known(bit [11:0] addr);
    return addr >= SERVO_CTRL && addr <= SERVO_UPDATES;
  endfunction

  function bit read_only(bit [11:0] addr);
    return addr == SERVO_STATE || addr >= SERVO_OUT;
  endfunction

  function bit refused(tts_reg_req_t req);
    bit [11:0] addr;
    bit [31:0] data;
    addr = {req.addr[11:2], 2'b00};
    data = req.wdata;
    if (!known(addr)) return 1;
    if (!req.write) return 0;
    if (read_only(addr)) return 1;
    case (addr)
      SERVO_CTRL:
      return data[1:0] == 3 || ((run || state != ST_IDLE) &&
                                (data[1:0] != source || data[2] != actuator_rate));
      SERVO_COUNTS: return data[7:0] == 0 || data[15:8] == 0;
      SERVO_FW_ERROR_HI: return source != SRC_FIRMWARE || pending || fw_update_pending;
      default: return 0;
    endcase
  endfunction

  function bit [31:0] read_value(servo_in_t in, bit [11:0] addr);
    bit dmtd_fault;
    bit pulse_fault;
    bit fw_fault;
    faults(in, fw_update_pending, dmtd_fault, pulse_fault, fw_fault);
    case (addr)
      SERVO_CTRL: return {25'h0, step_enable, hold, run, 1'b0, actuator_rate, source};
      SERVO_STATE:
      return {19'h0, step_used, step_range, fw_fault, pulse_fault, dmtd_fault, 6'h0, 2'(state)};
      SERVO_KP: return 32'(kp);
      SERVO_KI: return 32'(ki);
      SERVO_OUT_LIMIT: return 32'(out_limit);
      SERVO_INT_LIMIT: return 32'(int_limit);
      SERVO_SETPOINT: return setpoint;
      SERVO_SETPOINT_SLEW: return setpoint_slew;
      SERVO_STEP_THRESHOLD: return step_threshold;
      SERVO_LOCK_THRESHOLD: return lock_threshold;
      SERVO_UNLOCK_THRESHOLD: return unlock_threshold;
      SERVO_COUNTS: return {12'h0, average_shift, resume_limit, lock_limit};
      SERVO_PRESET: return preset;
      SERVO_FW_ERROR_LO: return fw_error_lo;
      SERVO_FW_ERROR_HI: return 32'(fw_error_hi);
      SERVO_FW_TIMEOUT: return fw_timeout;
      SERVO_PULSE_TIMEOUT: return pulse_timeout;
      SERVO_DMTD_TIMEOUT: return dmtd_timeout;
      SERVO_OUT: return 32'(out);
      SERVO_ERROR: return 32'(error_sat);
      SERVO_AVERAGE: return 32'(average >>> 16);
      SERVO_INTEG: return 32'(integ >>> 16);
      SERVO_UPDATES: return updates;
      default: return 0;
    endcase
  endfunction

  // Answer of the register port in the current cycle
  function tts_reg_rsp_t respond(servo_in_t in);
    tts_reg_rsp_t rsp;
    rsp = '0;
    if (!in.rst_n) return rsp;
    if (in.req.write || in.req.read) rsp.refused = refused(in.req);
    if (in.req.read && !rsp.refused) rsp.rdata = read_value(in, {in.req.addr[11:2], 2'b00});
    return rsp;
  endfunction

  // Advance one cycle
  function void clock(servo_in_t in, longint cycle);
    bit [11:0] addr;
    bit [31:0] data;
    bit write;
    bit write_ctrl;
    bit write_preset;
    bit write_fw;
    bit fw_event;
    bit start;
    bit stop;
    bit running;
    bit tracking;
    bit hold_cause;
    bit update;
    longint measure;
    bit accept;
    bit done;
    bit commit;
    bit step_due;
    bit take_step;
    bit run_filter;
    bit lock_reached;
    bit resume;
    bit pulse_fault;
    bit dmtd_fault;
    bit fw_fault;
    bit step_dropped;
    int next_state;
    longint out_next;
    bit out_load;
    servo_result_t r;

    if (!in.rst_n) begin
      reset();
      return;
    end

    // Step strobe of this cycle, dropped when it no longer fits the second
    step_dropped = step_valid && !step_fits(in.second);

    // Register access
    addr = {in.req.addr[11:2], 2'b00};
    data = in.req.wdata;
    write = in.req.write && !refused(in.req);
    write_ctrl = write && addr == SERVO_CTRL;
    write_preset = write && addr == SERVO_PRESET;
    write_fw = write && addr == SERVO_FW_ERROR_HI;
    start = start_pending;
    stop = stop_pending;
    fw_event = fw_update_pending;

    // Faults and updates
    faults(in, fw_event, dmtd_fault, pulse_fault, fw_fault);
    running = state != ST_IDLE;
    tracking = state == ST_TRACK || state == ST_LOCKED;
    hold_cause = running && (selected_fault(in, fw_event) || hold);
    case (source)
      SRC_PULSE: begin
        update  = in.pulse_valid;
        measure = (longint'(in.pulse_stamp.ns) <<< 16) + longint'(in.pulse_stamp.frac);
      end
      SRC_FIRMWARE: begin
        update  = fw_event;
        measure = wrap48({fw_error_hi, fw_error_lo});
      end
      default: begin
        update  = in.dmtd_valid && in.dmtd_result.average_valid;
        measure = wrap48(in.dmtd_result.average);
      end
    endcase
    accept = update && running && !pending && !stop && !hold_cause;
    if (update && running && !accept) dropped++;
    done   = pending && pending_age == COMMIT_STEP;
    commit = done && !stop && !hold_cause;
    if (pending && (stop || hold_cause)) cancelled++;

    // Decide the committed update
    if (commit) begin
      r = evaluate(in.second);
      last = r;
      last_commit_cycle = cycle;
    end
    step_due = commit && tracking && source != SRC_DMTD && step_enable && !step_used && r.step_over;
    take_step = step_due && r.in_range;
    run_filter = commit && tracking && !take_step;
    lock_reached = r.lock_in && lock_count + 1 >= lock_limit;
    resume = good_count + 1 >= resume_limit;

    // Next state
    next_state = state;
    if (stop) next_state = ST_IDLE;
    else if (start) next_state = ST_TRACK;
    else if (hold_cause) next_state = ST_HOLDOVER;
    else if (commit) begin
      case (state)
        ST_TRACK:    if (lock_reached) next_state = ST_LOCKED;
        ST_LOCKED:   if (r.unlock) next_state = ST_TRACK;
        ST_HOLDOVER: if (resume) next_state = ST_TRACK;
        default:     ;
      endcase
    end

    // Output
    out_next = out;
    out_load = 0;
    if (next_state == ST_IDLE) begin
      out_next = longint'($signed(preset));
      out_load = running || preset_written || ctrl_written;
    end else if (start) begin
      out_next = longint'($signed(preset));
      out_load = 1;
    end else if (next_state == ST_HOLDOVER && state != ST_HOLDOVER) begin
      out_next = average >>> 16;
      out_load = 1;
    end else if (run_filter) begin
      out_next = r.out;
      out_load = 1;
    end
    dco_valid = out_load && !actuator_rate;
    if (dco_valid) dco_word = clamp(out_next, -(64'sd1 <<< 23), (64'sd1 <<< 23) - 1);
    step_valid = take_step;
    if (take_step) step_offset = r.error;

    // Interrupt events
    irq[EV_STATE] = next_state != state;
    irq[EV_LOCK_GAINED] = next_state == ST_LOCKED && state != ST_LOCKED;
    irq[EV_LOCK_LOST] = state == ST_LOCKED && next_state != ST_LOCKED;
    irq[EV_HOLD_ENTERED] = next_state == ST_HOLDOVER && state != ST_HOLDOVER;
    irq[EV_HOLD_LEFT] = state == ST_HOLDOVER && next_state != ST_HOLDOVER;
    if (next_state != state) state_changes++;
    pulse_fault_last = pulse_fault;

    // Integrator and average
    if (next_state == ST_IDLE) begin
      integ   = longint'($signed(preset)) <<< 16;
      average = longint'($signed(preset)) <<< 16;
    end else if (run_filter) begin
      if (!r.clamped) integ = r.integ;
      if (state == ST_LOCKED) average = r.average;
    end else if (commit && state == ST_HOLDOVER && resume) begin
      integ = average;
    end
    out = out_next;

    // Counters and flags
    if (step_dropped) step_range = 1;
    if (start) begin
      lock_count = 0;
      good_count = 0;
      align = 1;
      step_used = 0;
      step_range = 0;
    end else if (hold_cause) begin
      lock_count = 0;
      good_count = 0;
    end else if (commit) begin
      error_sat = r.error_sat;
      updates++;
      if (source == SRC_DMTD) begin
        target = r.target;
        cycles = r.cycles;
        align  = 0;
      end
      if (step_due) begin
        step_used = 1;
        if (!r.in_range) step_range = 1;
      end
      case (state)
        ST_TRACK:  lock_count = r.lock_in && !lock_reached ? lock_count + 1 : 0;
        ST_LOCKED: lock_count = 0;
        default: begin
          if (resume) begin
            good_count = 0;
            align = 1;
          end else begin
            good_count++;
          end
        end
      endcase
    end
    state = next_state;

    // Update in flight
    if (pending && (stop || hold_cause || done)) pending = 0;
    else if (pending) pending_age++;
    if (accept) begin
      pending = 1;
      pending_age = 1;
      pending_source = source;
      pending_align = align;
      pending_measure = measure;
      accepted++;
    end

    // Timeouts
    dmtd_age = (in.dmtd_valid || start) ? 1 : (dmtd_age == 64'hFFFF_FFFF ? dmtd_age : dmtd_age + 1);
    pulse_age = (in.pulse_valid || start) ? 1 :
        (pulse_age == 64'hFFFF_FFFF ? pulse_age : pulse_age + 1);
    fw_age = (fw_event || start) ? 1 : (fw_age == 64'hFFFF_FFFF ? fw_age : fw_age + 1);

    // Writes to act on in the next cycle
    start_pending = write_ctrl && data[4] && !run;
    stop_pending = write_ctrl && !data[4];
    ctrl_written = write_ctrl;
    preset_written = write_preset;
    fw_update_pending = write_fw;

    // Settings
    if (write) begin
      case (addr)
        SERVO_CTRL: begin
          source = data[1:0];
          actuator_rate = data[2];
          run = data[4];
          hold = data[5];
          step_enable = data[6];
        end
        SERVO_KP: kp = data[21:0];
        SERVO_KI: ki = data[21:0];
        SERVO_OUT_LIMIT: out_limit = data[30:0];
        SERVO_INT_LIMIT: int_limit = data[30:0];
        SERVO_SETPOINT: setpoint = data;
        SERVO_SETPOINT_SLEW: setpoint_slew = data;
        SERVO_STEP_THRESHOLD: step_threshold = data;
        SERVO_LOCK_THRESHOLD: lock_threshold = data;
        SERVO_UNLOCK_THRESHOLD: unlock_threshold = data;
        SERVO_COUNTS: begin
          lock_limit = data[7:0];
          resume_limit = data[15:8];
          average_shift = data[19:16];
        end
        SERVO_PRESET: preset = data;
        SERVO_FW_ERROR_LO: fw_error_lo = data;
        SERVO_FW_ERROR_HI: fw_error_hi = data[15:0];
        SERVO_FW_TIMEOUT: fw_timeout = data;
        SERVO_PULSE_TIMEOUT: pulse_timeout = data;
        SERVO_DMTD_TIMEOUT: dmtd_timeout = data;
        default: ;
      endcase
    end
  endfunction

  // Strobes of the current cycle, which depend on its inputs
  function bit step_fits(bit [29:0] second);
    return magnitude(step_offset) < (longint'(second) <<< 16);
  endfunction

  function void strobes(servo_in_t in, output bit dco_now, output bit pulse_missing,
                        output bit step_now);
    bit dmtd_fault;
    bit pulse_fault;
    bit fw_fault;
    faults(in, fw_update_pending, dmtd_fault, pulse_fault, fw_fault);
    dco_now = dco_valid && in.rst_n;
    pulse_missing = in.rst_n && pulse_fault && !pulse_fault_last;
    step_now = step_valid && step_fits(in.second);
  endfunction

  // Rate actuator outputs, from the registered state
  function bit rate_enable();
    return actuator_rate && state != ST_IDLE;
  endfunction
endclass
