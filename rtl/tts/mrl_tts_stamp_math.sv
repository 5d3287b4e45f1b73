// Stamp arithmetic of the three sources

module mrl_tts_stamp_math
  import mrl_tts_pkg::*;
#(
    parameter int ADJUST_W = REG_DATA_W + 2
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  tts_time_t                    i_time,
    input  logic        [    ADDEND_W:0] i_addend,
    // detected marks
    input  logic                         i_tx_valid,
    input  logic                         i_rx_valid,
    input  logic                         i_rx_late,
    input  logic                         i_rx_fine,
    input  logic        [   PHASE_W-1:0] i_rx_position,
    input  logic                         i_pulse_valid,
    input  logic                         i_pulse_rise,
    // delays
    input  logic signed [REG_DATA_W-1:0] i_tx_delay,
    input  logic signed [REG_DATA_W-1:0] i_rx_delay,
    input  logic signed [REG_DATA_W-1:0] i_pulse_delay,
    input  logic signed [REG_DATA_W-1:0] i_pulse_corr,
    output logic                         o_pulse_corr_used,
    // times and offsets, in source order
    output logic        [           2:0] o_valid,
    output logic        [           2:0] o_fine,
    output tts_time_t                    o_base           [3],
    output logic signed [  ADJUST_W-1:0] o_adjust         [3]
);

  localparam int TIME_DEPTH = 6;
  localparam int ADDEND_DEPTH = 4;
  localparam int ADDEND_FULL_W = ADDEND_W + 1;
  localparam int HALF_W = PHASE_W / 2;
  localparam int PART_W = ADDEND_FULL_W + HALF_W;
  localparam int PRODUCT_W = ADDEND_FULL_W + PHASE_W;

  // The position times the addend is in 2^-48 ns, and a quarter of the addend is the addend
  // shifted by 2 in 2^-32 ns, each shifted down to 2^-16 ns
  localparam int PRODUCT_SHIFT = PHASE_W + FRAC_W - STAMP_FRAC_W;
  localparam int QUARTER_SHIFT = 2 + FRAC_W - STAMP_FRAC_W;
  localparam int QUARTER_W = ADDEND_FULL_W - QUARTER_SHIFT;

  // Taps of the time line, counted in cycles back from the cycle that reads them
  localparam int TX_TAP = 2;
  localparam int PULSE_TAP = 4;
  localparam int RX_TAP = 5;
  localparam int PULSE_ADDEND_TAP = 2;
  localparam int RX_ADDEND_TAP = 3;

  tts_time_t                       time_line_r       [  1:TIME_DEPTH];
  logic        [ADDEND_FULL_W-1:0] addend_line_r     [1:ADDEND_DEPTH];

  // Transmit
  logic                            tx_valid_1_r;
  logic                            tx_valid_2_r;
  logic signed [     ADJUST_W-1:0] tx_adjust_2_r;

  // Receive
  logic                            rx_valid_1_r;
  logic                            rx_late_1_r;
  logic                            rx_fine_1_r;
  logic        [       PART_W-1:0] rx_high_1_r;
  logic        [       PART_W-1:0] rx_low_1_r;
  logic                            rx_valid_2_r;
  logic                            rx_late_2_r;
  logic                            rx_fine_2_r;
  logic signed [     ADJUST_W-1:0] rx_adjust_2_r;
  logic        [ADDEND_FULL_W-1:0] rx_addend;
  logic        [    PRODUCT_W-1:0] rx_product;

  // Pulse
  logic                            pulse_valid_1_r;
  logic                            pulse_rise_1_r;
  logic        [    QUARTER_W-1:0] pulse_quarter_1_r;
  logic                            pulse_valid_2_r;
  logic signed [     ADJUST_W-1:0] pulse_adjust_2_r;
  logic signed [     ADJUST_W-1:0] pulse_quarter;

  // Keep the time and the addend of the last cycles. The line runs through the reset, so it is
  // full again when the first mark after the reset is stamped.
  always_ff @(posedge i_clk) begin
    time_line_r[1]   <= i_time;
    addend_line_r[1] <= i_addend;
    for (int i = 2; i <= TIME_DEPTH; i++) begin
      time_line_r[i] <= time_line_r[i-1];
    end
    for (int i = 2; i <= ADDEND_DEPTH; i++) begin
      addend_line_r[i] <= addend_line_r[i-1];
    end
  end

  // Valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_valid_1_r    <= 1'b0;
      tx_valid_2_r    <= 1'b0;
      rx_valid_1_r    <= 1'b0;
      rx_valid_2_r    <= 1'b0;
      pulse_valid_1_r <= 1'b0;
      pulse_valid_2_r <= 1'b0;
    end else begin
      tx_valid_1_r    <= i_tx_valid;
      tx_valid_2_r    <= tx_valid_1_r;
      rx_valid_1_r    <= i_rx_valid;
      rx_valid_2_r    <= rx_valid_1_r;
      pulse_valid_1_r <= i_pulse_valid;
      pulse_valid_2_r <= pulse_valid_1_r;
    end
  end

  // Multiply the receive position by the addend of its cycle, in two halves
  assign rx_addend = i_rx_late ? addend_line_r[RX_ADDEND_TAP+1] : addend_line_r[RX_ADDEND_TAP];

  always_ff @(posedge i_clk) begin
    rx_late_1_r <= i_rx_late;
    rx_fine_1_r <= i_rx_fine;
    rx_high_1_r <= PART_W'(i_rx_position[PHASE_W-1:HALF_W] * rx_addend);
    rx_low_1_r  <= PART_W'(i_rx_position[HALF_W-1:0] * rx_addend);
  end

  assign rx_product = (PRODUCT_W'(rx_high_1_r) << HALF_W) + PRODUCT_W'(rx_low_1_r);

  always_ff @(posedge i_clk) begin
    rx_late_2_r   <= rx_late_1_r;
    rx_fine_2_r   <= rx_fine_1_r;
    rx_adjust_2_r <= ADJUST_W'(rx_product >> PRODUCT_SHIFT) + ADJUST_W'(i_rx_delay);
  end

  // Centre the pulse a quarter cycle before or after its sampling edge
  always_ff @(posedge i_clk) begin
    pulse_rise_1_r    <= i_pulse_rise;
    pulse_quarter_1_r <= QUARTER_W'(addend_line_r[PULSE_ADDEND_TAP] >> QUARTER_SHIFT);
  end

  assign pulse_quarter = pulse_rise_1_r ? -ADJUST_W'(pulse_quarter_1_r)
      : ADJUST_W'(pulse_quarter_1_r);

  always_ff @(posedge i_clk) begin
    pulse_adjust_2_r <= pulse_quarter + ADJUST_W'(i_pulse_delay) + ADJUST_W'(i_pulse_corr);
    tx_adjust_2_r    <= ADJUST_W'(i_tx_delay);
  end

  assign o_pulse_corr_used = pulse_valid_1_r;

  // Hand each offset and the time of its mark's cycle to the staging
  assign o_valid = {pulse_valid_2_r, rx_valid_2_r, tx_valid_2_r};
  assign o_fine = {1'b1, rx_fine_2_r, 1'b1};
  assign o_base[TS_TX] = time_line_r[TX_TAP];
  assign o_base[TS_RX] = rx_late_2_r ? time_line_r[RX_TAP+1] : time_line_r[RX_TAP];
  assign o_base[TS_PULSE] = time_line_r[PULSE_TAP];
  assign o_adjust[TS_TX] = tx_adjust_2_r;
  assign o_adjust[TS_RX] = rx_adjust_2_r;
  assign o_adjust[TS_PULSE] = pulse_adjust_2_r;

`ifndef SYNTHESIS
  // The receive sub-cycle term stays below one addend
  a_rx_product_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rx_valid_1_r |-> (rx_product >> PRODUCT_SHIFT) <= PRODUCT_W'($past(
      rx_addend
  ) >> STAMP_FRAC_W));
`endif

endmodule
