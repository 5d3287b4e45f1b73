// Servo bench signals

interface servo_if
  import mrl_tts_pkg::*;
(
    input logic clk
);
  logic                            rst_n;
  tts_reg_req_t                    reg_setup;
  tts_reg_req_t                    reg_req;
  tts_reg_rsp_t                    reg_rsp;
  logic                            dmtd_valid;
  tts_dmtd_result_t                dmtd_result;
  logic                            dmtd_lost;
  logic                            dmtd_mismatch;
  logic                            pulse_valid;
  tts_time_t                       pulse_stamp;
  logic             [    NS_W-1:0] second;
  logic                            second_write;
  logic             [    NS_W-1:0] second_wdata;
  logic                            step_valid;
  logic signed      [OFFSET_W-1:0] step_offset;
  logic signed      [   OUT_W-1:0] rate;
  logic                            rate_enable;
  logic signed      [   DCO_W-1:0] dco_word;
  logic                            dco_valid;
  logic             [         6:0] irq;
endinterface
