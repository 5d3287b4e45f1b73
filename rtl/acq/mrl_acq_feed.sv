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
  localparam int GROUPS = ACQ_POINTS / LANES;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int DEPTH = 4;
  localparam int DEPTH_W = $clog2(DEPTH);
  localparam int WIPED_W = 11;
  localparam int PIPE = 3;

  typedef struct packed {
    logic                         code;
    logic                         first;
    logic                         last;
    acq_tag_t                     tag;
    logic [LANES-1:0][FOLD_W-1:0] points;
  } group_t;

  // Pending job and its phase steps
  logic                                       pending_valid_r;
  logic        [            1:0]              pending_setup_r;
  acq_tag_t                                   pending_tag_r;
  logic        [    PHASE_W-1:0]              pending_step_r;
  logic        [      LANES-1:0][PHASE_W-1:0] pending_lane_r;

  // Active job in the reader
  logic                                       active_valid_r;
  acq_tag_t                                   active_tag_r;
  logic        [    GROUP_W-1:0]              group_r;
  logic        [            3:0]              fold_r;
  logic        [SNAP_ADDR_W-1:0]              base_r;
  logic        [    PHASE_W-1:0]              group_step_r;
  logic        [    PHASE_W-1:0]              fold_step_r;
  logic        [    PHASE_W-1:0]              group_phase_r;
  logic        [    PHASE_W-1:0]              fold_phase_r;
  logic        [      LANES-1:0][PHASE_W-1:0] lane_offset_r;

  logic        [            3:0]              folds;
  logic                                       reserve_ok;
  logic                                       read_fire;
  logic                                       code_fire;
  logic                                       last_fold;
  logic                                       last_group;
  logic                                       promote;
  logic        [      DEPTH_W:0]              reserved_r;
  logic                                       code_load_block;
  logic        [            1:0]              replica_r;
  logic                                       replica_ready;
  logic        [           63:0]              replica_word;
  logic        [           63:0]              replica_word_r      [    2];
  logic                                       code_queued_r;

  // Read pipeline
  logic        [       PIPE-1:0]              stage_valid_r;
  logic        [       PIPE-1:0]              stage_first_fold_r;
  logic        [       PIPE-1:0]              stage_last_fold_r;
  logic        [       PIPE-1:0]              stage_first_group_r;
  logic        [       PIPE-1:0]              stage_last_group_r;
  acq_tag_t                                   stage_tag_r         [ PIPE];
  logic        [    PHASE_W-1:0]              phase_base_r;
  logic        [           63:0]              word;
  logic        [            3:0]              lane_phase_r        [LANES];
  logic signed [    WIPED_W-1:0]              wiped_i_r           [LANES];
  logic signed [    WIPED_W-1:0]              wiped_q_r           [LANES];
  logic signed [     FOLD_W-1:0]              fold_i_r            [LANES];
  logic signed [     FOLD_W-1:0]              fold_q_r            [LANES];
  logic signed [     FOLD_W-1:0]              fold_i_sum          [LANES];
  logic signed [     FOLD_W-1:0]              fold_q_sum          [LANES];

  // Group queue
  group_t                                     queue_i_r           [DEPTH];
  logic        [      LANES-1:0][ FOLD_W-1:0] queue_q_r           [DEPTH];
  logic        [    DEPTH_W-1:0]              write_ptr_r;
  logic        [    DEPTH_W-1:0]              read_ptr_r;
  logic        [      DEPTH_W:0]              count_r;
  logic                                       push_cell;
  logic                                       push;
  logic                                       pop;
  group_t                                     push_i;
  logic        [      LANES-1:0][ FOLD_W-1:0] push_q;
  group_t                                     head_i;
  logic        [      LANES-1:0][ FOLD_W-1:0] head_q;

  // Emitter
  logic        [ACQ_INDEX_W-1:0]              emit_r;
  logic                                       emit_valid;
  logic                                       emit_last;
  logic                                       code_chip;
  logic                                       code_load;
  logic        [            2:0]              gain;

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

  // Derive the per-sample phase step and the lane offsets
  always_ff @(posedge i_clk) begin
    if (i_job_valid && o_job_ready) begin
      pending_tag_r <= i_job;
    end
    pending_step_r <= (PHASE_W'(pending_tag_r.frequency) <<< 10) - PHASE_W'(pending_tag_r.frequency);
    for (int lane = 0; lane < LANES; lane++) begin
      pending_lane_r[lane] <= PHASE_W'(lane) * pending_step_r;
    end
  end

  // Promote the pending job when the reader is free
  assign promote = pending_valid_r && pending_setup_r == 2'd2 && !active_valid_r;

  // Reserve a queue entry for each group or code transform
  assign reserve_ok = reserved_r < (DEPTH_W + 1)'(DEPTH);
  assign code_fire = active_valid_r && active_tag_r.code && reserve_ok && !code_load_block
      && stage_valid_r == '0;
  assign read_fire = active_valid_r && !active_tag_r.code && (fold_r != 4'd0 || reserve_ok)
      && (!active_tag_r.replica || replica_ready);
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

  always_ff @(posedge i_clk) begin
    if (promote) begin
      active_tag_r  <= pending_tag_r;
      group_step_r  <= pending_step_r << 3;
      fold_step_r   <= pending_step_r << ACQ_LOG2_POINTS;
      group_phase_r <= '0;
      fold_phase_r  <= '0;
      lane_offset_r <= pending_lane_r;
    end else if (read_fire) begin
      if (last_fold) begin
        fold_phase_r  <= '0;
        group_phase_r <= group_phase_r + group_step_r;
      end else begin
        fold_phase_r <= fold_phase_r + fold_step_r;
      end
    end
  end

  assign o_snap_rd_en   = read_fire && !active_tag_r.replica;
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
    stage_first_fold_r <= {stage_first_fold_r[PIPE-2:0], fold_r == 4'd0};
    stage_last_fold_r <= {stage_last_fold_r[PIPE-2:0], last_fold};
    stage_first_group_r <= {stage_first_group_r[PIPE-2:0], group_r == '0};
    stage_last_group_r <= {stage_last_group_r[PIPE-2:0], last_group};
    stage_tag_r[0] <= active_tag_r;
    for (int stage = 1; stage < PIPE; stage++) begin
      stage_tag_r[stage] <= stage_tag_r[stage-1];
    end
  end

  // Register the phase of lane 0
  always_ff @(posedge i_clk) begin
    phase_base_r <= group_phase_r + fold_phase_r;
  end

  // Take the word two cycles after its read, where the front end presents it from a register
  assign word = replica_r[1] ? replica_word_r[1] : i_snap_rd_data;

  // Form the phase index of each lane
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_phase_r[lane] <= 4'((phase_base_r + lane_offset_r[lane]) >> (PHASE_W - 4));
    end
  end

  // Wipe the carrier, products of 4 by 6 bits
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      wiped_i_r[lane] <= WIPED_W'(snap_i(
          word, 3'(lane)
      ) * wipe_cos(
          lane_phase_r[lane]
      )) + WIPED_W'(snap_q(
          word, 3'(lane)
      ) * wipe_sin(
          lane_phase_r[lane]
      ));
      wiped_q_r[lane] <= WIPED_W'(snap_q(
          word, 3'(lane)
      ) * wipe_cos(
          lane_phase_r[lane]
      )) - WIPED_W'(snap_i(
          word, 3'(lane)
      ) * wipe_sin(
          lane_phase_r[lane]
      ));
    end
  end

  // Fold the coherent ms onto 2,048 points
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      fold_i_sum[lane] = stage_first_fold_r[PIPE-1] ? FOLD_W'(wiped_i_r[lane])
          : fold_i_r[lane] + FOLD_W'(wiped_i_r[lane]);
      fold_q_sum[lane] = stage_first_fold_r[PIPE-1] ? FOLD_W'(wiped_q_r[lane])
          : fold_q_r[lane] + FOLD_W'(wiped_q_r[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid_r[PIPE-1]) begin
      fold_i_r <= fold_i_sum;
      fold_q_r <= fold_q_sum;
    end
  end

  // Queue entries for finished groups and code transforms
  assign push_cell = stage_valid_r[PIPE-1] && stage_last_fold_r[PIPE-1];
  assign push = push_cell || code_fire;

  always_comb begin
    push_i = '0;
    push_q = '0;
    if (push_cell) begin
      push_i.first = stage_first_group_r[PIPE-1];
      push_i.last  = stage_last_group_r[PIPE-1];
      push_i.tag   = stage_tag_r[PIPE-1];
      for (int lane = 0; lane < LANES; lane++) begin
        push_i.points[lane] = fold_i_sum[lane];
        push_q[lane] = fold_q_sum[lane];
      end
    end else begin
      push_i.code  = 1'b1;
      push_i.first = 1'b1;
      push_i.last  = 1'b1;
      push_i.tag   = active_tag_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_i_r[write_ptr_r] <= push_i;
      queue_q_r[write_ptr_r] <= push_q;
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
      .i_step (read_fire && last_fold && active_tag_r.replica),
      .o_ready(replica_ready),
      .o_word (replica_word)
  );

  // Delay the replica word as far as a snapshot word
  always_ff @(posedge i_clk) begin
    replica_r <= {replica_r[0], read_fire && active_tag_r.replica};
    replica_word_r[0] <= replica_word;
    replica_word_r[1] <= replica_word_r[0];
  end

  mrl_acq_code_gen u_code_gen (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (code_load),
      .i_seed (g2_seed(active_tag_r.prn)),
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
    o_tag <= head_i.tag;
  end

  assign o_idle = !pending_valid_r && !active_valid_r && stage_valid_r == '0 && count_r == '0;

`ifndef SYNTHESIS
  // Queue never overflows the reservations
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= reserved_r);

  a_reserved_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserved_r <= (DEPTH_W + 1)'(DEPTH));

  a_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_snap_rd_en |-> 32'(o_snap_rd_addr) < SNAP_WORDS);
`endif

endmodule
