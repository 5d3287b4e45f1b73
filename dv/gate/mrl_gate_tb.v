// Gate-level smoke test of mrl_top

`timescale 1ns / 1ps

module mrl_gate_tb;

  `include "mrl_regs.vh"

  // Clock, reset and run length
  localparam real CLOCK_LOW_NS = 6.109;
  localparam real CLOCK_HIGH_NS = 6.110;
  localparam real SETTLE_NS = 3.0;
  localparam integer RESET_CYCLES = 16;
  localparam integer MAX_CYCLES = 20000;
  localparam integer PROGRESS_CYCLES = 500;
  localparam integer REPORT_LIMIT = 8;

  // Sample stream
  localparam integer SAMPLE_FIRST_CYCLE = 3;
  localparam integer SAMPLE_SPACING = 5;
  localparam integer SAMPLE_SEED = 20261220;

  // Channel start and epoch
  localparam integer START_LEAD_SAMPLES = 40;
  localparam integer EPOCH_SAMPLES = 100;
  localparam integer RECORD_WAIT_CYCLES = 400;
  localparam [9:0] PRN1_SEED = 10'h0DF;
  localparam [31:0] CODE_PHASE = 32'h2468ACE0;
  localparam [31:0] CODE_STEP = 32'h10000400;
  localparam [31:0] CARRIER_STEP = 32'hFFF80000;
  localparam [31:0] CARRIER_PHASE = 32'h01000000;

  // PPS schedule
  localparam integer PPS_WIDTH = 16;
  localparam integer PPS_GUARD = 16;
  localparam integer PPS_LEAD = 600;
  localparam [31:0] PPS_OFFSET = 32'h00018000;

  reg         clk;
  reg         rst_n;
  reg         sample_valid;
  reg  [ 1:0] sample_i;
  reg  [ 1:0] sample_q;
  reg         psel;
  reg         penable;
  reg         pwrite;
  reg  [11:0] paddr;
  reg  [31:0] pwdata;
  reg  [ 3:0] pstrb;
  reg  [ 2:0] pprot;
  reg         event_in;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  wire        irq;
  wire        pps;

  mrl_top u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_sample_valid(sample_valid),
      .i_sample_i(sample_i),
      .i_sample_q(sample_q),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_pprot(pprot),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_irq(irq),
      .o_pps(pps),
      .i_event(event_in)
  );

  integer        cycle;
  integer        reset_edges;
  integer        random_state;
  integer        access_cycle;
  integer        first_access_cycle;
  reg            access_error;

  integer        reset_errors;
  integer        access_errors;
  integer        start_errors;
  integer        epoch_errors;
  integer        pps_errors;
  integer        passed;
  integer        failed;

  integer        pps_rise_cycle;
  integer        pps_fall_cycle;

  reg     [31:0] read_data;
  reg     [31:0] record             [0:MRL_REC_WORDS-1];
  integer        start_index;
  integer        epoch_index;
  integer        pps_start;
  integer        pps_edge;
  integer        word;
  integer        channel;
  integer        deadline;
  reg     [63:0] code_position;
  reg     [63:0] carrier_position;
  reg     [31:0] expected_word;

  // Clock
  initial begin
    clk = 1'b0;
    forever begin
      #(CLOCK_LOW_NS) clk = 1'b1;
      #(CLOCK_HIGH_NS) clk = 1'b0;
    end
  end

  // Count cycles as the cycle counter does
  initial begin
    cycle = -1;
    reset_edges = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= -1;
      reset_edges <= reset_edges + 1;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Index of the first sample whose baseband strobe falls after cycle u
  function integer samples_before;
    input integer u;
    begin
      if (u - 2 < SAMPLE_FIRST_CYCLE) samples_before = 0;
      else samples_before = (u - 2 - SAMPLE_FIRST_CYCLE) / SAMPLE_SPACING + 1;
    end
  endfunction

  // Cycle in which sample k is accepted
  function integer sample_stamp;
    input integer k;
    begin
      sample_stamp = SAMPLE_FIRST_CYCLE + SAMPLE_SPACING * k;
    end
  endfunction

  // First word of channel c in a record
  function integer record_channel;
    input integer c;
    begin
      record_channel = MRL_REC_HEADER_WORDS + MRL_REC_CHANNEL_WORDS * c;
    end
  endfunction

  function is_unknown;
    input [31:0] value;
    begin
      is_unknown = ((^value) === 1'bx);
    end
  endfunction

  // Drive random samples, one strobe in five
  always @(negedge clk) begin
    sample_i = $random(random_state);
    sample_q = $random(random_state);
    sample_valid = rst_n && (cycle >= SAMPLE_FIRST_CYCLE)
        && ((cycle - SAMPLE_FIRST_CYCLE) % SAMPLE_SPACING == 0);
  end

  // Watch the outputs once the inputs of the cycle have settled
  always @(negedge clk) begin
    #(SETTLE_NS);
    if (!rst_n && reset_edges > 0 && (pready !== 1'b0 || pps !== 1'b0 || irq !== 1'b0)) begin
      if (reset_errors < REPORT_LIMIT)
        $display(
            "FAIL gate.reset_outputs: pready %b pps %b irq %b after reset edge %0d",
            pready,
            pps,
            irq,
            reset_edges
        );
      reset_errors = reset_errors + 1;
    end
    if (rst_n && cycle >= 0) begin
      if ((^{pready, pslverr, irq, pps}) === 1'bx) begin
        if (reset_errors < REPORT_LIMIT)
          $display(
              "FAIL gate.reset_outputs: cycle %0d pready %b pslverr %b irq %b pps %b",
              cycle,
              pready,
              pslverr,
              irq,
              pps
          );
        reset_errors = reset_errors + 1;
      end
      if (pready === 1'b1 && is_unknown(prdata)) begin
        if (reset_errors < REPORT_LIMIT)
          $display("FAIL gate.reset_outputs: cycle %0d prdata %h with pready high", cycle, prdata);
        reset_errors = reset_errors + 1;
      end
      if (pps === 1'b1 && pps_rise_cycle < 0) pps_rise_cycle = cycle;
      if (pps === 1'b0 && pps_rise_cycle >= 0 && pps_fall_cycle < 0) pps_fall_cycle = cycle;
    end
  end

  // Report progress and stop a hung run
  always @(posedge clk) begin
    if (cycle > 0 && cycle % PROGRESS_CYCLES == 0) $display("gate: cycle %0d", cycle);
    if (cycle >= MAX_CYCLES) begin
      $display("FAIL gate.timeout: no verdict after %0d cycles", MAX_CYCLES);
      $display("gate: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // APB4 write, waits for pready
  task apb_write;
    input [11:0] address;
    input [31:0] data;
    begin
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = address;
      pwdata = data;
      pstrb = 4'b1111;
      @(negedge clk);
      penable = 1'b1;
      #(SETTLE_NS);
      first_access_cycle = cycle;
      while (pready !== 1'b1) begin
        @(negedge clk);
        #(SETTLE_NS);
      end
      access_cycle = cycle;
      access_error = pslverr;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
    end
  endtask

  // APB4 read, waits for pready
  task apb_read;
    input [11:0] address;
    output [31:0] data;
    begin
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = address;
      @(negedge clk);
      penable = 1'b1;
      #(SETTLE_NS);
      first_access_cycle = cycle;
      while (pready !== 1'b1) begin
        @(negedge clk);
        #(SETTLE_NS);
      end
      access_cycle = cycle;
      access_error = pslverr;
      data = prdata;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  task wait_cycles;
    input integer count;
    begin
      repeat (count) @(negedge clk);
    end
  endtask

  // Write and expect no error, counting a refusal against the running test
  task write_checked;
    input [8*16-1:0] name;
    input [11:0] address;
    input [31:0] data;
    inout integer errors;
    begin
      apb_write(address, data);
      if (access_error !== 1'b0) begin
        $display("FAIL gate.%0s: write of 0x%h to 0x%h refused in cycle %0d", name, data, address,
                 access_cycle);
        errors = errors + 1;
      end
    end
  endtask

  task verdict;
    input [8*16-1:0] name;
    input integer errors;
    begin
      if (errors == 0) begin
        $display("PASS gate.%0s", name);
        passed = passed + 1;
      end else begin
        failed = failed + 1;
      end
    end
  endtask

  initial begin
    random_state = SAMPLE_SEED;
    reset_errors = 0;
    access_errors = 0;
    start_errors = 0;
    epoch_errors = 0;
    pps_errors = 0;
    passed = 0;
    failed = 0;
    pps_rise_cycle = -1;
    pps_fall_cycle = -1;

    // Hold reset with every input driven
    rst_n = 1'b0;
    sample_valid = 1'b0;
    sample_i = 2'b00;
    sample_q = 2'b00;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h000;
    pwdata = 32'h0;
    pstrb = 4'b0000;
    pprot = 3'b000;
    event_in = 1'b0;
    $display("gate: reset held for %0d cycles", RESET_CYCLES);
    wait_cycles(RESET_CYCLES);
    rst_n = 1'b1;
    $display("gate: reset released");

    // Read the identification in the first cycle after reset
    apb_read(MRL_ID, read_data);
    if (access_error !== 1'b0 || read_data !== MRL_ID_VALUE) begin
      $display("FAIL gate.first_access: ID reads 0x%h error %b in cycle %0d", read_data,
               access_error, access_cycle);
      access_errors = access_errors + 1;
    end
    apb_read(MRL_VERSION, read_data);
    if (access_error !== 1'b0 || read_data !== MRL_VERSION_VALUE) begin
      $display("FAIL gate.first_access: VERSION reads 0x%h error %b", read_data, access_error);
      access_errors = access_errors + 1;
    end

    // Compare the cycle counter with the bench count
    // A read takes its value in its first access cycle, whether or not it has a wait state.
    apb_read(MRL_TIME_CYCLE_LO, read_data);
    if (access_error !== 1'b0 || read_data !== first_access_cycle) begin
      $display("FAIL gate.first_access: TIME_CYCLE_LO reads %0d, taken in cycle %0d", read_data,
               first_access_cycle);
      access_errors = access_errors + 1;
    end
    apb_read(MRL_TIME_CYCLE_HI, read_data);
    if (access_error !== 1'b0 || read_data !== 32'h0) begin
      $display("FAIL gate.first_access: TIME_CYCLE_HI reads 0x%h", read_data);
      access_errors = access_errors + 1;
    end
    verdict("first_access", access_errors);

    // Stage and issue a track start of channel 0 on PRN 1
    write_checked("channel_start", MRL_INT_ENABLE, MRL_INT_EPOCH_READY_MASK | MRL_INT_PPS_MASK,
                  start_errors);
    start_index = samples_before(cycle) + START_LEAD_SAMPLES;
    write_checked("channel_start", MRL_CMD_SEED, PRN1_SEED, start_errors);
    write_checked("channel_start", MRL_CMD_START_LO, start_index, start_errors);
    write_checked("channel_start", MRL_CMD_START_HI, 32'h0, start_errors);
    write_checked("channel_start", MRL_CMD_CODE_PHASE, CODE_PHASE, start_errors);
    write_checked("channel_start", MRL_CMD_CODE_STEP, CODE_STEP, start_errors);
    write_checked("channel_start", MRL_CMD_CARRIER_STEP, CARRIER_STEP, start_errors);
    write_checked("channel_start", MRL_CMD_CARRIER_PHASE, CARRIER_PHASE, start_errors);
    write_checked("channel_start", MRL_CMD_CONFIG, MRL_MODE_TRACK << MRL_CMD_CONFIG_MODE_SHIFT,
                  start_errors);
    write_checked("channel_start", MRL_CMD_ISSUE, MRL_OP_START << MRL_CMD_ISSUE_OP_SHIFT,
                  start_errors);
    $display("gate: channel 0 start issued in cycle %0d for sample %0d", access_cycle, start_index);

    // Arm one epoch a short time after the start
    epoch_index = start_index + EPOCH_SAMPLES - 1;
    write_checked("epoch_record", MRL_EPOCH_ONESHOT_LO, epoch_index, epoch_errors);
    write_checked("epoch_record", MRL_EPOCH_ONESHOT_HI, 32'h0, epoch_errors);
    write_checked("epoch_record", MRL_EPOCH_CONTROL, MRL_EPOCH_CONTROL_ONESHOT_MASK, epoch_errors);
    $display("gate: epoch armed in cycle %0d for sample %0d", access_cycle, epoch_index);

    // Check the channel once the command has applied
    wait_cycles(2 * SAMPLE_SPACING);
    apb_read(MRL_CH_STATUS_0, read_data);
    expected_word = (MRL_MODE_TRACK << MRL_CH_STATUS_MODE_SHIFT) | (1 << MRL_CH_STATUS_TAG_SHIFT);
    if (access_error !== 1'b0 || read_data !== expected_word) begin
      $display("FAIL gate.channel_start: CH_STATUS_0 reads 0x%h, expected 0x%h", read_data,
               expected_word);
      start_errors = start_errors + 1;
    end
    verdict("channel_start", start_errors);

    // Schedule a PPS edge, then move it by one and a half cycles
    write_checked("pps_edge", MRL_PPS_WIDTH, PPS_WIDTH, pps_errors);
    write_checked("pps_edge", MRL_PPS_GUARD, PPS_GUARD, pps_errors);
    pps_start = cycle + PPS_LEAD;
    write_checked("pps_edge", MRL_PPS_START_LO, pps_start, pps_errors);
    write_checked("pps_edge", MRL_PPS_START_HI, 32'h0, pps_errors);
    write_checked("pps_edge", MRL_PPS_CONTROL, MRL_PPS_CONTROL_ENABLE_MASK, pps_errors);
    write_checked("pps_edge", MRL_PPS_OFFSET_LO, PPS_OFFSET, pps_errors);
    write_checked("pps_edge", MRL_PPS_OFFSET_HI, 32'h0, pps_errors);
    pps_edge = pps_start + (PPS_OFFSET + 32'hFFFF) / 32'h10000;
    $display("gate: PPS edge expected in cycle %0d", pps_edge);
    apb_read(MRL_PPS_NEXT_LO, read_data);
    if (read_data !== pps_start + PPS_OFFSET / 32'h10000) begin
      $display("FAIL gate.pps_edge: PPS_NEXT_LO reads %0d, expected %0d", read_data,
               pps_start + PPS_OFFSET / 32'h10000);
      pps_errors = pps_errors + 1;
    end
    apb_read(MRL_PPS_NEXT_FRAC, read_data);
    if (read_data !== PPS_OFFSET % 32'h10000) begin
      $display("FAIL gate.pps_edge: PPS_NEXT_FRAC reads 0x%h, expected 0x%h", read_data,
               PPS_OFFSET % 32'h10000);
      pps_errors = pps_errors + 1;
    end

    // Wait for the whole record
    deadline  = sample_stamp(epoch_index) + RECORD_WAIT_CYCLES;
    read_data = 0;
    while (read_data != MRL_REC_WORDS && cycle < deadline) begin
      apb_read(MRL_MEAS_LEVEL, read_data);
      if (is_unknown(read_data)) read_data = 0;
    end
    if (read_data != MRL_REC_WORDS) begin
      $display("FAIL gate.epoch_record: MEAS_LEVEL reads %0d in cycle %0d, expected %0d",
               read_data, cycle, MRL_REC_WORDS);
      epoch_errors = epoch_errors + 1;
    end
    $display("gate: record ready by cycle %0d", access_cycle);

    // Pop the record
    for (word = 0; word < MRL_REC_WORDS; word = word + 1) begin
      apb_read(MRL_MEAS_DATA, record[word]);
      if (access_error !== 1'b0 || is_unknown(record[word])) begin
        $display("FAIL gate.epoch_record: word %0d reads 0x%h error %b", word, record[word],
                 access_error);
        epoch_errors = epoch_errors + 1;
      end
    end

    // Check the header
    expected_word = MRL_REC_HEADER_VALID_MASK | (MRL_REC_WORDS << MRL_REC_HEADER_WORDS_SHIFT);
    if (record[MRL_REC_HEADER] !== expected_word) begin
      $display("FAIL gate.epoch_record: HEADER 0x%h, expected 0x%h", record[MRL_REC_HEADER],
               expected_word);
      epoch_errors = epoch_errors + 1;
    end
    if (record[MRL_REC_DROPPED] !== 32'h0) begin
      $display("FAIL gate.epoch_record: DROPPED %0d", record[MRL_REC_DROPPED]);
      epoch_errors = epoch_errors + 1;
    end
    if (record[MRL_REC_INDEX_LO] !== epoch_index || record[MRL_REC_INDEX_HI] !== 32'h0) begin
      $display("FAIL gate.epoch_record: INDEX 0x%h_%h, expected %0d", record[MRL_REC_INDEX_HI],
               record[MRL_REC_INDEX_LO], epoch_index);
      epoch_errors = epoch_errors + 1;
    end
    if (record[MRL_REC_STAMP_LO] !== sample_stamp(
            epoch_index
        ) || record[MRL_REC_STAMP_HI] !== 32'h0) begin
      $display("FAIL gate.epoch_record: STAMP 0x%h_%h, expected %0d", record[MRL_REC_STAMP_HI],
               record[MRL_REC_STAMP_LO], sample_stamp(epoch_index));
      epoch_errors = epoch_errors + 1;
    end

    // Predict channel 0 after its first EPOCH_SAMPLES samples
    code_position = {32'h0, CODE_PHASE} + EPOCH_SAMPLES * {32'h0, CODE_STEP};
    carrier_position = {32'h0, CARRIER_PHASE}
        + EPOCH_SAMPLES * {{32{CARRIER_STEP[31]}}, CARRIER_STEP};
    expected_word = code_position[63:32] << MRL_REC_CH_STATE_CHIP_SHIFT
        | MRL_MODE_TRACK << MRL_REC_CH_STATE_MODE_SHIFT
        | 1 << MRL_REC_CH_STATE_TAG_SHIFT;
    if (record[record_channel(
            0
        )+MRL_REC_CH_STATE] !== expected_word || record[record_channel(
            0
        )+MRL_REC_CH_BIT_COUNT] !== 32'h0 || record[record_channel(
            0
        )+MRL_REC_CH_CODE_PHASE] !== code_position[31:0] || record[record_channel(
            0
        )+MRL_REC_CH_CARRIER_CYCLES] !== carrier_position[63:32] || record[record_channel(
            0
        )+MRL_REC_CH_CARRIER_PHASE] !== carrier_position[31:0]) begin
      $display("FAIL gate.epoch_record: channel 0 reads %h %h %h %h %h, expected %h 0 %h %h %h",
               record[record_channel(0)+0], record[record_channel(0)+1], record[record_channel(0
               )+2], record[record_channel(0)+3], record[record_channel(0)+4], expected_word,
               code_position[31:0], carrier_position[63:32], carrier_position[31:0]);
      epoch_errors = epoch_errors + 1;
    end

    // Expect every idle channel to report zeros
    for (channel = 1; channel < MRL_NUM_CHANNELS; channel = channel + 1) begin
      for (word = 0; word < MRL_REC_CHANNEL_WORDS; word = word + 1) begin
        if (record[record_channel(channel)+word] !== 32'h0) begin
          $display("FAIL gate.epoch_record: channel %0d word %0d reads 0x%h", channel, word,
                   record[record_channel(channel)+word]);
          epoch_errors = epoch_errors + 1;
        end
      end
    end

    // Check the FIFO is empty and the interrupt is raised
    apb_read(MRL_MEAS_LEVEL, read_data);
    if (read_data !== 32'h0) begin
      $display("FAIL gate.epoch_record: MEAS_LEVEL reads %0d after the pops", read_data);
      epoch_errors = epoch_errors + 1;
    end
    apb_read(MRL_INT_STATUS, read_data);
    if ((read_data & MRL_INT_EPOCH_READY_MASK) == 0 || irq !== 1'b1) begin
      $display("FAIL gate.epoch_record: INT_STATUS 0x%h irq %b", read_data, irq);
      epoch_errors = epoch_errors + 1;
    end
    verdict("epoch_record", epoch_errors);

    // Let the pulse end
    while (cycle < pps_edge + PPS_WIDTH + 4) @(negedge clk);
    if (pps_rise_cycle != pps_edge) begin
      $display("FAIL gate.pps_edge: o_pps rose in cycle %0d, expected %0d", pps_rise_cycle,
               pps_edge);
      pps_errors = pps_errors + 1;
    end else begin
      $display("gate: o_pps rose in cycle %0d as predicted", pps_rise_cycle);
    end
    if (pps_fall_cycle - pps_rise_cycle != PPS_WIDTH) begin
      $display("FAIL gate.pps_edge: o_pps high from cycle %0d to %0d, width %0d", pps_rise_cycle,
               pps_fall_cycle, PPS_WIDTH);
      pps_errors = pps_errors + 1;
    end

    // Read the edge and its residual
    apb_read(MRL_PPS_EDGE_LO, read_data);
    if (read_data !== pps_edge) begin
      $display("FAIL gate.pps_edge: PPS_EDGE_LO reads %0d, expected %0d", read_data, pps_edge);
      pps_errors = pps_errors + 1;
    end
    apb_read(MRL_PPS_RESIDUAL, read_data);
    expected_word = pps_edge * 32'h10000 - (pps_start * 32'h10000 + PPS_OFFSET);
    if (is_unknown(read_data) || read_data !== expected_word) begin
      $display("FAIL gate.pps_edge: PPS_RESIDUAL reads 0x%h, expected 0x%h", read_data,
               expected_word);
      pps_errors = pps_errors + 1;
    end
    apb_read(MRL_INT_STATUS, read_data);
    if ((read_data & MRL_INT_PPS_MASK) == 0) begin
      $display("FAIL gate.pps_edge: INT_STATUS 0x%h without PPS", read_data);
      pps_errors = pps_errors + 1;
    end

    // Clear the interrupts and expect o_irq low
    write_checked("pps_edge", MRL_INT_STATUS, MRL_INT_ALL_MASK, pps_errors);
    wait_cycles(2);
    if (irq !== 1'b0) begin
      $display("FAIL gate.pps_edge: o_irq %b after INT_STATUS was cleared", irq);
      pps_errors = pps_errors + 1;
    end
    verdict("pps_edge", pps_errors);

    if (reset_errors > 0)
      $display("FAIL gate.reset_outputs: %0d output checks failed in all", reset_errors);
    verdict("reset_outputs", reset_errors);
    $display("gate: %0d passed, %0d failed after %0d cycles", passed, failed, cycle);
    $finish;
  end

endmodule
