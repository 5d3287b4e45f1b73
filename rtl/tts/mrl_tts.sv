// Time-transfer and servo core

module mrl_tts
  import mrl_tts_pkg::*;
(
    // core clock and reset
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // helper clock and reset
    input  logic                         i_clk_dmtd,
    input  logic                         i_dmtd_rst_n,
    // reference clock and reset
    input  logic                         i_clk_ref,
    input  logic                         i_ref_rst_n,
    // APB4 slave
    input  logic                         i_psel,
    input  logic                         i_penable,
    input  logic                         i_pwrite,
    input  logic        [REG_ADDR_W-1:0] i_paddr,
    input  logic        [REG_DATA_W-1:0] i_pwdata,
    input  logic        [           3:0] i_pstrb,
    input  logic        [           2:0] i_pprot,
    output logic        [REG_DATA_W-1:0] o_prdata,
    output logic                         o_pready,
    output logic                         o_pslverr,
    output logic                         o_irq,
    // event marks
    input  logic                         i_tx_mark,
    input  logic                         i_rx_mark,
    input  logic                         i_pps_in,
    // pulse and time of day
    output logic                         o_pps,
    output logic        [RESIDUAL_W-1:0] o_pps_fine,
    output logic        [     SEC_W-1:0] o_tod_sec,
    output logic        [      NS_W-1:0] o_tod_ns,
    output logic                         o_tod_valid,
    // oscillator control
    output logic signed [     DCO_W-1:0] o_dco_word,
    output logic                         o_dco_valid
);

  // Register regions
  tts_reg_req_t                    reg_tod;
  tts_reg_req_t                    reg_stamp;
  tts_reg_req_t                    reg_servo;
  tts_reg_req_t                    reg_dmtd;
  tts_reg_req_t                    setup_tod;
  tts_reg_req_t                    setup_stamp;
  tts_reg_req_t                    setup_servo;
  tts_reg_req_t                    setup_dmtd;
  tts_reg_rsp_t                    rsp_tod;
  tts_reg_rsp_t                    rsp_stamp;
  tts_reg_rsp_t                    rsp_servo;
  tts_reg_rsp_t                    rsp_dmtd;
  logic             [   IRQ_W-1:0] irq_events;

  // DDMTD results in the core domain
  logic                            dmtd_valid;
  tts_dmtd_result_t                dmtd_result;
  logic                            dmtd_enabled;
  logic             [         4:0] dmtd_k;
  logic                            dmtd_lost;
  logic                            dmtd_mismatch;

  // Time of day
  tts_time_t                       tod_time;
  logic             [  ADDEND_W:0] tod_addend;
  logic             [    NS_W-1:0] tod_second;
  logic                            tod_second_write;
  logic             [    NS_W-1:0] tod_second_wdata;
  logic                            tod_valid;

  // Pulse stamps for the servo
  logic                            pulse_valid;
  tts_time_t                       pulse_stamp;

  // Servo actuators
  logic                            step_valid;
  logic signed      [OFFSET_W-1:0] step_offset;
  logic signed      [   OUT_W-1:0] servo_rate;
  logic                            servo_rate_enable;

  // APB slave, interrupts and region decode
  mrl_tts_csr u_csr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_irq        (o_irq),
      .o_reg_tod    (reg_tod),
      .o_reg_stamp  (reg_stamp),
      .o_reg_servo  (reg_servo),
      .o_reg_dmtd   (reg_dmtd),
      .o_setup_tod  (setup_tod),
      .o_setup_stamp(setup_stamp),
      .o_setup_servo(setup_servo),
      .o_setup_dmtd (setup_dmtd),
      .i_rsp_tod    (rsp_tod),
      .i_rsp_stamp  (rsp_stamp),
      .i_rsp_servo  (rsp_servo),
      .i_rsp_dmtd   (rsp_dmtd),
      .i_irq_events (irq_events)
  );

  // Phase detector
  mrl_tts_dmtd u_dmtd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clk_dmtd    (i_clk_dmtd),
      .i_dmtd_rst_n  (i_dmtd_rst_n),
      .i_clk_ref     (i_clk_ref),
      .i_reg         (reg_dmtd),
      .i_setup       (setup_dmtd),
      .o_rsp         (rsp_dmtd),
      .o_result_valid(dmtd_valid),
      .o_result      (dmtd_result),
      .o_enabled     (dmtd_enabled),
      .o_k           (dmtd_k),
      .o_lost        (dmtd_lost),
      .o_mismatch    (dmtd_mismatch),
      .o_irq_ref_lost(irq_events[IRQ_REF_LOST]),
      .o_irq_mismatch(irq_events[IRQ_HELPER_MISMATCH])
  );

  // Time of day and PPS
  mrl_tts_tod u_tod (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_reg              (reg_tod),
      .i_setup            (setup_tod),
      .o_rsp              (rsp_tod),
      .i_servo_rate       (servo_rate),
      .i_servo_rate_enable(servo_rate_enable),
      .i_step_valid       (step_valid),
      .i_step_offset      (step_offset),
      .o_time             (tod_time),
      .o_addend           (tod_addend),
      .o_second           (tod_second),
      .o_second_write     (tod_second_write),
      .o_second_wdata     (tod_second_wdata),
      .o_valid            (tod_valid),
      .o_pps              (o_pps),
      .o_pps_fine         (o_pps_fine),
      .o_tod_sec          (o_tod_sec),
      .o_tod_ns           (o_tod_ns),
      .o_irq_pps          (irq_events[IRQ_PPS_OUT]),
      .o_irq_slew_done    (irq_events[IRQ_SLEW_DONE])
  );

  assign o_tod_valid = tod_valid;

  // Event timestamps
  mrl_tts_stamp u_stamp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clk_ref     (i_clk_ref),
      .i_ref_rst_n   (i_ref_rst_n),
      .i_tx_mark     (i_tx_mark),
      .i_rx_mark     (i_rx_mark),
      .i_pps_in      (i_pps_in),
      .i_reg         (reg_stamp),
      .i_setup       (setup_stamp),
      .o_rsp         (rsp_stamp),
      .i_time        (tod_time),
      .i_addend      (tod_addend),
      .i_second      (tod_second),
      .i_dmtd_valid  (dmtd_valid),
      .i_dmtd_result (dmtd_result),
      .i_dmtd_enabled(dmtd_enabled),
      .i_dmtd_k      (dmtd_k),
      .i_dmtd_lost   (dmtd_lost),
      .o_pulse_valid (pulse_valid),
      .o_pulse_stamp (pulse_stamp),
      .o_irq_ready   (irq_events[IRQ_TS_READY]),
      .o_irq_overflow(irq_events[IRQ_TS_OVERFLOW]),
      .o_irq_pulse_in(irq_events[IRQ_PULSE_IN])
  );

  // Servo
  mrl_tts_servo u_servo (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_reg              (reg_servo),
      .i_setup            (setup_servo),
      .o_rsp              (rsp_servo),
      .i_dmtd_valid       (dmtd_valid),
      .i_dmtd_result      (dmtd_result),
      .i_dmtd_lost        (dmtd_lost),
      .i_dmtd_mismatch    (dmtd_mismatch),
      .i_pulse_valid      (pulse_valid),
      .i_pulse_stamp      (pulse_stamp),
      .i_second           (tod_second),
      .i_second_write     (tod_second_write),
      .i_second_wdata     (tod_second_wdata),
      .o_step_valid       (step_valid),
      .o_step_offset      (step_offset),
      .o_rate             (servo_rate),
      .o_rate_enable      (servo_rate_enable),
      .o_dco_word         (o_dco_word),
      .o_dco_valid        (o_dco_valid),
      .o_irq_state        (irq_events[IRQ_SERVO_STATE]),
      .o_irq_lock_gained  (irq_events[IRQ_LOCK_GAINED]),
      .o_irq_lock_lost    (irq_events[IRQ_LOCK_LOST]),
      .o_irq_hold_entered (irq_events[IRQ_HOLD_ENTERED]),
      .o_irq_hold_left    (irq_events[IRQ_HOLD_LEFT]),
      .o_irq_pulse_missing(irq_events[IRQ_PULSE_MISSING]),
      .o_irq_step         (irq_events[IRQ_SERVO_STEP])
  );

endmodule
