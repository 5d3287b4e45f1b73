// Stamp offset addition and second normalization

module mrl_tts_stamp_sum
  import mrl_tts_pkg::*;
#(
    parameter int ADJUST_W = 34
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic        [    NS_W-1:0] i_second,
    input  logic                       i_valid,
    input  logic                       i_fine,
    input  tts_time_t                  i_base,
    input  logic signed [ADJUST_W-1:0] i_adjust,
    output logic                       o_valid,
    output logic                       o_fine,
    output tts_time_t                  o_stamp
);

  localparam int PART_W = NS_W + STAMP_FRAC_W;
  localparam int SUM_W = PART_W + 2;

  logic                     valid_r;
  logic                     fine_r;
  logic signed [ SUM_W-1:0] sum_r;
  logic        [ SEC_W-1:0] sec_r;
  logic signed [ SUM_W-1:0] second;
  logic signed [ SUM_W-1:0] sum_less;
  logic signed [ SUM_W-1:0] sum_more;
  logic                     borrow;
  logic                     carry;
  logic        [PART_W-1:0] part;

  // Add the offset to the nanoseconds and fraction
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    fine_r <= i_fine;
    sum_r  <= $signed({2'b00, i_base.ns, i_base.frac}) + SUM_W'(i_adjust);
    sec_r  <= i_base.sec;
  end

  // Bring the sum back into one second
  assign second   = $signed({2'b00, i_second, STAMP_FRAC_W'(0)});
  assign sum_less = sum_r - second;
  assign sum_more = sum_r + second;
  assign borrow   = sum_r[SUM_W-1];
  assign carry    = !sum_less[SUM_W-1];

  always_comb begin
    o_stamp = '0;
    if (borrow) begin
      part        = PART_W'(sum_more);
      o_stamp.sec = sec_r - 1'b1;
    end else if (carry) begin
      part        = PART_W'(sum_less);
      o_stamp.sec = sec_r + 1'b1;
    end else begin
      part        = PART_W'(sum_r);
      o_stamp.sec = sec_r;
    end
    o_stamp.ns   = part[PART_W-1:STAMP_FRAC_W];
    o_stamp.frac = part[STAMP_FRAC_W-1:0];
  end

  assign o_valid = valid_r;
  assign o_fine  = fine_r;

`ifndef SYNTHESIS
  // The offset stays within one second, so one carry or borrow normalizes the stamp
  a_one_second :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> borrow ? !sum_more[SUM_W-1] : sum_less < second);

  // The nanoseconds of a stamp are below the second length
  a_stamp_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_stamp.ns < i_second);
`endif

endmodule
