// Correlator lane

module mrl_corr_lane
  import mrl_pkg::*;
  import mrl_corr_pkg::*;
#(
    parameter int LANE_INDEX  = 0,
    parameter int NUM_LANES_P = NUM_LANES,
    parameter int SLOTS_P     = SLOTS_PER_LANE,
    parameter int SLOT_W      = (SLOTS_P > 1) ? $clog2(SLOTS_P) : 1
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_pre_visit,
    input  logic          [      SLOT_W-1:0]                i_pre_slot,
    input  sample_index_t                                   i_pre_index,
    input  logic          [     SLOTS_P-1:0]                i_rate_loaded,
    input  logic          [     SLOTS_P-1:0]                i_align_loaded,
    input  logic                                            i_visit,
    input  logic          [      SLOT_W-1:0]                i_slot,
    input  bb_sample_t                                      i_sample,
    input  sample_index_t                                   i_index,
    input  logic                                            i_epoch,
    input  logic          [     SLOTS_P-1:0]                i_code_lock,
    input  logic          [     SLOTS_P-1:0]                i_carrier_lock,
    input  logic          [NUM_PROFILES-1:0][DUMP_MS_W-1:0] i_profile_dump_ms,
    input  ch_state_t     [     SLOTS_P-1:0]                i_state,
    input  rate_slot_t    [     SLOTS_P-1:0]                i_rate,
    input  align_slot_t   [     SLOTS_P-1:0]                i_align,
    input  logic          [     SLOTS_P-1:0]                i_mbox_pending,
    output logic          [     SLOTS_P-1:0]                o_write,
    output ch_state_t                                       o_state,
    output logic          [     SLOTS_P-1:0]                o_rate_taken,
    output logic          [     SLOTS_P-1:0]                o_align_taken,
    output logic          [     SLOTS_P-1:0]                o_meta_write,
    output dump_meta_t                                      o_meta,
    output logic          [     SLOTS_P-1:0]                o_latch_write,
    output ch_meas_t                                        o_latch,
    output logic                                            o_latch_active,
    output logic          [     SLOTS_P-1:0]                o_sums_write,
    output sums_t                                           o_sums,
    output logic                                            o_visit_valid,
    output channel_t                                        o_visit_channel,
    output sample_index_t                                   o_visit_index
);

  localparam logic [CHIP_W-1:0] LAST_CHIP = CHIP_W'(CODE_LENGTH - 1);
  localparam logic [MS_IN_BIT_W-1:0] LAST_MS = MS_IN_BIT_W'(MS_PER_BIT - 1);

  typedef logic signed [WIPE_W-1:0] wipe_t;
  typedef logic signed [REPLICA_W-1:0] replica_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic [CROSS_W-1:0] cross_t;

  // Visit stage
  ch_state_t                     current;
  ch_state_t                     next;
  // The visit reads only the values of the slots, and the pre-visit only their indices.
  /* verilator lint_off UNUSEDSIGNAL */
  rate_slot_t                    rate;
  align_slot_t                   align;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          active;
  logic                          rate_due;
  logic                          align_due;
  logic        [        NCO_W:0] code_sum;
  logic        [        NCO_W:0] code_sum_kept;
  logic        [        NCO_W:0] code_sum_new;
  logic                          synced_new;
  logic                          dump_at_edge;
  logic                          chip_carry;
  logic                          ms_boundary;
  logic        [MS_IN_BIT_W-1:0] ms_plus;
  logic        [MS_IN_BIT_W-1:0] ms_offset;
  logic        [  MS_IN_BIT_W:0] ms_shifted;
  logic        [MS_IN_BIT_W-1:0] ms_new;
  logic        [BIT_COUNT_W-1:0] bit_new;
  logic        [  DUMP_MS_W-1:0] length_new;
  logic                          dump;
  logic        [            9:0] g1_new;
  logic        [            9:0] g2_new;
  logic        [   WINDOW_W-1:0] window_new;

  assign current = i_state[i_slot];
  assign rate    = i_rate[i_slot];
  assign align   = i_align[i_slot];
  assign active  = i_visit && current.running;

  // Compare the apply indices one cycle ahead of the visit
  // A slot reloaded in that cycle holds a later update, so its flag is cleared.
  /* verilator lint_off UNUSEDSIGNAL */
  rate_slot_t  pre_rate;
  align_slot_t pre_align;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        rate_due_r;
  logic        align_ready_r;

  assign pre_rate  = i_rate[i_pre_slot];
  assign pre_align = i_align[i_pre_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_due_r    <= 1'b0;
      align_ready_r <= 1'b0;
    end else begin
      rate_due_r <= i_pre_visit && pre_rate.valid && pre_rate.apply_index == i_pre_index
                    && !i_rate_loaded[i_pre_slot];
      align_ready_r <= i_pre_visit && pre_align.valid && i_pre_index >= pre_align.apply_index
                       && !i_align_loaded[i_pre_slot];
    end
  end

  assign rate_due = rate_due_r;

  always_comb begin
    next = current;

    // Apply a scheduled rate change before the sample
    if (rate_due) begin
      next.code_step    = rate.code_step;
      next.carrier_step = rate.carrier_step;
      if (rate.track) begin
        next.mode = MODE_TRACK;
      end
    end

    // Advance the code NCO with both candidate steps
    code_sum_kept = {1'b0, current.code_phase} + {1'b0, current.code_step};
    code_sum_new = {1'b0, current.code_phase} + {1'b0, rate.code_step};
    code_sum = rate_due ? code_sum_new : code_sum_kept;
    chip_carry = code_sum[NCO_W];
    next.code_phase = code_sum[NCO_W-1:0];
    if (chip_carry) begin
      next.chip = (current.chip == LAST_CHIP) ? '0 : current.chip + 1'b1;
    end
    next.g1 = g1_new;
    next.g2 = g2_new;
    next.window = window_new;

    // Advance the carrier NCO
    next.carrier_phase = current.carrier_phase
                         + {{(CARRIER_PHASE_W - NCO_W){next.carrier_step[NCO_W-1]}}, next.carrier_step};

    // Prepare the ms boundary before the carry is known
    ms_plus = (current.ms_in_bit == LAST_MS) ? '0 : current.ms_in_bit + 1'b1;
    bit_new = current.bit_count + BIT_COUNT_W'(current.ms_in_bit == LAST_MS);
    ms_offset = (align.ms_offset >= MS_IN_BIT_W'(MS_PER_BIT))
                ? align.ms_offset - MS_IN_BIT_W'(MS_PER_BIT) : align.ms_offset;
    ms_shifted = {1'b0, ms_plus} - {1'b0, ms_offset};
    ms_new = ms_plus;
    if (align_ready_r) begin
      ms_new = ms_shifted[MS_IN_BIT_W] ? ms_shifted[MS_IN_BIT_W-1:0] + MS_IN_BIT_W'(MS_PER_BIT)
                                       : ms_shifted[MS_IN_BIT_W-1:0];
    end
    synced_new = current.bit_synced || align_ready_r;
    length_new = current.dump_ms + 1'b1;
    dump_at_edge = !current.bit_synced || align_ready_r ||
        ms_ends_dump(ms_new, i_profile_dump_ms[current.profile]);

    // Take the boundary
    ms_boundary = chip_carry && current.chip == LAST_CHIP;
    align_due = align_ready_r && ms_boundary;
    dump = ms_boundary && dump_at_edge;

    if (ms_boundary) begin
      next.ms_in_bit  = ms_new;
      next.bit_count  = bit_new;
      next.bit_synced = synced_new;
      next.dump_ms    = length_new;
      if (current.profile_pending && synced_new && ms_new == '0) begin
        next.profile         = current.profile_next;
        next.profile_pending = 1'b0;
      end
    end

    // Start new sums with the sample after a dump
    // The accumulators are not cleared at the dump, so the first sample of the next dump ignores them.
    next.restart = dump;

    if (dump) begin
      next.dump_ms = '0;
      if (current.spacing_pending) begin
        next.spacing         = current.spacing_next;
        next.spacing_pending = 1'b0;
      end
    end
  end

  // Step the code generator on a chip carry
  mrl_code_gen u_code_gen (
      .i_load   (1'b0),
      .i_seed   ('0),
      .i_advance(chip_carry),
      .i_g1     (current.g1),
      .i_g2     (current.g2),
      .i_window (current.window),
      .o_g1     (g1_new),
      .o_g2     (g2_new),
      .o_window (window_new)
  );

  // Write back the channel
  always_comb begin
    o_write       = '0;
    o_rate_taken  = '0;
    o_align_taken = '0;
    o_meta_write  = '0;
    o_latch_write = '0;
    if (active) begin
      o_write[i_slot]       = 1'b1;
      o_rate_taken[i_slot]  = rate_due;
      o_align_taken[i_slot] = align_due;
      o_meta_write[i_slot]  = dump && !i_mbox_pending[i_slot];
    end
    if (i_visit && i_epoch) begin
      o_latch_write[i_slot] = 1'b1;
    end
  end

  assign o_state = next;

  // Recover where the dump started
  // Every ms since the last dump moved ms_in_bit on by one without an alignment, because an
  // alignment ends a dump, and every bit_count step falls on a dump, so neither start is stored.
  logic [  MS_IN_BIT_W:0] ms_back;
  logic [MS_IN_BIT_W-1:0] dump_first_ms;

  assign ms_back = {1'b0, current.ms_in_bit} - {1'b0, current.dump_ms};
  assign dump_first_ms = ms_back[MS_IN_BIT_W] ? ms_back[MS_IN_BIT_W-1:0] + MS_IN_BIT_W'(MS_PER_BIT)
                                              : ms_back[MS_IN_BIT_W-1:0];

  always_comb begin
    o_meta.tag          = current.tag;
    o_meta.mode         = next.mode;
    o_meta.profile      = current.profile;
    o_meta.length_ms    = length_new;
    o_meta.spacing      = current.spacing;
    o_meta.bit_synced   = current.bit_synced;
    o_meta.ms_in_bit    = dump_first_ms;
    o_meta.bit_count    = current.bit_count;
    o_meta.sample_index = i_index;
  end

  // Latch the state after the advance
  // The latch bank clears the record of a channel that did not run when it is read.
  always_comb begin
    o_latch.mode           = next.mode;
    o_latch.tag            = current.tag;
    o_latch.bit_synced     = next.bit_synced;
    o_latch.code_lock      = i_code_lock[i_slot];
    o_latch.carrier_lock   = i_carrier_lock[i_slot];
    o_latch.ms_in_bit      = next.ms_in_bit;
    o_latch.bit_count      = next.bit_count;
    o_latch.chip           = next.chip;
    o_latch.code_phase     = next.code_phase;
    o_latch.carrier_cycles = next.carrier_phase[CARRIER_PHASE_W-1:NCO_W];
    o_latch.carrier_phase  = next.carrier_phase[NCO_W-1:0];
  end

  assign o_latch_active  = active;

  assign o_visit_valid   = active;
  assign o_visit_channel = CHANNEL_W'(int'(i_slot) * NUM_LANES_P + LANE_INDEX);
  assign o_visit_index   = i_index;

  // Wipe the carrier and place the replicas
  logic                        s1_valid_r;
  logic       [    SLOT_W-1:0] s1_slot_r;
  logic                        s1_restart_r;
  logic                        s1_keep_r;
  logic                        s1_tag_bit_r;
  logic       [  WINDOW_W-1:0] s1_window_r;
  logic       [     NCO_W-1:0] s1_phase_r;
  logic       [     NCO_W-1:0] s1_step_r;
  logic       [     NCO_W-1:0] s1_half_r;
  logic       [LO_PHASE_W-1:0] s1_lo_r;
  bb_sample_t                  s1_sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= active;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_slot_r    <= i_slot;
    s1_restart_r <= current.restart;
    s1_keep_r    <= dump && !i_mbox_pending[i_slot];
    s1_tag_bit_r <= current.tag[0];
    s1_window_r  <= current.window;
    s1_phase_r   <= current.code_phase;
    s1_step_r    <= next.code_step;
    s1_half_r    <= half_spacing(current.spacing);
    s1_lo_r      <= current.carrier_phase[NCO_W-1:NCO_W-LO_PHASE_W];
    s1_sample_r  <= i_sample;
  end

  logic signed [LO_W-1:0] lo_c;
  logic signed [LO_W-1:0] lo_s;
  wipe_t                  wipe_i;
  wipe_t                  wipe_q;
  logic        [ NCO_W:0] early_sum;
  logic        [ NCO_W:0] prompt_sum;
  logic        [ NCO_W:0] late_sum;
  logic        [     1:0] early_bits;
  logic        [     1:0] prompt_bits;
  logic        [     1:0] late_bits;

  assign lo_c = lo_cos(s1_lo_r);
  assign lo_s = lo_sin(s1_lo_r);
  assign wipe_i = wipe_t'(s1_sample_r.i) * wipe_t'(lo_c) + wipe_t'(s1_sample_r.q) * wipe_t'(lo_s);
  assign wipe_q = wipe_t'(s1_sample_r.q) * wipe_t'(lo_c) - wipe_t'(s1_sample_r.i) * wipe_t'(lo_s);

  // Early lands on chip c or c + 1, prompt and late on c - 1 or c
  assign early_sum = {1'b0, s1_phase_r} + {1'b0, s1_half_r - HALF_STEP};
  assign prompt_sum = {1'b0, s1_phase_r} - {1'b0, HALF_STEP};
  assign late_sum = {1'b0, s1_phase_r} - {1'b0, s1_half_r + HALF_STEP};
  assign early_bits = early_sum[NCO_W] ? s1_window_r[3:2] : s1_window_r[2:1];
  assign prompt_bits = prompt_sum[NCO_W] ? s1_window_r[1:0] : s1_window_r[2:1];
  assign late_bits = late_sum[NCO_W] ? s1_window_r[1:0] : s1_window_r[2:1];

  // Step each replica across the sample
  // Only the carry and the bits from 2^22 up reach the weight, so only those are registered.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NCO_W:0] early_cross;
  logic [NCO_W:0] prompt_cross;
  logic [NCO_W:0] late_cross;
  /* verilator lint_on UNUSEDSIGNAL */

  assign early_cross  = {1'b0, early_sum[NCO_W-1:0]} + {1'b0, s1_step_r};
  assign prompt_cross = {1'b0, prompt_sum[NCO_W-1:0]} + {1'b0, s1_step_r};
  assign late_cross   = {1'b0, late_sum[NCO_W-1:0]} + {1'b0, s1_step_r};

  // Register the replica positions
  logic                s2_valid_r;
  logic   [SLOT_W-1:0] s2_slot_r;
  logic                s2_restart_r;
  logic                s2_keep_r;
  logic                s2_tag_bit_r;
  cross_t              s2_early_r;
  cross_t              s2_prompt_r;
  cross_t              s2_late_r;
  logic   [       1:0] s2_early_bits_r;
  logic   [       1:0] s2_prompt_bits_r;
  logic   [       1:0] s2_late_bits_r;
  wipe_t               s2_wipe_i_r;
  wipe_t               s2_wipe_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_slot_r        <= s1_slot_r;
    s2_restart_r     <= s1_restart_r;
    s2_keep_r        <= s1_keep_r;
    s2_tag_bit_r     <= s1_tag_bit_r;
    s2_early_r       <= early_cross[NCO_W:REPLICA_FRAC_SHIFT];
    s2_prompt_r      <= prompt_cross[NCO_W:REPLICA_FRAC_SHIFT];
    s2_late_r        <= late_cross[NCO_W:REPLICA_FRAC_SHIFT];
    s2_early_bits_r  <= early_bits;
    s2_prompt_bits_r <= prompt_bits;
    s2_late_bits_r   <= late_bits;
    s2_wipe_i_r      <= wipe_i;
    s2_wipe_q_r      <= wipe_q;
  end

  // Weight the two chips around a boundary inside the step
  // Bit 0 of the chip pair is code[a] and bit 1 is code[a + 1], with 1 meaning -1.
  function automatic replica_t replica(cross_t crossing, logic [1:0] chips);
    logic     [WEIGHT_W-1:0] weight;
    replica_t                first;
    replica_t                second;
    weight = '0;
    if (crossing[CROSS_W-1]) begin
      weight = (crossing[CROSS_W-2:0] >= (CROSS_W - 1)'(REPLICA_SCALE))
               ? WEIGHT_W'(REPLICA_SCALE) : WEIGHT_W'(crossing[CROSS_W-2:0]);
    end
    first  = REPLICA_W'(REPLICA_SCALE) - REPLICA_W'(weight);
    second = REPLICA_W'(weight);
    return (chips[0] ? -first : first) + (chips[1] ? -second : second);
  endfunction

  // Register the replicas
  logic                  s3_valid_r;
  logic     [SLOT_W-1:0] s3_slot_r;
  logic                  s3_restart_r;
  logic                  s3_keep_r;
  logic                  s3_tag_bit_r;
  replica_t              s3_early_r;
  replica_t              s3_prompt_r;
  replica_t              s3_late_r;
  wipe_t                 s3_wipe_i_r;
  wipe_t                 s3_wipe_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_slot_r    <= s2_slot_r;
    s3_restart_r <= s2_restart_r;
    s3_keep_r    <= s2_keep_r;
    s3_tag_bit_r <= s2_tag_bit_r;
    s3_early_r   <= replica(s2_early_r, s2_early_bits_r);
    s3_prompt_r  <= replica(s2_prompt_r, s2_prompt_bits_r);
    s3_late_r    <= replica(s2_late_r, s2_late_bits_r);
    s3_wipe_i_r  <= s2_wipe_i_r;
    s3_wipe_q_r  <= s2_wipe_q_r;
  end

  // Multiply and accumulate
  logic                  s4_valid_r;
  logic     [SLOT_W-1:0] s4_slot_r;
  logic                  s4_restart_r;
  logic                  s4_keep_r;
  logic                  s4_tag_bit_r;
  product_t              s4_ie_r;
  product_t              s4_qe_r;
  product_t              s4_ip_r;
  product_t              s4_qp_r;
  product_t              s4_il_r;
  product_t              s4_ql_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_slot_r    <= s3_slot_r;
    s4_restart_r <= s3_restart_r;
    s4_keep_r    <= s3_keep_r;
    s4_tag_bit_r <= s3_tag_bit_r;
    s4_ie_r      <= s3_wipe_i_r * s3_early_r;
    s4_qe_r      <= s3_wipe_q_r * s3_early_r;
    s4_ip_r      <= s3_wipe_i_r * s3_prompt_r;
    s4_qp_r      <= s3_wipe_q_r * s3_prompt_r;
    s4_il_r      <= s3_wipe_i_r * s3_late_r;
    s4_ql_r      <= s3_wipe_q_r * s3_late_r;
  end

  sums_t [SLOTS_P-1:0] acc_r;
  sums_t               acc_base;
  sums_t               acc_sum;

  assign acc_base = s4_restart_r ? '0 : acc_r[s4_slot_r];

  always_comb begin
    acc_sum.ie = acc_base.ie + ACC_W'(s4_ie_r);
    acc_sum.qe = acc_base.qe + ACC_W'(s4_qe_r);
    acc_sum.ip = acc_base.ip + ACC_W'(s4_ip_r);
    acc_sum.qp = acc_base.qp + ACC_W'(s4_qp_r);
    acc_sum.il = acc_base.il + ACC_W'(s4_il_r);
    acc_sum.ql = acc_base.ql + ACC_W'(s4_ql_r);
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      acc_r[s4_slot_r] <= acc_sum;
    end
  end

  // Drop the sums of a run that ended while they were in the pipeline
  // Strobes are 5 cycles apart, so at most one idle can land between a visit and its stage 4, and
  // a running channel never takes a start. The tag then moved by one, which its lowest bit shows.
  logic s4_current_bit;

  assign s4_current_bit = i_state[s4_slot_r].tag[0];

  always_comb begin
    o_sums_write = '0;
    if (s4_valid_r && s4_keep_r && s4_tag_bit_r == s4_current_bit) begin
      o_sums_write[s4_slot_r] = 1'b1;
    end
  end

  assign o_sums = acc_sum;

`ifndef SYNTHESIS
`ifndef FORMAL
  // Assertions
  a_visit_slot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_visit |-> int'(i_slot) < SLOTS_P);

  a_no_dump_into_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active && dump |-> !i_mbox_pending[i_slot]);

  a_rate_flag_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active |-> rate_due_r == (rate.valid && rate.apply_index == i_index));

  a_align_flag_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active |-> align_ready_r == (align.valid && i_index >= align.apply_index));

  // Carry the whole tag beside the pipeline to check the one-bit test
  run_tag_t check_tag_r[4];

  always_ff @(posedge i_clk) begin
    check_tag_r[0] <= current.tag;
    for (int stage = 1; stage < 4; stage++) begin
      check_tag_r[stage] <= check_tag_r[stage-1];
    end
  end

  a_tag_bit_decides :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid_r && s4_keep_r
      |-> (s4_tag_bit_r == s4_current_bit) == (check_tag_r[3] == i_state[s4_slot_r].tag));
`endif
`endif

endmodule
