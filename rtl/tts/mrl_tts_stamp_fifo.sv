// Timestamp FIFO with whole-entry pop

module mrl_tts_stamp_fifo
  import mrl_tts_pkg::*;
#(
    parameter int DEPTH   = TS_DEPTH,
    parameter int SOURCES = 3
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // stamps, written in source order
    input  logic       [   SOURCES-1:0] i_push,
    input  logic       [   SOURCES-1:0] i_fine,
    input  tts_time_t                   i_stamp     [SOURCES],
    // register side
    input  logic                        i_pop,
    input  logic                        i_clear,
    output tts_stamp_t                  o_head,
    output logic                        o_head_valid,
    output logic       [     SEC_W-1:0] o_hold_sec,
    output logic       [      NS_W-1:0] o_hold_ns,
    output logic       [TS_LEVEL_W-1:0] o_level,
    output logic       [TS_LEVEL_W-1:0] o_level_next,
    output logic                        o_overflow,
    output logic       [ TS_LOST_W-1:0] o_lost      [SOURCES],
    output logic                        o_written,
    output logic                        o_dropped
);

  localparam int POINTER_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(SOURCES + 1);

  tts_stamp_t                  entry_r    [  DEPTH];
  logic       [ POINTER_W-1:0] write_r;
  logic       [ POINTER_W-1:0] read_r;
  logic       [TS_LEVEL_W-1:0] level_r;
  logic       [  TS_SEQ_W-1:0] seq_r      [SOURCES];
  logic       [ TS_LOST_W-1:0] lost_r     [SOURCES];
  logic                        overflow_r;
  logic       [     SEC_W-1:0] hold_sec_r;
  logic       [      NS_W-1:0] hold_ns_r;

  logic       [   SOURCES-1:0] accept;
  logic       [   SOURCES-1:0] drop;
  logic       [ POINTER_W-1:0] slot       [SOURCES];
  tts_stamp_t                  incoming   [SOURCES];
  logic       [   COUNT_W-1:0] accepted;
  logic                        take;

  // Give each push the next free slot, in source order. A push sees the level at the start of the
  // cycle, so a pop in the same cycle does not make room for it.
  always_comb begin
    accepted = '0;
    for (int i = 0; i < SOURCES; i++) begin
      slot[i] = write_r + POINTER_W'(accepted);
      accept[i] = i_push[i] && TS_LEVEL_W'(level_r) + TS_LEVEL_W'(accepted) < TS_LEVEL_W'(DEPTH);
      drop[i] = i_push[i] && !accept[i];
      incoming[i].source = tts_source_e'(i);
      incoming[i].fine = i_fine[i];
      incoming[i].seq = seq_r[i];
      incoming[i].stamp = i_stamp[i];
      accepted = accepted + COUNT_W'(accept[i]);
    end
  end

  assign take = i_pop && level_r != '0;

  // Write the accepted entries
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SOURCES; i++) begin
      if (accept[i]) begin
        entry_r[slot[i]] <= incoming[i];
      end
    end
  end

  // Move the pointers and the level
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= '0;
      read_r  <= '0;
      level_r <= '0;
    end else begin
      write_r <= write_r + POINTER_W'(accepted);
      read_r  <= read_r + POINTER_W'(take);
      level_r <= o_level_next;
    end
  end

  assign o_level_next = level_r + TS_LEVEL_W'(accepted) - TS_LEVEL_W'(take);

  // Number every push of a source, and count the drops until cleared. A drop in the clearing
  // cycle is kept.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= 1'b0;
      for (int i = 0; i < SOURCES; i++) begin
        seq_r[i]  <= '0;
        lost_r[i] <= '0;
      end
    end else begin
      overflow_r <= (overflow_r && !i_clear) || |drop;
      for (int i = 0; i < SOURCES; i++) begin
        if (i_push[i]) begin
          seq_r[i] <= seq_r[i] + 1'b1;
        end
        if (i_clear) begin
          lost_r[i] <= TS_LOST_W'(drop[i]);
        end else if (drop[i] && lost_r[i] != '1) begin
          lost_r[i] <= lost_r[i] + 1'b1;
        end
      end
    end
  end

  // Copy the rest of the oldest entry on a pop, in the cycle that reads its first word, or clear
  // the copy when the FIFO is empty
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_sec_r <= '0;
      hold_ns_r  <= '0;
    end else if (i_pop) begin
      hold_sec_r <= take ? entry_r[read_r].stamp.sec : '0;
      hold_ns_r  <= take ? entry_r[read_r].stamp.ns : '0;
    end
  end

  assign o_head       = entry_r[read_r];
  assign o_head_valid = level_r != '0;
  assign o_hold_sec   = hold_sec_r;
  assign o_hold_ns    = hold_ns_r;
  assign o_level      = level_r;
  assign o_overflow   = overflow_r;
  assign o_lost       = lost_r;
  assign o_written    = |accept;
  assign o_dropped    = |drop;

`ifndef SYNTHESIS
  // Reference queue. Entries move down on a pop and every push joins at the end, so its contents
  // are the FIFO's in order and the checks below compare the two.
  tts_stamp_t                  model_r          [  DEPTH];
  logic       [TS_LEVEL_W-1:0] model_level_r;
  logic       [  TS_SEQ_W-1:0] model_seq_r      [SOURCES];
  logic       [ TS_LOST_W-1:0] model_lost_r     [SOURCES];
  logic                        model_overflow_r;
  logic       [     SEC_W-1:0] model_hold_sec_r;
  logic       [      NS_W-1:0] model_hold_ns_r;
  tts_stamp_t                  model_next       [  DEPTH];
  logic       [TS_LEVEL_W-1:0] model_level_next;
  logic       [TS_LEVEL_W-1:0] model_room;
  logic       [   SOURCES-1:0] model_drop;
  logic       [     DEPTH-1:0] model_match;

  always_comb begin
    model_next       = model_r;
    model_level_next = model_level_r;
    model_drop       = '0;
    if (i_pop && model_level_r != '0) begin
      for (int j = 0; j < DEPTH - 1; j++) begin
        model_next[j] = model_r[j+1];
      end
      model_level_next = model_level_r - 1'b1;
    end
    model_room = TS_LEVEL_W'(DEPTH) - model_level_r;
    for (int i = 0; i < SOURCES; i++) begin
      if (i_push[i] && model_room != '0) begin
        model_next[POINTER_W'(model_level_next)].source = tts_source_e'(i);
        model_next[POINTER_W'(model_level_next)].fine   = i_fine[i];
        model_next[POINTER_W'(model_level_next)].seq    = model_seq_r[i];
        model_next[POINTER_W'(model_level_next)].stamp  = i_stamp[i];
        model_level_next                                = model_level_next + 1'b1;
        model_room                                      = model_room - 1'b1;
      end else if (i_push[i]) begin
        model_drop[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_level_r    <= '0;
      model_overflow_r <= 1'b0;
      model_hold_sec_r <= '0;
      model_hold_ns_r <= '0;
      for (int i = 0; i < SOURCES; i++) begin
        model_seq_r[i]  <= '0;
        model_lost_r[i] <= '0;
      end
    end else begin
      model_r       <= model_next;
      model_level_r <= model_level_next;
      if (i_pop) begin
        model_hold_sec_r <= model_level_r != '0 ? model_r[0].stamp.sec : '0;
        model_hold_ns_r  <= model_level_r != '0 ? model_r[0].stamp.ns : '0;
      end
      if (i_clear) begin
        model_overflow_r <= 1'b0;
      end
      if (|model_drop) begin
        model_overflow_r <= 1'b1;
      end
      for (int i = 0; i < SOURCES; i++) begin
        model_seq_r[i] <= model_seq_r[i] + TS_SEQ_W'(i_push[i]);
        if (i_clear) begin
          model_lost_r[i] <= TS_LOST_W'(model_drop[i]);
        end else if (model_drop[i] && model_lost_r[i] != '1) begin
          model_lost_r[i] <= model_lost_r[i] + 1'b1;
        end
      end
    end
  end

  // Stored entries below the level equal the queue's, entry by entry
  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      model_match[j] = TS_LEVEL_W'(j) >= level_r || entry_r[read_r+POINTER_W'(j)] == model_r[j];
    end
  end

`ifdef FORMAL
  logic formal_past_valid_r = 1'b0;

  always @(posedge i_clk) begin
    formal_past_valid_r <= 1'b1;
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (level_r <= TS_LEVEL_W'(DEPTH));
      assert (POINTER_W'(write_r - read_r) == POINTER_W'(level_r));
      assert (level_r == model_level_r);
      assert (&model_match);
      assert (hold_sec_r == model_hold_sec_r && hold_ns_r == model_hold_ns_r);
      assert (overflow_r == model_overflow_r);
      for (int i = 0; i < SOURCES; i++) begin
        assert (seq_r[i] == model_seq_r[i] && lost_r[i] == model_lost_r[i]);
      end
      assert (drop == model_drop);
      assert (!(|drop) || level_r + TS_LEVEL_W'(accepted) == TS_LEVEL_W'(DEPTH));
    end
    if (formal_past_valid_r && $past(i_rst_n) && i_rst_n) begin
      assert (!$past(|drop) || overflow_r);
      assert (!$past(i_pop && level_r == '0) || (hold_sec_r == '0 && hold_ns_r == '0));
      assert ($past(i_pop) || (hold_sec_r == $past(hold_sec_r) && hold_ns_r == $past(hold_ns_r)));
    end
  end
`else
  // Pointers and level agree
  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= TS_LEVEL_W'(DEPTH));

  a_level_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      POINTER_W'(write_r - read_r) == POINTER_W'(level_r));

  // Contents, order, level, numbering and loss counts equal the reference queue's
  a_model_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r == model_level_r);

  a_model_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &model_match);

  a_model_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_sec_r == model_hold_sec_r && hold_ns_r == model_hold_ns_r);

  a_model_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow_r == model_overflow_r);

  for (genvar i = 0; i < SOURCES; i++) begin : g_model_counts
    a_model_counts :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        seq_r[i] == model_seq_r[i] && lost_r[i] == model_lost_r[i]);
  end

  a_model_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop == model_drop);

  // Only a full FIFO drops, and a drop raises the sticky flag
  a_drop_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |drop |-> level_r + TS_LEVEL_W'(accepted) == TS_LEVEL_W'(DEPTH));

  a_drop_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |drop |=> overflow_r);

  // A pop of an empty FIFO returns a clear copy, and the copy changes only on a pop
  a_empty_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop && level_r == '0 |=> hold_sec_r == '0 && hold_ns_r == '0);

  a_hold_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop |=> $stable(
      hold_sec_r
  ) && $stable(
      hold_ns_r
  ));
`endif
`endif

endmodule
