// Servo

module mrl_tts_servo
  import mrl_tts_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // register port, 0x300 to 0x3FF
    /* verilator lint_off UNUSEDSIGNAL */
    input  tts_reg_req_t                    i_reg,
    input  tts_reg_req_t                    i_setup,
    /* verilator lint_on UNUSEDSIGNAL */
    output tts_reg_rsp_t                    o_rsp,
    // DDMTD results
    input  logic                            i_dmtd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  tts_dmtd_result_t                i_dmtd_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            i_dmtd_lost,
    input  logic                            i_dmtd_mismatch,
    // pulse stamps
    input  logic                            i_pulse_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  tts_time_t                       i_pulse_stamp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [    NS_W-1:0] i_second,
    input  logic                            i_second_write,
    input  logic             [    NS_W-1:0] i_second_wdata,
    // time of day actuators
    output logic                            o_step_valid,
    output logic signed      [OFFSET_W-1:0] o_step_offset,
    output logic signed      [   OUT_W-1:0] o_rate,
    output logic                            o_rate_enable,
    // oscillator actuator
    output logic signed      [   DCO_W-1:0] o_dco_word,
    output logic                            o_dco_valid,
    // interrupt events
    output logic                            o_irq_state,
    output logic                            o_irq_lock_gained,
    output logic                            o_irq_lock_lost,
    output logic                            o_irq_hold_entered,
    output logic                            o_irq_hold_left,
    output logic                            o_irq_pulse_missing,
    output logic                            o_irq_step
);

  localparam int LIMIT_W = OUT_W - 1;
  localparam int COUNT_W = 8;
  localparam int AVERAGE_SHIFT_W = 4;
  localparam int TIMEOUT_W = REG_DATA_W;
  localparam int GAIN_W = GAIN_MANT_W + GAIN_SHIFT_W;

  // Register offsets
  localparam logic [REG_ADDR_W-1:0] ADDR_CTRL = 12'h300;
  localparam logic [REG_ADDR_W-1:0] ADDR_STATE = 12'h304;
  localparam logic [REG_ADDR_W-1:0] ADDR_KP = 12'h308;
  localparam logic [REG_ADDR_W-1:0] ADDR_KI = 12'h30C;
  localparam logic [REG_ADDR_W-1:0] ADDR_OUT_LIMIT = 12'h310;
  localparam logic [REG_ADDR_W-1:0] ADDR_INT_LIMIT = 12'h314;
  localparam logic [REG_ADDR_W-1:0] ADDR_SETPOINT = 12'h318;
  localparam logic [REG_ADDR_W-1:0] ADDR_SETPOINT_SLEW = 12'h31C;
  localparam logic [REG_ADDR_W-1:0] ADDR_STEP_THRESHOLD = 12'h320;
  localparam logic [REG_ADDR_W-1:0] ADDR_LOCK_THRESHOLD = 12'h324;
  localparam logic [REG_ADDR_W-1:0] ADDR_UNLOCK_THRESHOLD = 12'h328;
  localparam logic [REG_ADDR_W-1:0] ADDR_COUNTS = 12'h32C;
  localparam logic [REG_ADDR_W-1:0] ADDR_PRESET = 12'h330;
  localparam logic [REG_ADDR_W-1:0] ADDR_FW_ERROR_LO = 12'h334;
  localparam logic [REG_ADDR_W-1:0] ADDR_FW_ERROR_HI = 12'h338;
  localparam logic [REG_ADDR_W-1:0] ADDR_FW_TIMEOUT = 12'h33C;
  localparam logic [REG_ADDR_W-1:0] ADDR_PULSE_TIMEOUT = 12'h340;
  localparam logic [REG_ADDR_W-1:0] ADDR_DMTD_TIMEOUT = 12'h344;
  localparam logic [REG_ADDR_W-1:0] ADDR_OUT = 12'h348;
  localparam logic [REG_ADDR_W-1:0] ADDR_ERROR = 12'h34C;
  localparam logic [REG_ADDR_W-1:0] ADDR_AVERAGE = 12'h350;
  localparam logic [REG_ADDR_W-1:0] ADDR_INTEG = 12'h354;
  localparam logic [REG_ADDR_W-1:0] ADDR_UPDATES = 12'h358;

  // Register fields and reset values
  localparam int CTRL_ACTUATOR = 2;
  localparam int CTRL_RUN = 4;
  localparam int CTRL_HOLD = 5;
  localparam int CTRL_STEP = 6;
  localparam logic [LIMIT_W-1:0] LIMIT_RESET = 31'h007F_FFFF;
  localparam logic [REG_DATA_W-1:0] STEP_THRESHOLD_RESET = 32'hFFFF_FFFF;
  localparam logic [COUNT_W-1:0] LOCK_COUNT_RESET = 8'd8;
  localparam logic [COUNT_W-1:0] RESUME_COUNT_RESET = 8'd8;
  localparam logic [AVERAGE_SHIFT_W-1:0] AVERAGE_SHIFT_RESET = 4'd8;
  localparam logic [TIMEOUT_W-1:0] FW_TIMEOUT_RESET = 32'd125_000_000;
  localparam logic [TIMEOUT_W-1:0] PULSE_TIMEOUT_RESET = 32'd137_500_000;
  localparam logic [TIMEOUT_W-1:0] DMTD_TIMEOUT_RESET = 32'd262_144;
  localparam logic signed [DCO_W-1:0] DCO_MAX = {1'b0, {(DCO_W - 1) {1'b1}}};
  localparam logic signed [DCO_W-1:0] DCO_MIN = {1'b1, {(DCO_W - 1) {1'b0}}};

  // Control and settings
  tts_servo_source_e                          source_r;
  logic                                       actuator_rate_r;
  logic                                       run_r;
  logic                                       hold_r;
  logic                                       step_enable_r;
  logic              [            GAIN_W-1:0] kp_r;
  logic              [            GAIN_W-1:0] ki_r;
  logic              [           LIMIT_W-1:0] out_limit_r;
  logic              [           LIMIT_W-1:0] int_limit_r;
  logic              [        REG_DATA_W-1:0] setpoint_r;
  logic              [        REG_DATA_W-1:0] setpoint_slew_r;
  logic              [        REG_DATA_W-1:0] step_threshold_r;
  logic              [        REG_DATA_W-1:0] lock_threshold_r;
  logic              [        REG_DATA_W-1:0] unlock_threshold_r;
  logic              [           COUNT_W-1:0] lock_count_limit_r;
  logic              [           COUNT_W-1:0] resume_count_r;
  logic              [   AVERAGE_SHIFT_W-1:0] average_shift_r;
  logic signed       [             OUT_W-1:0] preset_r;
  logic              [        REG_DATA_W-1:0] fw_error_lo_r;
  logic              [ERROR_W-REG_DATA_W-1:0] fw_error_hi_r;
  logic              [         TIMEOUT_W-1:0] fw_timeout_r;
  logic              [         TIMEOUT_W-1:0] pulse_timeout_r;
  logic              [         TIMEOUT_W-1:0] dmtd_timeout_r;

  // Loop state
  tts_servo_state_e                           state_r;
  tts_servo_state_e                           state_nxt;
  logic              [           COUNT_W-1:0] lock_count_r;
  logic              [           COUNT_W-1:0] good_count_r;
  logic                                       align_r;
  logic                                       step_used_r;
  logic                                       step_range_r;
  logic signed       [          UNWRAP_W-1:0] target_r;
  logic signed       [        REG_DATA_W-1:0] cycles_r;
  logic signed       [           INTEG_W-1:0] integ_r;
  logic signed       [           INTEG_W-1:0] average_r;
  logic signed       [             OUT_W-1:0] out_r;
  logic signed       [             OUT_W-1:0] error_r;
  logic              [        REG_DATA_W-1:0] updates_r;

  // Timeouts
  logic              [         TIMEOUT_W-1:0] dmtd_age_r;
  logic              [         TIMEOUT_W-1:0] pulse_age_r;
  logic              [         TIMEOUT_W-1:0] fw_age_r;
  logic                                       pulse_fault_r;
  logic                                       pulse_missing;

  // Outputs
  logic signed       [             DCO_W-1:0] dco_word_r;
  logic                                       dco_valid_r;
  logic                                       step_valid_r;
  logic signed       [          OFFSET_W-1:0] step_offset_r;
  logic                                       step_fits_r;
  logic                                       irq_state_r;
  logic                                       irq_lock_gained_r;
  logic                                       irq_lock_lost_r;
  logic                                       irq_hold_entered_r;
  logic                                       irq_hold_left_r;

  // Register access
  logic              [        REG_ADDR_W-1:0] reg_addr;
  logic                                       reg_known;
  logic                                       reg_read_only;
  logic                                       reg_refused;
  logic                                       reg_write;
  logic              [        REG_DATA_W-1:0] reg_rdata;
  logic                                       ctrl_refused;
  logic                                       value_refused_r;
  logic                                       ctrl_differs_r;
  tts_servo_source_e                          source_next;
  logic                                       actuator_rate_next;
  logic                                       fw_error_refused;
  logic                                       write_ctrl;
  logic                                       write_preset;
  logic                                       write_fw_error;
  tts_servo_source_e                          wdata_source;

  // Events and faults
  logic                                       start_r;
  logic                                       stop_r;
  logic                                       ctrl_written_r;
  logic                                       preset_written_r;
  logic                                       fw_update_r;
  logic                                       running;
  logic                                       tracking;
  logic                                       dmtd_timeout_fault;
  logic                                       pulse_fault;
  logic                                       fw_fault;
  logic                                       dmtd_fault;
  logic                                       selected_fault;
  logic                                       hold_cause;

  // Updates
  logic                                       update;
  logic signed       [           ERROR_W-1:0] update_measure;
  logic                                       accept;
  logic                                       cancel;
  logic                                       busy;
  logic                                       done;
  logic                                       commit;
  logic                                       step_due;
  logic                                       take_step;
  logic                                       run_filter;
  logic                                       lock_reached;
  logic                                       resume;

  // Filter results
  logic signed       [           ERROR_W-1:0] filter_error;
  logic signed       [             OUT_W-1:0] filter_error_sat;
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [           ERROR_W-1:0] filter_magnitude;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed       [          UNWRAP_W-1:0] filter_target;
  logic signed       [        REG_DATA_W-1:0] filter_cycles;
  logic signed       [           INTEG_W-1:0] filter_integ;
  logic signed       [             OUT_W-1:0] filter_out;
  logic                                       filter_out_clamped;
  logic signed       [           INTEG_W-1:0] filter_average;
  logic                                       filter_step_over;
  logic                                       filter_step_in_range;
  logic                                       filter_lock_in;
  logic                                       filter_unlock;

  // Output loads
  logic signed       [             OUT_W-1:0] out_next;
  logic                                       out_load;
  logic                                       idle_load;

  // Step range at the strobe
  logic                                       step_fits_held;
  logic                                       step_fits_written;
  logic                                       step_fits_next;
  logic                                       step_strobe;

  // Decode the register address
  assign reg_addr = {i_reg.addr[REG_ADDR_W-1:2], 2'b00};

  always_comb begin
    reg_known = 1'b1;
    reg_read_only = 1'b0;
    case (reg_addr)
      ADDR_STATE, ADDR_OUT, ADDR_ERROR, ADDR_AVERAGE, ADDR_INTEG, ADDR_UPDATES:
      reg_read_only = 1'b1;
      ADDR_CTRL, ADDR_KP, ADDR_KI, ADDR_OUT_LIMIT, ADDR_INT_LIMIT, ADDR_SETPOINT,
          ADDR_SETPOINT_SLEW, ADDR_STEP_THRESHOLD, ADDR_LOCK_THRESHOLD, ADDR_UNLOCK_THRESHOLD,
          ADDR_COUNTS, ADDR_PRESET, ADDR_FW_ERROR_LO, ADDR_FW_ERROR_HI, ADDR_FW_TIMEOUT,
          ADDR_PULSE_TIMEOUT, ADDR_DMTD_TIMEOUT:
      ;
      default: reg_known = 1'b0;
    endcase
  end

  // Judge a written value alone
  function automatic logic value_refusal(input logic [REG_ADDR_W-1:0] addr,
                                         input logic [15:0] wdata);
    case (addr)
      ADDR_CTRL: return wdata[1:0] == 2'd3;
      ADDR_COUNTS: return wdata[7:0] == '0 || wdata[15:8] == '0;
      default: return 1'b0;
    endcase
  endfunction

  // Judge the value a cycle ahead
  // A control write is compared with the source and actuator of the completing cycle. Only a
  // control write or the reset changes them, and no write completes in the cycle before another.
  // The flops have no reset, for the same reason as the address flops of the APB slave.
  assign source_next = i_rst_n ? source_r : SOURCE_DMTD;
  assign actuator_rate_next = i_rst_n && actuator_rate_r;

  always_ff @(posedge i_clk) begin
    value_refused_r <= i_setup.write && value_refusal(
        {i_setup.addr[REG_ADDR_W-1:2], 2'b00}, i_setup.wdata[15:0]
    );
    ctrl_differs_r <= tts_servo_source_e'(i_setup.wdata[1:0]) != source_next ||
        i_setup.wdata[CTRL_ACTUATOR] != actuator_rate_next;
  end

  // Judge the state in the access cycle
  assign wdata_source = tts_servo_source_e'(i_reg.wdata[1:0]);
  assign ctrl_refused = value_refused_r || ((run_r || state_r != SERVO_IDLE) && ctrl_differs_r);
  assign fw_error_refused = source_r != SOURCE_FIRMWARE || busy || fw_update_r;

  always_comb begin
    reg_refused = !reg_known;
    if (i_reg.write && reg_known) begin
      case (reg_addr)
        ADDR_CTRL:        reg_refused = ctrl_refused;
        ADDR_COUNTS:      reg_refused = value_refused_r;
        ADDR_FW_ERROR_HI: reg_refused = fw_error_refused;
        default:          reg_refused = reg_read_only;
      endcase
    end
  end

  assign reg_write = i_reg.write && !reg_refused;
  assign write_ctrl = reg_write && reg_addr == ADDR_CTRL;
  assign write_preset = reg_write && reg_addr == ADDR_PRESET;
  assign write_fw_error = reg_write && reg_addr == ADDR_FW_ERROR_HI;

  // Hold the settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      source_r <= SOURCE_DMTD;
      actuator_rate_r <= 1'b0;
      run_r <= 1'b0;
      hold_r <= 1'b0;
      step_enable_r <= 1'b0;
      kp_r <= '0;
      ki_r <= '0;
      out_limit_r <= LIMIT_RESET;
      int_limit_r <= LIMIT_RESET;
      setpoint_r <= '0;
      setpoint_slew_r <= '0;
      step_threshold_r <= STEP_THRESHOLD_RESET;
      lock_threshold_r <= '0;
      unlock_threshold_r <= '0;
      lock_count_limit_r <= LOCK_COUNT_RESET;
      resume_count_r <= RESUME_COUNT_RESET;
      average_shift_r <= AVERAGE_SHIFT_RESET;
      preset_r <= '0;
      fw_error_lo_r <= '0;
      fw_error_hi_r <= '0;
      fw_timeout_r <= FW_TIMEOUT_RESET;
      pulse_timeout_r <= PULSE_TIMEOUT_RESET;
      dmtd_timeout_r <= DMTD_TIMEOUT_RESET;
    end else if (reg_write) begin
      case (reg_addr)
        ADDR_CTRL: begin
          source_r <= wdata_source;
          actuator_rate_r <= i_reg.wdata[CTRL_ACTUATOR];
          run_r <= i_reg.wdata[CTRL_RUN];
          hold_r <= i_reg.wdata[CTRL_HOLD];
          step_enable_r <= i_reg.wdata[CTRL_STEP];
        end
        ADDR_KP:               kp_r <= i_reg.wdata[GAIN_W-1:0];
        ADDR_KI:               ki_r <= i_reg.wdata[GAIN_W-1:0];
        ADDR_OUT_LIMIT:        out_limit_r <= i_reg.wdata[LIMIT_W-1:0];
        ADDR_INT_LIMIT:        int_limit_r <= i_reg.wdata[LIMIT_W-1:0];
        ADDR_SETPOINT:         setpoint_r <= i_reg.wdata;
        ADDR_SETPOINT_SLEW:    setpoint_slew_r <= i_reg.wdata;
        ADDR_STEP_THRESHOLD:   step_threshold_r <= i_reg.wdata;
        ADDR_LOCK_THRESHOLD:   lock_threshold_r <= i_reg.wdata;
        ADDR_UNLOCK_THRESHOLD: unlock_threshold_r <= i_reg.wdata;
        ADDR_COUNTS: begin
          lock_count_limit_r <= i_reg.wdata[7:0];
          resume_count_r <= i_reg.wdata[15:8];
          average_shift_r <= i_reg.wdata[19:16];
        end
        ADDR_PRESET:           preset_r <= i_reg.wdata;
        ADDR_FW_ERROR_LO:      fw_error_lo_r <= i_reg.wdata;
        ADDR_FW_ERROR_HI:      fw_error_hi_r <= i_reg.wdata[ERROR_W-REG_DATA_W-1:0];
        ADDR_FW_TIMEOUT:       fw_timeout_r <= i_reg.wdata;
        ADDR_PULSE_TIMEOUT:    pulse_timeout_r <= i_reg.wdata;
        ADDR_DMTD_TIMEOUT:     dmtd_timeout_r <= i_reg.wdata;
        default:               ;
      endcase
    end
  end

  // Return the read data
  always_comb begin
    case (reg_addr)
      ADDR_CTRL: begin
        reg_rdata = '0;
        reg_rdata[1:0] = source_r;
        reg_rdata[CTRL_ACTUATOR] = actuator_rate_r;
        reg_rdata[CTRL_RUN] = run_r;
        reg_rdata[CTRL_HOLD] = hold_r;
        reg_rdata[CTRL_STEP] = step_enable_r;
      end
      ADDR_STATE: begin
        reg_rdata = '0;
        reg_rdata[1:0] = state_r;
        reg_rdata[8] = dmtd_fault;
        reg_rdata[9] = pulse_fault;
        reg_rdata[10] = fw_fault;
        reg_rdata[11] = step_range_r;
        reg_rdata[12] = step_used_r;
      end
      ADDR_KP: reg_rdata = REG_DATA_W'(kp_r);
      ADDR_KI: reg_rdata = REG_DATA_W'(ki_r);
      ADDR_OUT_LIMIT: reg_rdata = REG_DATA_W'(out_limit_r);
      ADDR_INT_LIMIT: reg_rdata = REG_DATA_W'(int_limit_r);
      ADDR_SETPOINT: reg_rdata = setpoint_r;
      ADDR_SETPOINT_SLEW: reg_rdata = setpoint_slew_r;
      ADDR_STEP_THRESHOLD: reg_rdata = step_threshold_r;
      ADDR_LOCK_THRESHOLD: reg_rdata = lock_threshold_r;
      ADDR_UNLOCK_THRESHOLD: reg_rdata = unlock_threshold_r;
      ADDR_COUNTS: reg_rdata = {12'h0, average_shift_r, resume_count_r, lock_count_limit_r};
      ADDR_PRESET: reg_rdata = preset_r;
      ADDR_FW_ERROR_LO: reg_rdata = fw_error_lo_r;
      ADDR_FW_ERROR_HI: reg_rdata = REG_DATA_W'(fw_error_hi_r);
      ADDR_FW_TIMEOUT: reg_rdata = fw_timeout_r;
      ADDR_PULSE_TIMEOUT: reg_rdata = pulse_timeout_r;
      ADDR_DMTD_TIMEOUT: reg_rdata = dmtd_timeout_r;
      ADDR_OUT: reg_rdata = out_r;
      ADDR_ERROR: reg_rdata = error_r;
      ADDR_AVERAGE: reg_rdata = average_r[INTEG_W-1:INTEG_FRAC_W];
      ADDR_INTEG: reg_rdata = integ_r[INTEG_W-1:INTEG_FRAC_W];
      ADDR_UPDATES: reg_rdata = updates_r;
      default: reg_rdata = '0;
    endcase
  end

  assign o_rsp.refused = (i_reg.read || i_reg.write) && reg_refused;
  assign o_rsp.rdata   = (i_reg.read && !reg_refused) ? reg_rdata : '0;

  // Act on control and firmware writes in the next cycle. The write data comes straight from the
  // APB, so it is kept away from the state, timeout and update logic.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
      stop_r <= 1'b0;
      ctrl_written_r <= 1'b0;
      preset_written_r <= 1'b0;
      fw_update_r <= 1'b0;
    end else begin
      start_r <= write_ctrl && i_reg.wdata[CTRL_RUN] && !run_r;
      stop_r <= write_ctrl && !i_reg.wdata[CTRL_RUN];
      ctrl_written_r <= write_ctrl;
      preset_written_r <= write_preset;
      fw_update_r <= write_fw_error;
    end
  end

  // Count the cycles since each source's last event or the start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dmtd_age_r <= TIMEOUT_W'(1);
      pulse_age_r <= TIMEOUT_W'(1);
      fw_age_r <= TIMEOUT_W'(1);
      pulse_fault_r <= 1'b0;
    end else begin
      if (i_dmtd_valid || start_r) begin
        dmtd_age_r <= TIMEOUT_W'(1);
      end else if (dmtd_age_r != '1) begin
        dmtd_age_r <= dmtd_age_r + 1'b1;
      end
      if (i_pulse_valid || start_r) begin
        pulse_age_r <= TIMEOUT_W'(1);
      end else if (pulse_age_r != '1) begin
        pulse_age_r <= pulse_age_r + 1'b1;
      end
      if (fw_update_r || start_r) begin
        fw_age_r <= TIMEOUT_W'(1);
      end else if (fw_age_r != '1) begin
        fw_age_r <= fw_age_r + 1'b1;
      end
      pulse_fault_r <= pulse_fault;
    end
  end

  // Judge the faults. An event masks its own source's timeout.
  assign dmtd_timeout_fault = !i_dmtd_valid && dmtd_age_r >= dmtd_timeout_r;
  assign dmtd_fault = i_dmtd_lost || i_dmtd_mismatch || dmtd_timeout_fault;
  assign pulse_fault = !i_pulse_valid && pulse_age_r >= pulse_timeout_r;
  assign fw_fault = !fw_update_r && fw_age_r >= fw_timeout_r;

  always_comb begin
    case (source_r)
      SOURCE_PULSE:    selected_fault = pulse_fault;
      SOURCE_FIRMWARE: selected_fault = fw_fault;
      default:         selected_fault = dmtd_fault;
    endcase
  end

  assign running = state_r != SERVO_IDLE;
  assign tracking = state_r == SERVO_TRACK || state_r == SERVO_LOCKED;
  assign hold_cause = running && (selected_fault || hold_r);

  // Take an update of the selected source
  always_comb begin
    case (source_r)
      SOURCE_PULSE: begin
        update = i_pulse_valid;
        update_measure = ERROR_W'({i_pulse_stamp.ns, i_pulse_stamp.frac});
      end
      SOURCE_FIRMWARE: begin
        update = fw_update_r;
        update_measure = {fw_error_hi_r, fw_error_lo_r};
      end
      default: begin
        update = i_dmtd_valid && i_dmtd_result.average_valid;
        update_measure = i_dmtd_result.average;
      end
    endcase
  end

  assign accept = update && running && !busy && !stop_r && !hold_cause;
  assign cancel = busy && (stop_r || hold_cause);
  assign commit = done && !stop_r && !hold_cause;

  mrl_tts_servo_filter u_filter (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (accept),
      .i_source          (source_r),
      .i_align           (align_r),
      .i_measure         (update_measure),
      .i_cancel          (cancel),
      .o_busy            (busy),
      .o_done            (done),
      .i_kp_mant         (kp_r[GAIN_MANT_W-1:0]),
      .i_kp_shift        (kp_r[GAIN_W-1:GAIN_MANT_W]),
      .i_ki_mant         (ki_r[GAIN_MANT_W-1:0]),
      .i_ki_shift        (ki_r[GAIN_W-1:GAIN_MANT_W]),
      .i_out_limit       (out_limit_r),
      .i_int_limit       (int_limit_r),
      .i_setpoint        (setpoint_r),
      .i_setpoint_slew   (setpoint_slew_r),
      .i_step_threshold  (step_threshold_r),
      .i_lock_threshold  (lock_threshold_r),
      .i_unlock_threshold(unlock_threshold_r),
      .i_average_shift   (average_shift_r),
      .i_second          (i_second),
      .i_target          (target_r),
      .i_cycles          (cycles_r),
      .i_integ           (integ_r),
      .i_average         (average_r),
      .o_error           (filter_error),
      .o_error_sat       (filter_error_sat),
      .o_magnitude       (filter_magnitude),
      .o_target          (filter_target),
      .o_cycles          (filter_cycles),
      .o_integ           (filter_integ),
      .o_out             (filter_out),
      .o_out_clamped     (filter_out_clamped),
      .o_average         (filter_average),
      .o_step_over       (filter_step_over),
      .o_step_in_range   (filter_step_in_range),
      .o_lock_in         (filter_lock_in),
      .o_unlock          (filter_unlock)
  );

  // Decide the step, the lock and the resume of a committed update
  assign step_due = tracking && source_r != SOURCE_DMTD && step_enable_r && !step_used_r &&
      filter_step_over;
  assign take_step = step_due && filter_step_in_range;
  assign run_filter = tracking && !take_step;
  assign lock_reached = filter_lock_in && lock_count_r + 1'b1 >= lock_count_limit_r;
  assign resume = good_count_r + 1'b1 >= resume_count_r;

  // Choose the next state
  always_comb begin
    state_nxt = state_r;
    if (stop_r) begin
      state_nxt = SERVO_IDLE;
    end else if (start_r) begin
      state_nxt = SERVO_TRACK;
    end else if (hold_cause) begin
      state_nxt = SERVO_HOLDOVER;
    end else if (commit) begin
      case (state_r)
        SERVO_TRACK:    if (lock_reached) state_nxt = SERVO_LOCKED;
        SERVO_LOCKED:   if (filter_unlock) state_nxt = SERVO_TRACK;
        SERVO_HOLDOVER: if (resume) state_nxt = SERVO_TRACK;
        default:        ;
      endcase
    end
  end

  // Advance the loop state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SERVO_IDLE;
      lock_count_r <= '0;
      good_count_r <= '0;
      align_r <= 1'b0;
      step_used_r <= 1'b0;
      step_range_r <= 1'b0;
      target_r <= '0;
      cycles_r <= '0;
      error_r <= '0;
      updates_r <= '0;
    end else begin
      state_r <= state_nxt;

      // Drop a step that no longer fits the second. TOD_SECOND may have been written while the
      // program ran, and the time of day normalizes a step with one carry or borrow only.
      if (step_valid_r && !step_fits_r) begin
        step_range_r <= 1'b1;
      end

      if (start_r) begin
        lock_count_r <= '0;
        good_count_r <= '0;
        align_r <= 1'b1;
        step_used_r <= 1'b0;
        step_range_r <= 1'b0;
      end else if (hold_cause) begin
        lock_count_r <= '0;
        good_count_r <= '0;
      end else if (commit) begin
        error_r   <= filter_error_sat;
        updates_r <= updates_r + 1'b1;

        if (source_r == SOURCE_DMTD) begin
          target_r <= filter_target;
          if (align_r) begin
            cycles_r <= filter_cycles;
          end
          align_r <= 1'b0;
        end

        if (step_due) begin
          step_used_r <= 1'b1;
          if (!filter_step_in_range) begin
            step_range_r <= 1'b1;
          end
        end

        case (state_r)
          SERVO_TRACK:  lock_count_r <= filter_lock_in && !lock_reached ? lock_count_r + 1'b1 : '0;
          SERVO_LOCKED: lock_count_r <= '0;
          default: begin
            if (resume) begin
              good_count_r <= '0;
              align_r <= 1'b1;
            end else begin
              good_count_r <= good_count_r + 1'b1;
            end
          end
        endcase
      end
    end
  end

  // Load the output, the integrator and the holdover average
  assign idle_load = state_nxt == SERVO_IDLE && (running || preset_written_r || ctrl_written_r);

  always_comb begin
    out_next = out_r;
    out_load = 1'b0;
    if (state_nxt == SERVO_IDLE) begin
      out_next = preset_r;
      out_load = idle_load;
    end else if (start_r) begin
      out_next = preset_r;
      out_load = 1'b1;
    end else if (state_nxt == SERVO_HOLDOVER && state_r != SERVO_HOLDOVER) begin
      out_next = average_r[INTEG_W-1:INTEG_FRAC_W];
      out_load = 1'b1;
    end else if (commit && run_filter) begin
      out_next = filter_out;
      out_load = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r <= '0;
      integ_r <= '0;
      average_r <= '0;
    end else begin
      out_r <= out_next;
      if (state_nxt == SERVO_IDLE) begin
        integ_r   <= {preset_r, 16'h0};
        average_r <= {preset_r, 16'h0};
      end else if (commit && run_filter) begin
        if (!filter_out_clamped) begin
          integ_r <= filter_integ;
        end
        if (state_r == SERVO_LOCKED) begin
          average_r <= filter_average;
        end
      end else if (commit && state_r == SERVO_HOLDOVER && resume) begin
        integ_r <= average_r;
      end
    end
  end

  // Drive the actuators
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dco_word_r <= '0;
      dco_valid_r <= 1'b0;
      step_valid_r <= 1'b0;
      step_offset_r <= '0;
      step_fits_r <= 1'b0;
    end else begin
      dco_valid_r <= out_load && !actuator_rate_r;
      if (out_load && !actuator_rate_r) begin
        if (out_next > OUT_W'(DCO_MAX)) begin
          dco_word_r <= DCO_MAX;
        end else if (out_next < OUT_W'(DCO_MIN)) begin
          dco_word_r <= DCO_MIN;
        end else begin
          dco_word_r <= out_next[DCO_W-1:0];
        end
      end
      step_valid_r <= commit && take_step;
      if (commit && take_step) begin
        step_offset_r <= filter_error;
        step_fits_r   <= step_fits_next;
      end
    end
  end

  // Test the step against the second length of its strobe cycle
  // The test is made in the commit cycle against the S held now and against a TOD_SECOND value
  // written now, which S takes in the strobe cycle. The accepted write only selects between the two
  // results, so the refusal logic stays off the comparators and the strobe leaves flops. S·2^16 has
  // no bits below 16, so |D| < S·2^16 is |D| >> 16 < S.
  assign step_fits_held = filter_magnitude[ERROR_W-1:16] < (ERROR_W - 16)'(i_second);
  assign step_fits_written = filter_magnitude[ERROR_W-1:16] < (ERROR_W - 16)'(i_second_wdata);
  assign step_fits_next = i_second_write ? step_fits_written : step_fits_held;
  assign step_strobe = step_valid_r && step_fits_r;

  // Hold the DCO strobe low from the first reset cycle
  assign o_dco_word = dco_word_r;
  assign o_dco_valid = dco_valid_r && i_rst_n;
  assign o_step_valid = step_strobe;
  assign o_step_offset = step_offset_r;
  assign o_rate = out_r;
  assign o_rate_enable = actuator_rate_r && running;

  // Raise the interrupt events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_state_r <= 1'b0;
      irq_lock_gained_r <= 1'b0;
      irq_lock_lost_r <= 1'b0;
      irq_hold_entered_r <= 1'b0;
      irq_hold_left_r <= 1'b0;
    end else begin
      irq_state_r <= state_nxt != state_r;
      irq_lock_gained_r <= state_nxt == SERVO_LOCKED && state_r != SERVO_LOCKED;
      irq_lock_lost_r <= state_r == SERVO_LOCKED && state_nxt != SERVO_LOCKED;
      irq_hold_entered_r <= state_nxt == SERVO_HOLDOVER && state_r != SERVO_HOLDOVER;
      irq_hold_left_r <= state_r == SERVO_HOLDOVER && state_nxt != SERVO_HOLDOVER;
    end
  end

  assign o_irq_state = irq_state_r;
  assign o_irq_lock_gained = irq_lock_gained_r;
  assign o_irq_lock_lost = irq_lock_lost_r;
  assign o_irq_hold_entered = irq_hold_entered_r;
  assign o_irq_hold_left = irq_hold_left_r;
  // Raise the missing pulse in the first fault cycle, as REF_LOST does
  assign pulse_missing = pulse_fault && !pulse_fault_r && i_rst_n;
  assign o_irq_pulse_missing = pulse_missing;
  assign o_irq_step = step_strobe;

`ifndef SYNTHESIS
  logic [2:0] mode;
  logic [2:0] mode_last;
  logic [COUNT_W+COUNT_W+ERROR_W-REG_DATA_W:0] guarded;
  logic [COUNT_W+COUNT_W+ERROR_W-REG_DATA_W:0] guarded_last;
  logic step_used_last;

  assign mode = {source_r, actuator_rate_r};
  assign guarded = {run_r, resume_count_r, lock_count_limit_r, fw_error_hi_r};

  always_ff @(posedge i_clk) begin
    mode_last <= mode;
    guarded_last <= guarded;
    step_used_last <= step_used_r;
  end

  // Register port
  a_value_judged_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reg.write |-> value_refused_r == value_refusal(
      reg_addr, i_reg.wdata[15:0]
  ) && ctrl_differs_r ==
      (wdata_source != source_r || i_reg.wdata[CTRL_ACTUATOR] != actuator_rate_r));

  a_refused_changes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reg.write && reg_refused |=> mode == mode_last && guarded == guarded_last);

  // Mode held while running
  a_mode_through_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      running && state_nxt != SERVO_IDLE |=> mode == mode_last);

  a_run_matches_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !start_r && !stop_r |-> run_r == running);

  // State transitions
  a_idle_leads_to_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SERVO_IDLE && state_nxt != SERVO_IDLE |-> state_nxt == SERVO_TRACK);

  a_lock_from_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_nxt == SERVO_LOCKED && state_r != SERVO_LOCKED |-> state_r == SERVO_TRACK && commit);

  a_resume_from_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SERVO_HOLDOVER && state_nxt == SERVO_TRACK |-> commit && resume);

  // Updates
  a_accept_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !busy && running);

  a_commit_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> running);

  // Actuators
  a_dco_only_in_dco_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dco_valid |-> !actuator_rate_r);

  a_step_once_per_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_step_valid |-> step_used_r && source_r != SOURCE_DMTD && !step_used_last);

  a_holdover_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SERVO_HOLDOVER |-> out_r == average_r[INTEG_W-1:INTEG_FRAC_W]);

  // Range test of the step against the S of its strobe cycle
  logic signed [OFFSET_W-1:0] step_second;
  logic step_fits;

  assign step_second = OFFSET_W'({i_second, 16'h0});
  assign step_fits   = step_offset_r < step_second && step_offset_r > -step_second;

  a_step_fits_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r |-> step_fits_r == step_fits);
`endif

endmodule
