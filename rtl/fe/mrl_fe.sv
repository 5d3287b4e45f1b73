// Front end and snapshot

module mrl_fe
  import mrl_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // pins
    input  logic                      i_sample_valid,
    input  logic          [RAW_W-1:0] i_sample_i,
    input  logic          [RAW_W-1:0] i_sample_q,
    input  fe_cfg_t                   i_cfg,
    // accepted and dropped strobes
    output logic                      o_sample_accept,
    output logic                      o_overrun,
    // baseband
    output logic                      o_bb_valid,
    output bb_sample_t                o_bb,
    input  sample_index_t             i_bb_index,
    // snapshot capture
    input  logic                      i_snap_capture,
    input  sample_index_t             i_snap_start_index,
    input  logic          [      3:0] i_snap_ms,
    input  logic                      i_snap_cancel,
    output logic                      o_snap_refused,
    output logic                      o_snap_busy,
    output logic                      o_snap_done,
    // snapshot read
    input  logic                      i_snap_read_lock,
    output logic                      o_snap_read_granted,
    input  logic                      i_snap_rd_en,
    input  logic          [     11:0] i_snap_rd_addr,
    output logic          [     63:0] o_snap_rd_data
);

  localparam int FE_LATENCY = 2;

  logic              resample_valid;
  logic              resample_first;
  logic              resampled_valid;
  bb_sample_t        resampled;
  logic              ram_en;
  logic              ram_we;
  logic       [11:0] ram_addr;
  logic       [63:0] ram_wdata;

  mrl_fe_mixer u_mixer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_sample_valid (i_sample_valid),
      .i_sample_i     (i_sample_i),
      .i_sample_q     (i_sample_q),
      .i_cfg          (i_cfg),
      .o_sample_accept(o_sample_accept),
      .o_overrun      (o_overrun),
      .o_bb_valid     (o_bb_valid),
      .o_bb           (o_bb)
  );

  mrl_fe_resampler u_resampler (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (resample_valid),
      .i_first (resample_first),
      .i_bb    (o_bb),
      .o_valid (resampled_valid),
      .o_sample(resampled)
  );

  mrl_fe_snap_ctrl u_snap_ctrl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_bb_valid         (o_bb_valid),
      .i_bb_index         (i_bb_index),
      .i_snap_capture     (i_snap_capture),
      .i_snap_start_index (i_snap_start_index),
      .i_snap_ms          (i_snap_ms),
      .i_snap_cancel      (i_snap_cancel),
      .o_snap_refused     (o_snap_refused),
      .o_snap_busy        (o_snap_busy),
      .o_snap_done        (o_snap_done),
      .i_snap_read_lock   (i_snap_read_lock),
      .o_snap_read_granted(o_snap_read_granted),
      .i_snap_rd_en       (i_snap_rd_en),
      .i_snap_rd_addr     (i_snap_rd_addr),
      .o_resample_valid   (resample_valid),
      .o_resample_first   (resample_first),
      .i_resampled_valid  (resampled_valid),
      .i_resampled        (resampled),
      .o_ram_en           (ram_en),
      .o_ram_we           (ram_we),
      .o_ram_addr         (ram_addr),
      .o_ram_wdata        (ram_wdata)
  );

  mrl_fe_snap_ram u_snap_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(o_snap_rd_data)
  );

`ifndef SYNTHESIS
  localparam int SINCE_RESET_W = $clog2(FRAME_CYCLES + 1);

  logic [SINCE_RESET_W-1:0] since_reset_r;

  // Count cycles since reset, up to the longest look-back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_reset_r <= '0;
    end else if (since_reset_r != SINCE_RESET_W'(FRAME_CYCLES)) begin
      since_reset_r <= since_reset_r + 1'b1;
    end
  end

  // Baseband exactly FE_LATENCY cycles after the accepted strobe
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bb_valid |-> $past(
      o_sample_accept, FE_LATENCY
  ))
  else $error("mrl_fe: baseband without an accepted strobe %0d cycles before", FE_LATENCY);

  a_latency_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sample_accept |-> ##FE_LATENCY o_bb_valid)
  else $error("mrl_fe: accepted strobe without baseband %0d cycles later", FE_LATENCY);

  // Index advances by one a sample
  // Never look back past a reset, because the index restarts at 0 after it.
  a_index_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bb_valid && since_reset_r >= SINCE_RESET_W'(FRAME_CYCLES) && $past(
      o_bb_valid, FRAME_CYCLES
  ) |-> i_bb_index == $past(
      i_bb_index, FRAME_CYCLES
  ) + 1)
  else $error("mrl_fe: sample index %0d does not follow the previous one", i_bb_index);
`endif

endmodule
