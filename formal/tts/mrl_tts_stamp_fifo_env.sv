// Timestamp FIFO proof harness

module mrl_tts_stamp_fifo_env
  import mrl_tts_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input tts_stamp_t       i_entry,
    input logic       [2:0] i_lost,
    input logic             i_pop,
    input logic             i_clear
);

  localparam int SOURCES = 3;

  tts_stamp_t                  head;
  logic                        head_valid;
  logic       [     SEC_W-1:0] hold_sec;
  logic       [      NS_W-1:0] hold_ns;
  logic       [TS_LEVEL_W-1:0] level;
  logic       [TS_LEVEL_W-1:0] level_next;
  logic                        overflow;
  logic       [ TS_LOST_W-1:0] lost                [SOURCES];
  logic                        written;
  logic                        dropped;
  logic                        past_valid_r = 1'b0;
  logic                        pop_r;

  // Start from reset
  always_ff @(posedge i_clk) begin
    past_valid_r <= 1'b1;
    pop_r        <= i_pop && i_rst_n;
  end

  always @(posedge i_clk) begin
    if (!past_valid_r) begin
      assume (!i_rst_n);
    end
  end

  // The register port never pops in two cycles in a row, and entries name a real source
  always @(posedge i_clk) begin
    assume (!(pop_r && i_pop));
    assume (i_entry.source != 2'd3);
  end

  mrl_tts_stamp_fifo #(
      .DEPTH  (TS_DEPTH),
      .SOURCES(SOURCES)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_push),
      .i_entry     (i_entry),
      .i_lost      (i_lost),
      .i_pop       (i_pop),
      .i_clear     (i_clear),
      .o_head      (head),
      .o_head_valid(head_valid),
      .o_hold_sec  (hold_sec),
      .o_hold_ns   (hold_ns),
      .o_level     (level),
      .o_level_next(level_next),
      .o_overflow  (overflow),
      .o_lost      (lost),
      .o_written   (written),
      .o_dropped   (dropped)
  );

  // The first word of a pop reads the head, whose valid bit is the level
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (head_valid == (level != '0));
    end
  end

  // Reach a full FIFO, a drop with a pop, an empty pop and stored entries across the pointer wrap
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (level == TS_LEVEL_W'(TS_DEPTH));
      cover (i_push && i_pop && level == TS_LEVEL_W'(TS_DEPTH));
      cover (i_pop && !head_valid && past_valid_r);
      cover (u_fifo.write_r < u_fifo.read_r && u_fifo.stored_r > TS_LEVEL_W'(1) && overflow);
    end
  end

endmodule
