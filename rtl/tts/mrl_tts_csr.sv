// APB4 slave, global registers and interrupts

module mrl_tts_csr
  import mrl_tts_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // APB4 slave
    input  logic                          i_psel,
    input  logic                          i_penable,
    input  logic                          i_pwrite,
    input  logic         [REG_ADDR_W-1:0] i_paddr,
    input  logic         [REG_DATA_W-1:0] i_pwdata,
    input  logic         [           3:0] i_pstrb,
    input  logic         [           2:0] i_pprot,
    output logic         [REG_DATA_W-1:0] o_prdata,
    output logic                          o_pready,
    output logic                          o_pslverr,
    output logic                          o_irq,
    // register regions
    output tts_reg_req_t                  o_reg_tod,
    output tts_reg_req_t                  o_reg_stamp,
    output tts_reg_req_t                  o_reg_servo,
    output tts_reg_req_t                  o_reg_dmtd,
    output tts_reg_req_t                  o_setup_tod,
    output tts_reg_req_t                  o_setup_stamp,
    output tts_reg_req_t                  o_setup_servo,
    output tts_reg_req_t                  o_setup_dmtd,
    input  tts_reg_rsp_t                  i_rsp_tod,
    input  tts_reg_rsp_t                  i_rsp_stamp,
    input  tts_reg_rsp_t                  i_rsp_servo,
    input  tts_reg_rsp_t                  i_rsp_dmtd,
    // interrupt events, one-cycle pulses
    input  logic         [     IRQ_W-1:0] i_irq_events
);

  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h4D54_5453;
  localparam logic [REG_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam int REGION_W = 4;

  // Global register addresses
  localparam logic [REG_ADDR_W-1:0] ADDR_ID = REGION_CSR + 12'h000;
  localparam logic [REG_ADDR_W-1:0] ADDR_VERSION = REGION_CSR + 12'h004;
  localparam logic [REG_ADDR_W-1:0] ADDR_SCRATCH = REGION_CSR + 12'h008;
  localparam logic [REG_ADDR_W-1:0] ADDR_INT_STATUS = REGION_CSR + 12'h010;
  localparam logic [REG_ADDR_W-1:0] ADDR_INT_ENABLE = REGION_CSR + 12'h014;
  localparam logic [REG_ADDR_W-1:0] ADDR_INT_PENDING = REGION_CSR + 12'h018;

  // Setup phase and read wait
  logic         [REG_ADDR_W-1:0] address_r;
  logic                          write_r;
  logic                          bad_strobe_r;
  logic                          read_wait_r;
  logic         [REG_DATA_W-1:0] read_data_r;
  logic                          read_error_r;

  // Global registers
  logic         [REG_DATA_W-1:0] scratch_r;
  logic         [     IRQ_W-1:0] int_status_r;
  logic         [     IRQ_W-1:0] int_enable_r;

  logic                          access;
  logic                          first;
  logic                          write;
  logic                          read;
  logic                          bad_strobe;
  logic         [  REGION_W-1:0] region;
  logic                          region_global;
  logic                          region_tod;
  logic                          region_stamp;
  logic                          region_servo;
  logic                          region_dmtd;
  logic                          setup;
  logic         [  REGION_W-1:0] setup_region;
  tts_reg_req_t                  setup_request;
  tts_reg_req_t                  request;
  tts_reg_rsp_t                  answer;
  logic                          global_known;
  logic                          global_read_only;
  logic                          global_write;
  logic         [REG_DATA_W-1:0] global_rdata;
  logic         [     IRQ_W-1:0] int_clear;

  // Register the address, direction and strobes in the setup phase
  // These flops have no reset, so that a transfer whose setup phase fell in reset is still
  // decoded correctly when its access phase continues after reset. Every access follows a setup.
  assign setup = i_psel && !i_penable;

  always_ff @(posedge i_clk) begin
    if (setup) begin
      address_r    <= {i_paddr[REG_ADDR_W-1:2], 2'b00};
      write_r      <= i_pwrite;
      bad_strobe_r <= i_pwrite && i_pstrb != 4'hF;
    end
  end

  // Show the transfer on the bus to the region it addresses
  // Each region judges the written value a cycle ahead and registers the result, so that no path
  // runs from the write data to o_pslverr in the access cycle. The transfer is shown in every cycle
  // of its setup and access phases, because a core reset can hold the access phase for several
  // cycles after the setup, and APB4 holds the address and data until the transfer completes.
  assign setup_region = i_paddr[REG_ADDR_W-1:REG_ADDR_W-REGION_W];
  assign setup_request = '{
          write: i_psel && i_pwrite,
          read: i_psel && !i_pwrite,
          addr: {i_paddr[REG_ADDR_W-1:2], 2'b00},
          wdata: i_pwdata
      };

  always_comb begin
    o_setup_tod   = '{write: 1'b0, read: 1'b0, addr: setup_request.addr, wdata: i_pwdata};
    o_setup_stamp = o_setup_tod;
    o_setup_servo = o_setup_tod;
    o_setup_dmtd  = o_setup_tod;
    if (setup_region == REGION_TOD[REG_ADDR_W-1:REG_ADDR_W-REGION_W]) o_setup_tod = setup_request;
    if (setup_region == REGION_STAMP[REG_ADDR_W-1:REG_ADDR_W-REGION_W]) begin
      o_setup_stamp = setup_request;
    end
    if (setup_region == REGION_SERVO[REG_ADDR_W-1:REG_ADDR_W-REGION_W]) begin
      o_setup_servo = setup_request;
    end
    if (setup_region == REGION_DMTD[REG_ADDR_W-1:REG_ADDR_W-REGION_W]) o_setup_dmtd = setup_request;
  end

  // Find the first access cycle
  assign access = i_psel && i_penable && i_rst_n;
  assign first = access && !read_wait_r;
  assign write = first && write_r;
  assign read = first && !write_r;
  assign bad_strobe = bad_strobe_r;

  // Decode the region
  assign region = address_r[REG_ADDR_W-1:REG_ADDR_W-REGION_W];
  assign region_global = region == REGION_CSR[REG_ADDR_W-1:REG_ADDR_W-REGION_W];
  assign region_tod = region == REGION_TOD[REG_ADDR_W-1:REG_ADDR_W-REGION_W];
  assign region_stamp = region == REGION_STAMP[REG_ADDR_W-1:REG_ADDR_W-REGION_W];
  assign region_servo = region == REGION_SERVO[REG_ADDR_W-1:REG_ADDR_W-REGION_W];
  assign region_dmtd = region == REGION_DMTD[REG_ADDR_W-1:REG_ADDR_W-REGION_W];

  // Strobe one region, never with a partial write
  assign request = '{write: write && !bad_strobe, read: read, addr: address_r, wdata: i_pwdata};

  always_comb begin
    o_reg_tod   = '{write: 1'b0, read: 1'b0, addr: address_r, wdata: i_pwdata};
    o_reg_stamp = o_reg_tod;
    o_reg_servo = o_reg_tod;
    o_reg_dmtd  = o_reg_tod;
    if (region_tod) o_reg_tod = request;
    if (region_stamp) o_reg_stamp = request;
    if (region_servo) o_reg_servo = request;
    if (region_dmtd) o_reg_dmtd = request;
  end

  // Classify the global registers
  always_comb begin
    global_known = 1'b1;
    global_read_only = 1'b0;
    case (address_r)
      ADDR_ID, ADDR_VERSION, ADDR_INT_PENDING: global_read_only = 1'b1;
      ADDR_SCRATCH, ADDR_INT_STATUS, ADDR_INT_ENABLE: ;
      default: global_known = 1'b0;
    endcase
  end

  always_comb begin
    case (address_r)
      ADDR_ID: global_rdata = ID_VALUE;
      ADDR_VERSION: global_rdata = VERSION_VALUE;
      ADDR_SCRATCH: global_rdata = scratch_r;
      ADDR_INT_STATUS: global_rdata = REG_DATA_W'(int_status_r);
      ADDR_INT_ENABLE: global_rdata = REG_DATA_W'(int_enable_r);
      ADDR_INT_PENDING: global_rdata = REG_DATA_W'(int_status_r & int_enable_r);
      default: global_rdata = '0;
    endcase
  end

  // Take the answer of the addressed region
  always_comb begin
    answer = '{rdata: '0, refused: 1'b1};
    if (region_global) begin
      answer = '{rdata: global_rdata, refused: !global_known || (write_r && global_read_only)};
    end else if (region_tod) begin
      answer = i_rsp_tod;
    end else if (region_stamp) begin
      answer = i_rsp_stamp;
    end else if (region_servo) begin
      answer = i_rsp_servo;
    end else if (region_dmtd) begin
      answer = i_rsp_dmtd;
    end
    if (bad_strobe) begin
      answer.refused = 1'b1;
    end
  end

  // Register the read answer for the second access cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_wait_r  <= 1'b0;
      read_data_r  <= '0;
      read_error_r <= 1'b0;
    end else begin
      read_wait_r  <= read;
      read_data_r  <= (read && !answer.refused) ? answer.rdata : '0;
      read_error_r <= read && answer.refused;
    end
  end

  // Complete writes at once and reads one cycle later
  assign o_pready = write || (access && read_wait_r);
  assign o_pslverr = (write && answer.refused) || (access && read_wait_r && read_error_r);
  assign o_prdata = i_rst_n ? read_data_r : '0;

  // Update the global registers
  // A source that fires in the cycle of a clear keeps its bit, because the set is applied last.
  assign global_write = write && region_global && !answer.refused;
  assign int_clear = (global_write && address_r == ADDR_INT_STATUS) ? i_pwdata[IRQ_W-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_r <= '0;
      int_status_r <= '0;
      int_enable_r <= '0;
    end else begin
      int_status_r <= (int_status_r & ~int_clear) | i_irq_events;
      if (global_write && address_r == ADDR_SCRATCH) begin
        scratch_r <= i_pwdata;
      end
      if (global_write && address_r == ADDR_INT_ENABLE) begin
        int_enable_r <= i_pwdata[IRQ_W-1:0];
      end
    end
  end

  assign o_irq = i_rst_n && (int_status_r & int_enable_r) != '0;

  wire unused_ok = &{1'b0, i_pprot};

`ifndef SYNTHESIS
  // Master behaviour
  property p_enable_after_setup;
    @(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> i_psel && i_penable;
  endproperty
  assume property (p_enable_after_setup);

  property p_setup_first;
    @(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable |-> $past(
        i_psel
    );
  endproperty
  assume property (p_setup_first);

  property p_stable_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable && !o_pready |=> $stable(
        i_paddr
    ) && $stable(
        i_pwrite
    );
  endproperty
  assume property (p_stable_in_access);

  property p_held_from_setup;
    @(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> $stable(
        {i_paddr, i_pwrite, i_pwdata, i_pstrb}
    );
  endproperty
  assume property (p_held_from_setup);

  // The strobes judged in the setup phase are those of the access cycle
  property p_strobe_judged_in_setup;
    @(posedge i_clk) disable iff (!i_rst_n) write |-> bad_strobe == (i_pstrb != 4'hF);
  endproperty
  assert property (p_strobe_judged_in_setup);

  // Slave timing
  property p_error_with_ready;
    @(posedge i_clk) o_pslverr |-> o_pready;
  endproperty
  assert property (p_error_with_ready);

  property p_ready_in_access;
    @(posedge i_clk) o_pready |-> i_psel && i_penable && i_rst_n;
  endproperty
  assert property (p_ready_in_access);

  property p_write_no_wait;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_psel && i_penable && write_r && !read_wait_r |-> o_pready;
  endproperty
  assert property (p_write_no_wait);

  property p_read_one_wait;
    @(posedge i_clk) disable iff (!i_rst_n) read |-> !o_pready ##1 (!i_psel || o_pready);
  endproperty
  assert property (p_read_one_wait);

  property p_data_only_in_read;
    @(posedge i_clk) o_prdata != '0 |-> o_pready && !write_r;
  endproperty
  assert property (p_data_only_in_read);

  // Region strobes
  property p_one_region;
    @(posedge i_clk) $onehot0(
        {
          o_reg_tod.write || o_reg_tod.read,
          o_reg_stamp.write || o_reg_stamp.read,
          o_reg_servo.write || o_reg_servo.read,
          o_reg_dmtd.write || o_reg_dmtd.read
        }
    );
  endproperty
  assert property (p_one_region);

  property p_no_strobe_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_reg_tod.write && !o_reg_tod.read && !o_reg_stamp.write &&
        !o_reg_stamp.read && !o_reg_servo.write && !o_reg_servo.read && !o_reg_dmtd.write &&
        !o_reg_dmtd.read;
  endproperty
  assert property (p_no_strobe_in_reset);

  property p_off_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_irq && !o_pready && o_prdata == '0;
  endproperty
  assert property (p_off_in_reset);
`endif

endmodule
