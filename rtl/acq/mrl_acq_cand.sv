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
  localparam int WORD_INDEX_W = $clog2(CANDIDATE_WORDS);
  localparam int THRESHOLD_W = POWER_W + RATIO_W;
  localparam int RATIO_COUNT_W = $clog2(RATIO_W + 1);

  typedef enum logic [2:0] {
    K_IDLE,
    K_RATIO,
    K_FLAGS,
    K_JUDGE,
    K_DELETE,
    K_INSERT,
    K_WRITE,
    K_CLEAR
  } state_e;

  // Order keys of a listed candidate and the RAM slot that holds the whole cell
  typedef struct packed {
    logic [CANDIDATE_W-1:0] slot;
    logic [POWER_W-1:0]     peak;
    logic [EXPONENT_W-1:0]  exponent;
    logic [ACQ_INDEX_W-1:0] index;
  } key_t;

  state_e                                      state_r;
  acq_candidate_t                              decided;
  logic                                        passed_r;
  key_t                                        list_r         [CANDIDATES];
  logic           [             CANDIDATE_W:0] count_r;
  logic           [             CANDIDATE_W:0] insert_count;
  logic           [             CANDIDATE_W:0] position;
  logic           [           CANDIDATE_W-1:0] delete_index;
  logic                                        full_drop;
  logic                                        near_discard_r;
  logic           [           CANDIDATE_W-1:0] insert_slot;
  logic           [           CANDIDATE_W-1:0] write_slot_r;
  logic           [             CANDIDATE_W:0] step_r;
  logic           [         RATIO_COUNT_W-1:0] ratio_count_r;
  logic           [           THRESHOLD_W-1:0] threshold_r;
  logic           [           THRESHOLD_W-1:0] addend_r;
  logic           [               RATIO_W-1:0] ratio_bits_r;
  logic           [            CANDIDATES-1:0] near_r;
  logic           [            CANDIDATES-1:0] weaker_r;
  logic                                        discard;

  // Slots of ranks 1 to 3 of every PRN, which the check reads by rank
  logic           [           CANDIDATE_W-1:0] rank_slot_r    [ PRN_COUNT] [1:CANDIDATES-1];
  logic           [                 PRN_W-1:0] read_prn;
  logic           [           CANDIDATE_W-1:0] read_rank;
  logic           [           CANDIDATE_W-1:0] read_slot;

  logic                                        ram_enable;
  logic                                        ram_write;
  logic           [      CANDIDATE_ADDR_W-1:0] ram_address;
  logic           [                WORD_W-1:0] ram_data;
  logic           [CANDIDATE_WORDS*WORD_W-1:0] cell_line;

  // Compare two powers on a common exponent, shifting only the one with the larger exponent
  function automatic logic stronger(logic [POWER_W-1:0] a, logic [EXPONENT_W-1:0] a_exponent,
                                    logic [POWER_W-1:0] b, logic [EXPONENT_W-1:0] b_exponent);
    logic                  swap;
    logic [EXPONENT_W-1:0] distance;
    logic [ 2*POWER_W-1:0] shifted;
    logic [   POWER_W-1:0] low;
    swap = b_exponent > a_exponent;
    distance = swap ? b_exponent - a_exponent : a_exponent - b_exponent;
    shifted = (2 * POWER_W)'(swap ? b : a) << distance;
    low = swap ? a : b;
    return swap ? shifted < (2 * POWER_W)'(low) : shifted > (2 * POWER_W)'(low);
  endfunction

  function automatic logic near(logic [ACQ_INDEX_W-1:0] a, logic [ACQ_INDEX_W-1:0] b);
    logic [ACQ_INDEX_W-1:0] distance;
    distance = a - b;
    return distance <= ACQ_INDEX_W'(2) || distance >= ACQ_INDEX_W'(ACQ_POINTS - 2);
  endfunction

  // Take each cell from the power stage, which holds its outputs until the next cell
  always_comb begin
    decided.peak_before = i_before;
    decided.peak_after = i_after;
    decided.second = i_second;
    decided.frequency = i_cell_tag.frequency;
    decided.floor_level = i_floor;
    decided.peak = i_peak;
    decided.index = i_peak_index;
    decided.bin = i_cell_tag.bin;
    decided.exponent = i_exponent;
    decided.passed = passed_r;
  end

  always_ff @(posedge i_clk) begin
    if (state_r == K_FLAGS) begin
      passed_r <= i_peak != '0 && THRESHOLD_W'({i_peak, RATIO_FRAC_W'(0)}) >= threshold_r;
    end
  end

  // Ratio product of the second peak, one ratio bit a cycle
  always_ff @(posedge i_clk) begin
    if (i_cell_valid) begin
      threshold_r <= '0;
      addend_r <= THRESHOLD_W'(i_second);
      ratio_bits_r <= i_ratio;
    end else if (state_r == K_RATIO) begin
      if (ratio_bits_r[0]) begin
        threshold_r <= threshold_r + addend_r;
      end
      addend_r <= addend_r << 1;
      ratio_bits_r <= ratio_bits_r >> 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= K_IDLE;
      count_r <= '0;
      step_r <= '0;
      ratio_count_r <= '0;
    end else begin
      case (state_r)
        K_IDLE: begin
          if (i_cell_valid) begin
            state_r <= K_RATIO;
            ratio_count_r <= '0;
            if (i_cell_tag.first_cell) begin
              count_r <= '0;
            end
          end
        end

        K_RATIO: begin
          ratio_count_r <= ratio_count_r + RATIO_COUNT_W'(1);
          if (ratio_count_r == RATIO_COUNT_W'(RATIO_W - 1)) begin
            state_r <= K_FLAGS;
            step_r  <= '0;
          end
        end

        // Judge one listed candidate a cycle
        K_FLAGS: begin
          step_r <= step_r + (CANDIDATE_W + 1)'(1);
          if (step_r == (CANDIDATE_W + 1)'(CANDIDATES - 1)) begin
            state_r <= K_JUDGE;
          end
        end

        K_JUDGE: begin
          state_r <= K_DELETE;
          step_r  <= '0;
        end

        // Delete the near candidates, the last one first, unless the cell is discarded
        K_DELETE: begin
          step_r <= step_r + (CANDIDATE_W + 1)'(1);
          if (!discard && near_r[delete_index] && (CANDIDATE_W + 1)'(delete_index) < count_r) begin
            count_r <= count_r - (CANDIDATE_W + 1)'(1);
          end
          if (step_r == (CANDIDATE_W + 1)'(CANDIDATES - 1)) begin
            state_r <= K_INSERT;
          end
        end

        K_INSERT: begin
          step_r  <= discard ? (CANDIDATE_W + 1)'(1) : '0;
          count_r <= discard ? count_r : insert_count;
          if (!discard) begin
            state_r <= K_WRITE;
          end else begin
            state_r <= i_cell_tag.last_cell ? K_CLEAR : K_IDLE;
          end
        end

        // Write the four words of a kept cell into its slot
        K_WRITE: begin
          step_r <= step_r + (CANDIDATE_W + 1)'(1);
          if (step_r == (CANDIDATE_W + 1)'(CANDIDATE_WORDS - 1)) begin
            step_r  <= (CANDIDATE_W + 1)'(1);
            state_r <= i_cell_tag.last_cell ? K_CLEAR : K_IDLE;
          end
        end

        // Clear word 0 of the slots behind the last rank after the last cell of a PRN
        K_CLEAR: begin
          step_r <= step_r + (CANDIDATE_W + 1)'(1);
          if (step_r == (CANDIDATE_W + 1)'(CANDIDATES - 1)) begin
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
      near_r[step_r[CANDIDATE_W-1:0]] <= step_r < count_r && near(
          list_r[step_r[CANDIDATE_W-1:0]].index, i_peak_index
      );
      weaker_r[step_r[CANDIDATE_W-1:0]] <= !stronger(
          i_peak,
          i_exponent,
          list_r[step_r[CANDIDATE_W-1:0]].peak,
          list_r[step_r[CANDIDATE_W-1:0]].exponent
      );
    end else if (state_r == K_DELETE && !discard && near_r[delete_index]
                 && (CANDIDATE_W + 1)'(delete_index) < count_r) begin
      for (int k = 0; k < CANDIDATES - 1; k++) begin
        if (CANDIDATE_W'(k) >= delete_index) begin
          weaker_r[k] <= weaker_r[k+1];
        end
      end
      weaker_r[CANDIDATES-1] <= weaker_r[delete_index];
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == K_JUDGE) begin
      near_discard_r <= (near_r & weaker_r) != '0;
    end
  end

  // A cell near a listed candidate that it does not beat is discarded
  assign discard = near_discard_r || full_drop && weaker_r[CANDIDATES-1];
  assign delete_index = CANDIDATE_W'(CANDIDATES - 1) - step_r[CANDIDATE_W-1:0];
  assign full_drop = count_r == (CANDIDATE_W + 1)'(CANDIDATES) && state_r == K_INSERT;

  // Insert behind every candidate at least as strong, into the first free slot
  always_comb begin
    position = '0;
    for (int k = 0; k < CANDIDATES; k++) begin
      if ((CANDIDATE_W + 1)'(k) < count_r && weaker_r[k]) begin
        position = position + (CANDIDATE_W + 1)'(1);
      end
    end
    insert_count = full_drop ? count_r : count_r + (CANDIDATE_W + 1)'(1);
    insert_slot  = full_drop ? list_r[CANDIDATES-1].slot : list_r[count_r[CANDIDATE_W-1:0]].slot;
  end

  // Every rank keeps a distinct slot, so a deleted candidate's slot moves behind the listed ones
  always_ff @(posedge i_clk) begin
    if (state_r == K_IDLE && i_cell_valid && i_cell_tag.first_cell) begin
      for (int k = 0; k < CANDIDATES; k++) begin
        list_r[k].slot <= CANDIDATE_W'(k);
      end
    end else if (state_r == K_DELETE && !discard && near_r[delete_index]
                 && (CANDIDATE_W + 1)'(delete_index) < count_r) begin
      for (int k = 0; k < CANDIDATES - 1; k++) begin
        if (CANDIDATE_W'(k) >= delete_index) begin
          list_r[k] <= list_r[k+1];
        end
      end
      list_r[CANDIDATES-1] <= list_r[delete_index];
    end else if (state_r == K_INSERT && !discard) begin
      for (int k = 0; k < CANDIDATES; k++) begin
        if ((CANDIDATE_W + 1)'(k) == position) begin
          list_r[k].slot <= insert_slot;
          list_r[k].peak <= i_peak;
          list_r[k].exponent <= i_exponent;
          list_r[k].index <= i_peak_index;
        end else if ((CANDIDATE_W + 1)'(k) > position && (CANDIDATE_W + 1)'(k) < insert_count) begin
          list_r[k] <= list_r[(k+CANDIDATES-1)%CANDIDATES];
        end
      end
      write_slot_r <= insert_slot;
    end
  end

  // Record the slot of each rank once the PRN is done
  always_ff @(posedge i_clk) begin
    if (state_r == K_CLEAR && step_r == (CANDIDATE_W + 1)'(1)) begin
      for (int k = 1; k < CANDIDATES; k++) begin
        rank_slot_r[i_cell_tag.prn][k] <= list_r[k].slot;
      end
    end
  end

  // Read by rank through the slot table
  assign read_prn  = i_read_address[CANDIDATE_ADDR_W-1-:PRN_W];
  assign read_rank = i_read_address[WORD_INDEX_W+:CANDIDATE_W];
  assign read_slot = read_rank == '0 ? '0 : rank_slot_r[read_prn][read_rank];

  // Cell words while a kept cell is written, a cleared word 0 behind the last rank
  assign cell_line = (CANDIDATE_WORDS * WORD_W)'(decided);

  always_comb begin
    ram_write = 1'b0;
    ram_address = {read_prn, read_slot, i_read_address[WORD_INDEX_W-1:0]};
    ram_data = cell_line[step_r[WORD_INDEX_W-1:0]*WORD_W+:WORD_W];
    if (state_r == K_WRITE) begin
      ram_write   = 1'b1;
      ram_address = {i_cell_tag.prn, write_slot_r, step_r[WORD_INDEX_W-1:0]};
    end else if (state_r == K_CLEAR) begin
      ram_write = step_r >= count_r;
      ram_address = {i_cell_tag.prn, list_r[step_r[CANDIDATE_W-1:0]].slot, WORD_INDEX_W'(0)};
      ram_data = '0;
    end
  end

  assign ram_enable = ram_write || i_read;

  mrl_ram_1p #(
      .DEPTH(PRN_COUNT * CANDIDATES * CANDIDATE_WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_enable),
      .i_we   (ram_write),
      .i_addr (ram_address),
      .i_wdata(ram_data),
      .o_rdata(o_read_data)
  );

`ifndef SYNTHESIS
  a_no_read_while_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read |-> !(state_r inside {K_WRITE, K_CLEAR}));

  a_cell_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_valid |-> state_r == K_IDLE);

  a_cell_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != K_IDLE |-> $stable(
      {i_peak, i_second, i_before, i_after, i_floor, i_peak_index, i_exponent, i_cell_tag}
  ));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r <= (CANDIDATE_W + 1)'(CANDIDATES));
`endif

endmodule
