// Event timestamps

module mrl_tts_stamp
  import mrl_tts_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_clk_ref,
    input  logic                          i_ref_rst_n,
    input  logic                          i_tx_mark,
    input  logic                          i_rx_mark,
    input  logic                          i_pps_in,
    input  tts_reg_req_t                  i_reg,
    /* verilator lint_off UNUSEDSIGNAL */
    input  tts_reg_req_t                  i_setup,
    /* verilator lint_on UNUSEDSIGNAL */
    output tts_reg_rsp_t                  o_rsp,
    input  tts_time_t                     i_time,
    input  logic             [ADDEND_W:0] i_addend,
    input  logic             [  NS_W-1:0] i_second,
    input  logic                          i_dmtd_valid,
    input  tts_dmtd_result_t              i_dmtd_result,
    input  logic                          i_dmtd_enabled,
    input  logic             [       4:0] i_dmtd_k,
    input  logic                          i_dmtd_lost,
    output logic                          o_pulse_valid,
    output tts_time_t                     o_pulse_stamp,
    output logic                          o_irq_ready,
    output logic                          o_irq_overflow,
    output logic                          o_irq_pulse_in
);

  localparam int SOURCES = 3;
  localparam int BLANK_W = 3;
  localparam int ADJUST_W = REG_DATA_W + 2;

  // Marks are ignored until the synchronizers have refilled after the core reset
  localparam logic [BLANK_W-1:0] BLANK_CYCLES = BLANK_W'(6);

  // Register offsets
  localparam logic [7:0] OFFSET_CTRL = 8'h00;
  localparam logic [7:0] OFFSET_STATUS = 8'h04;
  localparam logic [7:0] OFFSET_POP = 8'h08;
  localparam logic [7:0] OFFSET_NS = 8'h0C;
  localparam logic [7:0] OFFSET_SEC_LO = 8'h10;
  localparam logic [7:0] OFFSET_SEC_HI = 8'h14;
  localparam logic [7:0] OFFSET_LOST = 8'h18;
  localparam logic [7:0] OFFSET_TX_DELAY = 8'h1C;
  localparam logic [7:0] OFFSET_RX_DELAY = 8'h20;
  localparam logic [7:0] OFFSET_PULSE_DELAY = 8'h24;
  localparam logic [7:0] OFFSET_PULSE_CORR = 8'h28;

  // Register fields
  localparam int CTRL_TX = 0;
  localparam int CTRL_RX = 1;
  localparam int CTRL_PULSE = 2;
  localparam int CTRL_THRESHOLD_LSB = 8;
  localparam int STATUS_OVERFLOW = 8;
  localparam int POP_VALID = 31;
  localparam int POP_FINE = 30;
  localparam int POP_SOURCE_LSB = 28;
  localparam int POP_SEQ_LSB = 16;

  // Registers
  logic        [   SOURCES-1:0] enable_r;
  logic        [TS_LEVEL_W-1:0] threshold_r;
  logic signed [REG_DATA_W-1:0] tx_delay_r;
  logic signed [REG_DATA_W-1:0] rx_delay_r;
  logic signed [REG_DATA_W-1:0] pulse_delay_r;
  logic signed [REG_DATA_W-1:0] pulse_corr_r;
  logic        [   BLANK_W-1:0] blank_r;
  logic                         irq_ready_r;
  logic                         irq_overflow_r;
  logic                         pulse_valid_r;
  tts_time_t                    pulse_stamp_r;

  // Register access
  logic        [           7:0] offset;
  logic                         known;
  logic                         read_only;
  logic        [TS_LEVEL_W-1:0] threshold_new;
  logic        [TS_LEVEL_W-1:0] threshold_setup;
  logic                         value_refused_r;
  logic                         write_refused;
  logic                         refused;
  logic                         write;
  logic                         pop;
  logic                         clear;
  logic        [REG_DATA_W-1:0] rdata;

  // Marks
  logic                         blank;
  logic                         toggle;
  logic                         flag;
  logic        [   PHASE_W-1:0] position;
  logic                         position_fine;
  logic                         rx_valid;
  logic                         rx_late;
  logic                         rx_fine;
  logic        [   PHASE_W-1:0] rx_position;
  logic                         pulse_valid;
  logic                         pulse_rise;
  logic                         pulse_corr_used;

  // Stamps and FIFO
  logic        [   SOURCES-1:0] ready_valid;
  logic        [   SOURCES-1:0] ready_fine;
  tts_time_t                    ready_base      [SOURCES];
  logic signed [  ADJUST_W-1:0] ready_adjust    [SOURCES];
  logic                         adder_valid;
  logic                         adder_fine;
  tts_time_t                    adder_base;
  logic signed [  ADJUST_W-1:0] adder_adjust;
  logic                         sum_keep;
  tts_source_e                  sum_source;
  logic        [  TS_SEQ_W-1:0] sum_seq;
  logic                         stamp_valid;
  logic                         stamp_fine;
  tts_time_t                    stamp;
  tts_stamp_t                   entry;
  logic                         pulse_stamped;
  logic        [   SOURCES-1:0] staged_lost;
  tts_stamp_t                   head;
  logic                         head_valid;
  logic        [     SEC_W-1:0] hold_sec;
  logic        [      NS_W-1:0] hold_ns;
  logic        [TS_LEVEL_W-1:0] level;
  logic        [TS_LEVEL_W-1:0] level_next;
  logic                         overflow;
  logic        [ TS_LOST_W-1:0] lost            [SOURCES];
  logic                         written;
  logic                         dropped;

  // Blank the detectors after the core reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blank_r <= '0;
    end else if (blank_r != BLANK_CYCLES) begin
      blank_r <= blank_r + 1'b1;
    end
  end

  assign blank = blank_r != BLANK_CYCLES;

  // Receive marks
  mrl_tts_stamp_ref u_ref (
      .i_clk_ref  (i_clk_ref),
      .i_ref_rst_n(i_ref_rst_n),
      .i_rx_mark  (i_rx_mark),
      .o_toggle   (toggle),
      .o_flag     (flag)
  );

  mrl_tts_stamp_phase u_phase (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dmtd_valid  (i_dmtd_valid),
      .i_dmtd_result (i_dmtd_result),
      .i_dmtd_enabled(i_dmtd_enabled),
      .i_dmtd_k      (i_dmtd_k),
      .i_dmtd_lost   (i_dmtd_lost),
      .o_position    (position),
      .o_fine        (position_fine)
  );

  mrl_tts_stamp_rx u_rx (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_toggle  (toggle),
      .i_flag    (flag),
      .i_blank   (blank),
      .i_position(position),
      .i_fine    (position_fine),
      .o_valid   (rx_valid),
      .o_late    (rx_late),
      .o_fine    (rx_fine),
      .o_position(rx_position)
  );

  // Pulses
  mrl_tts_stamp_pulse u_pulse (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_pps_in(i_pps_in),
      .i_blank (blank),
      .o_valid (pulse_valid),
      .o_rise  (pulse_rise)
  );

  // Sub-cycle terms and offsets
  mrl_tts_stamp_math #(
      .ADJUST_W(ADJUST_W)
  ) u_math (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time           (i_time),
      .i_addend         (i_addend),
      .i_tx_valid       (i_tx_mark),
      .i_rx_valid       (rx_valid),
      .i_rx_late        (rx_late),
      .i_rx_fine        (rx_fine),
      .i_rx_position    (rx_position),
      .i_pulse_valid    (pulse_valid),
      .i_pulse_rise     (pulse_rise),
      .i_tx_delay       (tx_delay_r),
      .i_rx_delay       (rx_delay_r),
      .i_pulse_delay    (pulse_delay_r),
      .i_pulse_corr     (pulse_corr_r),
      .o_pulse_corr_used(pulse_corr_used),
      .o_valid          (ready_valid),
      .o_fine           (ready_fine),
      .o_base           (ready_base),
      .o_adjust         (ready_adjust)
  );

  // One stamp a cycle, in source order
  mrl_tts_stamp_stage #(
      .ADJUST_W(ADJUST_W),
      .SOURCES (SOURCES)
  ) u_stage (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (ready_valid),
      .i_fine      (ready_fine),
      .i_base      (ready_base),
      .i_adjust    (ready_adjust),
      .i_keep      (enable_r),
      .o_valid     (adder_valid),
      .o_fine      (adder_fine),
      .o_base      (adder_base),
      .o_adjust    (adder_adjust),
      .o_sum_keep  (sum_keep),
      .o_sum_source(sum_source),
      .o_sum_seq   (sum_seq),
      .o_drop      (staged_lost)
  );

  mrl_tts_stamp_sum #(
      .ADJUST_W(ADJUST_W)
  ) u_sum (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_second(i_second),
      .i_valid (adder_valid),
      .i_fine  (adder_fine),
      .i_base  (adder_base),
      .i_adjust(adder_adjust),
      .o_valid (stamp_valid),
      .o_fine  (stamp_fine),
      .o_stamp (stamp)
  );

  assign entry.source = sum_source;
  assign entry.fine = stamp_fine;
  assign entry.seq = sum_seq;
  assign entry.stamp = stamp;
  assign pulse_stamped = stamp_valid && sum_source == TS_PULSE;

  // FIFO
  mrl_tts_stamp_fifo #(
      .DEPTH  (TS_DEPTH),
      .SOURCES(SOURCES)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (stamp_valid && sum_keep),
      .i_entry     (entry),
      .i_lost      (staged_lost),
      .i_pop       (pop),
      .i_clear     (clear),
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

  // Decode the access
  assign offset = {i_reg.addr[7:2], 2'b00};
  assign threshold_new = i_reg.wdata[CTRL_THRESHOLD_LSB+:TS_LEVEL_W];

  always_comb begin
    known     = 1'b1;
    read_only = 1'b0;
    rdata     = '0;
    case (offset)
      OFFSET_CTRL: begin
        rdata[CTRL_TX]                        = enable_r[TS_TX];
        rdata[CTRL_RX]                        = enable_r[TS_RX];
        rdata[CTRL_PULSE]                     = enable_r[TS_PULSE];
        rdata[CTRL_THRESHOLD_LSB+:TS_LEVEL_W] = threshold_r;
      end
      OFFSET_STATUS: begin
        rdata[TS_LEVEL_W-1:0]  = level;
        rdata[STATUS_OVERFLOW] = overflow;
      end
      OFFSET_POP: begin
        read_only = 1'b1;
        if (head_valid) begin
          rdata[POP_VALID]             = 1'b1;
          rdata[POP_FINE]              = head.fine;
          rdata[POP_SOURCE_LSB+:2]     = head.source;
          rdata[POP_SEQ_LSB+:TS_SEQ_W] = head.seq;
          rdata[STAMP_FRAC_W-1:0]      = head.stamp.frac;
        end
      end
      OFFSET_NS: begin
        read_only       = 1'b1;
        rdata[NS_W-1:0] = hold_ns;
      end
      OFFSET_SEC_LO: begin
        read_only = 1'b1;
        rdata     = hold_sec[REG_DATA_W-1:0];
      end
      OFFSET_SEC_HI: begin
        read_only                   = 1'b1;
        rdata[SEC_W-REG_DATA_W-1:0] = hold_sec[SEC_W-1:REG_DATA_W];
      end
      OFFSET_LOST: begin
        read_only = 1'b1;
        for (int i = 0; i < SOURCES; i++) begin
          rdata[i*TS_LOST_W+:TS_LOST_W] = lost[i];
        end
      end
      OFFSET_TX_DELAY:    rdata = tx_delay_r;
      OFFSET_RX_DELAY:    rdata = rx_delay_r;
      OFFSET_PULSE_DELAY: rdata = pulse_delay_r;
      OFFSET_PULSE_CORR:  rdata = pulse_corr_r;
      default:            known = 1'b0;
    endcase
  end

  // Judge the threshold a cycle ahead
  // No reset, for the same reason as the address flops of the APB slave.
  assign threshold_setup = i_setup.wdata[CTRL_THRESHOLD_LSB+:TS_LEVEL_W];

  always_ff @(posedge i_clk) begin
    value_refused_r <= i_setup.write && {i_setup.addr[7:2], 2'b00} == OFFSET_CTRL &&
        (threshold_setup == '0 || threshold_setup > TS_LEVEL_W'(TS_DEPTH));
  end

  // Refuse unknown addresses, read-only writes and thresholds outside 1 to 16
  // The judgement uses flops only, and the strobes are applied last, so that the strobes reach
  // o_pslverr through few gates. Read data needs no gate, because it is 0 at an unknown address.
  assign write_refused = !known || read_only || (offset == OFFSET_CTRL && value_refused_r);
  assign refused = (i_reg.write && write_refused) || (i_reg.read && !known);

  assign write = i_reg.write && !write_refused;
  assign pop = i_reg.read && known && offset == OFFSET_POP;
  assign clear = write && offset == OFFSET_STATUS && i_reg.wdata[STATUS_OVERFLOW];

  assign o_rsp.rdata = rdata;
  assign o_rsp.refused = refused;

  // Write the registers. A write of the correction wins over its use by a pulse in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r      <= '0;
      threshold_r   <= TS_LEVEL_W'(1);
      tx_delay_r    <= '0;
      rx_delay_r    <= '0;
      pulse_delay_r <= '0;
      pulse_corr_r  <= '0;
    end else begin
      if (write && offset == OFFSET_CTRL) begin
        enable_r[TS_TX]    <= i_reg.wdata[CTRL_TX];
        enable_r[TS_RX]    <= i_reg.wdata[CTRL_RX];
        enable_r[TS_PULSE] <= i_reg.wdata[CTRL_PULSE];
        threshold_r        <= threshold_new;
      end
      if (write && offset == OFFSET_TX_DELAY) begin
        tx_delay_r <= i_reg.wdata;
      end
      if (write && offset == OFFSET_RX_DELAY) begin
        rx_delay_r <= i_reg.wdata;
      end
      if (write && offset == OFFSET_PULSE_DELAY) begin
        pulse_delay_r <= i_reg.wdata;
      end
      if (write && offset == OFFSET_PULSE_CORR) begin
        pulse_corr_r <= i_reg.wdata;
      end else if (pulse_corr_used) begin
        pulse_corr_r <= '0;
      end
    end
  end

  // Raise the interrupt events and pass pulse stamps to the servo
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_ready_r    <= 1'b0;
      irq_overflow_r <= 1'b0;
      pulse_valid_r  <= 1'b0;
    end else begin
      irq_ready_r    <= written && level_next >= threshold_r;
      irq_overflow_r <= dropped;
      pulse_valid_r  <= pulse_stamped;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pulse_stamped) begin
      pulse_stamp_r <= stamp;
    end
  end

  assign o_pulse_valid  = pulse_valid_r;
  assign o_pulse_stamp  = pulse_stamp_r;
  assign o_irq_ready    = irq_ready_r;
  assign o_irq_overflow = irq_overflow_r;
  assign o_irq_pulse_in = pulse_valid_r;

`ifndef SYNTHESIS
  // The region answers only the access it is given
  a_refused_needs_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp.refused |-> i_reg.write || i_reg.read);

  // The cycle before judged the threshold of this write
  a_value_judged_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reg.write && offset == OFFSET_CTRL |->
      value_refused_r == (threshold_new == '0 || threshold_new > TS_LEVEL_W'(TS_DEPTH)));

  // The csr never writes and reads in one cycle
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_reg.write && i_reg.read));

  // The register port never pops in two cycles in a row, so the FIFO head is always loaded
  a_pop_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |=> !pop);

  // The threshold stays in its range
  a_threshold_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      threshold_r >= TS_LEVEL_W'(1) && threshold_r <= TS_LEVEL_W'(TS_DEPTH));
`endif

endmodule
