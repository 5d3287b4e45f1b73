// Cycle and sample counters and epoch schedule

module mrl_time_base
  import mrl_pkg::*;
  import mrl_time_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // sample frame
    input  logic                 i_sample_accept,
    input  logic                 i_bb_valid,
    output sample_index_t        o_bb_index,
    output cycle_t               o_cycle,
    // epoch latch
    input  logic                 i_latch_busy,
    input  logic                 i_meas_room,
    output logic                 o_epoch,
    output logic                 o_epoch_dropped,
    output sample_index_t        o_epoch_index,
    output cycle_t               o_epoch_stamp,
    output logic          [31:0] o_epoch_sequence,
    output logic          [31:0] o_epoch_drop_count,
    // register access, judged by mrl_time
    input  logic                 i_reg_write,
    input  logic          [11:0] i_reg_addr,
    input  logic          [31:0] i_reg_wdata,
    input  logic                 i_write,
    input  logic                 i_read,
    output logic                 o_refused,
    output logic          [31:0] o_rdata
);

  localparam int GAP_W = 6;
  localparam logic [31:0] EPOCH_PERIOD_RESET = 32'd16_368;

  // Counters
  logic                      running_r;
  cycle_t                    cycle_r;
  sample_index_t             sample_r;
  sample_index_t             sample_plus_one_r;
  cycle_t                    accept_stamp_r;

  // Epoch schedule
  logic                      periodic_en_r;
  logic                      oneshot_en_r;
  logic          [     31:0] epoch_period_r;
  sample_index_t             epoch_first_r;
  sample_index_t             epoch_oneshot_r;
  sample_index_t             epoch_next_r;
  logic          [     31:0] epoch_sequence_r;
  logic          [     31:0] epoch_drop_count_r;
  logic                      epoch_taken_once_r;
  logic          [GAP_W-1:0] epoch_gap_r;
  sample_index_t             epoch_index_r;
  cycle_t                    epoch_stamp_r;
  logic          [     31:0] epoch_head_sequence_r;
  logic          [     31:0] epoch_head_dropped_r;

  // High-word holding registers
  logic          [     31:0] cycle_hold_r;
  logic          [     31:0] sample_hold_r;
  logic          [     31:0] epoch_next_hold_r;

  logic                      hit_periodic;
  logic                      hit_oneshot;
  logic                      epoch_falls;
  logic                      epoch_close;
  logic                      epoch_take;
  logic                      first_passed;
  logic                      oneshot_passed;
  logic                      epoch_control_refused;

  // Count cycles and samples
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      cycle_r <= '0;
      sample_r <= '0;
      sample_plus_one_r <= sample_index_t'(1);
      accept_stamp_r <= '0;
    end else begin
      running_r <= 1'b1;
      if (running_r) begin
        cycle_r <= cycle_r + 1'b1;
      end
      if (i_bb_valid) begin
        sample_r <= sample_plus_one_r;
        sample_plus_one_r <= sample_plus_one_r + 1'b1;
      end
      if (i_sample_accept) begin
        accept_stamp_r <= cycle_r;
      end
    end
  end

  assign o_bb_index = sample_r;
  assign o_cycle = cycle_r;

  // Judge the epoch register writes
  // Both indices are compared and the strobe only picks a result, because i_bb_valid arrives late
  // and the refusal reaches o_reg_error in the same cycle.
  assign first_passed = i_bb_valid ? epoch_first_r < sample_plus_one_r : epoch_first_r < sample_r;
  assign oneshot_passed = i_bb_valid ? epoch_oneshot_r < sample_plus_one_r :
      epoch_oneshot_r < sample_r;
  assign epoch_control_refused = (i_reg_wdata[0] && !periodic_en_r && first_passed) ||
      (i_reg_wdata[1] && !oneshot_en_r && oneshot_passed);

  always_comb begin
    o_refused = 1'b0;
    if (i_reg_write) begin
      case (i_reg_addr)
        ADDR_EPOCH_CONTROL: o_refused = epoch_control_refused;
        ADDR_EPOCH_PERIOD: o_refused = i_reg_wdata < 32'(EPOCH_MIN_SPACING);
        ADDR_EPOCH_ONESHOT_LO, ADDR_EPOCH_ONESHOT_HI: o_refused = oneshot_en_r;
        default: o_refused = 1'b0;
      endcase
    end
  end

  // Decide the epoch on its baseband strobe
  assign hit_periodic = periodic_en_r && sample_r == epoch_next_r;
  assign hit_oneshot = oneshot_en_r && sample_r == epoch_oneshot_r;
  assign epoch_falls = i_bb_valid && (hit_periodic || hit_oneshot);
  assign epoch_close = epoch_taken_once_r && epoch_gap_r < GAP_W'(EPOCH_MIN_SPACING - 1);
  assign epoch_take = epoch_falls && !epoch_close && i_meas_room && !i_latch_busy;
  assign o_epoch = epoch_take;
  assign o_epoch_dropped = epoch_falls && !epoch_take;

  // Advance the schedules and the header values
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      periodic_en_r <= 1'b0;
      oneshot_en_r <= 1'b0;
      epoch_period_r <= EPOCH_PERIOD_RESET;
      epoch_first_r <= '0;
      epoch_oneshot_r <= '0;
      epoch_next_r <= '0;
      epoch_sequence_r <= '0;
      epoch_drop_count_r <= '0;
      epoch_taken_once_r <= 1'b0;
      epoch_gap_r <= '0;
      epoch_index_r <= '0;
      epoch_stamp_r <= '0;
      epoch_head_sequence_r <= '0;
      epoch_head_dropped_r <= '0;
    end else begin
      if (epoch_falls) begin
        epoch_sequence_r <= epoch_sequence_r + 1'b1;
        if (!epoch_take) begin
          epoch_drop_count_r <= epoch_drop_count_r + 1'b1;
        end
        if (hit_periodic) begin
          epoch_next_r <= epoch_next_r + sample_index_t'(epoch_period_r);
        end
        if (hit_oneshot) begin
          oneshot_en_r <= 1'b0;
        end
      end

      if (i_bb_valid) begin
        if (epoch_take) begin
          epoch_gap_r <= '0;
        end else if (epoch_gap_r != '1) begin
          epoch_gap_r <= epoch_gap_r + 1'b1;
        end
      end

      if (epoch_take) begin
        epoch_taken_once_r <= 1'b1;
        epoch_index_r <= sample_r;
        epoch_stamp_r <= accept_stamp_r;
        epoch_head_sequence_r <= epoch_sequence_r;
        epoch_head_dropped_r <= epoch_drop_count_r;
      end

      if (i_write) begin
        case (i_reg_addr)
          ADDR_EPOCH_CONTROL: begin
            if (!i_reg_wdata[0]) begin
              periodic_en_r <= 1'b0;
            end else if (!periodic_en_r) begin
              periodic_en_r <= 1'b1;
              epoch_next_r  <= epoch_first_r;
            end
            if (!i_reg_wdata[1]) begin
              oneshot_en_r <= 1'b0;
            end else if (!oneshot_en_r) begin
              oneshot_en_r <= 1'b1;
            end
          end
          ADDR_EPOCH_PERIOD:     epoch_period_r <= i_reg_wdata;
          ADDR_EPOCH_FIRST_LO:   epoch_first_r[31:0] <= i_reg_wdata;
          ADDR_EPOCH_FIRST_HI:   epoch_first_r[63:32] <= i_reg_wdata;
          ADDR_EPOCH_ONESHOT_LO: epoch_oneshot_r[31:0] <= i_reg_wdata;
          ADDR_EPOCH_ONESHOT_HI: epoch_oneshot_r[63:32] <= i_reg_wdata;
          default:               ;
        endcase
      end
    end
  end

  assign o_epoch_index = epoch_index_r;
  assign o_epoch_stamp = epoch_stamp_r;
  assign o_epoch_sequence = epoch_head_sequence_r;
  assign o_epoch_drop_count = epoch_head_dropped_r;

  // Latch high words on low-word reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_hold_r <= '0;
      sample_hold_r <= '0;
      epoch_next_hold_r <= '0;
    end else if (i_read) begin
      case (i_reg_addr)
        ADDR_CYCLE_LO:      cycle_hold_r <= cycle_r[63:32];
        ADDR_SAMPLE_LO:     sample_hold_r <= sample_r[63:32];
        ADDR_EPOCH_NEXT_LO: epoch_next_hold_r <= epoch_next_r[63:32];
        default:            ;
      endcase
    end
  end

  // Return read data
  always_comb begin
    case (i_reg_addr)
      ADDR_CYCLE_LO:         o_rdata = cycle_r[31:0];
      ADDR_CYCLE_HI:         o_rdata = cycle_hold_r;
      ADDR_SAMPLE_LO:        o_rdata = sample_r[31:0];
      ADDR_SAMPLE_HI:        o_rdata = sample_hold_r;
      ADDR_EPOCH_CONTROL:    o_rdata = {30'h0, oneshot_en_r, periodic_en_r};
      ADDR_EPOCH_PERIOD:     o_rdata = epoch_period_r;
      ADDR_EPOCH_FIRST_LO:   o_rdata = epoch_first_r[31:0];
      ADDR_EPOCH_FIRST_HI:   o_rdata = epoch_first_r[63:32];
      ADDR_EPOCH_ONESHOT_LO: o_rdata = epoch_oneshot_r[31:0];
      ADDR_EPOCH_ONESHOT_HI: o_rdata = epoch_oneshot_r[63:32];
      ADDR_EPOCH_SEQUENCE:   o_rdata = epoch_sequence_r;
      ADDR_EPOCH_DROPPED:    o_rdata = epoch_drop_count_r;
      ADDR_EPOCH_NEXT_LO:    o_rdata = epoch_next_r[31:0];
      ADDR_EPOCH_NEXT_HI:    o_rdata = epoch_next_hold_r;
      default:               o_rdata = '0;
    endcase
  end

`ifdef FORMAL
  // Keep the counters far from wrapping
  always @(posedge i_clk) begin
    assume (cycle_r[CYCLE_W-1:CYCLE_W-4] == '0);
  end
`else
`ifndef SYNTHESIS
  // Epoch invariants
  property p_epoch_on_strobe;
    @(posedge i_clk) disable iff (!i_rst_n) o_epoch |-> i_bb_valid && !i_latch_busy && i_meas_room;
  endproperty
  assert property (p_epoch_on_strobe);

  property p_epoch_spacing_covers_busy;
    @(posedge i_clk) disable iff (!i_rst_n) epoch_falls && !epoch_close |-> !i_latch_busy;
  endproperty
  assert property (p_epoch_spacing_covers_busy);
`endif
`endif

endmodule
