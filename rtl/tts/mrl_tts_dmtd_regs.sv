// DDMTD registers

module mrl_tts_dmtd_regs
  import mrl_tts_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  tts_reg_req_t                    i_reg,
    /* verilator lint_off UNUSEDSIGNAL */
    input  tts_reg_req_t                    i_setup,
    /* verilator lint_on UNUSEDSIGNAL */
    output tts_reg_rsp_t                    o_rsp,
    // latest result and synchronized levels
    input  logic                            i_result_valid,
    input  tts_dmtd_result_t                i_result,
    input  logic                            i_lost_ref,
    input  logic                            i_lost_local,
    input  logic                            i_mismatch,
    input  logic                            i_local_range,
    // configuration
    output logic                            o_enable,
    output logic             [         4:0] o_k,
    output logic             [         3:0] o_m,
    output logic             [GLITCH_W-1:0] o_glitch,
    // events
    output logic                            o_irq_ref_lost,
    output logic                            o_irq_mismatch
);

  localparam logic [REG_ADDR_W-1:0] ADDR_CTRL = 12'h400;
  localparam logic [REG_ADDR_W-1:0] ADDR_STATUS = 12'h404;
  localparam logic [REG_ADDR_W-1:0] ADDR_PHASE = 12'h408;
  localparam logic [REG_ADDR_W-1:0] ADDR_DELTA = 12'h40C;
  localparam logic [REG_ADDR_W-1:0] ADDR_AVERAGE_LO = 12'h410;
  localparam logic [REG_ADDR_W-1:0] ADDR_AVERAGE_HI = 12'h414;
  localparam logic [REG_ADDR_W-1:0] ADDR_REF_PERIOD = 12'h418;
  localparam logic [REG_ADDR_W-1:0] ADDR_LOCAL_PERIOD = 12'h41C;
  localparam logic [REG_ADDR_W-1:0] ADDR_LOST_COUNT = 12'h420;

  localparam logic [4:0] K_RESET = 5'd10;
  localparam logic [GLITCH_W-1:0] GLITCH_RESET = 8'd4;
  localparam int LOST_COUNT_W = 16;

  logic                                known;
  logic                                read_only;
  logic                                ctrl_refused;
  logic                                refused;
  logic                                write;
  logic                                read;
  logic             [             4:0] new_k;
  logic             [             3:0] new_m;
  logic             [    GLITCH_W-1:0] new_glitch;
  logic                                new_enable;
  logic                                value_refused_r;
  logic                                fields_change_r;
  logic                                enable_written_r;
  logic             [             4:0] setup_k;
  logic             [             3:0] setup_m;
  logic             [    GLITCH_W-1:0] setup_glitch;
  logic                                setup_enable;
  logic             [             4:0] k_next;
  logic             [             3:0] m_next;
  logic             [    GLITCH_W-1:0] glitch_next;
  logic                                lost;
  logic                                lost_rise;
  logic             [  REG_DATA_W-1:0] value;
  // The status shows the synchronized flags, not those carried by the result
  /* verilator lint_off UNUSEDSIGNAL */
  tts_dmtd_result_t                    latest;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                enable_r;
  logic             [             4:0] k_r;
  logic             [             3:0] m_r;
  logic             [    GLITCH_W-1:0] glitch_r;
  logic                                have_result_r;
  logic             [            15:0] average_hi_r;
  logic             [LOST_COUNT_W-1:0] lost_count_r;
  logic                                lost_prev_r;
  logic                                mismatch_prev_r;

  // Decode
  always_comb begin
    known     = 1'b1;
    read_only = 1'b1;
    case (i_reg.addr)
      ADDR_CTRL: read_only = 1'b0;
      ADDR_STATUS, ADDR_PHASE, ADDR_DELTA, ADDR_AVERAGE_LO, ADDR_AVERAGE_HI, ADDR_REF_PERIOD,
          ADDR_LOCAL_PERIOD, ADDR_LOST_COUNT:
      ;
      default: known = 1'b0;
    endcase
  end

  // Judge a control write a cycle ahead
  // The fields are compared with those of the completing cycle. Only a control write or the reset
  // changes them, and no write completes in the cycle before another. The flops have no reset, for
  // the same reason as the address flops of the APB slave.
  assign setup_enable = i_setup.wdata[0];
  assign setup_k = i_setup.wdata[8:4];
  assign setup_m = i_setup.wdata[15:12];
  assign setup_glitch = i_setup.wdata[23:16];
  assign k_next = i_rst_n ? k_r : K_RESET;
  assign m_next = i_rst_n ? m_r : '0;
  assign glitch_next = i_rst_n ? glitch_r : GLITCH_RESET;

  always_ff @(posedge i_clk) begin
    value_refused_r <= setup_k < 5'(DMTD_K_MIN) || setup_k > 5'(DMTD_K_MAX) ||
        setup_m > 4'(DMTD_M_MAX) || setup_glitch == '0;
    fields_change_r <= setup_k != k_next || setup_m != m_next || setup_glitch != glitch_next;
    enable_written_r <= setup_enable;
  end

  // Judge the state in the access cycle
  assign new_enable = i_reg.wdata[0];
  assign new_k = i_reg.wdata[8:4];
  assign new_m = i_reg.wdata[15:12];
  assign new_glitch = i_reg.wdata[23:16];
  assign ctrl_refused = value_refused_r || (fields_change_r && (enable_r || enable_written_r));

  assign refused = !known || (i_reg.write && (read_only || ctrl_refused));
  assign write = i_reg.write && !refused;
  assign read = i_reg.read && !refused;

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      k_r      <= K_RESET;
      m_r      <= '0;
      glitch_r <= GLITCH_RESET;
    end else if (write) begin
      enable_r <= new_enable;
      k_r      <= new_k;
      m_r      <= new_m;
      glitch_r <= new_glitch;
    end
  end

  // Latest result. The crossing holds it, and it reads as zero until the first one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_result_r <= 1'b0;
    end else if (i_result_valid) begin
      have_result_r <= 1'b1;
    end
  end

  assign latest = have_result_r ? i_result : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      average_hi_r <= '0;
    end else if (read && i_reg.addr == ADDR_AVERAGE_LO) begin
      average_hi_r <= latest.average[UNWRAP_W-1:32];
    end
  end

  // Count rises of the lost flag while enabled
  assign lost = i_lost_ref || i_lost_local;
  assign lost_rise = lost && !lost_prev_r && enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_prev_r     <= 1'b1;
      mismatch_prev_r <= 1'b0;
      lost_count_r    <= '0;
    end else begin
      lost_prev_r     <= lost;
      mismatch_prev_r <= i_mismatch;
      if (lost_rise && lost_count_r != '1) begin
        lost_count_r <= lost_count_r + 1'b1;
      end
    end
  end

  assign o_irq_ref_lost = lost_rise;
  assign o_irq_mismatch = i_mismatch && !mismatch_prev_r;

  // Read data
  always_comb begin
    value = '0;
    case (i_reg.addr)
      ADDR_CTRL: begin
        value[0]     = enable_r;
        value[8:4]   = k_r;
        value[15:12] = m_r;
        value[23:16] = glitch_r;
      end
      ADDR_STATUS: begin
        value[0]    = i_lost_ref;
        value[1]    = i_lost_local;
        value[2]    = i_mismatch;
        value[3]    = i_local_range;
        value[15:8] = latest.seq;
      end
      ADDR_PHASE:        value[PHASE_W-1:0] = latest.phase;
      ADDR_DELTA:        value = REG_DATA_W'(latest.delta);
      ADDR_AVERAGE_LO:   value = latest.average[31:0];
      ADDR_AVERAGE_HI:   value[15:0] = average_hi_r;
      ADDR_REF_PERIOD:   value[PERIOD_W-1:0] = latest.ref_period;
      ADDR_LOCAL_PERIOD: value[PERIOD_W-1:0] = latest.local_period;
      ADDR_LOST_COUNT:   value[LOST_COUNT_W-1:0] = lost_count_r;
      default:           value = '0;
    endcase
  end

  assign o_rsp.rdata   = read ? value : '0;
  assign o_rsp.refused = refused && (i_reg.write || i_reg.read);

  assign o_enable      = enable_r;
  assign o_k           = k_r;
  assign o_m           = m_r;
  assign o_glitch      = glitch_r;

`ifndef SYNTHESIS
  // The fields never change while enabled
  property p_fields_stable;
    @(posedge i_clk) disable iff (!i_rst_n) enable_r |-> $stable(
        {k_r, m_r, glitch_r}
    );
  endproperty
  a_fields_stable :
  assert property (p_fields_stable);

  // The fields stay in range
  property p_fields_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) k_r >= 5'(DMTD_K_MIN) && k_r <= 5'(DMTD_K_MAX) &&
        m_r <= 4'(DMTD_M_MAX) && glitch_r != '0;
  endproperty
  a_fields_in_range :
  assert property (p_fields_in_range);

  // The cycle before judged the control write
  property p_value_judged_ahead;
    @(posedge i_clk) disable iff (!i_rst_n) i_reg.write && i_reg.addr == ADDR_CTRL |->
        value_refused_r == (new_k < 5'(DMTD_K_MIN) || new_k > 5'(DMTD_K_MAX) ||
        new_m > 4'(DMTD_M_MAX) || new_glitch == '0) && enable_written_r == new_enable &&
        fields_change_r == (new_k != k_r || new_m != m_r || new_glitch != glitch_r);
  endproperty
  a_value_judged_ahead :
  assert property (p_value_judged_ahead);

  // The region answers one access at a time
  property p_one_access;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_reg.write && i_reg.read);
  endproperty
  a_one_access :
  assert property (p_one_access);
`endif

endmodule
