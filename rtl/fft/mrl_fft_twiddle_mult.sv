// FFT twiddle multiplier

module mrl_fft_twiddle_mult
  import mrl_fft_twiddle_pkg::*;
#(
    parameter int LOG2_POINTS = 11,
    parameter int LOG2_GROUP  = 11,
    parameter int DATA_W      = 16
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_advance,
    input  logic                     i_valid,
    input  logic                     i_first,
    input  logic                     i_inverse,
    input  logic signed [DATA_W-1:0] i_re,
    input  logic signed [DATA_W-1:0] i_im,
    output logic                     o_valid,
    output logic                     o_first,
    output logic                     o_inverse,
    output logic signed [DATA_W-1:0] o_re,
    output logic signed [DATA_W-1:0] o_im,
    output logic                     o_overflow
);

  localparam int EXPONENT_W = TWIDDLE_LOG2_POINTS;
  localparam int EXPONENT_SCALE = TWIDDLE_LOG2_POINTS - LOG2_GROUP;
  localparam int OFFSET_W = LOG2_GROUP - 2;
  localparam int TABLE_INDEX_W = LOG2_GROUP > 3 ? LOG2_GROUP - 3 : 1;
  localparam int TWIDDLE_W = TWIDDLE_MAG_W + 1;
  // A part is at most 2^15 times 46,341 in size, so the rows are summed modulo 2^32 and carry
  // nothing above that
  localparam int PRODUCT_W = DATA_W + TWIDDLE_W - 1;
  localparam int DIGITS = (TWIDDLE_W + 1) / 2;
  localparam int FACTOR_W = DATA_W + 1;
  localparam int SELECT_W = FACTOR_W + 1;
  localparam int SUM_W = DATA_W + 2;
  localparam int COMMON_ROWS = DIGITS + 2;
  localparam int PART_ROWS = DIGITS + 3;
  localparam int SCALE_ROWS = TWIDDLE_MAG_W + 1;
  localparam bit EIGHTH = LOG2_GROUP == TWIDDLE_LOG2_GROUP_MIN;
  localparam int TREES = EIGHTH ? 2 : 3;
  localparam int TREE_ROWS = EIGHTH ? SCALE_ROWS : PART_ROWS;
  localparam int ROUNDED_W = PRODUCT_W - TWIDDLE_FRAC;
  localparam logic signed [ROUNDED_W-1:0] DATA_MIN = -(ROUNDED_W'(1) <<< (DATA_W - 1));
  localparam logic signed [ROUNDED_W-1:0] DATA_MAX = (ROUNDED_W'(1) <<< (DATA_W - 1)) - 1;

  logic        [   LOG2_POINTS-1:0]                               position_r;
  logic        [   LOG2_POINTS-1:0]                               position;
  logic        [               1:0]                               quarter;
  logic        [      OFFSET_W-1:0]                               offset;
  logic        [      OFFSET_W+1:0]                               group_exponent;
  logic        [    EXPONENT_W-1:0]                               exponent;
  logic        [               2:0]                               octant;
  logic        [OCTANT_INDEX_W-1:0]                               octant_index;
  logic                                                           diagonal;
  logic        [ TABLE_INDEX_W-1:0]                               table_index;
  logic        [ TWIDDLE_MAG_W-1:0]                               table_cos;
  logic        [ TWIDDLE_MAG_W-1:0]                               table_sin;
  logic signed [     TWIDDLE_W-1:0]                               base_cos;
  logic signed [     TWIDDLE_W-1:0]                               base_sin;
  logic signed [     TWIDDLE_W-1:0]                               twiddle_cos;
  logic signed [     TWIDDLE_W-1:0]                               twiddle_sin;

  // Pipeline registers
  logic                                                           valid_r        [4];
  logic                                                           first_r        [4];
  logic                                                           inverse_r      [4];
  logic signed [        DATA_W-1:0]                               index_re_r;
  logic signed [        DATA_W-1:0]                               index_im_r;
  logic        [               2:0]                               octant_r;
  logic                                                           diagonal_r;
  logic        [ TABLE_INDEX_W-1:0]                               table_index_r;
  logic        [     PRODUCT_W-1:0]                               re_sum;
  logic        [     PRODUCT_W-1:0]                               re_carry;
  logic        [     PRODUCT_W-1:0]                               im_sum;
  logic        [     PRODUCT_W-1:0]                               im_carry;
  logic        [    TWIDDLE_FRAC:0]                               re_low;
  logic        [    TWIDDLE_FRAC:0]                               im_low;
  logic        [     ROUNDED_W-1:0]                               re_sum_r;
  logic        [     ROUNDED_W-1:0]                               re_carry_r;
  logic                                                           re_round_r;
  logic        [     ROUNDED_W-1:0]                               im_sum_r;
  logic        [     ROUNDED_W-1:0]                               im_carry_r;
  logic                                                           im_round_r;
  logic        [         TREES-1:0][TREE_ROWS-1:0][PRODUCT_W-1:0] tree_rows;
  logic        [         TREES-1:0][PRODUCT_W-1:0]                tree_sum;
  logic        [         TREES-1:0][PRODUCT_W-1:0]                tree_carry;
  logic signed [     ROUNDED_W-1:0]                               rounded_re;
  logic signed [     ROUNDED_W-1:0]                               rounded_im;
  logic                                                           saturate_re;
  logic                                                           saturate_im;

  // Radix-4 Booth rows of x times t, negated on request, and a last row of the negation ones
  function automatic logic [DIGITS:0][PRODUCT_W-1:0] booth_rows(
      logic signed [FACTOR_W-1:0] x, logic signed [TWIDDLE_W-1:0] t, logic negate);
    logic [DIGITS:0][PRODUCT_W-1:0] rows;
    logic [2*DIGITS:0] recoded;
    logic [2:0] digit;
    logic [SELECT_W-1:0] select;
    logic negative;
    recoded = {(2 * DIGITS)'(t), 1'b0};
    rows[DIGITS] = '0;
    for (int row = 0; row < DIGITS; row++) begin
      digit = recoded[2*row+:3];
      case (digit)
        3'b001, 3'b010, 3'b101, 3'b110: select = SELECT_W'(x);
        3'b011, 3'b100: select = {x, 1'b0};
        default: select = '0;
      endcase
      negative = (digit[2] ^ negate) && digit != 3'b000 && digit != 3'b111;
      if (negative) begin
        select = ~select;
      end

      // Flip the sign bit instead of extending it, and let ROW_BIAS take back the offset
      rows[row] = PRODUCT_W'({~select[SELECT_W-1], select[SELECT_W-2:0]}) << (2 * row);
      rows[DIGITS][2*row] = negative;
    end
    return rows;
  endfunction

  // Rounding half up, less the offset of every flipped sign bit in the rows of both products
  function automatic logic [PRODUCT_W-1:0] row_bias();
    logic [PRODUCT_W-1:0] bias;
    bias = PRODUCT_W'(1) << (TWIDDLE_FRAC - 1);
    for (int row = 0; row < DIGITS; row++) begin
      bias = bias - (PRODUCT_W'(2) << (SELECT_W - 1 + 2 * row));
    end
    return bias;
  endfunction

  // Rows of value times the 45 degree twiddle, or times 2^15 off the diagonal. A row that is off
  // keeps its inverted sign bit, so the offset in SCALE_BIAS holds either way.
  function automatic logic [TWIDDLE_MAG_W-1:0][PRODUCT_W-1:0] scale_rows(
      logic signed [SUM_W-1:0] value, logic on_diagonal);
    logic [TWIDDLE_MAG_W-1:0][PRODUCT_W-1:0] rows;
    logic enable;
    for (int row = 0; row < TWIDDLE_MAG_W; row++) begin
      enable = on_diagonal ? TWIDDLE_DIAGONAL[row] : row == TWIDDLE_FRAC;
      rows[row] = PRODUCT_W'({~(enable && value[SUM_W-1]), enable ? value[SUM_W-2:0] : '0}) << row;
    end
    return rows;
  endfunction

  function automatic logic [PRODUCT_W-1:0] scale_bias();
    logic [PRODUCT_W-1:0] bias;
    bias = PRODUCT_W'(1) << (TWIDDLE_FRAC - 1);
    for (int row = 0; row < TWIDDLE_MAG_W; row++) begin
      bias = bias - (PRODUCT_W'(1) << (SUM_W - 1 + row));
    end
    return bias;
  endfunction

  // Size the adder trees, and count the rows left after each level of full adders
  function automatic int tree_size(int tree);
    if (EIGHTH) begin
      return SCALE_ROWS;
    end
    return tree == 0 ? COMMON_ROWS : PART_ROWS;
  endfunction

  function automatic int reduced(int count);
    return 2 * (count / 3) + count % 3;
  endfunction

  function automatic int rows_at(int size, int level);
    int count;
    count = size;
    for (int step = 0; step < level; step++) begin
      count = reduced(count);
    end
    return count;
  endfunction

  function automatic int level_count(int size);
    int count;
    int levels;
    count  = size;
    levels = 0;
    while (count > 2) begin
      count  = reduced(count);
      levels = levels + 1;
    end
    return levels;
  endfunction

  // Take an operand with the sign of a twiddle part, or zero
  function automatic logic signed [SUM_W-1:0] signed_operand(logic signed [DATA_W-1:0] value,
                                                             logic signed [TWIDDLE_W-1:0] part);
    if (part == '0) begin
      return '0;
    end
    return part < 0 ? -SUM_W'(value) : SUM_W'(value);
  endfunction

  // Track the input position
  assign position = i_first ? '0 : position_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= '0;
    end else if (i_advance) begin
      position_r <= position + 1'b1;
    end
  end

  // Multiply the offset by the bit-reversed quarter
  assign quarter = position[LOG2_GROUP-1-:2];
  assign offset = position[OFFSET_W-1:0];
  assign group_exponent = (quarter[1] ? (OFFSET_W + 2)'(offset) : '0) +
      (quarter[0] ? (OFFSET_W + 2)'({offset, 1'b0}) : '0);
  assign exponent = EXPONENT_W'(group_exponent) << EXPONENT_SCALE;

  // Fold the exponent into the first octant
  assign octant = exponent[EXPONENT_W-1-:3];
  assign octant_index = octant[0] ?
      OCTANT_INDEX_W'((1 << (EXPONENT_W - 3)) - exponent[EXPONENT_W-4:0]) :
      OCTANT_INDEX_W'(exponent[EXPONENT_W-4:0]);

  // Split off the 45 degree point and scale the index to the table of the group
  assign diagonal = octant_index[OCTANT_INDEX_W-1];
  assign table_index = TABLE_INDEX_W'({1'b0, octant_index[OCTANT_INDEX_W-2:0]} >> EXPONENT_SCALE);

  // Register the table index with the operands, to keep the table lookup in a cycle of its own
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      index_re_r    <= i_re;
      index_im_r    <= i_im;
      octant_r      <= octant;
      diagonal_r    <= diagonal;
      table_index_r <= table_index;
    end
  end

  // Look up the table of the group
  case (LOG2_GROUP)
    3: begin : g_table_8
      assign table_cos = cosine_8(table_index_r);
      assign table_sin = sine_8(table_index_r);
    end
    4: begin : g_table_16
      assign table_cos = cosine_16(table_index_r);
      assign table_sin = sine_16(table_index_r);
    end
    5: begin : g_table_32
      assign table_cos = cosine_32(table_index_r);
      assign table_sin = sine_32(table_index_r);
    end
    6: begin : g_table_64
      assign table_cos = cosine_64(table_index_r);
      assign table_sin = sine_64(table_index_r);
    end
    7: begin : g_table_128
      assign table_cos = cosine_128(table_index_r);
      assign table_sin = sine_128(table_index_r);
    end
    8: begin : g_table_256
      assign table_cos = cosine_256(table_index_r);
      assign table_sin = sine_256(table_index_r);
    end
    9: begin : g_table_512
      assign table_cos = cosine_512(table_index_r);
      assign table_sin = sine_512(table_index_r);
    end
    10: begin : g_table_1024
      assign table_cos = cosine_1024(table_index_r);
      assign table_sin = sine_1024(table_index_r);
    end
    11: begin : g_table_2048
      assign table_cos = cosine_2048(table_index_r);
      assign table_sin = sine_2048(table_index_r);
    end
  endcase

  // Rebuild cosine and sine of the full angle
  assign base_cos = TWIDDLE_W'(diagonal_r ? TWIDDLE_DIAGONAL : table_cos);
  assign base_sin = TWIDDLE_W'(diagonal_r ? TWIDDLE_DIAGONAL : table_sin);

  always_comb begin
    case (octant_r)
      3'd0: begin
        twiddle_cos = base_cos;
        twiddle_sin = base_sin;
      end
      3'd1: begin
        twiddle_cos = base_sin;
        twiddle_sin = base_cos;
      end
      3'd2: begin
        twiddle_cos = -base_sin;
        twiddle_sin = base_cos;
      end
      3'd3: begin
        twiddle_cos = -base_cos;
        twiddle_sin = base_sin;
      end
      3'd4: begin
        twiddle_cos = -base_cos;
        twiddle_sin = -base_sin;
      end
      3'd5: begin
        twiddle_cos = -base_sin;
        twiddle_sin = -base_cos;
      end
      3'd6: begin
        twiddle_cos = base_sin;
        twiddle_sin = -base_cos;
      end
      default: begin
        twiddle_cos = base_cos;
        twiddle_sin = -base_sin;
      end
    endcase
  end

  if (EIGHTH) begin : g_eighth
    localparam logic [PRODUCT_W-1:0] SCALE_BIAS = scale_bias();

    logic signed [    SUM_W-1:0] cos_a;
    logic signed [    SUM_W-1:0] cos_b;
    logic signed [    SUM_W-1:0] sin_a;
    logic signed [    SUM_W-1:0] sin_b;
    logic signed [    SUM_W-1:0] sum_re_r;
    logic signed [    SUM_W-1:0] sum_im_r;
    logic                        scale_diagonal_r;
    logic signed [TWIDDLE_W-1:0] conjugate_sin;

    // Every twiddle of an 8-point group is a multiple of 45 degrees, so each part is 0, ±2^15 or
    // ±TWIDDLE_DIAGONAL, and both parts have the same size. The operands are summed by sign first,
    // which leaves one multiply by a constant for each output part.
    assign conjugate_sin = inverse_r[0] ? -twiddle_sin : twiddle_sin;
    assign cos_a = signed_operand(index_re_r, twiddle_cos);
    assign cos_b = signed_operand(index_im_r, twiddle_cos);
    assign sin_a = signed_operand(index_re_r, conjugate_sin);
    assign sin_b = signed_operand(index_im_r, conjugate_sin);

    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        sum_re_r         <= cos_a + sin_b;
        sum_im_r         <= cos_b - sin_a;
        scale_diagonal_r <= diagonal_r;
      end
    end

    // Scale each sum in a tree of its own
    assign tree_rows[0] = (TREE_ROWS * PRODUCT_W)'({
      SCALE_BIAS, scale_rows(sum_re_r, scale_diagonal_r)
    });
    assign tree_rows[1] = (TREE_ROWS * PRODUCT_W)'({
      SCALE_BIAS, scale_rows(sum_im_r, scale_diagonal_r)
    });

    assign re_sum = tree_sum[0];
    assign re_carry = tree_carry[0];
    assign im_sum = tree_sum[1];
    assign im_carry = tree_carry[1];
  end else begin : g_general
    localparam logic [PRODUCT_W-1:0] ROW_BIAS = row_bias();

    logic signed [ FACTOR_W-1:0] a_r;
    logic signed [ FACTOR_W-1:0] b_r;
    logic signed [ FACTOR_W-1:0] sum_r;
    logic signed [TWIDDLE_W-1:0] cos_r;
    logic signed [TWIDDLE_W-1:0] minus_r;
    logic signed [TWIDDLE_W-1:0] plus_r;
    logic signed [TWIDDLE_W-1:0] difference;
    logic signed [TWIDDLE_W-1:0] total;

    // Form the twiddle sums. Conjugating for an inverse only swaps them, so no negation is needed.
    assign difference = twiddle_cos - twiddle_sin;
    assign total = twiddle_cos + twiddle_sin;

    // Register the operands, their sum and the twiddle sums. With (a + jb)(c - js), the parts are
    // re = c(a + b) - b(c - s) and im = c(a + b) - a(c + s), which takes three products instead of
    // four. Both twiddle sums stay within ±46,341.
    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        a_r     <= FACTOR_W'(index_re_r);
        b_r     <= FACTOR_W'(index_im_r);
        sum_r   <= FACTOR_W'(index_re_r) + FACTOR_W'(index_im_r);
        cos_r   <= twiddle_cos;
        minus_r <= inverse_r[0] ? total : difference;
        plus_r  <= inverse_r[0] ? difference : total;
      end
    end

    // Reduce the shared product in the first tree, then each part with its own product
    assign tree_rows[0] = (TREE_ROWS * PRODUCT_W)'({ROW_BIAS, booth_rows(sum_r, cos_r, 1'b0)});
    assign tree_rows[1] = (TREE_ROWS * PRODUCT_W)'({
      tree_carry[0], tree_sum[0], booth_rows(b_r, minus_r, 1'b1)
    });
    assign tree_rows[2] = (TREE_ROWS * PRODUCT_W)'({
      tree_carry[0], tree_sum[0], booth_rows(a_r, plus_r, 1'b1)
    });

    assign re_sum = tree_sum[1];
    assign re_carry = tree_carry[1];
    assign im_sum = tree_sum[2];
    assign im_carry = tree_carry[2];
  end

  // Add each group of three rows into a sum row and a carry row, and pass the rest on
  for (genvar tree = 0; tree < TREES; tree++) begin : g_tree
    localparam int SIZE = tree_size(tree);
    localparam int LEVELS = level_count(SIZE);

    logic [LEVELS:0][TREE_ROWS-1:0][PRODUCT_W-1:0] level_rows;

    assign level_rows[0] = tree_rows[tree];

    for (genvar level = 0; level < LEVELS; level++) begin : g_level
      localparam int COUNT = rows_at(SIZE, level);
      localparam int GROUPS = COUNT / 3;
      localparam int LEFT = COUNT - 3 * GROUPS;
      localparam int NEXT = reduced(COUNT);

      for (genvar group = 0; group < GROUPS; group++) begin : g_adder
        logic [PRODUCT_W-1:0] x;
        logic [PRODUCT_W-1:0] y;
        logic [PRODUCT_W-1:0] z;

        assign x = level_rows[level][3*group];
        assign y = level_rows[level][3*group+1];
        assign z = level_rows[level][3*group+2];
        assign level_rows[level+1][2*group] = x ^ y ^ z;
        assign level_rows[level+1][2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end

      for (genvar row = 0; row < LEFT; row++) begin : g_pass
        assign level_rows[level+1][2*GROUPS+row] = level_rows[level][3*GROUPS+row];
      end

      for (genvar row = NEXT; row < TREE_ROWS; row++) begin : g_unused
        assign level_rows[level+1][row] = '0;
      end
    end

    assign tree_sum[tree]   = level_rows[LEVELS][0];
    assign tree_carry[tree] = level_rows[LEVELS][1];
  end

  // Add the bits below the rounding point and keep their carry with the upper words
  assign re_low = {1'b0, re_sum[TWIDDLE_FRAC-1:0]} + {1'b0, re_carry[TWIDDLE_FRAC-1:0]};
  assign im_low = {1'b0, im_sum[TWIDDLE_FRAC-1:0]} + {1'b0, im_carry[TWIDDLE_FRAC-1:0]};

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      re_sum_r   <= re_sum[PRODUCT_W-1:TWIDDLE_FRAC];
      re_carry_r <= re_carry[PRODUCT_W-1:TWIDDLE_FRAC];
      re_round_r <= re_low[TWIDDLE_FRAC];
      im_sum_r   <= im_sum[PRODUCT_W-1:TWIDDLE_FRAC];
      im_carry_r <= im_carry[PRODUCT_W-1:TWIDDLE_FRAC];
      im_round_r <= im_low[TWIDDLE_FRAC];
    end
  end

  // Add the upper words of (a + jb)(cos - j sin), which gives the rounded part, then limit
  assign rounded_re  = re_sum_r + re_carry_r + ROUNDED_W'(re_round_r);
  assign rounded_im  = im_sum_r + im_carry_r + ROUNDED_W'(im_round_r);
  assign saturate_re = rounded_re > DATA_MAX || rounded_re < DATA_MIN;
  assign saturate_im = rounded_im > DATA_MAX || rounded_im < DATA_MIN;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      if (saturate_re) begin
        o_re <= rounded_re[ROUNDED_W-1] ? DATA_MIN[DATA_W-1:0] : DATA_MAX[DATA_W-1:0];
      end else begin
        o_re <= rounded_re[DATA_W-1:0];
      end
      if (saturate_im) begin
        o_im <= rounded_im[ROUNDED_W-1] ? DATA_MIN[DATA_W-1:0] : DATA_MAX[DATA_W-1:0];
      end else begin
        o_im <= rounded_im[DATA_W-1:0];
      end
    end
  end

  assign o_overflow = i_advance && valid_r[2] && (saturate_re || saturate_im);

  // Shift the tags along with the data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < 4; k++) begin
        valid_r[k]   <= 1'b0;
        first_r[k]   <= 1'b0;
        inverse_r[k] <= 1'b0;
      end
    end else if (i_advance) begin
      valid_r[0]   <= i_valid;
      first_r[0]   <= i_first;
      inverse_r[0] <= i_inverse;
      for (int k = 1; k < 4; k++) begin
        valid_r[k]   <= valid_r[k-1];
        first_r[k]   <= first_r[k-1];
        inverse_r[k] <= inverse_r[k-1];
      end
    end
  end

  assign o_valid   = valid_r[3];
  assign o_first   = first_r[3];
  assign o_inverse = inverse_r[3];

`ifndef SYNTHESIS
  // The group fits the transform and the table
  initial begin
    assert (LOG2_GROUP >= TWIDDLE_LOG2_GROUP_MIN && LOG2_GROUP <= LOG2_POINTS &&
            LOG2_POINTS <= TWIDDLE_LOG2_POINTS)
    else $fatal(1, "mrl_fft_twiddle_mult: group 2^%0d does not fit", LOG2_GROUP);
  end

  // A transform enters whole, so position 0 carries its first point
  a_first_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_advance && i_valid && !i_first |-> position_r != '0)
  else $error("mrl_fft_twiddle_mult: transform without a first point");

  // The product stays inside the data range
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_overflow)
  else $error("mrl_fft_twiddle_mult: product saturated");
`endif

endmodule
