// Stamp staging and source order

module mrl_tts_stamp_stage
  import mrl_tts_pkg::*;
#(
    parameter int ADJUST_W = 34,
    parameter int SOURCES  = 3
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // stamps ready for the adder, in source order
    input  logic        [ SOURCES-1:0] i_valid,
    input  logic        [ SOURCES-1:0] i_fine,
    input  tts_time_t                  i_base      [SOURCES],
    input  logic signed [ADJUST_W-1:0] i_adjust    [SOURCES],
    // sources that keep an entry
    input  logic        [ SOURCES-1:0] i_keep,
    // one stamp a cycle to the adder
    output logic                       o_valid,
    output logic                       o_fine,
    output tts_time_t                  o_base,
    output logic signed [ADJUST_W-1:0] o_adjust,
    // its entry fields, in the adder's output cycle
    output logic                       o_sum_keep,
    output tts_source_e                o_sum_source,
    output logic        [TS_SEQ_W-1:0] o_sum_seq,
    // stamps dropped behind a waiting stamp of their own source
    output logic        [ SOURCES-1:0] o_drop
);

  localparam int WAIT_W = 2;
  localparam int SOURCE_W = $clog2(SOURCES);

  // Staging registers
  logic                       held_r       [SOURCES];
  logic        [  WAIT_W-1:0] wait_r       [SOURCES];
  logic                       held_fine_r  [SOURCES];
  logic                       held_keep_r  [SOURCES];
  logic        [TS_SEQ_W-1:0] held_seq_r   [SOURCES];
  tts_time_t                  held_base_r  [SOURCES];
  logic signed [ADJUST_W-1:0] held_adjust_r[SOURCES];
  logic        [TS_SEQ_W-1:0] seq_r        [SOURCES];

  logic                       sum_keep_r;
  tts_source_e                sum_source_r;
  logic        [TS_SEQ_W-1:0] sum_seq_r;

  // Candidates, one per source
  logic        [ SOURCES-1:0] arrive;
  logic        [ SOURCES-1:0] candidate;
  logic        [  WAIT_W-1:0] age          [SOURCES];
  logic        [ SOURCES-1:0] serve;
  logic        [SOURCE_W-1:0] chosen;
  logic                       chosen_valid;
  logic        [  WAIT_W-1:0] chosen_age;

  // Transmit and receive stamps of a disabled source skip the adder, pulses always need it
  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      arrive[i]    = i_valid[i] && (i_keep[i] || i == int'(TS_PULSE));
      candidate[i] = held_r[i] || arrive[i];
      age[i]       = held_r[i] ? wait_r[i] : '0;
    end
  end

  // Pick the oldest stamp, and the first source among stamps of one cycle
  always_comb begin
    chosen       = '0;
    chosen_valid = 1'b0;
    chosen_age   = '0;
    for (int i = 0; i < SOURCES; i++) begin
      if (candidate[i] && (!chosen_valid || age[i] > chosen_age)) begin
        chosen       = SOURCE_W'(i);
        chosen_valid = 1'b1;
        chosen_age   = age[i];
      end
    end
    serve = '0;
    if (chosen_valid) begin
      serve[chosen] = 1'b1;
    end
  end

  // Feed the adder
  always_comb begin
    o_valid  = chosen_valid;
    o_fine   = i_fine[chosen];
    o_base   = i_base[chosen];
    o_adjust = i_adjust[chosen];
    if (held_r[chosen]) begin
      o_fine   = held_fine_r[chosen];
      o_base   = held_base_r[chosen];
      o_adjust = held_adjust_r[chosen];
    end
  end

  // A new stamp finds its register busy when the waiting one is not served
  always_comb begin
    for (int i = 0; i < SOURCES; i++) begin
      o_drop[i] = arrive[i] && held_r[i] && !serve[i] && i_keep[i];
    end
  end

  // Hold the stamps that wait, and number every kept stamp
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < SOURCES; i++) begin
        held_r[i] <= 1'b0;
        wait_r[i] <= '0;
        seq_r[i]  <= '0;
      end
    end else begin
      for (int i = 0; i < SOURCES; i++) begin
        if (arrive[i] && i_keep[i]) begin
          seq_r[i] <= seq_r[i] + 1'b1;
        end
        if (held_r[i] && !serve[i]) begin
          wait_r[i] <= wait_r[i] + 1'b1;
        end else if (arrive[i] && (held_r[i] || !serve[i])) begin
          held_r[i] <= 1'b1;
          wait_r[i] <= WAIT_W'(1);
        end else begin
          held_r[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SOURCES; i++) begin
      if (arrive[i] && (!held_r[i] || serve[i])) begin
        held_fine_r[i]   <= i_fine[i];
        held_keep_r[i]   <= i_keep[i];
        held_seq_r[i]    <= seq_r[i];
        held_base_r[i]   <= i_base[i];
        held_adjust_r[i] <= i_adjust[i];
      end
    end
  end

  // Carry the entry fields beside the adder
  always_ff @(posedge i_clk) begin
    sum_source_r <= tts_source_e'(chosen);
    sum_keep_r   <= held_r[chosen] ? held_keep_r[chosen] : i_keep[chosen];
    sum_seq_r    <= held_r[chosen] ? held_seq_r[chosen] : seq_r[chosen];
  end

  assign o_sum_keep   = sum_keep_r;
  assign o_sum_source = sum_source_r;
  assign o_sum_seq    = sum_seq_r;

`ifndef SYNTHESIS
  // A stamp waits at most two cycles, one for each other source
  for (genvar i = 0; i < SOURCES; i++) begin : g_checks
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[i] |-> wait_r[i] <= 2'd2);
  end

  // Every cycle with a stamp feeds the adder
  a_work :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |candidate |-> o_valid);
`endif

endmodule
