// Snapshot RAM

module mrl_fe_snap_ram (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_en,
    input  logic        i_we,
    input  logic [11:0] i_addr,
    input  logic [63:0] i_wdata,
    output logic [63:0] o_rdata
);

  localparam int LOW_DEPTH = 2048;
  localparam int HIGH_DEPTH = 512;
  localparam int WIDTH = 64;

  logic             high;
  logic             high_r;
  logic             read_r;
  logic [WIDTH-1:0] rdata_r;
  logic [WIDTH-1:0] low_rdata;
  logic [WIDTH-1:0] high_rdata;

  // Words 0 to 2047 in the large macro, 2048 to 2559 in the small one
  assign high = i_addr[11];

  mrl_ram_1p #(
      .DEPTH(LOW_DEPTH),
      .WIDTH(WIDTH)
  ) u_low (
      .i_clk  (i_clk),
      .i_en   (i_en && !high),
      .i_we   (i_we),
      .i_addr (i_addr[10:0]),
      .i_wdata(i_wdata),
      .o_rdata(low_rdata)
  );

  mrl_ram_1p #(
      .DEPTH(HIGH_DEPTH),
      .WIDTH(WIDTH)
  ) u_high (
      .i_clk  (i_clk),
      .i_en   (i_en && high),
      .i_we   (i_we),
      .i_addr (i_addr[8:0]),
      .i_wdata(i_wdata),
      .o_rdata(high_rdata)
  );

  // Select the half read last
  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) begin
      high_r <= high;
    end
  end

  // The 2048-word macro answers about 9 ns after the clock at the slow corner, which leaves too
  // little of the cycle for the output budget, so the word is registered here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_en && !i_we;
    end
  end

  // Hold the word of the last read
  always_ff @(posedge i_clk) begin
    if (read_r) begin
      rdata_r <= high_r ? high_rdata : low_rdata;
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  // Address inside the snapshot
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> i_addr < 12'd2560)
  else $error("mrl_fe_snap_ram: address %0d beyond the snapshot", i_addr);

  // Read data changes only two cycles after a read
  a_rdata_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_r |=> $stable(o_rdata))
  else $error("mrl_fe_snap_ram: read data changed without a read");
`endif

endmodule
