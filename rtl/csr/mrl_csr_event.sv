// Event FIFO registers

module mrl_csr_event
  import mrl_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    // time unit events
    input  logic          i_event_push,
    input  cycle_t        i_event_stamp,
    input  logic   [ 7:0] i_event_merged,
    input  logic          i_event_merge,
    // local register access, 0x180 to 0x19F
    input  logic          i_write,
    input  logic          i_read,
    input  logic   [11:0] i_addr,
    // Only the threshold and flush bits of a control write are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic   [31:0] i_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          o_known,
    output logic          o_read_only,
    output logic   [31:0] o_rdata,
    // interrupt sources
    output logic          o_store,
    output logic          o_overflow,
    output logic          o_level_hit
);

  localparam int EVENT_DEPTH = 8;
  localparam int EVENT_PTR_W = 4;

  localparam logic [11:0] ADDR_EVENT_POP = 12'h180;
  localparam logic [11:0] ADDR_EVENT_STAMP_LO = 12'h184;
  localparam logic [11:0] ADDR_EVENT_STAMP_HI = 12'h188;
  localparam logic [11:0] ADDR_EVENT_LEVEL = 12'h18C;
  localparam logic [11:0] ADDR_EVENT_CONTROL = 12'h190;
  localparam logic [11:0] ADDR_EVENT_MERGED = 12'h194;
  localparam logic [11:0] ADDR_EVENT_DROPPED = 12'h198;

  cycle_t                   event_stamp_mem_r   [EVENT_DEPTH];
  logic   [            7:0] event_merged_mem_r  [EVENT_DEPTH];
  logic   [EVENT_PTR_W-1:0] event_write_ptr_r;
  logic   [EVENT_PTR_W-1:0] event_read_ptr_r;
  cycle_t                   event_stamp_r;
  logic   [           31:0] event_stamp_hold_r;
  logic   [            3:0] event_threshold_r;
  logic   [           31:0] event_merge_count_r;
  logic   [           31:0] event_drop_count_r;
  logic   [EVENT_PTR_W-1:0] event_level;
  logic                     event_full;
  logic                     event_store;
  logic                     event_pop;

  // Classify the event registers
  always_comb begin
    o_known = 1'b1;
    o_read_only = 1'b0;
    case (i_addr)
      ADDR_EVENT_POP, ADDR_EVENT_STAMP_LO, ADDR_EVENT_STAMP_HI, ADDR_EVENT_LEVEL, ADDR_EVENT_MERGED,
          ADDR_EVENT_DROPPED:
      o_read_only = 1'b1;
      ADDR_EVENT_CONTROL: ;
      default: o_known = 1'b0;
    endcase
  end

  // Level, full and the interrupt sources
  assign event_level = event_write_ptr_r - event_read_ptr_r;
  assign event_full = event_level == EVENT_PTR_W'(EVENT_DEPTH);
  assign event_store = i_event_push && !event_full;
  assign o_store = event_store;
  assign o_overflow = i_event_push && event_full;
  assign o_level_hit = event_threshold_r != '0 && event_level >= event_threshold_r;

  // Run the event FIFO
  assign event_pop = i_read && i_addr == ADDR_EVENT_POP && event_level != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_write_ptr_r <= '0;
      event_read_ptr_r <= '0;
      event_stamp_r <= '0;
      event_stamp_hold_r <= '0;
      event_threshold_r <= '0;
      event_merge_count_r <= '0;
      event_drop_count_r <= '0;
    end else begin
      if (event_store) begin
        event_write_ptr_r <= event_write_ptr_r + 1'b1;
      end
      if (i_event_merge) begin
        event_merge_count_r <= event_merge_count_r + 1'b1;
      end
      if (i_event_push && event_full) begin
        event_drop_count_r <= event_drop_count_r + 1'b1;
      end

      if (event_pop) begin
        event_read_ptr_r <= event_read_ptr_r + 1'b1;
        event_stamp_r <= event_stamp_mem_r[event_read_ptr_r[EVENT_PTR_W-2:0]];
      end
      if (i_read && i_addr == ADDR_EVENT_STAMP_LO) begin
        event_stamp_hold_r <= event_stamp_r[63:32];
      end

      if (i_write && i_addr == ADDR_EVENT_CONTROL) begin
        event_threshold_r <= i_wdata[3:0];
        if (i_wdata[8]) begin
          event_read_ptr_r <= event_write_ptr_r;
        end
      end
    end
  end

  // Store event entries without reset, the pointers guard them
  always_ff @(posedge i_clk) begin
    if (event_store) begin
      event_stamp_mem_r[event_write_ptr_r[EVENT_PTR_W-2:0]]  <= i_event_stamp;
      event_merged_mem_r[event_write_ptr_r[EVENT_PTR_W-2:0]] <= i_event_merged;
    end
  end

  // Read the event registers
  always_comb begin
    case (i_addr)
      ADDR_EVENT_POP: begin
        o_rdata = '0;
        if (event_level != '0) begin
          o_rdata = {1'b1, 23'h0, event_merged_mem_r[event_read_ptr_r[EVENT_PTR_W-2:0]]};
        end
      end
      ADDR_EVENT_STAMP_LO: o_rdata = event_stamp_r[31:0];
      ADDR_EVENT_STAMP_HI: o_rdata = event_stamp_hold_r;
      ADDR_EVENT_LEVEL:    o_rdata = 32'(event_level);
      ADDR_EVENT_CONTROL:  o_rdata = {28'h0, event_threshold_r};
      ADDR_EVENT_MERGED:   o_rdata = event_merge_count_r;
      ADDR_EVENT_DROPPED:  o_rdata = event_drop_count_r;
      default:             o_rdata = '0;
    endcase
  end

`ifndef SYNTHESIS
  property p_event_level;
    @(posedge i_clk) disable iff (!i_rst_n) event_level <= EVENT_PTR_W'(EVENT_DEPTH);
  endproperty
  assert property (p_event_level);
`endif

endmodule
