// Time of day registers and outputs

module mrl_tts_tod
  import mrl_tts_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // register port and the transfer on the bus
    input  tts_reg_req_t                  i_reg,
    /* verilator lint_off UNUSEDSIGNAL */
    input  tts_reg_req_t                  i_setup,
    /* verilator lint_on UNUSEDSIGNAL */
    output tts_reg_rsp_t                  o_rsp,
    // servo actuators
    input  logic signed  [     OUT_W-1:0] i_servo_rate,
    input  logic                          i_servo_rate_enable,
    input  logic                          i_step_valid,
    input  logic signed  [  OFFSET_W-1:0] i_step_offset,
    // time of day for the other units
    output tts_time_t                     o_time,
    output logic         [    ADDEND_W:0] o_addend,
    output logic         [      NS_W-1:0] o_second,
    output logic                          o_second_write,
    output logic         [      NS_W-1:0] o_second_wdata,
    output logic                          o_valid,
    // outputs of the core
    output logic                          o_pps,
    output logic         [RESIDUAL_W-1:0] o_pps_fine,
    output logic         [     SEC_W-1:0] o_tod_sec,
    output logic         [      NS_W-1:0] o_tod_ns,
    // interrupt events
    output logic                          o_irq_pps,
    output logic                          o_irq_slew_done
);

  localparam int PPS_WIDTH_W = 32;
  localparam int PPS_COUNT_W = 32;
  localparam int SKIPPED_W = 16;
  localparam int SLEW_W = OFFSET_W + STAMP_FRAC_W;
  localparam int HIGH_W = SEC_W - REG_DATA_W;
  localparam logic [INCR_NS_W-1:0] INCR_NS_RESET = INCR_NS_W'(8);
  localparam logic [PPS_WIDTH_W-1:0] PPS_WIDTH_RESET = PPS_WIDTH_W'(12_500_000);
  localparam logic [1:0] COMMIT_SET = 2'b01;
  localparam logic [1:0] COMMIT_STEP = 2'b10;
  localparam logic [1:0] SLEW_START = 2'b01;
  localparam logic [1:0] SLEW_CANCEL = 2'b10;

  // Register addresses
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_INCR_NS = REGION_TOD + 12'h000;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_INCR_FRAC = REGION_TOD + 12'h004;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_RATE = REGION_TOD + 12'h008;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_SECOND = REGION_TOD + 12'h00C;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_NS = REGION_TOD + 12'h010;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_SEC_LO = REGION_TOD + 12'h014;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_SEC_HI = REGION_TOD + 12'h018;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_FRAC = REGION_TOD + 12'h01C;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_SHADOW_NS = REGION_TOD + 12'h020;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_SHADOW_SEC_LO = REGION_TOD + 12'h024;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_SHADOW_SEC_HI = REGION_TOD + 12'h028;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_SHADOW_FRAC = REGION_TOD + 12'h02C;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_COMMIT = REGION_TOD + 12'h030;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_SLEW_LO = REGION_TOD + 12'h034;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_SLEW_HI = REGION_TOD + 12'h038;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_SLEW_RATE = REGION_TOD + 12'h03C;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_SLEW_COMMIT = REGION_TOD + 12'h040;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_STATUS = REGION_TOD + 12'h044;
  localparam logic [REG_ADDR_W-1:0] ADDR_TOD_SLEW_REMAIN = REGION_TOD + 12'h048;
  localparam logic [REG_ADDR_W-1:0] ADDR_PPS_CTRL = REGION_TOD + 12'h050;
  localparam logic [REG_ADDR_W-1:0] ADDR_PPS_WIDTH = REGION_TOD + 12'h054;
  localparam logic [REG_ADDR_W-1:0] ADDR_PPS_RESIDUAL = REGION_TOD + 12'h058;
  localparam logic [REG_ADDR_W-1:0] ADDR_PPS_SEC_LO = REGION_TOD + 12'h05C;
  localparam logic [REG_ADDR_W-1:0] ADDR_PPS_SEC_HI = REGION_TOD + 12'h060;
  localparam logic [REG_ADDR_W-1:0] ADDR_PPS_COUNT = REGION_TOD + 12'h064;
  localparam logic [REG_ADDR_W-1:0] ADDR_PPS_SKIPPED = REGION_TOD + 12'h068;

  // Settings
  logic        [  INCR_NS_W-1:0] incr_ns_r;
  logic        [     FRAC_W-1:0] incr_frac_r;
  logic signed [     FRAC_W-1:0] rate_r;
  logic        [       NS_W-1:0] second_r;
  tts_time_t                     shadow_r;
  logic signed [   OFFSET_W-1:0] slew_offset_r;
  logic        [     FRAC_W-1:0] slew_rate_r;
  logic                          pps_enable_r;
  logic        [PPS_WIDTH_W-1:0] pps_width_r;

  // Holding registers of the wide reads
  logic        [      SEC_W-1:0] tod_sec_hold_r;
  logic        [     FRAC_W-1:0] tod_frac_hold_r;
  logic        [      SEC_W-1:0] pps_sec_hold_r;

  logic        [   ADDEND_W-1:0] increment;
  logic                          known;
  logic                          read_only;
  logic                          value_refused_r;
  logic                          start_written_r;
  logic                          state_refused;
  logic                          refused;
  logic                          write;
  logic                          read;
  logic                          commit_set;
  logic                          commit_step;
  logic                          slew_start;
  logic                          slew_cancel;
  logic                          slew_busy;
  logic        [ REG_DATA_W-1:0] slew_remain_word;

  logic        [      SEC_W-1:0] time_sec;
  logic        [       NS_W-1:0] time_ns;
  logic        [     FRAC_W-1:0] time_frac;
  logic        [     ADDEND_W:0] addend;
  logic                          time_valid;
  logic signed [     SLEW_W-1:0] slew_remain;
  logic                          pps;
  logic        [ RESIDUAL_W-1:0] residual;
  logic        [      SEC_W-1:0] pps_sec;
  logic        [PPS_COUNT_W-1:0] pps_count;
  logic        [  SKIPPED_W-1:0] pps_skipped;

  assign increment = {incr_ns_r, incr_frac_r};
  assign slew_busy = slew_remain != '0;

  // Classify the address
  always_comb begin
    known = 1'b1;
    read_only = 1'b0;
    case (i_reg.addr)
      ADDR_TOD_NS, ADDR_TOD_SEC_LO, ADDR_TOD_SEC_HI, ADDR_TOD_FRAC, ADDR_TOD_STATUS,
          ADDR_TOD_SLEW_REMAIN, ADDR_PPS_RESIDUAL, ADDR_PPS_SEC_LO, ADDR_PPS_SEC_HI,
          ADDR_PPS_COUNT, ADDR_PPS_SKIPPED:
      read_only = 1'b1;
      ADDR_TOD_INCR_NS, ADDR_TOD_INCR_FRAC, ADDR_TOD_RATE, ADDR_TOD_SECOND, ADDR_TOD_SHADOW_NS,
          ADDR_TOD_SHADOW_SEC_LO, ADDR_TOD_SHADOW_SEC_HI, ADDR_TOD_SHADOW_FRAC, ADDR_TOD_COMMIT,
          ADDR_TOD_SLEW_LO, ADDR_TOD_SLEW_HI, ADDR_TOD_SLEW_RATE, ADDR_TOD_SLEW_COMMIT,
          ADDR_PPS_CTRL, ADDR_PPS_WIDTH:
      ;
      default: known = 1'b0;
    endcase
  end

  // Judge a written value alone
  function automatic logic value_refusal(input logic [REG_ADDR_W-1:0] addr,
                                         input logic [REG_DATA_W-1:0] wdata);
    case (addr)
      ADDR_TOD_INCR_NS: return wdata[INCR_NS_W-1:0] == '0;
      ADDR_TOD_SECOND: return wdata[NS_W-1:0] < SECOND_NS_MIN || wdata[NS_W-1:0] > SECOND_NS;
      ADDR_TOD_COMMIT: return wdata[1:0] != COMMIT_SET && wdata[1:0] != COMMIT_STEP;
      ADDR_TOD_SLEW_COMMIT: return wdata[1:0] == (SLEW_START | SLEW_CANCEL);
      ADDR_PPS_WIDTH: return wdata == '0;
      default: return 1'b0;
    endcase
  endfunction

  // Judge the value a cycle ahead
  // No reset, for the same reason as the address flops of the APB slave.
  always_ff @(posedge i_clk) begin
    value_refused_r <= i_setup.write && value_refusal(i_setup.addr, i_setup.wdata);
    start_written_r <= i_setup.wdata[1:0] == SLEW_START;
  end

  // Judge the state in the access cycle
  always_comb begin
    state_refused = 1'b0;
    case (i_reg.addr)
      ADDR_TOD_SECOND: state_refused = i_step_valid;
      ADDR_TOD_COMMIT: state_refused = shadow_r.ns >= second_r || slew_busy;
      ADDR_TOD_SLEW_COMMIT:
      state_refused = start_written_r &&
          (slew_busy || slew_rate_r == '0 || ADDEND_W'({slew_rate_r, 1'b0}) > increment);
      default: state_refused = 1'b0;
    endcase
  end

  assign refused = !known || (i_reg.write && (read_only || value_refused_r || state_refused));
  assign write = i_reg.write && !refused;
  assign read = i_reg.read && !refused;
  assign o_rsp.refused = refused;

  assign commit_set = write && i_reg.addr == ADDR_TOD_COMMIT && i_reg.wdata[1:0] == COMMIT_SET;
  assign commit_step = write && i_reg.addr == ADDR_TOD_COMMIT && i_reg.wdata[1:0] == COMMIT_STEP;
  assign slew_start = write && i_reg.addr == ADDR_TOD_SLEW_COMMIT && i_reg.wdata[1:0] == SLEW_START;
  assign slew_cancel = write && i_reg.addr == ADDR_TOD_SLEW_COMMIT &&
      i_reg.wdata[1:0] == SLEW_CANCEL;

  // Hold the settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      incr_ns_r <= INCR_NS_RESET;
      incr_frac_r <= '0;
      rate_r <= '0;
      second_r <= SECOND_NS;
      shadow_r <= '0;
      slew_offset_r <= '0;
      slew_rate_r <= '0;
      pps_enable_r <= 1'b0;
      pps_width_r <= PPS_WIDTH_RESET;
    end else if (write) begin
      case (i_reg.addr)
        ADDR_TOD_INCR_NS: incr_ns_r <= i_reg.wdata[INCR_NS_W-1:0];
        ADDR_TOD_INCR_FRAC: incr_frac_r <= i_reg.wdata;
        ADDR_TOD_RATE: rate_r <= i_reg.wdata;
        ADDR_TOD_SECOND: second_r <= i_reg.wdata[NS_W-1:0];
        ADDR_TOD_SHADOW_NS: shadow_r.ns <= i_reg.wdata[NS_W-1:0];
        ADDR_TOD_SHADOW_SEC_LO: shadow_r.sec[REG_DATA_W-1:0] <= i_reg.wdata;
        ADDR_TOD_SHADOW_SEC_HI: shadow_r.sec[SEC_W-1:REG_DATA_W] <= i_reg.wdata[HIGH_W-1:0];
        ADDR_TOD_SHADOW_FRAC: shadow_r.frac <= i_reg.wdata[STAMP_FRAC_W-1:0];
        ADDR_TOD_SLEW_LO: slew_offset_r[REG_DATA_W-1:0] <= i_reg.wdata;
        ADDR_TOD_SLEW_HI: slew_offset_r[OFFSET_W-1:REG_DATA_W] <= i_reg.wdata[HIGH_W-1:0];
        ADDR_TOD_SLEW_RATE: slew_rate_r <= i_reg.wdata;
        ADDR_PPS_CTRL: pps_enable_r <= i_reg.wdata[0];
        ADDR_PPS_WIDTH: pps_width_r <= i_reg.wdata;
        default: ;
      endcase
    end
  end

  // Latch the high words on a read of the low word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tod_sec_hold_r  <= '0;
      tod_frac_hold_r <= '0;
      pps_sec_hold_r  <= '0;
    end else if (read) begin
      if (i_reg.addr == ADDR_TOD_NS) begin
        tod_sec_hold_r  <= time_sec;
        tod_frac_hold_r <= time_frac;
      end
      if (i_reg.addr == ADDR_PPS_RESIDUAL) begin
        pps_sec_hold_r <= pps_sec;
      end
    end
  end

  // Saturate the remaining slew to a signed word
  always_comb begin
    if (slew_remain[SLEW_W-1:STAMP_FRAC_W+REG_DATA_W-1] == '0 ||
        slew_remain[SLEW_W-1:STAMP_FRAC_W+REG_DATA_W-1] == '1) begin
      slew_remain_word = slew_remain[STAMP_FRAC_W+REG_DATA_W-1:STAMP_FRAC_W];
    end else if (slew_remain[SLEW_W-1]) begin
      slew_remain_word = {1'b1, {(REG_DATA_W - 1) {1'b0}}};
    end else begin
      slew_remain_word = {1'b0, {(REG_DATA_W - 1) {1'b1}}};
    end
  end

  // Return the read data
  always_comb begin
    case (i_reg.addr)
      ADDR_TOD_INCR_NS: o_rsp.rdata = REG_DATA_W'(incr_ns_r);
      ADDR_TOD_INCR_FRAC: o_rsp.rdata = incr_frac_r;
      ADDR_TOD_RATE: o_rsp.rdata = rate_r;
      ADDR_TOD_SECOND: o_rsp.rdata = REG_DATA_W'(second_r);
      ADDR_TOD_NS: o_rsp.rdata = REG_DATA_W'(time_ns);
      ADDR_TOD_SEC_LO: o_rsp.rdata = tod_sec_hold_r[REG_DATA_W-1:0];
      ADDR_TOD_SEC_HI: o_rsp.rdata = REG_DATA_W'(tod_sec_hold_r[SEC_W-1:REG_DATA_W]);
      ADDR_TOD_FRAC: o_rsp.rdata = tod_frac_hold_r;
      ADDR_TOD_SHADOW_NS: o_rsp.rdata = REG_DATA_W'(shadow_r.ns);
      ADDR_TOD_SHADOW_SEC_LO: o_rsp.rdata = shadow_r.sec[REG_DATA_W-1:0];
      ADDR_TOD_SHADOW_SEC_HI: o_rsp.rdata = REG_DATA_W'(shadow_r.sec[SEC_W-1:REG_DATA_W]);
      ADDR_TOD_SHADOW_FRAC: o_rsp.rdata = REG_DATA_W'(shadow_r.frac);
      ADDR_TOD_SLEW_LO: o_rsp.rdata = slew_offset_r[REG_DATA_W-1:0];
      ADDR_TOD_SLEW_HI: o_rsp.rdata = REG_DATA_W'(slew_offset_r[OFFSET_W-1:REG_DATA_W]);
      ADDR_TOD_SLEW_RATE: o_rsp.rdata = slew_rate_r;
      ADDR_TOD_STATUS: o_rsp.rdata = REG_DATA_W'({pps, slew_busy, time_valid});
      ADDR_TOD_SLEW_REMAIN: o_rsp.rdata = slew_remain_word;
      ADDR_PPS_CTRL: o_rsp.rdata = REG_DATA_W'(pps_enable_r);
      ADDR_PPS_WIDTH: o_rsp.rdata = pps_width_r;
      ADDR_PPS_RESIDUAL: o_rsp.rdata = REG_DATA_W'(residual);
      ADDR_PPS_SEC_LO: o_rsp.rdata = pps_sec_hold_r[REG_DATA_W-1:0];
      ADDR_PPS_SEC_HI: o_rsp.rdata = REG_DATA_W'(pps_sec_hold_r[SEC_W-1:REG_DATA_W]);
      ADDR_PPS_COUNT: o_rsp.rdata = pps_count;
      ADDR_PPS_SKIPPED: o_rsp.rdata = REG_DATA_W'(pps_skipped);
      default: o_rsp.rdata = '0;
    endcase
  end

  // Counter, slew and pulse
  mrl_tts_tod_count #(
      .PPS_WIDTH_W(PPS_WIDTH_W),
      .PPS_COUNT_W(PPS_COUNT_W),
      .SKIPPED_W  (SKIPPED_W),
      .SLEW_W     (SLEW_W)
  ) u_count (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_increment        (increment),
      .i_rate             (rate_r),
      .i_servo_rate       (i_servo_rate),
      .i_servo_rate_enable(i_servo_rate_enable),
      .i_second           (second_r),
      .i_commit_set       (commit_set),
      .i_commit_step      (commit_step),
      .i_shadow           (shadow_r),
      .i_step_valid       (i_step_valid),
      .i_step_offset      (i_step_offset),
      .i_slew_start       (slew_start),
      .i_slew_cancel      (slew_cancel),
      .i_slew_offset      (slew_offset_r),
      .i_slew_rate        (slew_rate_r),
      .i_pps_enable       (pps_enable_r),
      .i_pps_width        (pps_width_r),
      .o_sec              (time_sec),
      .o_ns               (time_ns),
      .o_frac             (time_frac),
      .o_addend           (addend),
      .o_valid            (time_valid),
      .o_slew_remain      (slew_remain),
      .o_slew_done        (o_irq_slew_done),
      .o_pps              (pps),
      .o_pps_edge         (o_irq_pps),
      .o_residual         (residual),
      .o_pps_sec          (pps_sec),
      .o_pps_count        (pps_count),
      .o_pps_skipped      (pps_skipped)
  );

  assign o_time = '{sec: time_sec, ns: time_ns, frac: time_frac[FRAC_W-1:FRAC_W-STAMP_FRAC_W]};
  assign o_addend = addend;
  assign o_second = second_r;
  assign o_second_write = write && i_reg.addr == ADDR_TOD_SECOND;
  assign o_second_wdata = i_reg.wdata[NS_W-1:0];
  assign o_valid = time_valid;
  assign o_pps = pps;
  assign o_pps_fine = residual;
  assign o_tod_sec = time_sec;
  assign o_tod_ns = time_ns;

`ifndef SYNTHESIS
  // Predict S from the write that the servo sees
  logic [NS_W-1:0] second_expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_expect_r <= SECOND_NS;
    end else begin
      second_expect_r <= o_second_write ? o_second_wdata : second_r;
    end
  end
`endif

`ifdef FORMAL
`ifndef FORMAL_SUMS_ONLY
  // Keep the settings inside their accepted ranges
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (second_r >= SECOND_NS_MIN && second_r <= SECOND_NS);
      assert (incr_ns_r != '0);
      assert (pps_width_r != '0);
      assert (!(commit_set && commit_step));
      assert (!(write && i_reg.addr == ADDR_TOD_SECOND && i_step_valid));
    end
  end

  // The cycle before judged the value of this write
  always @(posedge i_clk) begin
    if (i_rst_n && i_reg.write) begin
      assert (value_refused_r == value_refusal(i_reg.addr, i_reg.wdata));
      assert (start_written_r == (i_reg.wdata[1:0] == SLEW_START));
    end
  end

  // S takes exactly the change announced in the cycle before
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (second_r == second_expect_r);
    end
  end
`endif
`else
`ifndef SYNTHESIS
  property p_settings_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      second_r >= SECOND_NS_MIN && second_r <= SECOND_NS && incr_ns_r != '0 && pps_width_r != '0;
  endproperty
  assert property (p_settings_in_range);

  property p_one_access;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_reg.write && i_reg.read);
  endproperty
  assert property (p_one_access);

  property p_second_kept_under_step;
    @(posedge i_clk) disable iff (!i_rst_n) i_step_valid |=> $stable(
        second_r
    );
  endproperty
  assert property (p_second_kept_under_step);

  property p_second_announced;
    @(posedge i_clk) disable iff (!i_rst_n) second_r == second_expect_r;
  endproperty
  assert property (p_second_announced);

  property p_value_judged_ahead;
    @(posedge i_clk) disable iff (!i_rst_n) i_reg.write |-> value_refused_r == value_refusal(
        i_reg.addr, i_reg.wdata
    ) && start_written_r == (i_reg.wdata[1:0] == SLEW_START);
  endproperty
  assert property (p_value_judged_ahead);

  property p_commit_blocked_by_slew;
    @(posedge i_clk) disable iff (!i_rst_n) (commit_set || commit_step) |-> !slew_busy;
  endproperty
  assert property (p_commit_blocked_by_slew);
`endif
`endif

endmodule
