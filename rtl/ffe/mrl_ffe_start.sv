// Handover start command

module mrl_ffe_start
  import mrl_pkg::*;
  import mrl_ffe_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_start,
    input  ffe_request_t i_request,
    output logic         o_busy,
    output logic         o_ready,
    output ch_cmd_t      o_cmd,
    input  logic         i_release
);

  localparam int PRODUCT_A_W = PERIOD_W;
  localparam int PRODUCT_B_W = 32;
  localparam int PRODUCT_W = PRODUCT_A_W + PRODUCT_B_W;
  localparam int POSITION_W = mrl_acq_pkg::ACQ_INDEX_W + PEAK_FRAC_W + 1;
  localparam int LEAD_SUM_W = AGE_W + 1 + 13;
  localparam int AID_PRODUCT_W = NCO_W + 17;
  localparam int AID_LIMIT_W = 16;
  localparam int ADVANCE_LIMIT = 7;

  typedef enum logic [3:0] {
    S_IDLE,
    S_AID,
    S_SQUARE,
    S_ROOT_PEAK,
    S_ROOT_BEFORE,
    S_ROOT_AFTER,
    S_DIVIDE,
    S_EPOCH,
    S_ADVANCE,
    S_PHASE,
    S_READY
  } state_e;

  state_e                            state_r;
  ffe_request_t                      request_r;
  logic signed   [        NCO_W-1:0] aid_r;
  logic          [2*AID_LIMIT_W-1:0] aid_square_r;
  logic          [  MAGNITUDE_W-1:0] root_peak_r;
  logic          [  MAGNITUDE_W-1:0] root_before_r;
  logic          [          AGE_W:0] lead_r;
  logic          [     PERIOD_W-1:0] period_r;
  logic          [    PERIODS_W-1:0] periods_r;
  logic signed   [     OFFSET_W-1:0] offset_r;
  logic signed   [      EPOCH_W-1:0] epoch_r;
  logic          [              2:0] advance_count_r;
  logic                              after_heavier_r;
  sample_index_t                     start_index_r;
  logic          [        NCO_W-1:0] code_phase_r;

  // Shared multiplier, square root and divider
  logic                              mult_start;
  logic                              mult_busy;
  logic          [  PRODUCT_A_W-1:0] mult_a;
  logic          [  PRODUCT_B_W-1:0] mult_b;
  logic                              mult_done;
  // The top bits of the product are never set by the operands used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [    PRODUCT_W-1:0] mult_product;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                              root_start;
  logic                              root_busy;
  logic          [2*MAGNITUDE_W-1:0] root_radicand;
  logic                              root_done;
  logic          [  MAGNITUDE_W-1:0] root;

  logic                              divide_start;
  logic                              divide_busy;
  logic          [    MAGNITUDE_W:0] dividend;
  logic          [    MAGNITUDE_W:0] divisor;
  logic                              divide_done;
  logic          [   QUOTIENT_W-1:0] quotient;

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

  mrl_ffe_sqrt #(
      .ROOT_W(MAGNITUDE_W)
  ) u_sqrt (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (root_start),
      .i_radicand(root_radicand),
      .o_busy    (root_busy),
      .o_done    (root_done),
      .o_root    (root)
  );

  mrl_divider #(
      .WIDTH     (MAGNITUDE_W + 1),
      .QUOTIENT_W(QUOTIENT_W)
  ) u_divider (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (divide_start),
      .i_dividend(dividend),
      .i_divisor (divisor),
      .o_busy    (divide_busy),
      .o_done    (divide_done),
      .o_quotient(quotient)
  );

  // Carrier aiding of the acquisition frequency, rounded toward minus infinity
  logic signed [AID_PRODUCT_W-1:0] aid_magnitude;
  logic signed [AID_PRODUCT_W-1:0] aid_product;
  logic signed [        NCO_W-1:0] aid;

  assign aid_magnitude = $signed({1'b0, mult_product[AID_PRODUCT_W-2:0]});
  assign aid_product = request_r.frequency[NCO_W-1] ? -aid_magnitude : aid_magnitude;
  assign aid = NCO_W'(aid_product >>> AID_SHIFT);

  logic [AID_LIMIT_W-1:0] aid_magnitude_low;

  assign aid_magnitude_low = AID_LIMIT_W'(aid[NCO_W-1] ? -aid : aid);

  // Interpolation operands, with the peak raised to its larger neighbour if it fell below
  logic [MAGNITUDE_W-1:0] root_after;
  logic [MAGNITUDE_W-1:0] root_high;
  logic [MAGNITUDE_W-1:0] root_low;
  logic [MAGNITUDE_W-1:0] root_top;

  assign root_after = root;
  assign root_high = root_after > root_before_r ? root_after : root_before_r;
  assign root_low = root_after > root_before_r ? root_before_r : root_after;
  assign root_top = root_peak_r > root_high ? root_peak_r : root_high;
  assign dividend = (MAGNITUDE_W + 1)'(root_high - root_low);
  assign divisor = {root_top - root_low, 1'b0};

  // Peak position in 1/256 output sample and epoch offset in 2^-15 input sample
  logic signed [POSITION_W-1:0] peak_position;
  logic        [QUOTIENT_W-1:0] quotient_rounded;
  logic signed [POSITION_W-1:0] shift;
  logic signed [POSITION_W-1:0] position;
  logic signed [  OFFSET_W-1:0] offset;

  assign peak_position = $signed({1'b0, request_r.code_phase, PEAK_FRAC_W'(0)});
  assign quotient_rounded = QUOTIENT_W'(quotient + QUOTIENT_W'(1)) >> 1;
  assign shift = $signed(POSITION_W'(quotient_rounded));
  assign position = after_heavier_r ? peak_position + shift : peak_position - shift;
  assign offset = (OFFSET_W'(position) <<< 10) - OFFSET_W'(position);

  // Code period 16368 * 2^28 / (2^28 + aid) in 2^-32 sample to second order, and a low
  // estimate of the periods to go
  logic signed [    PERIOD_W:0] period_base;
  logic        [  PERIOD_W-1:0] period_square;
  logic        [LEAD_SUM_W-1:0] lead_scaled;
  logic        [ PERIODS_W+1:0] periods_estimate;

  assign period_base = (PERIOD_W + 1)'(64'sd1 <<< 32) - ((PERIOD_W + 1)'(aid_r) <<< 4);
  assign period_square = PERIOD_W'((((PERIOD_W + 1)'(aid_square_r) << 14)
                                   - ((PERIOD_W + 1)'(aid_square_r) << 4)) >> 24);
  assign lead_scaled = (LEAD_SUM_W'(lead_r) << 12) + (LEAD_SUM_W'(lead_r) << 2);
  assign periods_estimate = (PERIODS_W + 2)'(lead_scaled >> PERIOD_RECIPROCAL_SHIFT);

  sample_index_t lead_full;

  assign lead_full = request_r.earliest_start - request_r.snap_start_index;

  // Whole and fractional start sample of the first epoch at or after the lead
  logic signed [EPOCH_W-1:0] lead_epoch;
  logic        [  NCO_W-1:0] fraction;
  logic        [  NCO_W-1:0] code_step;

  assign lead_epoch = $signed(EPOCH_W'({lead_r, 32'd0}));
  assign fraction   = NCO_W'(-epoch_r[31:0]);
  assign code_step  = CODE_STEP_NOMINAL + aid_r;

  always_comb begin
    mult_start = 1'b0;
    mult_a = '0;
    mult_b = '0;
    root_start = 1'b0;
    root_radicand = '0;
    divide_start = 1'b0;
    case (state_r)
      S_IDLE: begin
        mult_start = i_start;
        mult_a = PRODUCT_A_W'(i_request.frequency[NCO_W-1] ? NCO_W'(-i_request.frequency)
                                                          : NCO_W'(i_request.frequency));
        mult_b = PRODUCT_B_W'(AID_MULT);
      end
      S_AID: begin
        mult_start = mult_done;
        mult_a = PRODUCT_A_W'(aid_magnitude_low);
        mult_b = PRODUCT_B_W'(aid_magnitude_low);
      end
      S_SQUARE: begin
        root_start = mult_done;
        root_radicand = request_r.peak;
      end
      S_ROOT_PEAK: begin
        root_start = root_done;
        root_radicand = request_r.peak_before;
      end
      S_ROOT_BEFORE: begin
        root_start = root_done;
        root_radicand = request_r.peak_after;
      end
      S_ROOT_AFTER: begin
        divide_start = root_done;
      end
      S_DIVIDE: begin
        mult_start = divide_done;
        mult_a = period_r;
        mult_b = PRODUCT_B_W'(periods_r);
      end
      S_ADVANCE: begin
        mult_start = epoch_r >= lead_epoch;
        mult_a = PRODUCT_A_W'(fraction);
        mult_b = PRODUCT_B_W'(code_step);
      end
      default: ;
    endcase
  end

  // Step through the start computation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      request_r <= '0;
      aid_r <= '0;
      aid_square_r <= '0;
      root_peak_r <= '0;
      root_before_r <= '0;
      after_heavier_r <= 1'b0;
      lead_r <= '0;
      period_r <= '0;
      periods_r <= '0;
      offset_r <= '0;
      epoch_r <= '0;
      advance_count_r <= '0;
      start_index_r <= '0;
      code_phase_r <= '0;
    end else begin
      case (state_r)
        // Follow the request port while idle, so that the accept decision drives no register enables
        S_IDLE: begin
          request_r <= i_request;
          if (i_start) state_r <= S_AID;
        end

        S_AID: begin
          lead_r <= (AGE_W + 1)'(lead_full);
          if (mult_done) begin
            aid_r   <= aid;
            state_r <= S_SQUARE;
          end
        end

        S_SQUARE: begin
          if (mult_done) begin
            aid_square_r <= (2 * AID_LIMIT_W)'(mult_product);
            state_r <= S_ROOT_PEAK;
          end
        end

        S_ROOT_PEAK: begin
          period_r <= PERIOD_W'((period_base <<< 14) - (period_base <<< 4)) + period_square;
          periods_r <= periods_estimate > (PERIODS_W + 2)'(2) ? PERIODS_W'(periods_estimate - 2) : '0;
          if (root_done) begin
            root_peak_r <= root;
            state_r <= S_ROOT_BEFORE;
          end
        end

        S_ROOT_BEFORE: begin
          if (root_done) begin
            root_before_r <= root;
            state_r <= S_ROOT_AFTER;
          end
        end

        S_ROOT_AFTER: begin
          if (root_done) begin
            after_heavier_r <= root_after > root_before_r;
            state_r <= S_DIVIDE;
          end
        end

        S_DIVIDE: begin
          if (divide_done) begin
            offset_r <= offset;
            state_r  <= S_EPOCH;
          end
        end

        S_EPOCH: begin
          if (mult_done) begin
            epoch_r <= (EPOCH_W'(offset_r) <<< (PERIOD_FRAC_W - OFFSET_FRAC_W)) + $signed(
                {1'b0, mult_product[EPOCH_W-2:0]}
            );
            advance_count_r <= '0;
            state_r <= S_ADVANCE;
          end
        end

        S_ADVANCE: begin
          if (epoch_r < lead_epoch) begin
            epoch_r <= epoch_r + $signed(EPOCH_W'(period_r));
            advance_count_r <= advance_count_r + 1'b1;
          end else begin
            start_index_r <= request_r.snap_start_index + sample_index_t'(epoch_r >>> PERIOD_FRAC_W)
                             + sample_index_t'(epoch_r[31:0] != '0);
            state_r <= S_PHASE;
          end
        end

        S_PHASE: begin
          if (mult_done) begin
            code_phase_r <= mult_product[2*NCO_W-1:NCO_W];
            state_r <= S_READY;
          end
        end

        S_READY: begin
          if (i_release) state_r <= S_IDLE;
        end

        default: state_r <= S_IDLE;
      endcase
    end
  end

  // Start command of the channel
  always_comb begin
    o_cmd = '0;
    o_cmd.op = CMD_START;
    o_cmd.channel = request_r.channel;
    o_cmd.mode = MODE_ACQUIRE;
    o_cmd.g2_seed = g2_seed(request_r.prn);
    o_cmd.start_index = start_index_r;
    o_cmd.code_phase = code_phase_r;
    o_cmd.code_step = code_step;
    o_cmd.carrier_step = request_r.frequency;
    o_cmd.carrier_phase = '0;
    o_cmd.spacing = request_r.spacing;
    o_cmd.profile = request_r.profile;
  end

  assign o_busy  = state_r != S_IDLE;
  assign o_ready = state_r == S_READY;

`ifndef SYNTHESIS
  // Sequencing checks
  a_units_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (mult_start |-> !mult_busy) and (root_start |-> !root_busy) and (divide_start |-> !divide_busy));
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == S_IDLE);
  a_release_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> state_r == S_READY);
  a_advance_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance_count_r < 3'(ADVANCE_LIMIT));
  a_quotient_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == S_DIVIDE && divide_done |-> quotient <= QUOTIENT_W'(1 << PEAK_FRAC_W));
  a_aid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == S_SQUARE |-> aid_r < NCO_W'(1 << AID_LIMIT_W) && aid_r > -NCO_W'(1 << AID_LIMIT_W));
  a_lead_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == S_AID |-> lead_full < (sample_index_t'(1) << (AGE_W + 1)));
  a_start_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == S_READY |-> start_index_r >= request_r.earliest_start);
`endif

endmodule
