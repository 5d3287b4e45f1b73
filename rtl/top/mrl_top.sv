// Murrelet-GNSS baseband top level

module mrl_top
  import mrl_pkg::*;
  import mrl_loop_pkg::*;
  import mrl_acq_pkg::*;
  import mrl_ffe_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    // sample port
    input  logic             i_sample_valid,
    input  logic [RAW_W-1:0] i_sample_i,
    input  logic [RAW_W-1:0] i_sample_q,
    // APB4 slave
    input  logic             i_psel,
    input  logic             i_penable,
    input  logic             i_pwrite,
    input  logic [     11:0] i_paddr,
    input  logic [     31:0] i_pwdata,
    input  logic [      3:0] i_pstrb,
    input  logic [      2:0] i_pprot,
    output logic [     31:0] o_prdata,
    output logic             o_pready,
    output logic             o_pslverr,
    // interrupt and time pins
    output logic             o_irq,
    output logic             o_pps,
    input  logic             i_event
);

  // Front end
  fe_cfg_t                                          fe_cfg;
  logic                                             sample_accept;
  logic                                             overrun;
  logic                                             bb_valid;
  bb_sample_t                                       bb;
  sample_index_t                                    bb_index;

  // Snapshot handshake
  logic                                             snap_capture;
  sample_index_t                                    snap_start_index;
  logic           [             3:0]                snap_ms;
  logic                                             snap_cancel;
  logic                                             snap_refused;
  logic                                             snap_busy;
  logic                                             snap_done;
  logic                                             snap_read_lock;
  logic                                             snap_read_granted;
  logic                                             snap_rd_en;
  logic           [            11:0]                snap_rd_addr;
  logic           [            63:0]                snap_rd_data;

  // Time unit
  logic                                             time_sel;
  logic                                             time_write;
  logic           [            11:0]                time_addr;
  logic           [            31:0]                time_wdata;
  logic           [            31:0]                time_rdata;
  logic                                             time_ready;
  logic                                             time_error;
  logic                                             epoch;
  logic                                             epoch_dropped;
  sample_index_t                                    epoch_index;
  cycle_t                                           epoch_stamp;
  logic           [            31:0]                epoch_sequence;
  logic           [            31:0]                epoch_drop_count;
  logic                                             meas_room;
  logic                                             pps_edge;
  logic                                             event_push;
  cycle_t                                           event_stamp;
  logic           [             7:0]                event_merged;
  logic                                             event_merge;

  // Correlator
  logic                                             cmd_valid;
  ch_cmd_t                                          cmd;
  logic           [NUM_CHANNELS-1:0]                cmd_busy;
  logic           [NUM_CHANNELS-1:0]                mbox_track;
  logic           [NUM_CHANNELS-1:0]                mbox_acquire;
  channel_t                                         loop_mbox_sel;
  dump_t                                            loop_mbox;
  logic                                             loop_mbox_pop;
  dump_t                                            ffe_mbox;
  ch_status_t     [NUM_CHANNELS-1:0]                ch_status;
  logic           [NUM_CHANNELS-1:0]                late_start;
  logic           [NUM_CHANNELS-1:0]                went_idle;
  logic           [NUM_PROFILES-1:0][DUMP_MS_W-1:0] profile_dump_ms;
  logic           [NUM_CHANNELS-1:0]                code_lock;
  logic           [NUM_CHANNELS-1:0]                carrier_lock;
  logic                                             latch_done;
  logic                                             latch_busy;
  logic                                             latch_release;
  channel_t                                         latch_rd_channel;
  ch_meas_t                                         latch_rd_data;

  // Loop engine
  loop_cfg_t                                        loop_cfg;
  logic                                             loop_upd_valid;
  ch_upd_t                                          loop_upd;
  logic           [NUM_CHANNELS-1:0]                lock_lost;
  channel_t                                         stat_channel;
  loop_ch_stat_t                                    loop_stat;
  logic                                             bit_pop;
  logic                                             bit_flush;
  logic                                             bit_valid;
  data_bit_t                                        data_bit;
  logic           [             7:0]                bit_level;
  logic                                             bit_overflow;
  logic                                             init_valid;
  loop_init_t                                       init;

  // Acquisition engine
  acq_cfg_t                                         acq_cfg;
  logic                                             acq_start;
  logic                                             acq_abort;
  logic                                             acq_busy;
  logic                                             acq_done;
  acq_status_t                                      acq_status;
  logic           [       PRN_W-1:0]                result_prn;
  acq_result_t                                      acq_result;
  acq_result_t                                      ffe_result;

  // Handover unit
  ffe_cfg_t                                         ffe_cfg;
  logic                                             ffe_request;
  ffe_refusal_e                                     ffe_refusal;
  ffe_status_t                                      ffe_status;
  ffe_ch_status_t [NUM_CHANNELS-1:0]                ffe_ch_status;
  logic                                             ffe_done;
  logic                                             ffe_failed;
  logic           [       PRN_W-1:0]                ffe_result_prn;
  logic                                             ffe_cmd_valid;
  ch_cmd_t                                          ffe_cmd;
  logic                                             ffe_upd_valid;
  ch_upd_t                                          ffe_upd;
  channel_t                                         ffe_mbox_sel;
  logic                                             ffe_mbox_pop;
  logic                                             ffe_init_valid;
  loop_init_t                                       ffe_init;

  mrl_fe u_fe (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_sample_valid     (i_sample_valid),
      .i_sample_i         (i_sample_i),
      .i_sample_q         (i_sample_q),
      .i_cfg              (fe_cfg),
      .o_sample_accept    (sample_accept),
      .o_overrun          (overrun),
      .o_bb_valid         (bb_valid),
      .o_bb               (bb),
      .i_bb_index         (bb_index),
      .i_snap_capture     (snap_capture),
      .i_snap_start_index (snap_start_index),
      .i_snap_ms          (snap_ms),
      .i_snap_cancel      (snap_cancel),
      .o_snap_refused     (snap_refused),
      .o_snap_busy        (snap_busy),
      .o_snap_done        (snap_done),
      .i_snap_read_lock   (snap_read_lock),
      .o_snap_read_granted(snap_read_granted),
      .i_snap_rd_en       (snap_rd_en),
      .i_snap_rd_addr     (snap_rd_addr),
      .o_snap_rd_data     (snap_rd_data)
  );

  mrl_time u_time (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_sample_accept   (sample_accept),
      .i_bb_valid        (bb_valid),
      .o_bb_index        (bb_index),
      .i_latch_busy      (latch_busy),
      .i_meas_room       (meas_room),
      .o_epoch           (epoch),
      .o_epoch_dropped   (epoch_dropped),
      .o_epoch_index     (epoch_index),
      .o_epoch_stamp     (epoch_stamp),
      .o_epoch_sequence  (epoch_sequence),
      .o_epoch_drop_count(epoch_drop_count),
      .o_pps             (o_pps),
      .o_pps_edge        (pps_edge),
      .i_event           (i_event),
      .o_event_push      (event_push),
      .o_event_stamp     (event_stamp),
      .o_event_merged    (event_merged),
      .o_event_merge     (event_merge),
      .i_reg_sel         (time_sel),
      .i_reg_write       (time_write),
      .i_reg_addr        (time_addr),
      .i_reg_wdata       (time_wdata),
      .o_reg_rdata       (time_rdata),
      .o_reg_ready       (time_ready),
      .o_reg_error       (time_error)
  );

  mrl_corr u_corr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_bb_valid        (bb_valid),
      .i_bb              (bb),
      .i_bb_index        (bb_index),
      .i_epoch           (epoch),
      .i_cmd_valid       (cmd_valid),
      .i_cmd             (cmd),
      .i_ffe_cmd_valid   (ffe_cmd_valid),
      .i_ffe_cmd         (ffe_cmd),
      .o_cmd_busy        (cmd_busy),
      .i_loop_upd_valid  (loop_upd_valid),
      .i_loop_upd        (loop_upd),
      .i_ffe_upd_valid   (ffe_upd_valid),
      .i_ffe_upd         (ffe_upd),
      .o_mbox_track      (mbox_track),
      .o_mbox_acquire    (mbox_acquire),
      .i_loop_mbox_sel   (loop_mbox_sel),
      .o_loop_mbox       (loop_mbox),
      .i_loop_mbox_pop   (loop_mbox_pop),
      .i_ffe_mbox_sel    (ffe_mbox_sel),
      .o_ffe_mbox        (ffe_mbox),
      .i_ffe_mbox_pop    (ffe_mbox_pop),
      .o_ch_status       (ch_status),
      .o_late_start      (late_start),
      .o_went_idle       (went_idle),
      .i_profile_dump_ms (profile_dump_ms),
      .i_code_lock       (code_lock),
      .i_carrier_lock    (carrier_lock),
      .o_latch_done      (latch_done),
      .o_latch_busy      (latch_busy),
      .i_latch_release   (latch_release),
      .i_latch_rd_channel(latch_rd_channel),
      .o_latch_rd_data   (latch_rd_data)
  );

  // Dump lengths of the committed loop profiles
  always_comb begin
    for (int p = 0; p < NUM_PROFILES; p++) begin
      profile_dump_ms[p] = loop_cfg.profile[p].dump_ms;
    end
  end

  mrl_loop u_loop (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (loop_cfg),
      .i_mbox_track  (mbox_track),
      .o_mbox_sel    (loop_mbox_sel),
      .i_mbox        (loop_mbox),
      .o_mbox_pop    (loop_mbox_pop),
      .i_ch_status   (ch_status),
      .i_went_idle   (went_idle),
      .o_upd_valid   (loop_upd_valid),
      .o_upd         (loop_upd),
      .i_init_valid  (init_valid),
      .i_init        (init),
      .o_code_lock   (code_lock),
      .o_carrier_lock(carrier_lock),
      .o_lock_lost   (lock_lost),
      .i_stat_channel(stat_channel),
      .o_stat        (loop_stat),
      .i_bit_pop     (bit_pop),
      .i_bit_flush   (bit_flush),
      .o_bit_valid   (bit_valid),
      .o_bit         (data_bit),
      .o_bit_level   (bit_level),
      .o_bit_overflow(bit_overflow)
  );

  mrl_acq u_acq (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (acq_cfg),
      .i_start            (acq_start),
      .i_abort            (acq_abort),
      .o_busy             (acq_busy),
      .o_done             (acq_done),
      .o_status           (acq_status),
      .i_bb_valid         (bb_valid),
      .i_bb_index         (bb_index),
      .o_snap_capture     (snap_capture),
      .o_snap_start_index (snap_start_index),
      .o_snap_ms          (snap_ms),
      .o_snap_cancel      (snap_cancel),
      .i_snap_refused     (snap_refused),
      .i_snap_busy        (snap_busy),
      .i_snap_done        (snap_done),
      .o_snap_read_lock   (snap_read_lock),
      .i_snap_read_granted(snap_read_granted),
      .o_snap_rd_en       (snap_rd_en),
      .o_snap_rd_addr     (snap_rd_addr),
      .i_snap_rd_data     (snap_rd_data),
      .i_result_prn       (result_prn),
      .o_result           (acq_result),
      .i_ffe_result_prn   (ffe_result_prn),
      .o_ffe_result       (ffe_result)
  );

  mrl_csr u_csr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_prdata          (o_prdata),
      .o_pready          (o_pready),
      .o_pslverr         (o_pslverr),
      .o_irq             (o_irq),
      .o_fe_cfg          (fe_cfg),
      .i_overrun         (overrun),
      .o_time_sel        (time_sel),
      .o_time_write      (time_write),
      .o_time_addr       (time_addr),
      .o_time_wdata      (time_wdata),
      .i_time_rdata      (time_rdata),
      .i_time_ready      (time_ready),
      .i_time_error      (time_error),
      .i_epoch_dropped   (epoch_dropped),
      .i_pps_edge        (pps_edge),
      .i_event_push      (event_push),
      .i_event_stamp     (event_stamp),
      .i_event_merged    (event_merged),
      .i_event_merge     (event_merge),
      .i_epoch_index     (epoch_index),
      .i_epoch_stamp     (epoch_stamp),
      .i_epoch_sequence  (epoch_sequence),
      .i_epoch_drop_count(epoch_drop_count),
      .o_meas_room       (meas_room),
      .o_cmd_valid       (cmd_valid),
      .o_cmd             (cmd),
      .i_cmd_busy        (cmd_busy),
      .i_ch_status       (ch_status),
      .i_late_start      (late_start),
      .i_code_lock       (code_lock),
      .i_carrier_lock    (carrier_lock),
      .i_latch_done      (latch_done),
      .o_latch_release   (latch_release),
      .o_latch_rd_channel(latch_rd_channel),
      .i_latch_rd_data   (latch_rd_data),
      .o_loop_cfg        (loop_cfg),
      .i_lock_lost       (lock_lost),
      .o_stat_channel    (stat_channel),
      .i_stat            (loop_stat),
      .o_bit_pop         (bit_pop),
      .o_bit_flush       (bit_flush),
      .i_bit_valid       (bit_valid),
      .i_bit             (data_bit),
      .i_bit_level       (bit_level),
      .i_bit_overflow    (bit_overflow),
      .i_ffe_init_valid  (ffe_init_valid),
      .i_ffe_init        (ffe_init),
      .o_init_valid      (init_valid),
      .o_init            (init),
      .o_acq_cfg         (acq_cfg),
      .o_acq_start       (acq_start),
      .o_acq_abort       (acq_abort),
      .i_acq_busy        (acq_busy),
      .i_acq_done        (acq_done),
      .i_acq_status      (acq_status),
      .o_result_prn      (result_prn),
      .i_result          (acq_result),
      .o_ffe_cfg         (ffe_cfg),
      .o_ffe_request     (ffe_request),
      .i_ffe_refusal     (ffe_refusal),
      .i_ffe_status      (ffe_status),
      .i_ffe_ch_status   (ffe_ch_status),
      .i_ffe_done        (ffe_done),
      .i_ffe_failed      (ffe_failed)
  );

  mrl_ffe u_ffe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (ffe_cfg),
      .i_request     (ffe_request),
      .o_refusal     (ffe_refusal),
      .o_status      (ffe_status),
      .o_ch_status   (ffe_ch_status),
      .o_done        (ffe_done),
      .o_failed      (ffe_failed),
      .i_bb_valid    (bb_valid),
      .i_bb_index    (bb_index),
      .o_result_prn  (ffe_result_prn),
      .i_result      (ffe_result),
      .o_cmd_valid   (ffe_cmd_valid),
      .o_cmd         (ffe_cmd),
      .i_cmd_busy    (cmd_busy),
      .o_upd_valid   (ffe_upd_valid),
      .o_upd         (ffe_upd),
      .i_mbox_acquire(mbox_acquire),
      .o_mbox_sel    (ffe_mbox_sel),
      .i_mbox        (ffe_mbox),
      .o_mbox_pop    (ffe_mbox_pop),
      .i_ch_status   (ch_status),
      .i_went_idle   (went_idle),
      .i_late_start  (late_start),
      .o_init_valid  (ffe_init_valid),
      .o_init        (ffe_init)
  );

`ifndef SYNTHESIS
  // Reset holds the outputs low
  property p_outputs_low_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_pready && !o_pps && !o_irq;
  endproperty
  assert property (p_outputs_low_in_reset);

  // Every epoch reaches the FIFO as one record
  property p_epoch_gets_record;
    @(posedge i_clk) disable iff (!i_rst_n) epoch |-> !latch_busy;
  endproperty
  assert property (p_epoch_gets_record);
`endif

endmodule
