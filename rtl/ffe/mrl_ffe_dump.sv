// Prompt sum service and fine frequency

module mrl_ffe_dump
  import mrl_pkg::*;
  import mrl_ffe_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic          [     NUM_CHANNELS-1:0] i_mbox_acquire,
    output channel_t                              o_mbox_sel,
    input  dump_t                                 i_mbox,
    output logic                                  o_mbox_pop,
    input  ffe_context_t                          i_context,
    input  logic          [POWER_THRESHOLD_W-1:0] i_power_threshold,
    input  logic                                  i_start_write,
    input  channel_t                              i_start_channel,
    input  logic signed   [            NCO_W-1:0] i_start_carrier,
    output logic                                  o_commit,
    output channel_t                              o_commit_channel,
    output run_tag_t                              o_commit_tag,
    input  logic                                  i_commit_keep,
    output logic                                  o_commit_final,
    output logic                                  o_commit_weak,
    output logic signed   [            NCO_W-1:0] o_carrier_step,
    output logic          [            NCO_W-1:0] o_code_step,
    output sample_index_t                         o_apply_index
);

  localparam int PRODUCT_A_W = 32;
  localparam int PRODUCT_B_W = PROMPT_W;
  localparam int PRODUCT_W = PRODUCT_A_W + PRODUCT_B_W;
  localparam int CORRECTED_W = ANGLE_W + 2;
  localparam int SCALED_W = WEIGHTED_W + 20;
  localparam int AID_PRODUCT_W = NCO_W + 17;
  localparam int SERVICE_LIMIT = 256;
  localparam int SERVICE_W = 9;
  localparam int FIRST_WORD_W = NCO_W + SUM_COUNT_W + ANGLE_W;
  localparam int DIFFERENCES_W = ANGLE_W * (PROMPT_SUMS - 2);
  localparam logic [PROMPT_W-1:0] PROMPT_MAX = '1;
  localparam logic signed [NCO_W-1:0] CARRIER_MAX = 32'sh7FFF_FFFF;
  localparam logic signed [NCO_W-1:0] CARRIER_MIN = 32'sh8000_0000;

  typedef enum logic [3:0] {
    S_SCAN,
    S_CAPTURE,
    S_CHECK,
    S_SQUARE_I,
    S_SQUARE_Q,
    S_ANGLE,
    S_SORT_PAIRS,
    S_SORT_ENDS,
    S_MEDIAN,
    S_CORRECT,
    S_WEIGH,
    S_SCALE_START,
    S_SCALE,
    S_AID,
    S_COMMIT
  } state_e;

  state_e                            state_r;
  channel_t                          select_r;
  channel_t                          next_r;
  // Only the tag, mode, length and prompt of a dump are used
  /* verilator lint_off UNUSEDSIGNAL */
  dump_t                             dump_r;
  /* verilator lint_on UNUSEDSIGNAL */
  ffe_context_t                      context_r;
  ffe_sums_t                         sums_r;
  logic                              rotated_r;
  logic         [PROMPT_POWER_W-1:0] power_r;
  logic signed  [   CORRECTED_W-1:0] difference_r    [PROMPT_SUMS-1];
  logic signed  [       ANGLE_W-1:0] sorted_r        [PROMPT_SUMS-1];
  logic signed  [         ANGLE_W:0] median_r;
  logic signed  [    WEIGHTED_W-1:0] weighted_r;
  logic signed  [         NCO_W-1:0] carrier_r;
  logic         [         NCO_W-1:0] code_r;
  logic                              final_r;
  logic                              weak_r;
  logic         [     SERVICE_W-1:0] service_count_r;

  // Multiplier and CORDIC
  logic                              mult_start;
  logic                              mult_busy;
  logic         [   PRODUCT_A_W-1:0] mult_a;
  logic         [   PRODUCT_B_W-1:0] mult_b;
  logic                              mult_done;

  // The top bits of the product are never set by the operands used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [     PRODUCT_W-1:0] mult_product;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                              cordic_start;
  logic                              cordic_busy;
  logic signed  [      CORDIC_W-1:0] cordic_x;
  logic signed  [      CORDIC_W-1:0] cordic_y;

  mrl_ffe_mult #(
      .A_W(PRODUCT_A_W),
      .B_W(PRODUCT_B_W)
  ) u_mult (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (mult_start),
      .i_a      (mult_a),
      .i_b      (mult_b),
      .o_busy   (mult_busy),
      .o_done   (mult_done),
      .o_product(mult_product)
  );

  // The magnitude is not used, and the angle wraps at one cycle
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             cordic_done;
  logic signed [      CORDIC_W-1:0] cordic_magnitude;
  logic signed [CORDIC_ANGLE_W-1:0] cordic_angle;
  /* verilator lint_on UNUSEDSIGNAL */

  mrl_cordic #(
      .ITERATIONS(CORDIC_ITERATIONS),
      .WIDTH     (CORDIC_W),
      .ANGLE_W   (CORDIC_ANGLE_W)
  ) u_cordic (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (cordic_start),
      .i_x        (cordic_x),
      .i_y        (cordic_y),
      .o_busy     (cordic_busy),
      .o_done     (cordic_done),
      .o_magnitude(cordic_magnitude),
      .o_angle    (cordic_angle)
  );

  // Sums RAM port, shared by the write-back of a kept sum, the reads of a dump and a start
  logic                                   sums_en;
  logic                                   sums_we;
  logic [CHANNEL_W+SUMS_WORD_INDEX_W-1:0] sums_addr;
  logic [                SUMS_WORD_W-1:0] sums_wdata;
  // No word fills the top four bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [                SUMS_WORD_W-1:0] sums_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  mrl_ram_1p #(
      .DEPTH(SUMS_DEPTH),
      .WIDTH(SUMS_WORD_W)
  ) u_sums (
      .i_clk  (i_clk),
      .i_en   (sums_en),
      .i_we   (sums_we),
      .i_addr (sums_addr),
      .i_wdata(sums_wdata),
      .o_rdata(sums_rdata)
  );

  logic                                write_back_r;
  logic        [SUMS_WORD_INDEX_W-1:0] write_word_r;
  channel_t                            write_channel_r;
  logic                                reading;
  logic        [SUMS_WORD_INDEX_W-1:0] read_word_r;
  logic                                loaded_r;
  logic        [SUMS_WORD_INDEX_W-1:0] loaded_word_r;
  logic                                start_pending_r;
  channel_t                            start_channel_r;
  logic signed [            NCO_W-1:0] start_carrier_r;
  logic                                start_writing;

  assign reading = state_r == S_SQUARE_I && read_word_r != SUMS_WORD_INDEX_W'(SUMS_WORDS);
  assign start_writing = start_pending_r && !write_back_r && !reading;

  // Give the port to the write-back, then the reads, then a start, which waits at most six cycles
  always_comb begin
    sums_en = 1'b0;
    sums_we = 1'b0;
    sums_addr = '0;
    sums_wdata = '0;
    if (write_back_r) begin
      sums_en = 1'b1;
      sums_we = 1'b1;
      sums_addr = {write_channel_r, write_word_r};
      sums_wdata = sums_word(sums_r, write_word_r);
    end else if (reading) begin
      sums_en   = 1'b1;
      sums_addr = {select_r, read_word_r};
    end else if (start_writing) begin
      sums_en = 1'b1;
      sums_we = 1'b1;
      sums_addr = {start_channel_r, SUMS_WORD_INDEX_W'(0)};
      sums_wdata = SUMS_WORD_W'({start_carrier_r, SUM_COUNT_W'(0), ANGLE_W'(0)});
    end
  end

  function automatic logic [SUMS_WORD_W-1:0] sums_word(ffe_sums_t sums,
                                                       logic [SUMS_WORD_INDEX_W-1:0] word);
    case (word)
      2'd0: return SUMS_WORD_W'({sums.carrier_step, sums.count, sums.last_angle});
      2'd1: return SUMS_WORD_W'(sums.difference);
      default: return SUMS_WORD_W'(sums.power_sum);
    endcase
  endfunction

  // Round-robin pick of a pending acquire-mode mailbox
  logic     pick_valid;
  channel_t pick;

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int offset = NUM_CHANNELS - 1; offset >= 0; offset--) begin
      if (i_mbox_acquire[next_r+channel_t'(offset)]) begin
        pick_valid = 1'b1;
        pick = next_r + channel_t'(offset);
      end
    end
  end

  // Prompt magnitudes, clipped to the range of a 1 ms sum
  logic [   ACC_W-1:0] prompt_i_abs;
  logic [   ACC_W-1:0] prompt_q_abs;
  logic [PROMPT_W-1:0] prompt_i_clip;
  logic [PROMPT_W-1:0] prompt_q_clip;

  assign prompt_i_abs = dump_r.ip[ACC_W-1] ? ACC_W'(-dump_r.ip) : ACC_W'(dump_r.ip);
  assign prompt_q_abs = dump_r.qp[ACC_W-1] ? ACC_W'(-dump_r.qp) : ACC_W'(dump_r.qp);
  assign prompt_i_clip = prompt_i_abs > ACC_W'(PROMPT_MAX) ? PROMPT_MAX : PROMPT_W'(prompt_i_abs);
  assign prompt_q_clip = prompt_q_abs > ACC_W'(PROMPT_MAX) ? PROMPT_MAX : PROMPT_W'(prompt_q_abs);

  // Rotate a prompt in the left half plane by half a cycle, as the CORDIC wants x >= 0
  assign cordic_x = dump_r.ip[ACC_W-1] ? -CORDIC_W'(dump_r.ip) : CORDIC_W'(dump_r.ip);
  assign cordic_y = dump_r.ip[ACC_W-1] ? -CORDIC_W'(dump_r.qp) : CORDIC_W'(dump_r.qp);

  // Phase of this sum and its step from the previous one
  logic [ANGLE_W-1:0] angle;
  logic [ANGLE_W-1:0] difference;

  assign angle = ANGLE_W'(cordic_angle) + (rotated_r ? ANGLE_W'(1 << (ANGLE_W - 1)) : '0);
  assign difference = angle - sums_r.last_angle;

  // Keep the phase steps in plain arrays, because Icarus cannot select an element of a struct
  // member's packed array with a variable. The updated steps hold this one in its count's slot.
  logic [PROMPT_SUMS-3:0][ANGLE_W-1:0] stored_differences;
  logic [PROMPT_SUMS-3:0][ANGLE_W-1:0] updated_differences;

  assign stored_differences = sums_r.difference;

  always_comb begin
    updated_differences = stored_differences;
    for (int k = 0; k < PROMPT_SUMS - 2; k++) begin
      if (sums_r.count == SUM_COUNT_W'(k + 1)) updated_differences[k] = difference;
    end
  end

  // Sums with the current one. A start writes only the first word, so the power sum of the
  // first dump is taken as zero.
  logic [POWER_SUM_W-1:0] power_before;
  logic [POWER_SUM_W-1:0] power_total;
  logic [POWER_SUM_W-1:0] power_floor;

  assign power_before = sums_r.count == '0 ? '0 : sums_r.power_sum;
  assign power_total = power_before + POWER_SUM_W'(power_r);
  assign power_floor = POWER_SUM_W'({
    (POWER_THRESHOLD_W + 3)'(i_power_threshold) * 3'd5, THRESHOLD_SHIFT'(0)
  });

  // Median of the sorted four and the flip correction toward it
  logic signed [CORRECTED_W-1:0] corrected[PROMPT_SUMS-1];
  logic signed [CORRECTED_W-1:0] distance [PROMPT_SUMS-1];

  always_comb begin
    for (int k = 0; k < PROMPT_SUMS - 1; k++) begin
      distance[k] = difference_r[k] - CORRECTED_W'(median_r);
      if (distance[k] > CORRECTED_W'(1 << (ANGLE_W - 2))) begin
        corrected[k] = difference_r[k] - CORRECTED_W'(1 << (ANGLE_W - 1));
      end else if (distance[k] < -CORRECTED_W'(1 << (ANGLE_W - 2))) begin
        corrected[k] = difference_r[k] + CORRECTED_W'(1 << (ANGLE_W - 1));
      end else begin
        corrected[k] = difference_r[k];
      end
    end
  end

  // Weights 2, 3, 3, 2 of the least-squares slope through five phases
  logic signed [WEIGHTED_W-1:0] weighted;

  assign weighted = (WEIGHTED_W'(difference_r[0]) <<< 1) + WEIGHTED_W'(difference_r[1]) * 3
                    + WEIGHTED_W'(difference_r[2]) * 3 + (WEIGHTED_W'(difference_r[3]) <<< 1);

  // Frequency correction, rounded, and the refined carrier step
  logic [WEIGHTED_W-1:0] weighted_magnitude;

  assign weighted_magnitude = weighted_r[WEIGHTED_W-1] ? WEIGHTED_W'(-weighted_r) : weighted_r;
  logic signed [SCALED_W-1:0] scaled;
  logic signed [   NCO_W-1:0] correction;
  logic signed [   NCO_W+1:0] carrier_sum;
  logic signed [   NCO_W-1:0] carrier_new;

  assign scaled = weighted_r[WEIGHTED_W-1] ? -$signed(
      {1'b0, mult_product[SCALED_W-2:0]}
  ) : $signed(
      {1'b0, mult_product[SCALED_W-2:0]}
  );
  assign correction = NCO_W'((scaled + SCALED_W'(1 <<< (FREQ_SCALE_SHIFT - 1))) >>> FREQ_SCALE_SHIFT);
  assign carrier_sum = (NCO_W + 2)'(sums_r.carrier_step) + (NCO_W + 2)'(correction);
  assign carrier_new = carrier_sum > (NCO_W + 2)'(CARRIER_MAX) ? CARRIER_MAX
                     : carrier_sum < (NCO_W + 2)'(CARRIER_MIN) ? CARRIER_MIN
                     : NCO_W'(carrier_sum);

  // Carrier aiding of the refined carrier
  logic signed [AID_PRODUCT_W-1:0] aid_magnitude;
  logic signed [AID_PRODUCT_W-1:0] aid_product;

  assign aid_magnitude = $signed({1'b0, mult_product[AID_PRODUCT_W-2:0]});
  assign aid_product   = carrier_r[NCO_W-1] ? -aid_magnitude : aid_magnitude;

  always_comb begin
    mult_start = 1'b0;
    mult_a = '0;
    mult_b = '0;
    cordic_start = 1'b0;
    case (state_r)
      S_CHECK: begin
        mult_start = context_r.state == FFE_ACQUIRE && dump_r.tag == context_r.tag
                     && dump_r.mode == MODE_ACQUIRE;
        cordic_start = mult_start;
        mult_a = PRODUCT_A_W'(prompt_i_clip);
        mult_b = prompt_i_clip;
      end
      S_SQUARE_I: begin
        mult_start = mult_done;
        mult_a = PRODUCT_A_W'(prompt_q_clip);
        mult_b = prompt_q_clip;
      end
      S_SCALE_START: begin
        mult_start = 1'b1;
        mult_a = PRODUCT_A_W'(weighted_magnitude);
        mult_b = PRODUCT_B_W'(FREQ_SCALE);
      end
      S_SCALE: begin
        mult_start = mult_done;
        mult_a = carrier_new[NCO_W-1] ? PRODUCT_A_W'(-carrier_new) : PRODUCT_A_W'(carrier_new);
        mult_b = PRODUCT_B_W'(AID_MULT);
      end
      default: ;
    endcase
  end

  // Sample index of the dump, then the apply index of its update
  sample_index_t apply_index_r;

  // Serve one dump
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_SCAN;
      select_r <= '0;
      next_r <= '0;
      dump_r <= '0;
      context_r <= '0;
      sums_r <= '0;
      write_back_r <= 1'b0;
      write_word_r <= '0;
      write_channel_r <= '0;
      read_word_r <= '0;
      loaded_r <= 1'b0;
      loaded_word_r <= '0;
      start_pending_r <= 1'b0;
      start_channel_r <= '0;
      start_carrier_r <= '0;
      rotated_r <= 1'b0;
      power_r <= '0;
      for (int k = 0; k < PROMPT_SUMS - 1; k++) begin
        sorted_r[k] <= '0;
        difference_r[k] <= '0;
      end
      median_r <= '0;
      weighted_r <= '0;
      carrier_r <= '0;
      code_r <= '0;
      final_r <= 1'b0;
      weak_r <= 1'b0;
      service_count_r <= '0;
      apply_index_r <= '0;
    end else begin
      if (state_r == S_SCAN || state_r == S_CAPTURE) service_count_r <= '0;
      else service_count_r <= service_count_r + 1'b1;

      // Write a kept sum back over the three cycles after its commit
      if (o_commit && i_commit_keep) begin
        write_back_r <= 1'b1;
        write_word_r <= '0;
        write_channel_r <= select_r;
      end else if (write_back_r) begin
        write_back_r <= write_word_r != SUMS_WORD_INDEX_W'(SUMS_WORDS - 1);
        write_word_r <= write_word_r + 1'b1;
      end

      // Read the sums of the channel while its prompt I is squared
      if (state_r == S_CHECK) read_word_r <= '0;
      else if (reading) read_word_r <= read_word_r + 1'b1;
      loaded_r <= reading;
      loaded_word_r <= read_word_r;
      if (loaded_r) begin
        case (loaded_word_r)
          2'd0: {sums_r.carrier_step, sums_r.count, sums_r.last_angle} <= FIRST_WORD_W'(sums_rdata);
          2'd1: sums_r.difference <= DIFFERENCES_W'(sums_rdata);
          default: sums_r.power_sum <= POWER_SUM_W'(sums_rdata);
        endcase
      end

      // Hold a start until the port is free
      if (i_start_write) begin
        start_pending_r <= 1'b1;
        start_channel_r <= i_start_channel;
        start_carrier_r <= i_start_carrier;
      end else if (start_writing) begin
        start_pending_r <= 1'b0;
      end

      // Set the next state in if statements, because Icarus rejects an enum assigned from a
      // conditional operator
      case (state_r)
        S_SCAN: begin
          if (pick_valid) begin
            select_r <= pick;
            state_r  <= S_CAPTURE;
          end
        end

        S_CAPTURE: begin
          if (i_mbox_acquire[select_r]) begin
            dump_r <= i_mbox;
            apply_index_r <= i_mbox.sample_index;
            context_r <= i_context;
            next_r <= select_r + 1'b1;
            state_r <= S_CHECK;
          end else begin
            state_r <= S_SCAN;
          end
        end

        // Add the update delay here, which keeps its adder off the update port
        S_CHECK: begin
          rotated_r <= dump_r.ip[ACC_W-1];
          apply_index_r <= apply_index_r + sample_index_t'(UPDATE_DELAY_SAMPLES);
          if (mult_start) state_r <= S_SQUARE_I;
          else state_r <= S_SCAN;
        end

        S_SQUARE_I: begin
          if (mult_done) begin
            power_r <= PROMPT_POWER_W'(mult_product);
            state_r <= S_SQUARE_Q;
          end
        end

        S_SQUARE_Q: begin
          if (mult_done) begin
            power_r <= power_r + PROMPT_POWER_W'(mult_product);
            state_r <= S_ANGLE;
          end
        end

        S_ANGLE: begin
          if (!cordic_busy) begin
            sums_r.count <= sums_r.count + 1'b1;
            sums_r.last_angle <= angle;
            sums_r.power_sum <= power_total;
            if (sums_r.count != '0 && sums_r.count < SUM_COUNT_W'(PROMPT_SUMS - 1)) begin
              sums_r.difference <= updated_differences;
            end
            for (int k = 0; k < PROMPT_SUMS - 2; k++) begin
              difference_r[k] <= CORRECTED_W'($signed(stored_differences[k]));
            end
            difference_r[PROMPT_SUMS-2] <= CORRECTED_W'($signed(difference));
            for (int k = 0; k < PROMPT_SUMS - 2; k++) sorted_r[k] <= $signed(stored_differences[k]);
            sorted_r[PROMPT_SUMS-2] <= $signed(difference);
            final_r <= sums_r.count == SUM_COUNT_W'(PROMPT_SUMS - 1);
            weak_r <= power_total < power_floor;
            carrier_r <= sums_r.carrier_step;
            code_r <= '0;
            if (sums_r.count == SUM_COUNT_W'(PROMPT_SUMS - 1)) state_r <= S_SORT_PAIRS;
            else state_r <= S_COMMIT;
          end
        end

        S_SORT_PAIRS: begin
          if (sorted_r[0] > sorted_r[1]) {sorted_r[0], sorted_r[1]} <= {sorted_r[1], sorted_r[0]};
          if (sorted_r[2] > sorted_r[3]) {sorted_r[2], sorted_r[3]} <= {sorted_r[3], sorted_r[2]};
          state_r <= S_SORT_ENDS;
        end

        // Move the smallest and largest out, which leaves the middle two in entries 1 and 2
        S_SORT_ENDS: begin
          if (sorted_r[0] > sorted_r[2]) {sorted_r[0], sorted_r[2]} <= {sorted_r[2], sorted_r[0]};
          if (sorted_r[1] > sorted_r[3]) {sorted_r[1], sorted_r[3]} <= {sorted_r[3], sorted_r[1]};
          state_r <= S_MEDIAN;
        end

        S_MEDIAN: begin
          median_r <= ((ANGLE_W + 1)'(sorted_r[1]) + (ANGLE_W + 1)'(sorted_r[2])) >>> 1;
          state_r  <= S_CORRECT;
        end

        S_CORRECT: begin
          for (int k = 0; k < PROMPT_SUMS - 1; k++) difference_r[k] <= corrected[k];
          state_r <= S_WEIGH;
        end

        S_WEIGH: begin
          weighted_r <= weighted;
          state_r <= S_SCALE_START;
        end

        S_SCALE_START: begin
          state_r <= S_SCALE;
        end

        S_SCALE: begin
          if (mult_done) begin
            carrier_r <= carrier_new;
            state_r   <= S_AID;
          end
        end

        S_AID: begin
          if (mult_done) begin
            code_r  <= CODE_STEP_NOMINAL + NCO_W'(aid_product >>> AID_SHIFT);
            state_r <= S_COMMIT;
          end
        end

        S_COMMIT: begin
          state_r <= S_SCAN;
        end

        default: state_r <= S_SCAN;
      endcase
    end
  end

  assign o_mbox_sel = select_r;
  assign o_mbox_pop = state_r == S_CAPTURE && i_mbox_acquire[select_r];
  assign o_commit = state_r == S_COMMIT;
  assign o_commit_channel = select_r;
  assign o_commit_tag = dump_r.tag;
  assign o_commit_final = final_r;
  assign o_commit_weak = weak_r;
  assign o_carrier_step = carrier_r;
  assign o_code_step = code_r;
  assign o_apply_index = apply_index_r;

`ifndef SYNTHESIS
  // Service checks
  a_units_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (mult_start |-> !mult_busy) and (cordic_start |-> !cordic_busy));
  a_service_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    service_count_r < SERVICE_W'(SERVICE_LIMIT));
  a_pop_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mbox_pop |-> i_mbox_acquire[o_mbox_sel]);
  a_port_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_back_r && reading));
  a_start_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_write |-> !start_pending_r);
  a_start_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start_pending_r && reading |-> start_channel_r != select_r);
  a_sums_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == S_ANGLE |-> !loaded_r && read_word_r == SUMS_WORD_INDEX_W'(SUMS_WORDS));
  a_one_ms_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == S_CHECK && mult_start |-> dump_r.length_ms == DUMP_MS_W'(1));
`endif

endmodule
