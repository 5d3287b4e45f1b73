// FFT proof rules

  // Track the input rules of the port
  localparam int POINTS_W = $bits(gold_o_index);

  logic [POINTS_W-1:0] rule_count_r;
  logic                rule_inverse_r;
  logic [         3:0] rule_shift_r;
  logic                output_seen_r;
  logic                compare_o_re;
  logic                compare_o_im;

  // Count the points of the transform and hold its settings
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rule_count_r <= '0;
    end else if (i_valid) begin
      rule_count_r <= (i_first ? '0 : rule_count_r) + 1'b1;
    end
    if (i_valid && i_first) begin
      rule_inverse_r <= i_inverse;
      rule_shift_r   <= i_shift;
    end
  end

  // Keep the rules only out of reset, as the unit's own assertions do
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      assume (!(i_valid && i_flush));
      assume (!(i_valid && i_first) || rule_count_r == '0);
      assume (!(i_valid && !i_first) || rule_count_r != '0);
      assume (!i_flush || rule_count_r == '0);
      assume (!(i_valid && !i_first) || (i_inverse == rule_inverse_r && i_shift == rule_shift_r));
    end
  end

  // Compare the data from the first output point after reset. Before it the outputs carry
  // flush points, whose values the specification leaves open.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      output_seen_r <= 1'b0;
    end else if (gold_o_valid) begin
      output_seen_r <= 1'b1;
    end
  end

  assign compare_o_re = gold_o_valid || output_seen_r;
  assign compare_o_im = gold_o_valid || output_seen_r;
