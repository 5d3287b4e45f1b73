// Time of day proof environment

module mrl_tts_tod_env
  import mrl_tts_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input tts_reg_req_t                i_reg,
    input tts_reg_req_t                i_setup,
    input logic signed  [   OUT_W-1:0] i_servo_rate,
    input logic                        i_servo_rate_enable,
    input logic                        i_step_valid,
    input logic signed  [OFFSET_W-1:0] i_step_offset
);

  tts_reg_rsp_t                  rsp;
  tts_time_t                     time_now;
  logic         [    ADDEND_W:0] addend;
  logic         [      NS_W-1:0] second;
  logic                          valid;
  logic                          pps;
  logic         [RESIDUAL_W-1:0] pps_fine;
  logic         [     SEC_W-1:0] tod_sec;
  logic         [      NS_W-1:0] tod_ns;
  logic                          irq_pps;
  logic                          irq_slew_done;
  logic                          started = 1'b0;
  logic                          setup_write_r = 1'b0;
  tts_reg_req_t                  setup_r;

  // Start in reset
  always @(posedge i_clk) begin
    started <= 1'b1;
    if (!started) begin
      assume (!i_rst_n);
    end
  end

  // Drive the register port as mrl_tts_csr does
  always @(*) begin
    assume (!(i_reg.write && i_reg.read));
    assume (i_reg.addr[1:0] == 2'b00);
    if (i_reg.write || i_reg.read) begin
      assume (i_reg.addr[REG_ADDR_W-1:8] == REGION_TOD[REG_ADDR_W-1:8]);
    end
    if (!i_rst_n) begin
      assume (!i_reg.write && !i_reg.read);
    end
  end

  // Precede every write with its setup phase, which holds the same address and data
  always @(posedge i_clk) begin
    setup_write_r <= i_setup.write;
    setup_r <= i_setup;
  end

  always @(*) begin
    assume (!(i_setup.write && i_setup.read));
    if (i_setup.write || i_setup.read) begin
      assume (!i_reg.write && !i_reg.read);
    end
    if (i_reg.write) begin
      assume (started && setup_write_r && setup_r.addr == i_reg.addr &&
              setup_r.wdata == i_reg.wdata);
    end
  end

  mrl_tts_tod u_tod (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_reg              (i_reg),
      .i_setup            (i_setup),
      .o_rsp              (rsp),
      .i_servo_rate       (i_servo_rate),
      .i_servo_rate_enable(i_servo_rate_enable),
      .i_step_valid       (i_step_valid),
      .i_step_offset      (i_step_offset),
      .o_time             (time_now),
      .o_addend           (addend),
      .o_second           (second),
      .o_valid            (valid),
      .o_pps              (pps),
      .o_pps_fine         (pps_fine),
      .o_tod_sec          (tod_sec),
      .o_tod_ns           (tod_ns),
      .o_irq_pps          (irq_pps),
      .o_irq_slew_done    (irq_slew_done)
  );

`ifndef FORMAL_SUMS_ONLY
  // Outputs follow the counter
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (tod_sec == time_now.sec && tod_ns == time_now.ns);
    end
  end
`endif

endmodule
