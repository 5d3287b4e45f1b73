// Snapshot capture and ownership

module mrl_fe_snap_ctrl
  import mrl_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_bb_valid,
    input  sample_index_t        i_bb_index,
    input  logic                 i_snap_capture,
    input  sample_index_t        i_snap_start_index,
    input  logic          [ 3:0] i_snap_ms,
    input  logic                 i_snap_cancel,
    output logic                 o_snap_refused,
    output logic                 o_snap_busy,
    output logic                 o_snap_done,
    input  logic                 i_snap_read_lock,
    output logic                 o_snap_read_granted,
    input  logic                 i_snap_rd_en,
    input  logic          [11:0] i_snap_rd_addr,
    output logic                 o_resample_valid,
    output logic                 o_resample_first,
    input  logic                 i_resampled_valid,
    input  bb_sample_t           i_resampled,
    output logic                 o_ram_en,
    output logic                 o_ram_we,
    output logic          [11:0] o_ram_addr,
    output logic          [63:0] o_ram_wdata
);

  localparam int WORD_ADDR_W = 12;
  localparam int SAMPLES_PER_WORD = 8;
  localparam int SLOT_W = $clog2(SAMPLES_PER_WORD);
  localparam int WORDS_PER_MS_W = 8;
  localparam int SNAP_MS_MAX = 10;
  localparam int SNAP_WORDS = 2560;
  localparam int SAMPLE_W = 2 * BB_W;

  typedef enum logic [1:0] {
    SNAP_IDLE    = 2'd0,
    SNAP_ARMED   = 2'd1,
    SNAP_RUNNING = 2'd2,
    SNAP_CLOSING = 2'd3
  } snap_state_e;

  snap_state_e                                       state_r;
  snap_state_e                                       state_nxt;
  sample_index_t                                     start_r;
  sample_index_t                                     next_index_r;
  logic          [                  WORD_ADDR_W-1:0] last_word_r;
  logic          [                  WORD_ADDR_W-1:0] word_addr_r;
  logic          [                       SLOT_W-1:0] slot_r;
  logic          [(SAMPLES_PER_WORD-1)*SAMPLE_W-1:0] word_r;
  logic                                              write_r;
  logic          [                  WORD_ADDR_W-1:0] write_addr_r;
  logic          [                             63:0] write_data_r;
  logic                                              granted_r;
  logic                                              refused_r;
  logic                                              ms_valid;
  logic                                              start_late;
  logic                                              accept;
  logic                                              start_now;
  logic                                              cancel;
  logic                                              take_sample;
  logic                                              word_full;
  logic                                              last_word;

  // Judge the request against the next sample still to come
  assign ms_valid = (i_snap_ms != '0) && (i_snap_ms <= 4'(SNAP_MS_MAX));
  assign start_late = i_bb_valid ? (i_snap_start_index <= i_bb_index)
                                 : (i_snap_start_index < next_index_r);
  assign accept = i_snap_capture && (state_r == SNAP_IDLE) && !granted_r && !i_snap_read_lock
      && ms_valid && !start_late;

  // Start on the named sample unless the capture is cancelled in that cycle
  assign cancel = (state_r == SNAP_ARMED) && i_snap_cancel;
  assign start_now = (state_r == SNAP_ARMED) && !i_snap_cancel && i_bb_valid && (i_bb_index == start_r);
  assign o_resample_valid = i_bb_valid && (start_now || (state_r == SNAP_RUNNING));
  assign o_resample_first = start_now;

  // Pack eight resampled outputs a word
  assign take_sample = (state_r == SNAP_RUNNING) && i_resampled_valid;
  assign word_full = take_sample && (slot_r == SLOT_W'(SAMPLES_PER_WORD - 1));
  assign last_word = word_full && (word_addr_r == last_word_r);

  // Step the capture state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      SNAP_IDLE: begin
        if (accept) begin
          state_nxt = SNAP_ARMED;
        end
      end
      SNAP_ARMED: begin
        if (cancel) begin
          state_nxt = SNAP_IDLE;
        end else if (start_now) begin
          state_nxt = SNAP_RUNNING;
        end
      end
      SNAP_RUNNING: begin
        if (last_word) begin
          state_nxt = SNAP_CLOSING;
        end
      end
      default: begin
        state_nxt = SNAP_IDLE;
      end
    endcase
  end

  // Track the capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= SNAP_IDLE;
      start_r      <= '0;
      next_index_r <= '0;
      last_word_r  <= '0;
      refused_r    <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      refused_r <= i_snap_capture && !accept;
      if (i_bb_valid) begin
        next_index_r <= i_bb_index + 1'b1;
      end
      if (accept) begin
        start_r     <= i_snap_start_index;
        last_word_r <= {i_snap_ms - 4'd1, {WORDS_PER_MS_W{1'b1}}};
      end
    end
  end

  // Assemble and write words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_addr_r  <= '0;
      slot_r       <= '0;
      word_r       <= '0;
      write_r      <= 1'b0;
      write_addr_r <= '0;
      write_data_r <= '0;
    end else begin
      write_r <= word_full;
      if (start_now) begin
        word_addr_r <= '0;
        slot_r      <= '0;
      end else if (take_sample) begin
        slot_r <= slot_r + 1'b1;
        word_r <= {i_resampled, word_r[(SAMPLES_PER_WORD-1)*SAMPLE_W-1:SAMPLE_W]};
        if (word_full) begin
          write_addr_r <= word_addr_r;
          write_data_r <= {i_resampled, word_r};
          word_addr_r  <= word_addr_r + 1'b1;
        end
      end
    end
  end

  // Hand the RAM to the reader only between captures
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_r <= 1'b0;
    end else begin
      granted_r <= i_snap_read_lock && (granted_r || (state_r == SNAP_IDLE));
    end
  end

  // Share the RAM port
  assign o_ram_en = write_r || (granted_r && i_snap_rd_en);
  assign o_ram_we = write_r;
  assign o_ram_addr = write_r ? write_addr_r : i_snap_rd_addr;
  assign o_ram_wdata = write_data_r;

  assign o_snap_refused = refused_r;
  assign o_snap_busy = state_r != SNAP_IDLE;
  assign o_snap_done = state_r == SNAP_CLOSING;
  assign o_snap_read_granted = granted_r;

`ifdef FORMAL
  logic formal_past_valid = 1'b0;

  always @(posedge i_clk) begin
    formal_past_valid <= 1'b1;
  end

  // Start from reset
  always @(posedge i_clk) begin
    if (!formal_past_valid) begin
      assume (!i_rst_n);
    end
  end

  // Prove exclusive ownership
  always @(posedge i_clk) begin
    if (formal_past_valid) begin
      assert (last_word_r < WORD_ADDR_W'(SNAP_WORDS));
      assert (state_r != SNAP_RUNNING || word_addr_r <= last_word_r);
      assert (!write_r || write_addr_r <= last_word_r);
      assert (!(o_snap_busy && o_snap_read_granted));
      assert (!o_ram_we || (state_r == SNAP_RUNNING || state_r == SNAP_CLOSING));
      assert (!o_ram_we || !o_snap_read_granted);
      assert (!(o_ram_en && !o_ram_we) || o_snap_read_granted);
      assert (!o_ram_we || (o_ram_addr < WORD_ADDR_W'(SNAP_WORDS)));
      assert (!o_snap_done || o_ram_we);
      assert (!o_snap_read_granted || $past(i_snap_read_lock));
      assert (!(o_snap_busy && !$past(
          o_snap_busy
      ) && $past(
          i_rst_n
      )) || (!$past(
          i_snap_read_lock
      ) && !$past(
          o_snap_read_granted
      )));
    end
  end

  // Reach a write, a granted read and a refusal
  always @(posedge i_clk) begin
    if (formal_past_valid && i_rst_n) begin
      cover (o_ram_we);
      cover (o_ram_en && !o_ram_we);
      cover (o_snap_refused && !$past(o_snap_busy));
      cover (cancel);
    end
  end
`else
`ifndef SYNTHESIS
  // Writer and reader never share the RAM
  a_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_snap_busy && o_snap_read_granted))
  else $error("mrl_fe_snap_ctrl: capture and read grant at once");

  a_write_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ram_we |-> (state_r == SNAP_RUNNING || state_r == SNAP_CLOSING))
  else $error("mrl_fe_snap_ctrl: RAM written outside a capture");

  a_write_not_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ram_we |-> !o_snap_read_granted)
  else $error("mrl_fe_snap_ctrl: RAM written while the reader holds it");

  a_read_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ram_en && !o_ram_we) |-> o_snap_read_granted)
  else $error("mrl_fe_snap_ctrl: RAM read without the grant");

  a_write_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ram_we |-> o_ram_addr < WORD_ADDR_W'(SNAP_WORDS))
  else $error("mrl_fe_snap_ctrl: write address %0d beyond the snapshot", o_ram_addr);

  a_done_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snap_done |-> o_ram_we)
  else $error("mrl_fe_snap_ctrl: done without the last write");

  a_grant_follows_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snap_read_granted |-> $past(
      i_snap_read_lock
  ))
  else $error("mrl_fe_snap_ctrl: grant without a lock request");

  a_capture_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_snap_busy
  ) |-> !$past(
      i_snap_read_lock
  ) && !$past(
      o_snap_read_granted
  ))
  else $error("mrl_fe_snap_ctrl: capture accepted while the reader holds the lock");

  // Word addresses stay inside the capture
  a_capture_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_word_r < WORD_ADDR_W'(SNAP_WORDS))
  else $error("mrl_fe_snap_ctrl: capture end %0d beyond the snapshot", last_word_r);

  a_word_in_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == SNAP_RUNNING |-> word_addr_r <= last_word_r)
  else $error("mrl_fe_snap_ctrl: word %0d past the capture end", word_addr_r);

  a_write_in_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_r |-> write_addr_r <= last_word_r)
  else $error("mrl_fe_snap_ctrl: write %0d past the capture end", write_addr_r);

  // Armed start never passed over
  a_start_not_missed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SNAP_ARMED && i_bb_valid) |-> i_bb_index <= start_r)
  else $error("mrl_fe_snap_ctrl: armed start index %0d passed", start_r);

  // A cancel frees the snapshot in the next cycle
  a_cancel_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cancel |=> !o_snap_busy)
  else $error("mrl_fe_snap_ctrl: cancelled capture still busy");

  // Reader keeps to its grant
  a_read_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snap_rd_en |-> o_snap_read_granted)
  else $error("mrl_fe_snap_ctrl: snapshot read without the grant");

  a_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snap_rd_en |-> i_snap_rd_addr < WORD_ADDR_W'(SNAP_WORDS))
  else $error("mrl_fe_snap_ctrl: read address %0d beyond the snapshot", i_snap_rd_addr);
`endif
`endif

endmodule
