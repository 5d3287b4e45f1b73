// Time of day and APB slave testbench

`timescale 1ns / 1ps

module tts_tod_tb;
  import mrl_tts_pkg::*;

  `include "tts_tod_model.svh"

  localparam int MISMATCH_SHOWN = 8;

  logic clk = 1'b0;
  always #4 clk = ~clk;

  // Core signals
  logic                          rst_n;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic         [REG_ADDR_W-1:0] paddr;
  logic         [REG_DATA_W-1:0] pwdata;
  logic         [           3:0] pstrb;
  logic         [REG_DATA_W-1:0] prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;
  logic signed  [     OUT_W-1:0] servo_rate;
  logic                          servo_rate_enable;
  logic                          step_valid;
  logic signed  [  OFFSET_W-1:0] step_offset;
  logic         [     IRQ_W-1:0] bench_events;
  logic         [     IRQ_W-1:0] irq_events;
  tts_reg_req_t                  reg_tod;
  tts_reg_req_t                  reg_stub          [3];
  tts_reg_req_t                  setup_tod;
  tts_reg_req_t                  setup_stub        [3];
  tts_reg_rsp_t                  rsp_tod;
  tts_reg_rsp_t                  rsp_stub          [3];
  tts_time_t                     tod_time;
  logic         [    ADDEND_W:0] tod_addend;
  logic         [      NS_W-1:0] tod_second;
  logic                          tod_second_write;
  logic         [      NS_W-1:0] tod_second_wdata;
  logic         [      NS_W-1:0] tod_second_expect;
  logic                          tod_valid;
  logic                          pps;
  logic         [RESIDUAL_W-1:0] pps_fine;
  logic         [     SEC_W-1:0] tod_sec;
  logic         [      NS_W-1:0] tod_ns;
  logic                          irq_pps;
  logic                          irq_slew_done;

  mrl_tts_csr u_csr (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (3'b000),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_irq        (irq),
      .o_reg_tod    (reg_tod),
      .o_reg_stamp  (reg_stub[0]),
      .o_reg_servo  (reg_stub[1]),
      .o_reg_dmtd   (reg_stub[2]),
      .o_setup_tod  (setup_tod),
      .o_setup_stamp(setup_stub[0]),
      .o_setup_servo(setup_stub[1]),
      .o_setup_dmtd (setup_stub[2]),
      .i_rsp_tod    (rsp_tod),
      .i_rsp_stamp  (rsp_stub[0]),
      .i_rsp_servo  (rsp_stub[1]),
      .i_rsp_dmtd   (rsp_stub[2]),
      .i_irq_events (irq_events)
  );

  mrl_tts_tod u_tod (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_reg              (reg_tod),
      .i_setup            (setup_tod),
      .o_rsp              (rsp_tod),
      .i_servo_rate       (servo_rate),
      .i_servo_rate_enable(servo_rate_enable),
      .i_step_valid       (step_valid),
      .i_step_offset      (step_offset),
      .o_time             (tod_time),
      .o_addend           (tod_addend),
      .o_second           (tod_second),
      .o_second_write     (tod_second_write),
      .o_second_wdata     (tod_second_wdata),
      .o_valid            (tod_valid),
      .o_pps              (pps),
      .o_pps_fine         (pps_fine),
      .o_tod_sec          (tod_sec),
      .o_tod_ns           (tod_ns),
      .o_irq_pps          (irq_pps),
      .o_irq_slew_done    (irq_slew_done)
  );

  // Predict S from the reset or the write that the servo would see
  always @(posedge clk) begin
    if (!rst_n) tod_second_expect <= SECOND_NS;
    else if (tod_second_write) tod_second_expect <= tod_second_wdata;
    else tod_second_expect <= tod_second;
  end

  always_comb begin
    irq_events = bench_events;
    irq_events[IRQ_PPS_OUT] = irq_pps;
    irq_events[IRQ_SLEW_DONE] = irq_slew_done;
  end

  // Stand in for the other three regions
  // Each keeps 32 words. Offsets from 0x80 are unmapped and 0x7C is read only.
  logic [REG_DATA_W-1:0] stub_word[3][32];
  int unsigned stub_strobes[3];

  for (genvar region = 0; region < 3; region++) begin : g_stub
    always_comb begin
      rsp_stub[region].refused = reg_stub[region].addr[7] ||
          (reg_stub[region].write && reg_stub[region].addr[7:0] == 8'h7C);
      rsp_stub[region].rdata = stub_word[region][reg_stub[region].addr[6:2]];
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        stub_word[region] <= '{default: '0};
      end else if (reg_stub[region].write && !rsp_stub[region].refused) begin
        stub_word[region][reg_stub[region].addr[6:2]] <= reg_stub[region].wdata;
      end
      if (reg_stub[region].write || reg_stub[region].read) begin
        stub_strobes[region] <= stub_strobes[region] + 1;
      end
    end
  end

  // Run the model on every edge
  TodModel model = new();
  tod_inputs_t inputs;

  always_comb begin
    inputs.rst_n = rst_n;
    inputs.psel = psel;
    inputs.penable = penable;
    inputs.pwrite = pwrite;
    inputs.paddr = paddr;
    inputs.pwdata = pwdata;
    inputs.pstrb = pstrb;
    inputs.servo_rate = servo_rate;
    inputs.servo_rate_enable = servo_rate_enable;
    inputs.step_valid = step_valid;
    inputs.step_offset = step_offset;
    inputs.events = bench_events;
  end

  always @(posedge clk) model.tick(inputs);

  // Compare every cycle after the inputs have settled
  int mismatches;
  int checked_cycles;
  string test_name;

  task automatic mismatch(string what);
    mismatches++;
    if (mismatches <= MISMATCH_SHOWN) begin
      $display("- %s: mismatch at %0t: %s", test_name, $time, what);
    end
  endtask

  always @(negedge clk) begin
    bit expect_ready;
    bit expect_error;
    bit [31:0] expect_data;
    #1;
    checked_cycles++;
    if (!rst_n) begin
      if (pready || pps || irq || tod_valid || prdata != '0) begin
        mismatch("an output is high in reset");
      end
    end else begin
      if (tod_sec != model.sec[SEC_W-1:0] || tod_ns != NS_W'(model.ns()) ||
          u_tod.time_frac != FRAC_W'(model.frac())) begin
        mismatch($sformatf(
                 "time %0d.%09d+%08h, model %0d.%09d+%08h",
                 tod_sec,
                 tod_ns,
                 u_tod.time_frac,
                 model.sec,
                 model.ns(),
                 model.frac()
                 ));
      end
      if (tod_time.sec != tod_sec || tod_time.ns != tod_ns ||
          tod_time.frac != u_tod.time_frac[FRAC_W-1:FRAC_W-STAMP_FRAC_W]) begin
        mismatch("o_time differs from the time of day");
      end
      if (tod_addend != (ADDEND_W + 1)'(model.addend)) begin
        mismatch($sformatf("addend %0h, model %0h", tod_addend, model.addend));
      end
      if (tod_second != NS_W'(model.second)) mismatch("o_second");
      if (tod_second != tod_second_expect) mismatch("o_second_write and o_second_wdata");
      if (pps != model.pps) mismatch($sformatf("o_pps %0b, model %0b", pps, model.pps));
      if (pps_fine != RESIDUAL_W'(model.residual)) begin
        mismatch($sformatf("o_pps_fine %05h, model %05h", pps_fine, model.residual));
      end
      if (tod_valid != model.valid) mismatch("o_tod_valid");
      if (u_csr.int_status_r != model.int_status) begin
        mismatch($sformatf("INT_STATUS %04h, model %04h", u_csr.int_status_r, model.int_status));
      end
      if (irq != ((model.int_status & model.int_enable) != 0)) mismatch("o_irq");

      expect_ready = psel && penable && (model.setup_write || model.read_wait);
      expect_error = 1'b0;
      expect_data  = '0;
      if (expect_ready && model.setup_write) begin
        expect_error = model.refused(1, model.setup_addr, pwdata, pstrb, step_valid);
      end else if (expect_ready) begin
        expect_error = model.read_error;
        expect_data  = model.read_data;
      end
      if (pready != expect_ready || pslverr != expect_error || prdata != expect_data) begin
        mismatch($sformatf(
                 "APB at %03h: ready %0b error %0b data %08h, model %0b %0b %08h",
                 model.setup_addr,
                 pready,
                 pslverr,
                 prdata,
                 expect_ready,
                 expect_error,
                 expect_data
                 ));
      end
    end
  end

  // Draw bench data from a seeded xorshift generator
  longint unsigned rng_state;

  function automatic longint unsigned draw();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic longint unsigned draw_below(longint unsigned limit);
    return draw() % limit;
  endfunction

  // Bus driver, changing inputs on the falling edge
  int last_waits;

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output bit error,
                     input bit step_in_access = 0, input longint step_value = 0);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    if (step_in_access) begin
      step_valid  = 1'b1;
      step_offset = step_value;
    end
    last_waits = 0;
    #2;
    while (!pready) begin
      @(negedge clk);
      step_valid = 1'b0;
      last_waits++;
      #2;
      if (last_waits > 4) begin
        mismatch("transfer never completed");
        break;
      end
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    step_valid = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output bit error);
    logic [31:0] unused;
    apb(1, addr, data, 4'hF, unused, error);
  endtask

  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    bit error;
    write(addr, data, error);
    if (error) mismatch($sformatf("write of %08h to %03h refused", data, addr));
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb(0, addr, 0, 4'h0, data, error);
  endtask

  task automatic servo_step(input longint offset);
    @(negedge clk);
    step_valid  = 1'b1;
    step_offset = offset;
    @(negedge clk);
    step_valid = 1'b0;
  endtask

  task automatic reset_core(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Offsets of the registers used by the tests
  localparam logic [11:0] SCRATCH = 12'h008;
  localparam logic [11:0] INT_STATUS = 12'h010;
  localparam logic [11:0] INT_ENABLE = 12'h014;
  localparam logic [11:0] INT_PENDING = 12'h018;
  localparam logic [11:0] TOD_INCR_NS = 12'h100;
  localparam logic [11:0] TOD_INCR_FRAC = 12'h104;
  localparam logic [11:0] TOD_RATE = 12'h108;
  localparam logic [11:0] TOD_SECOND = 12'h10C;
  localparam logic [11:0] TOD_NS = 12'h110;
  localparam logic [11:0] TOD_SEC_LO = 12'h114;
  localparam logic [11:0] TOD_SEC_HI = 12'h118;
  localparam logic [11:0] TOD_FRAC = 12'h11C;
  localparam logic [11:0] TOD_SHADOW_NS = 12'h120;
  localparam logic [11:0] TOD_SHADOW_SEC_LO = 12'h124;
  localparam logic [11:0] TOD_SHADOW_SEC_HI = 12'h128;
  localparam logic [11:0] TOD_SHADOW_FRAC = 12'h12C;
  localparam logic [11:0] TOD_COMMIT = 12'h130;
  localparam logic [11:0] TOD_SLEW_LO = 12'h134;
  localparam logic [11:0] TOD_SLEW_HI = 12'h138;
  localparam logic [11:0] TOD_SLEW_RATE = 12'h13C;
  localparam logic [11:0] TOD_SLEW_COMMIT = 12'h140;
  localparam logic [11:0] TOD_STATUS = 12'h144;
  localparam logic [11:0] TOD_SLEW_REMAIN = 12'h148;
  localparam logic [11:0] PPS_CTRL = 12'h150;
  localparam logic [11:0] PPS_WIDTH = 12'h154;
  localparam logic [11:0] PPS_RESIDUAL = 12'h158;
  localparam logic [11:0] PPS_SEC_LO = 12'h15C;
  localparam logic [11:0] PPS_SEC_HI = 12'h160;
  localparam logic [11:0] PPS_COUNT = 12'h164;
  localparam logic [11:0] PPS_SKIPPED = 12'h168;

  `include "tts_tod_tests.svh"

  // Stop a hung test
  initial begin
    #2ms;
    $display("FAIL tts_tod.%s: no end after 2 ms of simulated time", test_name);
    $finish;
  end

  initial begin
    string test;
    longint unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 64'd20261220;
    rng_state = seed | 64'd1;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    servo_rate = '0;
    servo_rate_enable = 1'b0;
    step_valid = 1'b0;
    step_offset = '0;
    bench_events = '0;
    stub_strobes = '{default: 0};
    run_tests(test);
    $finish;
  end

endmodule
