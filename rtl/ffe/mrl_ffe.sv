// Fine frequency and handover

module mrl_ffe
  import mrl_pkg::*;
  import mrl_ffe_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // register map
    input  ffe_cfg_t                                    i_cfg,
    input  logic                                        i_request,
    output ffe_refusal_e                                o_refusal,
    output ffe_status_t                                 o_status,
    output ffe_ch_status_t           [NUM_CHANNELS-1:0] o_ch_status,
    output logic                                        o_done,
    output logic                                        o_failed,
    // sample frame
    input  logic                                        i_bb_valid,
    input  sample_index_t                               i_bb_index,
    // acquisition result table
    output logic                     [       PRN_W-1:0] o_result_prn,
    // The bin, second peak and exponent of a result are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mrl_acq_pkg::acq_result_t                    i_result,
    /* verilator lint_on UNUSEDSIGNAL */
    // channel commands and updates
    output logic                                        o_cmd_valid,
    output ch_cmd_t                                     o_cmd,
    input  logic                     [NUM_CHANNELS-1:0] i_cmd_busy,
    output logic                                        o_upd_valid,
    output ch_upd_t                                     o_upd,
    // acquire-mode mailboxes
    input  logic                     [NUM_CHANNELS-1:0] i_mbox_acquire,
    output channel_t                                    o_mbox_sel,
    input  dump_t                                       i_mbox,
    output logic                                        o_mbox_pop,
    // channel state
    input  ch_status_t               [NUM_CHANNELS-1:0] i_ch_status,
    input  logic                     [NUM_CHANNELS-1:0] i_went_idle,
    input  logic                     [NUM_CHANNELS-1:0] i_late_start,
    // loop engine starting rates
    output logic                                        o_init_valid,
    output mrl_loop_pkg::loop_init_t                    o_init
);


  ffe_context_t  [NUM_CHANNELS-1:0]            context_r;
  ffe_outcome_e  [NUM_CHANNELS-1:0]            outcome_r;
  logic          [NUM_CHANNELS-1:0][PRN_W-1:0] prn_r;
  sample_index_t                               next_index_r;
  logic                                        done_r;
  logic                                        failed_r;

  // Index of the first sample after this cycle
  sample_index_t                               next_index;

  assign next_index = i_bb_valid ? i_bb_index + 1'b1 : next_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) next_index_r <= '0;
    else next_index_r <= next_index;
  end

  // Request check
  channel_t     target;
  logic         stale;
  logic         start_busy;
  logic         accept;
  ffe_refusal_e refusal;
  ffe_request_t request;

  assign target = i_cfg.channel;

  // Split the age test N - S < 2^26 at bit 26, so that no 64-bit subtraction lies on the refusal
  // path. The carry of the low parts, N - S taken modulo 2^26 from the strobe's index + 1 or from
  // the held next index, tells how far apart the high parts must be: one, none or minus one.
  localparam sample_index_t HIGH_ONE = sample_index_t'(1) << AGE_W;
  localparam sample_index_t HIGH_MASK = ~(HIGH_ONE - 1'b1);

  sample_index_t             snap_high;
  sample_index_t             held_high;
  sample_index_t             strobe_high;
  logic          [AGE_W-1:0] snap_low_inverse;
  // Only the carries of the low sums are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [  AGE_W:0] held_low_sum;
  logic          [AGE_W+1:0] strobe_low_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      held_young;
  logic                      strobe_young;

  assign snap_high = i_result.snap_start_index & HIGH_MASK;
  assign held_high = next_index_r & HIGH_MASK;
  assign strobe_high = i_bb_index & HIGH_MASK;
  assign snap_low_inverse = ~i_result.snap_start_index[AGE_W-1:0];
  assign held_low_sum = {1'b0, next_index_r[AGE_W-1:0]} + {1'b0, snap_low_inverse} + 1'b1;
  assign strobe_low_sum = {2'b0, i_bb_index[AGE_W-1:0]} + {2'b0, snap_low_inverse}
                          + (AGE_W + 2)'(2);

  always_comb begin
    if (held_low_sum[AGE_W]) held_young = held_high == snap_high;
    else held_young = adds_up(snap_high, HIGH_ONE, held_high);

    case (strobe_low_sum[AGE_W+1:AGE_W])
      2'd0: strobe_young = adds_up(snap_high, HIGH_ONE, strobe_high);
      2'd1: strobe_young = strobe_high == snap_high;
      default: strobe_young = adds_up(strobe_high, HIGH_ONE, snap_high);
    endcase
  end

  assign stale = !(i_bb_valid ? strobe_young : held_young);

  // Test a + b == sum without a carry chain. The sum fixes the carry into every bit, so each bit
  // only has to agree with its lower neighbour.
  function automatic logic adds_up(sample_index_t a, sample_index_t b, sample_index_t sum);
    sample_index_t carry;
    logic [SAMPLE_INDEX_W-2:0] carry_out;
    carry = a ^ b ^ sum;
    carry_out = a[SAMPLE_INDEX_W-2:0] & b[SAMPLE_INDEX_W-2:0]
                | (a[SAMPLE_INDEX_W-2:0] ^ b[SAMPLE_INDEX_W-2:0]) & carry[SAMPLE_INDEX_W-2:0];
    return !carry[0] && carry[SAMPLE_INDEX_W-1:1] == carry_out;
  endfunction

  always_comb begin
    if (start_busy) refusal = REFUSE_START_BUSY;
    else if (context_r[target].state != FFE_IDLE || i_ch_status[target].mode != MODE_IDLE
             || i_cmd_busy[target] || i_went_idle[target]) begin
      refusal = REFUSE_CHANNEL_BUSY;
    end else if (!i_result.valid || !i_result.detected) refusal = REFUSE_NOT_DETECTED;
    else if (i_result.xcorr) refusal = REFUSE_XCORR;
    else if (!i_result.refined) refusal = REFUSE_UNREFINED;
    else if (stale) refusal = REFUSE_STALE;
    else refusal = REFUSE_NONE;
  end

  assign accept = i_request && refusal == REFUSE_NONE;

  always_comb begin
    request.channel = target;
    request.prn = i_cfg.prn;
    request.spacing = i_cfg.spacing;
    request.profile = i_cfg.profile;
    request.code_phase = i_result.code_phase;
    request.frequency = i_result.frequency;
    request.peak = i_result.peak;
    request.peak_before = i_result.peak_before;
    request.peak_after = i_result.peak_after;
    request.snap_start_index = i_result.snap_start_index;
    request.earliest_start = next_index + sample_index_t'(i_cfg.min_lead);
  end

  // Start engine
  logic     start_ready;
  ch_cmd_t  start_cmd;
  logic     start_release;
  channel_t start_channel;
  logic     start_issue;

  mrl_ffe_start u_start (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (accept),
      .i_request(request),
      .o_busy   (start_busy),
      .o_ready  (start_ready),
      .o_cmd    (start_cmd),
      .i_release(start_release)
  );

  // Dump engine
  channel_t                  dump_channel;
  logic                      commit;
  channel_t                  commit_channel;
  run_tag_t                  commit_tag;
  logic                      commit_keep;
  logic                      commit_final;
  logic                      commit_weak;
  logic signed   [NCO_W-1:0] commit_carrier;
  logic          [NCO_W-1:0] commit_code;
  sample_index_t             commit_apply_index;

  mrl_ffe_dump u_dump (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_mbox_acquire   (i_mbox_acquire),
      .o_mbox_sel       (dump_channel),
      .i_mbox           (i_mbox),
      .o_mbox_pop       (o_mbox_pop),
      .i_context        (context_r[dump_channel]),
      .i_power_threshold(i_cfg.power_threshold),
      .i_start_write    (start_issue),
      .i_start_channel  (start_channel),
      .i_start_carrier  (start_cmd.carrier_step),
      .o_commit         (commit),
      .o_commit_channel (commit_channel),
      .o_commit_tag     (commit_tag),
      .i_commit_keep    (commit_keep),
      .o_commit_final   (commit_final),
      .o_commit_weak    (commit_weak),
      .o_carrier_step   (commit_carrier),
      .o_code_step      (commit_code),
      .o_apply_index    (commit_apply_index)
  );

  assign o_mbox_sel = dump_channel;

  // Commit only into the run the dump came from. The channel ports are judged for every channel and
  // then selected, apart from the context checks, to keep them close to the command port.
  logic                    commit_armed;
  logic [NUM_CHANNELS-1:0] channel_current;
  logic                    commit_valid;
  logic                    finish_done;
  logic                    finish_weak;

  assign commit_armed = commit && context_r[commit_channel].state == FFE_ACQUIRE
                        && context_r[commit_channel].tag == commit_tag;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      channel_current[c] = i_ch_status[c].tag == commit_tag && !i_went_idle[c] && !i_late_start[c];
    end
  end

  assign commit_valid = commit_armed && |(channel_current & (NUM_CHANNELS'(1) << commit_channel));
  assign commit_keep  = commit_valid && !commit_final;
  assign finish_done  = commit_valid && commit_final && !commit_weak;
  assign finish_weak  = commit_valid && commit_final && commit_weak;

  // Issue the start when the port and the channel slot are free and the channel is still idle
  logic start_live;
  logic start_clear;
  logic start_cancel;

  assign start_channel = start_cmd.channel;
  assign start_live = context_r[start_channel].state == FFE_STARTING && !i_went_idle[start_channel];
  assign start_clear = i_ch_status[start_channel].mode == MODE_IDLE;
  assign start_issue = start_ready && start_live && start_clear && !i_cmd_busy[start_channel]
                       && !finish_weak;
  assign start_cancel = start_ready && (!start_live || !start_clear);
  assign start_release = start_issue || start_cancel;

  // Command, update and loop start ports. A weak idle sets only the fields that mrl_corr acts on for
  // CMD_IDLE, so the run checks of the commit reach a few command bits instead of all of them.
  always_comb begin
    o_cmd = start_cmd;
    if (finish_weak) begin
      o_cmd.op = CMD_IDLE;
      o_cmd.channel = commit_channel;
      o_cmd.tag_valid = 1'b1;
      o_cmd.tag = commit_tag;
    end
  end

  assign o_cmd_valid = finish_weak || start_issue;

  always_comb begin
    o_upd = '0;
    o_upd.kind = UPD_TRACK;
    o_upd.channel = commit_channel;
    o_upd.tag = commit_tag;
    o_upd.apply_index = commit_apply_index;
    o_upd.code_step = commit_code;
    o_upd.carrier_step = commit_carrier;
    o_upd.ms_offset = '0;
    o_init.channel = commit_channel;
    o_init.tag = commit_tag;
    o_init.carrier_step = commit_carrier;
    o_init.code_step = commit_code;
  end

  assign o_upd_valid  = finish_done;
  assign o_init_valid = finish_done;

  // Channel context and outcome
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      context_r <= '0;
      outcome_r <= '{default: OUTCOME_NONE};
      prn_r <= '0;
      done_r <= 1'b0;
      failed_r <= 1'b0;
    end else begin
      done_r   <= finish_done;
      failed_r <= finish_weak || |(i_late_start & state_mask(context_r, FFE_ACQUIRE));

      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_late_start[c] && context_r[c].state == FFE_ACQUIRE) begin
          context_r[c].state <= FFE_IDLE;
          outcome_r[c] <= OUTCOME_LATE;
        end else if (i_went_idle[c]) begin
          context_r[c].state <= FFE_IDLE;
          if (context_r[c].state != FFE_IDLE) outcome_r[c] <= OUTCOME_CANCELLED;
        end else if (accept && target == CHANNEL_W'(c)) begin
          context_r[c].state <= FFE_STARTING;
          outcome_r[c] <= OUTCOME_NONE;
          prn_r[c] <= i_cfg.prn;
        end else if (start_issue && start_channel == CHANNEL_W'(c)) begin
          context_r[c].state <= FFE_ACQUIRE;
          context_r[c].tag   <= i_ch_status[c].tag + 1'b1;
        end else if (start_cancel && start_channel == CHANNEL_W'(c) && start_live) begin
          context_r[c].state <= FFE_IDLE;
          outcome_r[c] <= OUTCOME_CANCELLED;
        end else if (commit_valid && commit_final && commit_channel == CHANNEL_W'(c)) begin
          context_r[c].state <= FFE_IDLE;
          outcome_r[c] <= commit_weak ? OUTCOME_WEAK : OUTCOME_DONE;
        end
      end
    end
  end

  function automatic logic [NUM_CHANNELS-1:0] state_mask(ffe_context_t [NUM_CHANNELS-1:0] contexts,
                                                         ffe_state_e state);
    for (int c = 0; c < NUM_CHANNELS; c++) state_mask[c] = contexts[c].state == state;
  endfunction

  // Status
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      o_ch_status[c].state = context_r[c].state;
      o_ch_status[c].outcome = outcome_r[c];
      o_ch_status[c].prn = prn_r[c];
    end
  end

  assign o_refusal = refusal;
  assign o_status.start_busy = start_busy;
  assign o_status.refusal = refusal;
  assign o_done = done_r;
  assign o_failed = failed_r;
  assign o_result_prn = i_cfg.prn;

`ifndef SYNTHESIS
  // Port checks
  a_cmd_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmd_valid |-> o_cmd.op == CMD_START || o_cmd.op == CMD_IDLE);
  a_start_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cmd_valid && o_cmd.op == CMD_START |-> !i_cmd_busy[o_cmd.channel]
                                             && i_ch_status[o_cmd.channel].mode == MODE_IDLE);
  a_update_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_upd_valid |-> o_upd.apply_index > next_index);
  a_init_with_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_valid == o_upd_valid);
  a_accept_idle_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> context_r[target].state == FFE_IDLE && !start_busy);
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      state_mask(context_r, FFE_STARTING)
  ));
`endif

endmodule
