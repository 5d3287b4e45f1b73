// Forward transform feeder

module mrl_acq_feed
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  coherent_e                     i_coherent,
    // jobs from the sequencer
    input  logic                          i_job_valid,
    input  acq_tag_t                      i_job,
    output logic                          o_job_ready,
    // snapshot reads
    output logic                          o_snap_rd_en,
    output logic        [SNAP_ADDR_W-1:0] o_snap_rd_addr,
    input  logic        [           63:0] i_snap_rd_data,
    // forward engine input
    output logic                          o_valid,
    output logic                          o_first,
    output logic signed [     DATA_W-1:0] o_re,
    output logic signed [     DATA_W-1:0] o_im,
    output acq_tag_t                      o_tag,
    output logic                          o_in_transform,
    output logic                          o_idle
);

  localparam int LANES = SNAP_WORD_SAMPLES;
  localparam int HALF_LANES = LANES / 2;
  localparam int GROUPS = ACQ_POINTS / LANES;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int DEPTH = 4;
  localparam int DEPTH_W = $clog2(DEPTH);
  localparam int JOBS = 2;
  localparam int JOB_W = $clog2(JOBS);
  localparam int WIPED_W = 10;
  localparam int MAG_W = BB_W - 1;
  localparam int PRODUCT_W = MAG_W + WIPE_W - 1;
  localparam int PIPE = 3;

  typedef struct packed {
    logic                         code;
    logic                         first;
    logic                         last;
    logic [LANES-1:0][FOLD_W-1:0] points;
  } group_t;

  // Pending job and its phase step
  logic                                      pending_valid_r;
  logic        [            1:0]             pending_setup_r;
  acq_tag_t                                  pending_tag_r;
  logic        [    PHASE_W-1:0]             pending_step_r;

  // Active job in the reader
  logic                                      active_valid_r;
  logic                                      active_code_r;
  logic                                      active_replica_r;
  logic        [      PRN_W-1:0]             active_prn_r;
  logic        [    GROUP_W-1:0]             group_r;
  logic        [            3:0]             fold_r;
  logic        [SNAP_ADDR_W-1:0]             base_r;
  logic        [    PHASE_W-1:0]             step_r;
  logic        [    PHASE_W-1:0]             triple_step_r;
  logic        [    PHASE_W-1:0]             group_phase_r;
  logic        [    PHASE_W-1:0]             group_phase_next;
  logic        [    PHASE_W-1:0]             phase_r;

  // Tags of the jobs promoted and not yet started at the output
  acq_tag_t                                  job_tag_r           [      JOBS];
  logic        [      JOB_W-1:0]             job_write_ptr_r;
  logic        [      JOB_W-1:0]             job_read_ptr_r;
  logic        [        JOB_W:0]             job_count_r;
  logic                                      job_pop;

  logic        [            3:0]             folds;
  logic                                      reserve_ok;
  logic                                      read_fire;
  logic                                      code_fire;
  logic                                      last_fold;
  logic                                      last_group;
  logic                                      promote;
  logic        [      DEPTH_W:0]             reserved_r;
  logic                                      code_load_block;
  logic        [            1:0]             replica_r;
  logic                                      replica_ready;
  logic        [           63:0]             replica_word;
  logic        [           63:0]             replica_word_r      [         2];
  logic                                      code_queued_r;

  // Read pipeline
  logic        [       PIPE-1:0]             stage_valid_r;
  logic        [       PIPE-1:0]             stage_first_fold_r;
  logic        [       PIPE-1:0]             stage_last_fold_r;
  logic        [       PIPE-1:0]             stage_first_group_r;
  logic        [       PIPE-1:0]             stage_last_group_r;
  logic        [    PHASE_W-1:0]             phase_low_r;
  logic        [    PHASE_W-1:0]             phase_high_r;
  logic        [    PHASE_W-1:0]             lane_step           [HALF_LANES];
  logic        [           63:0]             word;
  logic        [            3:0]             lane_phase_r        [     LANES];
  logic signed [    WIPED_W-1:0]             wiped_i_r           [     LANES];
  logic signed [    WIPED_W-1:0]             wiped_q_r           [     LANES];
  logic signed [     FOLD_W-1:0]             fold_i_sum          [     LANES];
  logic signed [     FOLD_W-1:0]             fold_q_sum          [     LANES];

  // Group queue
  group_t                                    queue_i_r           [     DEPTH];
  logic        [      LANES-1:0][FOLD_W-1:0] queue_q_r           [     DEPTH];
  logic        [    DEPTH_W-1:0]             write_ptr_r;
  logic        [    DEPTH_W-1:0]             read_ptr_r;
  logic        [      DEPTH_W:0]             count_r;
  logic                                      push_cell;
  logic                                      push;
  logic                                      pop;
  logic                                      fold_write;
  group_t                                    write_i;
  logic        [      LANES-1:0][FOLD_W-1:0] write_q;
  logic        [      LANES-1:0][FOLD_W-1:0] tail_i;
  logic        [      LANES-1:0][FOLD_W-1:0] tail_q;
  group_t                                    head_i;
  logic        [      LANES-1:0][FOLD_W-1:0] head_q;

  // Emitter
  logic        [ACQ_INDEX_W-1:0]             emit_r;
  logic                                      emit_valid;
  logic                                      emit_last;
  logic                                      code_chip;
  logic                                      code_load;
  logic        [            2:0]             gain;

  assign folds = coherent_ms(i_coherent);
  assign gain = fold_gain(i_coherent);

  // Accept a job once the previous one has been set up
  assign o_job_ready = !pending_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_valid_r <= 1'b0;
      pending_setup_r <= '0;
    end else begin
      if (i_job_valid && o_job_ready) begin
        pending_valid_r <= 1'b1;
        pending_setup_r <= 2'd0;
      end else if (promote) begin
        pending_valid_r <= 1'b0;
      end else if (pending_valid_r && pending_setup_r != 2'd2) begin
        pending_setup_r <= pending_setup_r + 2'd1;
      end
    end
  end

  // Derive the per-sample phase step
  always_ff @(posedge i_clk) begin
    if (i_job_valid && o_job_ready) begin
      pending_tag_r <= i_job;
    end
    pending_step_r <= (PHASE_W'(pending_tag_r.frequency) <<< 10) - PHASE_W'(pending_tag_r.frequency);
  end

  // Promote the pending job when the reader is free
  assign promote = pending_valid_r && pending_setup_r == 2'd2 && !active_valid_r;

  // Reserve a queue entry for each group or code transform
  assign reserve_ok = reserved_r < (DEPTH_W + 1)'(DEPTH);
  assign code_fire = active_valid_r && active_code_r && reserve_ok && !code_load_block
      && stage_valid_r == '0;
  assign read_fire = active_valid_r && !active_code_r && (fold_r != 4'd0 || reserve_ok)
      && (!active_replica_r || replica_ready);
  assign last_fold = fold_r == folds - 4'd1;
  assign last_group = group_r == GROUP_W'(GROUPS - 1);

  // A code transform waits for the groups still in the read pipeline, and must not reload the
  // generator while another one is queued
  assign code_load_block = code_queued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else begin
      reserved_r <= reserved_r + (DEPTH_W + 1)'(code_fire || (read_fire && fold_r == 4'd0))
          - (DEPTH_W + 1)'(pop);
    end
  end

  // Walk the groups and folds of the active job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_valid_r <= 1'b0;
    end else if (promote) begin
      active_valid_r <= 1'b1;
    end else if (code_fire || (read_fire && last_fold && last_group)) begin
      active_valid_r <= 1'b0;
    end
  end

  // Reset the read position, so the snapshot address is known after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
      fold_r  <= '0;
      base_r  <= '0;
    end else if (promote) begin
      group_r <= '0;
      fold_r  <= '0;
      base_r  <= SNAP_ADDR_W'(pending_tag_r.block * folds) << GROUP_W;
    end else if (read_fire) begin
      if (last_fold) begin
        fold_r  <= '0;
        group_r <= group_r + GROUP_W'(1);
      end else begin
        fold_r <= fold_r + 4'd1;
      end
    end
  end

  // Step the phase of lane 0 by a fold within a group, and from the group start to the next one
  assign group_phase_next = group_phase_r + (step_r << 3);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_code_r    <= 1'b0;
      active_replica_r <= 1'b0;
    end else if (promote) begin
      active_code_r    <= pending_tag_r.code;
      active_replica_r <= pending_tag_r.replica;
    end
  end

  always_ff @(posedge i_clk) begin
    if (promote) begin
      active_prn_r  <= pending_tag_r.prn;
      step_r        <= pending_step_r;
      group_phase_r <= '0;
      phase_r       <= '0;
    end else if (read_fire) begin
      if (last_fold) begin
        group_phase_r <= group_phase_next;
        phase_r       <= group_phase_next;
      end else begin
        phase_r <= phase_r + (step_r << ACQ_LOG2_POINTS);
      end
    end
  end

  // Triple the step in the cycle after it is loaded, which is still before the first lane phases
  // of the job use it
  always_ff @(posedge i_clk) begin
    triple_step_r <= step_r + (step_r << 1);
  end

  // Keep the tag of each promoted job until its first point leaves
  always_ff @(posedge i_clk) begin
    if (promote) begin
      job_tag_r[job_write_ptr_r] <= pending_tag_r;
    end
  end

  assign job_pop = o_valid && o_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_write_ptr_r <= '0;
      job_read_ptr_r <= '0;
      job_count_r <= '0;
    end else begin
      job_write_ptr_r <= job_write_ptr_r + JOB_W'(promote);
      job_read_ptr_r <= job_read_ptr_r + JOB_W'(job_pop);
      job_count_r <= job_count_r + (JOB_W + 1)'(promote) - (JOB_W + 1)'(job_pop);
    end
  end

  assign o_tag = job_tag_r[job_read_ptr_r];

  assign o_snap_rd_en = read_fire && !active_replica_r;
  assign o_snap_rd_addr = base_r + (SNAP_ADDR_W'(fold_r) << GROUP_W) + SNAP_ADDR_W'(group_r);

  // Carry the group flags beside the read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[PIPE-2:0], read_fire};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_first_fold_r  <= {stage_first_fold_r[PIPE-2:0], fold_r == 4'd0};
    stage_last_fold_r   <= {stage_last_fold_r[PIPE-2:0], last_fold};
    stage_first_group_r <= {stage_first_group_r[PIPE-2:0], group_r == '0};
    stage_last_group_r  <= {stage_last_group_r[PIPE-2:0], last_group};
  end

  // Register the phases of lanes 0 and 4
  always_ff @(posedge i_clk) begin
    phase_low_r  <= phase_r;
    phase_high_r <= phase_r + (step_r << 2);
  end

  // Take the word two cycles after its read, where the front end presents it from a register
  assign word = replica_r[1] ? replica_word_r[1] : i_snap_rd_data;

  // Form the phase index of each lane from the lane 0 or lane 4 phase
  assign lane_step[0] = '0;
  assign lane_step[1] = step_r;
  assign lane_step[2] = step_r << 1;
  assign lane_step[3] = triple_step_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < HALF_LANES; lane++) begin
      lane_phase_r[lane] <= 4'((phase_low_r + lane_step[lane]) >> (PHASE_W - 4));
      lane_phase_r[lane+HALF_LANES] <= 4'((phase_high_r + lane_step[lane]) >> (PHASE_W - 4));
    end
  end

  // Wipe the carrier. A quarter turn of the phase turns the product by -j, so each sample is
  // split into sign and magnitude, turned by the upper two phase bits, and its magnitude is
  // multiplied by the first-quadrant entries. The samples never take the value -8.
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [     BB_W-1:0] sample_i;
      logic signed [     BB_W-1:0] sample_q;
      logic                        sign_i;
      logic                        sign_q;
      logic        [    MAG_W-1:0] magnitude_i;
      logic        [    MAG_W-1:0] magnitude_q;
      logic                        turned_sign_i;
      logic                        turned_sign_q;
      logic        [    MAG_W-1:0] turned_i;
      logic        [    MAG_W-1:0] turned_q;
      logic        [          1:0] quadrant;
      logic        [          1:0] octant;
      logic        [   WIPE_W-2:0] cos_value;
      logic        [   WIPE_W-2:0] sin_value;
      logic        [PRODUCT_W-1:0] i_cos;
      logic        [PRODUCT_W-1:0] i_sin;
      logic        [PRODUCT_W-1:0] q_cos;
      logic        [PRODUCT_W-1:0] q_sin;

      sample_i = snap_i(word, 3'(lane));
      sample_q = snap_q(word, 3'(lane));
      sign_i = sample_i[BB_W-1];
      sign_q = sample_q[BB_W-1];
      magnitude_i = MAG_W'(sign_i ? -sample_i : sample_i);
      magnitude_q = MAG_W'(sign_q ? -sample_q : sample_q);
      quadrant = lane_phase_r[lane][3:2];
      octant = lane_phase_r[lane][1:0];

      // Turn by the quadrant
      case (quadrant)
        2'd0: begin
          {turned_sign_i, turned_i} = {sign_i, magnitude_i};
          {turned_sign_q, turned_q} = {sign_q, magnitude_q};
        end
        2'd1: begin
          {turned_sign_i, turned_i} = {sign_q, magnitude_q};
          {turned_sign_q, turned_q} = {!sign_i, magnitude_i};
        end
        2'd2: begin
          {turned_sign_i, turned_i} = {!sign_i, magnitude_i};
          {turned_sign_q, turned_q} = {!sign_q, magnitude_q};
        end
        default: begin
          {turned_sign_i, turned_i} = {!sign_q, magnitude_q};
          {turned_sign_q, turned_q} = {sign_i, magnitude_i};
        end
      endcase

      // Multiply the magnitudes and add with their signs
      cos_value = (WIPE_W - 1)'(wipe_cos(4'(octant)));
      sin_value = (WIPE_W - 1)'(wipe_cos(4'(2'd3 - octant)));
      i_cos = PRODUCT_W'(turned_i) * PRODUCT_W'(cos_value);
      i_sin = PRODUCT_W'(turned_i) * PRODUCT_W'(sin_value);
      q_cos = PRODUCT_W'(turned_q) * PRODUCT_W'(cos_value);
      q_sin = PRODUCT_W'(turned_q) * PRODUCT_W'(sin_value);
      wiped_i_r[lane] <= (turned_sign_i ? -WIPED_W'(i_cos) : WIPED_W'(i_cos))
          + (turned_sign_q ? -WIPED_W'(q_sin) : WIPED_W'(q_sin));
      wiped_q_r[lane] <= (turned_sign_q ? -WIPED_W'(q_cos) : WIPED_W'(q_cos))
          - (turned_sign_i ? -WIPED_W'(i_sin) : WIPED_W'(i_sin));
    end
  end

  // Fold the coherent ms onto 2,048 points in the queue entry that the group has reserved, which
  // holds no finished group while the fold runs
  assign tail_i = queue_i_r[write_ptr_r].points;
  assign tail_q = queue_q_r[write_ptr_r];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      fold_i_sum[lane] = stage_first_fold_r[PIPE-1] ? FOLD_W'(wiped_i_r[lane])
          : tail_i[lane] + FOLD_W'(wiped_i_r[lane]);
      fold_q_sum[lane] = stage_first_fold_r[PIPE-1] ? FOLD_W'(wiped_q_r[lane])
          : tail_q[lane] + FOLD_W'(wiped_q_r[lane]);
    end
  end

  // Queue a group after its last fold, or a code transform
  assign fold_write = stage_valid_r[PIPE-1];
  assign push_cell = fold_write && stage_last_fold_r[PIPE-1];
  assign push = push_cell || code_fire;

  always_comb begin
    write_i = '0;
    write_q = '0;
    if (fold_write) begin
      write_i.first = stage_first_group_r[PIPE-1];
      write_i.last  = stage_last_group_r[PIPE-1];
      for (int lane = 0; lane < LANES; lane++) begin
        write_i.points[lane] = fold_i_sum[lane];
        write_q[lane] = fold_q_sum[lane];
      end
    end else begin
      write_i.code  = 1'b1;
      write_i.first = 1'b1;
      write_i.last  = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fold_write || code_fire) begin
      queue_i_r[write_ptr_r] <= write_i;
      queue_q_r[write_ptr_r] <= write_q;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      count_r <= '0;
    end else begin
      write_ptr_r <= write_ptr_r + DEPTH_W'(push);
      read_ptr_r <= read_ptr_r + DEPTH_W'(pop);
      count_r <= count_r + (DEPTH_W + 1)'(push) - (DEPTH_W + 1)'(pop);
    end
  end

  assign head_i = queue_i_r[read_ptr_r];
  assign head_q = queue_q_r[read_ptr_r];

  // Load the code generator when a code transform is queued
  assign code_load = code_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_queued_r <= 1'b0;
    end else if (code_fire) begin
      code_queued_r <= 1'b1;
    end else if (pop && head_i.code) begin
      code_queued_r <= 1'b0;
    end
  end

  // Replica source in place of the snapshot, the same group for every fold
  mrl_acq_replica_gen u_replica_gen (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (promote),
      .i_seed (g2_seed(pending_tag_r.partner)),
      .i_seek (pending_tag_r.seek),
      .i_step (read_fire && last_fold && active_replica_r),
      .o_ready(replica_ready),
      .o_word (replica_word)
  );

  // Delay the replica word as far as a snapshot word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replica_r <= '0;
    end else begin
      replica_r <= {replica_r[0], read_fire && active_replica_r};
    end
  end

  always_ff @(posedge i_clk) begin
    replica_word_r[0] <= replica_word;
    replica_word_r[1] <= replica_word_r[0];
  end

  mrl_acq_code_gen u_code_gen (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (code_load),
      .i_seed (g2_seed(active_prn_r)),
      .i_step (emit_valid && head_i.code),
      .o_chip (code_chip)
  );

  // Emit one point per cycle from the queue head
  assign emit_valid = count_r != '0;
  assign emit_last = head_i.code ? emit_r == ACQ_INDEX_W'(ACQ_POINTS - 1) : emit_r[2:0] == 3'd7;
  assign pop = emit_valid && emit_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_r <= '0;
    end else if (pop) begin
      emit_r <= '0;
    end else if (emit_valid) begin
      emit_r <= emit_r + ACQ_INDEX_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_first <= 1'b0;
      o_in_transform <= 1'b0;
    end else begin
      o_valid <= emit_valid;
      o_first <= emit_valid && head_i.first && emit_r == '0;
      if (emit_valid && head_i.first && emit_r == '0) begin
        o_in_transform <= 1'b1;
      end else if (pop && head_i.last) begin
        o_in_transform <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_i.code) begin
      o_re <= code_chip ? -DATA_W'(CODE_AMPLITUDE) : DATA_W'(CODE_AMPLITUDE);
      o_im <= '0;
    end else begin
      o_re <= DATA_W'($signed(head_i.points[emit_r[2:0]])) <<< gain;
      o_im <= DATA_W'($signed(head_q[emit_r[2:0]])) <<< gain;
    end
  end

  assign o_idle = !pending_valid_r && !active_valid_r && stage_valid_r == '0 && count_r == '0;

`ifndef SYNTHESIS
  // Queue never overflows the reservations
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= reserved_r);

  a_fold_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fold_write |-> count_r < (DEPTH_W + 1)'(DEPTH));

  a_code_not_folding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) code_fire |-> !fold_write);

  a_reserved_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserved_r <= (DEPTH_W + 1)'(DEPTH));

  a_job_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      promote |-> job_count_r < (JOB_W + 1)'(JOBS) || job_pop);

  a_job_tag_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_pop |-> job_count_r != '0);

  a_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_snap_rd_en |-> 32'(o_snap_rd_addr) < SNAP_WORDS);

  // The magnitude split of the wipe has no room for -8
  for (genvar lane = 0; lane < LANES; lane++) begin : g_sample_range
    a_sample_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_valid_r[1] |-> snap_i(
        word, 3'(lane)
    ) != -4'sd8 && snap_q(
        word, 3'(lane)
    ) != -4'sd8);
  end
`endif

endmodule
