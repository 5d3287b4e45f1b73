// Servo filter and state model

typedef enum bit [1:0] {
  STATE_IDLE = 2'd0,
  STATE_TRACK = 2'd1,
  STATE_LOCKED = 2'd2,
  STATE_HOLDOVER = 2'd3
} servo_state_e;

typedef enum {
  UPDATE_IGNORED,
  UPDATE_FILTER,
  UPDATE_STEP,
  UPDATE_HELD
} update_kind_e;

class TtsServoModel;
  TtsModel regs;
  servo_state_e state;
  longint integ;
  longint average;
  longint out;
  int lock_count;
  int resume_count;
  bit step_used;
  bit step_range;
  longint step_offset;
  longint updates;

  function new(TtsModel model);
    regs = model;
    stop();
    updates = 0;
  endfunction

  function longint preset();
    return TtsModel::sign_extend(longint'(regs.regs[SERVO_PRESET]), 32);
  endfunction

  // RUN written 0, from any state
  function void stop();
    state = STATE_IDLE;
    out = regs == null ? 0 : preset();
    integ = out <<< 16;
    average = out <<< 16;
    lock_count = 0;
    resume_count = 0;
  endfunction

  // RUN written 1 in IDLE
  function void start();
    out = preset();
    integ = out <<< 16;
    average = out <<< 16;
    state = STATE_TRACK;
    lock_count = 0;
    step_used = 0;
    step_range = 0;
  endfunction

  // A fault of the selected source or HOLD
  function void enter_holdover();
    if (state == STATE_TRACK || state == STATE_LOCKED) begin
      state = STATE_HOLDOVER;
      resume_count = 0;
      out = average >>> 16;
    end
  endfunction

  static function longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  static function longint saturate(longint value, int width);
    longint high;
    high = (64'sd1 <<< (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  // Run the filter on one error, in the units of the source
  function void filter(longint error);
    longint error_sat;
    longint kp;
    longint ki;
    int kp_shift;
    int ki_shift;
    longint proportional;
    longint integ_next;
    longint integ_limit;
    longint out_limit;
    longint y;
    error_sat = saturate(error, 32);
    kp = TtsModel::sign_extend(longint'(regs.regs[SERVO_KP][15:0]), 16);
    kp_shift = int'(regs.regs[SERVO_KP][21:16]);
    ki = TtsModel::sign_extend(longint'(regs.regs[SERVO_KI][15:0]), 16);
    ki_shift = int'(regs.regs[SERVO_KI][21:16]);
    integ_limit = longint'(regs.regs[SERVO_INT_LIMIT][30:0]);
    out_limit = longint'(regs.regs[SERVO_OUT_LIMIT][30:0]);

    proportional = (kp * error_sat) >>> kp_shift;
    integ_next = integ + ((ki * error_sat) >>> ki_shift);
    if ((integ_next >>> 16) > integ_limit) integ_next = integ_limit <<< 16;
    if ((integ_next >>> 16) < -integ_limit) integ_next = -(integ_limit <<< 16);
    y = proportional + (integ_next >>> 16);
    if (magnitude(y) <= out_limit) begin
      out   = y;
      integ = integ_next;
    end else out = y < 0 ? -out_limit : out_limit;
  endfunction

  // One update of the selected source; good tells whether its fault is absent and HOLD is 0
  function update_kind_e update(longint error, bit good);
    longint step_threshold;
    int lock_needed;
    int resume_needed;
    bit [1:0] source;
    if (state == STATE_IDLE) return UPDATE_IGNORED;
    updates++;
    lock_needed   = int'(regs.regs[SERVO_COUNTS][7:0]);
    resume_needed = int'(regs.regs[SERVO_COUNTS][15:8]);
    if (state == STATE_HOLDOVER) begin
      if (good) resume_count++;
      else resume_count = 0;
      if (resume_count >= resume_needed) begin
        state = STATE_TRACK;
        integ = average;
        lock_count = 0;
      end
      return UPDATE_HELD;
    end

    // One step in the time modes
    source = regs.regs[SERVO_CTRL][1:0];
    step_threshold = longint'(regs.regs[SERVO_STEP_THRESHOLD]);
    if (regs.regs[SERVO_CTRL][6] && !step_used && source != 2'd0 && magnitude(
            error
        ) > step_threshold) begin
      step_used = 1;
      if (magnitude(error) < (regs.second_length() <<< 16)) begin
        step_offset = error;
        return UPDATE_STEP;
      end
      step_range = 1;
    end

    filter(error);
    if (state == STATE_LOCKED) begin
      average += ((out <<< 16) - average) >>> int'(regs.regs[SERVO_COUNTS][19:16]);
      if (magnitude(error) > longint'(regs.regs[SERVO_UNLOCK_THRESHOLD])) begin
        state = STATE_TRACK;
        lock_count = 0;
      end
    end else begin
      if (magnitude(error) <= longint'(regs.regs[SERVO_LOCK_THRESHOLD])) lock_count++;
      else lock_count = 0;
      if (lock_count >= lock_needed) state = STATE_LOCKED;
    end
    return UPDATE_FILTER;
  endfunction

  function bit [23:0] dco_word();
    return 24'(saturate(out, 24));
  endfunction
endclass
