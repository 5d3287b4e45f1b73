// DDMTD bench interface

interface tts_dmtd_if;
  import mrl_tts_pkg::*;

  // Clocks and resets
  logic                    clk = 1'b0;
  logic                    clk_ref = 1'b0;
  logic                    clk_dmtd = 1'b0;
  logic                    rst_n = 1'b0;
  logic                    dmtd_rst_n = 1'b0;

  // Register port, its setup phase and results
  tts_reg_req_t            reg_setup = '0;
  tts_reg_req_t            reg_req = '0;
  tts_reg_rsp_t            reg_rsp;
  logic                    result_valid;
  tts_dmtd_result_t        result;
  logic                    enabled;
  logic             [ 4:0] k;
  logic                    lost;
  logic                    mismatch;
  logic                    irq_ref_lost;
  logic                    irq_mismatch;

  // The crossing's request and the reference edge, to time a reset into a transfer
  logic                    probe_request;
  logic                    probe_edge;

  // Handshake proof harness, run as a simulation
  logic                    hs_gclk = 1'b0;
  logic                    hs_src_clk = 1'b0;
  logic                    hs_dst_clk = 1'b0;
  logic                    hs_src_rst_n = 1'b0;
  logic                    hs_dst_rst_n = 1'b0;
  logic                    hs_valid = 1'b0;
  logic                    hs_pick = 1'b0;
  logic             [29:0] hs_payload = '0;
  logic                    hs_ready;
  logic                    hs_dst_valid;
  logic             [31:0] hs_dst_data;
endinterface
