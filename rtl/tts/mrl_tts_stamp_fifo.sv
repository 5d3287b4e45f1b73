// Timestamp FIFO in RAM with a registered head

module mrl_tts_stamp_fifo
  import mrl_tts_pkg::*;
#(
    parameter int DEPTH   = TS_DEPTH,
    parameter int SOURCES = 3
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // one stamp a cycle
    input  logic                        i_push,
    input  tts_stamp_t                  i_entry,
    // stamps dropped before the FIFO
    input  logic       [   SOURCES-1:0] i_lost,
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
  localparam int ENTRY_W = $bits(tts_stamp_t);

  tts_stamp_t                  head_r;
  logic                        head_valid_r;
  logic                        fetch_r;
  logic       [ POINTER_W-1:0] write_r;
  logic       [ POINTER_W-1:0] read_r;
  logic       [TS_LEVEL_W-1:0] stored_r;
  logic       [TS_LEVEL_W-1:0] level_r;
  logic       [ TS_LOST_W-1:0] lost_r       [SOURCES];
  logic                        overflow_r;
  logic       [     SEC_W-1:0] hold_sec_r;
  logic       [      NS_W-1:0] hold_ns_r;

  logic                        accept;
  logic                        drop;
  logic                        take;
  logic                        bypass;
  logic                        store;
  logic                        fetch;
  logic       [   ENTRY_W-1:0] fetched;
  logic       [ TS_LOST_W-1:0] drops        [SOURCES];
  logic       [   TS_LOST_W:0] lost_sum     [SOURCES];

  // Accept against the level at the start of the cycle, so a pop in the same cycle does not make
  // room
  assign accept = i_push && level_r < TS_LEVEL_W'(DEPTH);
  assign drop   = i_push && !accept;
  assign take   = i_pop && level_r != '0;

  // Write into the head when nothing is stored or on its way, else into the RAM
  assign bypass = accept && stored_r == '0 && !fetch_r && (!head_valid_r || take);
  assign store  = accept && !bypass;

  // Fetch the next head when the head leaves or is empty
  assign fetch  = stored_r != '0 && !fetch_r && (!head_valid_r || take);

  mrl_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (store),
      .i_waddr(write_r),
      .i_wdata(i_entry),
      .i_re   (fetch),
      .i_raddr(read_r),
      .o_rdata(fetched)
  );

  // Move the pointers, the level and the head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r      <= '0;
      read_r       <= '0;
      stored_r     <= '0;
      level_r      <= '0;
      head_valid_r <= 1'b0;
      fetch_r      <= 1'b0;
    end else begin
      write_r  <= write_r + POINTER_W'(store);
      read_r   <= read_r + POINTER_W'(fetch);
      stored_r <= stored_r + TS_LEVEL_W'(store) - TS_LEVEL_W'(fetch);
      level_r  <= o_level_next;
      fetch_r  <= fetch;
      if (fetch_r || bypass) begin
        head_valid_r <= 1'b1;
      end else if (take) begin
        head_valid_r <= 1'b0;
      end
    end
  end

  assign o_level_next = level_r + TS_LEVEL_W'(accept) - TS_LEVEL_W'(take);

  always_ff @(posedge i_clk) begin
    if (fetch_r) begin
      head_r <= fetched;
    end else if (bypass) begin
      head_r <= i_entry;
    end
  end

  // Count the drops until cleared. A drop in the clearing cycle is kept.
  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      drops[i] = TS_LOST_W'(i_lost[i]) + TS_LOST_W'(drop && i_entry.source == tts_source_e'(i));
      lost_sum[i] = (TS_LOST_W + 1)'(lost_r[i]) + (TS_LOST_W + 1)'(drops[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= 1'b0;
      for (int i = 0; i < SOURCES; i++) begin
        lost_r[i] <= '0;
      end
    end else begin
      overflow_r <= (overflow_r && !i_clear) || o_dropped;
      for (int i = 0; i < SOURCES; i++) begin
        if (i_clear) begin
          lost_r[i] <= drops[i];
        end else if (lost_sum[i][TS_LOST_W]) begin
          lost_r[i] <= '1;
        end else begin
          lost_r[i] <= lost_sum[i][TS_LOST_W-1:0];
        end
      end
    end
  end

  // Copy the rest of the head on a pop, in the cycle that reads its first word, or clear the copy
  // when the FIFO is empty
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_sec_r <= '0;
      hold_ns_r  <= '0;
    end else if (i_pop) begin
      hold_sec_r <= take ? head_r.stamp.sec : '0;
      hold_ns_r  <= take ? head_r.stamp.ns : '0;
    end
  end

  assign o_head       = head_r;
  assign o_head_valid = level_r != '0;
  assign o_hold_sec   = hold_sec_r;
  assign o_hold_ns    = hold_ns_r;
  assign o_level      = level_r;
  assign o_overflow   = overflow_r;
  assign o_lost       = lost_r;
  assign o_written    = accept;
  assign o_dropped    = drop || |i_lost;

`ifndef SYNTHESIS
  // Reference queue. Entries move down on a pop and every push joins at the end, so its contents
  // are the FIFO's in order and the checks below compare the two. The shadow follows the RAM.
  tts_stamp_t                  model_r          [  DEPTH];
  logic       [TS_LEVEL_W-1:0] model_level_r;
  logic       [ TS_LOST_W-1:0] model_lost_r     [SOURCES];
  logic                        model_overflow_r;
  logic       [     SEC_W-1:0] model_hold_sec_r;
  logic       [      NS_W-1:0] model_hold_ns_r;
  tts_stamp_t                  model_next       [  DEPTH];
  logic       [TS_LEVEL_W-1:0] model_level_next;
  logic                        model_drop;
  tts_stamp_t                  shadow_r         [  DEPTH];
  tts_stamp_t                  stored_entry     [  DEPTH];
  logic       [     DEPTH-1:0] model_match;

  always_comb begin
    model_next       = model_r;
    model_level_next = model_level_r;
    model_drop       = 1'b0;
    if (i_pop && model_level_r != '0) begin
      for (int j = 0; j < DEPTH - 1; j++) begin
        model_next[j] = model_r[j+1];
      end
      model_level_next = model_level_r - 1'b1;
    end
    if (i_push && model_level_r != TS_LEVEL_W'(DEPTH)) begin
      model_next[POINTER_W'(model_level_next)] = i_entry;
      model_level_next = model_level_next + 1'b1;
    end else if (i_push) begin
      model_drop = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (store) begin
      shadow_r[write_r] <= i_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_level_r    <= '0;
      model_overflow_r <= 1'b0;
      model_hold_sec_r <= '0;
      model_hold_ns_r  <= '0;
      for (int i = 0; i < SOURCES; i++) begin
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
      if (model_drop || |i_lost) begin
        model_overflow_r <= 1'b1;
      end
      for (int i = 0; i < SOURCES; i++) begin
        if (i_clear) begin
          model_lost_r[i] <= drops[i];
        end else if (32'(model_lost_r[i]) + 32'(drops[i]) > 32'(2 ** TS_LOST_W - 1)) begin
          model_lost_r[i] <= '1;
        end else begin
          model_lost_r[i] <= model_lost_r[i] + drops[i];
        end
      end
    end
  end

  // The head, the fetched word and the stored entries below the level equal the queue's
  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      if (j == 0) begin
        stored_entry[j] = fetch_r ? tts_stamp_t'(fetched) : head_r;
      end else begin
        stored_entry[j] = shadow_r[read_r+POINTER_W'(j-1)];
      end
      model_match[j] = TS_LEVEL_W'(j) >= level_r || stored_entry[j] == model_r[j];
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
      assert (stored_r <= level_r);
      assert (POINTER_W'(write_r - read_r) == POINTER_W'(stored_r));
      assert (level_r == TS_LEVEL_W'(head_valid_r) + TS_LEVEL_W'(fetch_r) + stored_r);
      assert (!(head_valid_r && fetch_r));
      assert (!(head_valid_r == 1'b0 && fetch_r == 1'b0) || stored_r == '0);
      assert (level_r == model_level_r);
      assert (&model_match);
      assert (!fetch_r || fetched == ENTRY_W'(shadow_r[read_r-1'b1]));
      for (int j = 0; j < DEPTH; j++) begin
        assert (TS_LEVEL_W'(j) >= stored_r
            || u_ram.g_model.memory[read_r+POINTER_W'(j)] == ENTRY_W'(shadow_r[read_r+POINTER_W'(j)]));
      end
      assert (!(store && fetch && write_r == read_r));
      assert (!take || head_valid_r);
      assert (hold_sec_r == model_hold_sec_r && hold_ns_r == model_hold_ns_r);
      assert (overflow_r == model_overflow_r);
      for (int i = 0; i < SOURCES; i++) begin
        assert (lost_r[i] == model_lost_r[i]);
      end
      assert (drop == model_drop);
      assert (!drop || level_r == TS_LEVEL_W'(DEPTH));
    end
    if (formal_past_valid_r && $past(i_rst_n) && i_rst_n) begin
      assert (!$past(o_dropped) || overflow_r);
      assert (!$past(i_pop && level_r == '0) || (hold_sec_r == '0 && hold_ns_r == '0));
      assert ($past(i_pop) || (hold_sec_r == $past(hold_sec_r) && hold_ns_r == $past(hold_ns_r)));
    end
  end
`else
  // Pointers, head and level agree
  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= TS_LEVEL_W'(DEPTH));

  a_stored_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored_r <= level_r);

  a_level_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      POINTER_W'(write_r - read_r) == POINTER_W'(stored_r));

  a_level_parts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      level_r == TS_LEVEL_W'(head_valid_r) + TS_LEVEL_W'(fetch_r) + stored_r);

  a_head_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(head_valid_r && fetch_r));

  a_head_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !head_valid_r && !fetch_r |-> stored_r == '0);

  // Contents, order, level and loss counts equal the reference queue's
  a_model_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r == model_level_r);

  a_model_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &model_match);

  a_ram_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_r |-> fetched == ENTRY_W'(shadow_r[read_r-1'b1]));

  a_model_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_sec_r == model_hold_sec_r && hold_ns_r == model_hold_ns_r);

  a_model_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow_r == model_overflow_r);

  for (genvar i = 0; i < SOURCES; i++) begin : g_model_counts
    a_model_lost :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_r[i] == model_lost_r[i]);
  end

  a_model_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop == model_drop);

  // The RAM never reads the word it writes, which the macro leaves undefined
  a_ram_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(store && fetch && write_r == read_r));

  // A pop finds the head loaded. The register port leaves two cycles between pops.
  a_pop_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> head_valid_r);

  // Only a full FIFO drops, and a drop raises the sticky flag
  a_drop_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop |-> level_r == TS_LEVEL_W'(DEPTH));

  a_drop_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dropped |=> overflow_r);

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
