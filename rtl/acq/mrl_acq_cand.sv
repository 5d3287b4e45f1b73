// Candidate cells of phase 1

module mrl_acq_cand
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic     [         RATIO_W-1:0] i_ratio,
    // decided phase 1 cells
    input  logic                            i_cell_valid,
    input  acq_tag_t                        i_cell_tag,
    input  logic     [     ACQ_INDEX_W-1:0] i_peak_index,
    input  logic     [         POWER_W-1:0] i_peak,
    input  logic     [         POWER_W-1:0] i_second,
    input  logic     [         POWER_W-1:0] i_before,
    input  logic     [         POWER_W-1:0] i_after,
    input  logic     [      EXPONENT_W-1:0] i_exponent,
    input  logic     [         POWER_W-1:0] i_floor,
    // reads of the cross-correlation check
    input  logic                            i_read,
    input  logic     [CANDIDATE_ADDR_W-1:0] i_read_address,
    output logic     [                63:0] o_read_data
);

  localparam int WORD_W = 64;
  localparam int FLUSH_W = CANDIDATE_W + $clog2(CANDIDATE_WORDS);

  typedef enum logic [2:0] {
    K_IDLE,
    K_RATIO,
    K_FLAGS,
    K_INSERT,
    K_FLUSH
  } state_e;

  state_e                                      state_r;
  // Only the PRN and the cell flags of the tag are used
  /* verilator lint_off UNUSEDSIGNAL */
  acq_tag_t                                    tag_r;
  /* verilator lint_on UNUSEDSIGNAL */
  acq_candidate_t                              cell_r;
  acq_candidate_t                              list_r       [CANDIDATES];
  logic           [             CANDIDATE_W:0] count_r;
  logic           [                       1:0] wait_r;
  logic           [       POWER_W+RATIO_W+1:0] threshold;
  logic           [            CANDIDATES-1:0] near_r;
  logic           [            CANDIDATES-1:0] weaker_r;
  logic           [               FLUSH_W-1:0] flush_r;
  logic                                        ram_write;
  logic           [      CANDIDATE_ADDR_W-1:0] ram_address;
  logic           [CANDIDATE_WORDS*WORD_W-1:0] flush_line;
  logic                                        discard;
  logic           [           CANDIDATE_W-1:0] flush_slot;
  logic           [             CANDIDATE_W:0] insert_count;
  acq_candidate_t                              insert_list  [CANDIDATES];

  // Compare two powers on a common exponent
  function automatic logic stronger(logic [POWER_W-1:0] a, logic [EXPONENT_W-1:0] a_exponent,
                                    logic [POWER_W-1:0] b, logic [EXPONENT_W-1:0] b_exponent);
    logic [2*POWER_W-1:0] wide_a;
    logic [2*POWER_W-1:0] wide_b;
    wide_a = (2 * POWER_W)'(a);
    wide_b = (2 * POWER_W)'(b);
    if (a_exponent >= b_exponent) begin
      wide_a = wide_a << (a_exponent - b_exponent);
    end else begin
      wide_b = wide_b << (b_exponent - a_exponent);
    end
    return wide_a > wide_b;
  endfunction

  function automatic logic near(logic [ACQ_INDEX_W-1:0] a, logic [ACQ_INDEX_W-1:0] b);
    logic [ACQ_INDEX_W-1:0] distance;
    distance = a - b;
    return distance <= ACQ_INDEX_W'(2) || distance >= ACQ_INDEX_W'(ACQ_POINTS - 2);
  endfunction

  // Take each cell
  always_ff @(posedge i_clk) begin
    if (i_cell_valid) begin
      tag_r <= i_cell_tag;
      cell_r.peak_before <= i_before;
      cell_r.peak_after <= i_after;
      cell_r.second <= i_second;
      cell_r.frequency <= i_cell_tag.frequency;
      cell_r.floor_level <= i_floor;
      cell_r.peak <= i_peak;
      cell_r.index <= i_peak_index;
      cell_r.bin <= i_cell_tag.bin;
      cell_r.exponent <= i_exponent;
    end else if (state_r == K_FLAGS) begin
      cell_r.passed <= cell_r.peak != '0
          && (POWER_W + RATIO_W + 2)'({cell_r.peak, RATIO_FRAC_W'(0)}) >= threshold;
    end
  end

  // Ratio product, two stages
  mrl_acq_mul #(
      .A_W(POWER_W + 1),
      .B_W(RATIO_W + 1)
  ) u_threshold (
      .i_clk    (i_clk),
      .i_a      ({1'b0, cell_r.second}),
      .i_b      ({1'b0, i_ratio}),
      .o_product(threshold)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= K_IDLE;
      count_r <= '0;
      wait_r  <= '0;
      flush_r <= '0;
    end else begin
      case (state_r)
        K_IDLE: begin
          if (i_cell_valid) begin
            state_r <= K_RATIO;
            wait_r  <= '0;
            if (i_cell_tag.first_cell) begin
              count_r <= '0;
            end
          end
        end

        K_RATIO: begin
          wait_r <= wait_r + 2'd1;
          if (wait_r == 2'd2) begin
            state_r <= K_FLAGS;
          end
        end

        K_FLAGS: begin
          state_r <= K_INSERT;
        end

        K_INSERT: begin
          state_r <= tag_r.last_cell ? K_FLUSH : K_IDLE;
          flush_r <= FLUSH_W'(CANDIDATE_WORDS);
          count_r <= insert_count;
        end

        // Write candidates 1 to 3, four words each
        K_FLUSH: begin
          flush_r <= flush_r + FLUSH_W'(1);
          if (flush_r == '1) begin
            state_r <= K_IDLE;
          end
        end

        default: state_r <= K_IDLE;
      endcase
    end
  end

  // Flag the listed candidates near the cell and those it is not stronger than
  always_ff @(posedge i_clk) begin
    if (state_r == K_FLAGS) begin
      for (int k = 0; k < CANDIDATES; k++) begin
        near_r[k]   <= (CANDIDATE_W + 1)'(k) < count_r && near(list_r[k].index, cell_r.index);
        weaker_r[k] <= !stronger(cell_r.peak, cell_r.exponent, list_r[k].peak, list_r[k].exponent);
      end
    end
  end

  // Drop the near candidates, then insert behind every one at least as strong

  always_comb begin
    acq_candidate_t kept[CANDIDATES];
    logic [CANDIDATES-1:0] kept_weaker;
    logic [CANDIDATE_W:0] kept_count;
    logic [CANDIDATE_W:0] position;
    kept = list_r;
    kept_weaker = '0;
    kept_count = '0;
    position = '0;
    discard = (near_r != '0) && ((near_r & weaker_r) != '0);
    for (int k = 0; k < CANDIDATES; k++) begin
      if ((CANDIDATE_W + 1)'(k) < count_r && !near_r[k]) begin
        kept[kept_count[CANDIDATE_W-1:0]] = list_r[k];
        kept_weaker[kept_count[CANDIDATE_W-1:0]] = weaker_r[k];
        kept_count = kept_count + (CANDIDATE_W + 1)'(1);
      end
    end
    if (kept_count == (CANDIDATE_W + 1)'(CANDIDATES)) begin
      if (kept_weaker[CANDIDATES-1]) begin
        discard = 1'b1;
      end
      kept_count = (CANDIDATE_W + 1)'(CANDIDATES - 1);
    end
    for (int k = 0; k < CANDIDATES; k++) begin
      if ((CANDIDATE_W + 1)'(k) < kept_count && kept_weaker[k]) begin
        position = position + (CANDIDATE_W + 1)'(1);
      end
    end
    for (int k = 0; k < CANDIDATES; k++) begin
      if ((CANDIDATE_W + 1)'(k) < position) begin
        insert_list[k] = kept[k];
      end else if ((CANDIDATE_W + 1)'(k) == position) begin
        insert_list[k] = cell_r;
      end else begin
        insert_list[k] = kept[(k+CANDIDATES-1)%CANDIDATES];
      end
    end
    insert_count = discard ? count_r : kept_count + (CANDIDATE_W + 1)'(1);
  end

  always_ff @(posedge i_clk) begin
    if (state_r == K_INSERT && !discard) begin
      list_r <= insert_list;
    end
  end

  assign flush_slot = flush_r[FLUSH_W-1-:CANDIDATE_W];

  // Empty candidates are written as zeros, so they never pass the ratio test
  always_comb begin
    acq_candidate_t flushed;
    flushed = (CANDIDATE_W + 1)'(flush_slot) < count_r ? list_r[flush_slot] : '0;
    flush_line = (CANDIDATE_WORDS * WORD_W)'(flushed);
  end

  assign ram_write   = state_r == K_FLUSH;
  assign ram_address = ram_write ? {tag_r.prn, flush_r} : i_read_address;

  mrl_ram_1p #(
      .DEPTH(PRN_COUNT * CANDIDATES * CANDIDATE_WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_write || i_read),
      .i_we   (ram_write),
      .i_addr (ram_address),
      .i_wdata(flush_line[flush_r[$clog2(CANDIDATE_WORDS)-1:0]*WORD_W+:WORD_W]),
      .o_rdata(o_read_data)
  );

`ifndef SYNTHESIS
  a_no_read_while_flushing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> !ram_write);

  a_cell_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_valid |-> state_r == K_IDLE);

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r <= (CANDIDATE_W + 1)'(CANDIDATES));
`endif

endmodule
