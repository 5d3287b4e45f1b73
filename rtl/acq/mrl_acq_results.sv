// Acquisition result table

module mrl_acq_results
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  logic                     i_write,
    input  logic        [ PRN_W-1:0] i_write_prn,
    input  acq_result_t              i_write_entry,
    // search reads
    input  logic        [ PRN_W-1:0] i_issue_prn,
    output logic signed [FREQ_W-1:0] o_issue_frequency,
    output logic                     o_issue_ready,
    input  logic        [ PRN_W-1:0] i_peek_prn,
    output logic                     o_peek_ready,
    output acq_result_t              o_peek,
    output logic                     o_peek_fresh,
    // register and handover reads
    input  logic        [ PRN_W-1:0] i_read_prn,
    output acq_result_t              o_read,
    input  logic        [ PRN_W-1:0] i_ffe_read_prn,
    output acq_result_t              o_ffe_read
);

  localparam int ENTRY_W = $bits(acq_result_t);

  typedef enum logic [1:0] {
    PORT_READ,
    PORT_FFE,
    PORT_PEEK,
    PORT_ISSUE
  } port_e;

  logic        [PRN_COUNT-1:0] valid_r;
  logic                        ram_read;
  logic        [    PRN_W-1:0] ram_read_prn;
  logic        [  ENTRY_W-1:0] ram_data;
  acq_result_t                 ram_entry;
  port_e                       grant;

  // Register port
  logic        [    PRN_W-1:0] read_prn_r;
  logic                        read_loaded_r;
  logic                        read_from_ram_r;
  acq_result_t                 read_entry_r;
  logic                        read_need;
  logic                        read_hit;

  // Handover port
  logic        [    PRN_W-1:0] ffe_prn_r;
  logic                        ffe_loaded_r;
  logic                        ffe_from_ram_r;
  acq_result_t                 ffe_entry_r;
  logic                        ffe_need;
  logic                        ffe_hit;
  logic                        ffe_take;

  // Peek port
  logic        [    PRN_W-1:0] peek_prn_r;
  logic                        peek_loaded_r;
  logic                        peek_from_ram_r;
  acq_result_t                 peek_entry_r;
  logic                        peek_need;
  logic                        peek_hit;
  logic                        peek_take;
  logic        [    PRN_W-1:0] peek_named_r;
  logic                        peek_ready_r;

  // Issue port, frequency only
  logic        [    PRN_W-1:0] issue_prn_r;
  logic                        issue_loaded_r;
  logic                        issue_from_ram_r;
  logic signed [   FREQ_W-1:0] issue_frequency_r;
  logic signed [   FREQ_W-1:0] issue_frequency;
  logic                        issue_need;
  logic                        issue_hit;
  logic                        issue_take;

  // Valid flags are control state and reset, the payload is not
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else if (i_write) begin
      valid_r[i_write_prn] <= 1'b1;
    end
  end

  // Find the ports that must read
  assign read_hit = i_write && i_write_prn == i_read_prn;
  assign ffe_hit = i_write && i_write_prn == i_ffe_read_prn;
  assign peek_hit = i_write && i_write_prn == i_peek_prn;
  assign issue_hit = i_write && i_write_prn == i_issue_prn;

  assign read_need = !read_hit && (!read_loaded_r || read_prn_r != i_read_prn);
  assign ffe_need = !ffe_hit && (!ffe_loaded_r || ffe_prn_r != i_ffe_read_prn);
  assign peek_need = !peek_hit && (!peek_loaded_r || peek_prn_r != i_peek_prn);
  assign issue_need = !issue_hit && (!issue_loaded_r || issue_prn_r != i_issue_prn);

  // Grant the one read port of the RAM, the handover port sharing a register read of its PRN
  always_comb begin
    if (read_need) begin
      grant = PORT_READ;
      ram_read_prn = i_read_prn;
    end else if (ffe_need) begin
      grant = PORT_FFE;
      ram_read_prn = i_ffe_read_prn;
    end else if (peek_need) begin
      grant = PORT_PEEK;
      ram_read_prn = i_peek_prn;
    end else begin
      grant = PORT_ISSUE;
      ram_read_prn = i_issue_prn;
    end
  end

  assign ram_read   = read_need || ffe_need || peek_need || issue_need;
  assign ffe_take   = ffe_need && (grant == PORT_FFE || i_ffe_read_prn == i_read_prn);
  assign peek_take  = peek_need && grant == PORT_PEEK;
  assign issue_take = issue_need && grant == PORT_ISSUE;

  mrl_ram_2p #(
      .DEPTH(PRN_COUNT),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_write),
      .i_waddr(i_write_prn),
      .i_wdata(i_write_entry),
      .i_re   (ram_read),
      .i_raddr(ram_read_prn),
      .o_rdata(ram_data)
  );

  assign ram_entry = acq_result_t'(ram_data);

  // Track which entry each port holds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_loaded_r <= 1'b0;
      ffe_loaded_r <= 1'b0;
      peek_loaded_r <= 1'b0;
      issue_loaded_r <= 1'b0;
      read_from_ram_r <= 1'b0;
      ffe_from_ram_r <= 1'b0;
      peek_from_ram_r <= 1'b0;
      issue_from_ram_r <= 1'b0;
    end else begin
      read_loaded_r <= read_loaded_r || read_hit || read_need;
      ffe_loaded_r <= ffe_loaded_r || ffe_hit || ffe_take;
      peek_loaded_r <= peek_loaded_r || peek_hit || peek_take;
      issue_loaded_r <= issue_loaded_r || issue_hit || issue_take;
      read_from_ram_r <= read_need;
      ffe_from_ram_r <= ffe_take;
      peek_from_ram_r <= peek_take;
      issue_from_ram_r <= issue_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_hit || read_need) begin
      read_prn_r <= i_read_prn;
    end
    if (ffe_hit || ffe_take) begin
      ffe_prn_r <= i_ffe_read_prn;
    end
    if (peek_hit || peek_take) begin
      peek_prn_r <= i_peek_prn;
    end
    if (issue_hit || issue_take) begin
      issue_prn_r <= i_issue_prn;
    end
  end

  // Take a write to a port's PRN at once, otherwise the entry read for it
  always_ff @(posedge i_clk) begin
    if (read_hit) begin
      read_entry_r <= i_write_entry;
    end else if (read_from_ram_r) begin
      read_entry_r <= ram_entry;
    end
    if (ffe_hit) begin
      ffe_entry_r <= i_write_entry;
    end else if (ffe_from_ram_r) begin
      ffe_entry_r <= ram_entry;
    end
    if (peek_hit) begin
      peek_entry_r <= i_write_entry;
    end else if (peek_from_ram_r) begin
      peek_entry_r <= ram_entry;
    end
    if (issue_hit) begin
      issue_frequency_r <= i_write_entry.frequency;
    end else if (issue_from_ram_r) begin
      issue_frequency_r <= ram_entry.frequency;
    end
  end

  // A peek is ready when its entry is held or read in this cycle
  assign o_peek_ready = !peek_need || peek_take;

  // Register the peek after the RAM, so it is named two cycles before it is shown
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peek_ready_r <= 1'b0;
      o_peek_fresh <= 1'b0;
    end else begin
      peek_ready_r <= o_peek_ready;
      o_peek_fresh <= peek_ready_r && peek_named_r == i_peek_prn;
    end
  end

  always_ff @(posedge i_clk) begin
    peek_named_r <= i_peek_prn;
    o_peek <= masked(peek_from_ram_r ? ram_entry : peek_entry_r, peek_prn_r);
  end

  // Return zero for an entry not written since the last clear
  function automatic acq_result_t masked(acq_result_t entry, logic [PRN_W-1:0] prn);
    return valid_r[prn] ? entry : '0;
  endfunction

  assign o_read = masked(read_from_ram_r ? ram_entry : read_entry_r, read_prn_r);
  assign o_ffe_read = masked(ffe_from_ram_r ? ram_entry : ffe_entry_r, ffe_prn_r);
  assign issue_frequency = issue_from_ram_r ? ram_entry.frequency : issue_frequency_r;
  assign o_issue_frequency = valid_r[issue_prn_r] ? issue_frequency : '0;
  assign o_issue_ready = issue_loaded_r && !issue_need;

`ifndef SYNTHESIS
  a_write_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> i_write_entry.valid);
`endif

endmodule
