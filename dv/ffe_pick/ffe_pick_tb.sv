// Dump engine mailbox pick in four-state simulation

module ffe_pick_tb;
  import mrl_pkg::*;
  import mrl_ffe_pkg::*;

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int POP_TIMEOUT = 400;
  localparam int ROUND_TIMEOUT = 4_000;
  localparam int SUM_PERIOD = 16_368;
  localparam logic signed [NCO_W-1:0] CARRIER_BASE = 32'sh0010_0000;
  localparam logic [ACC_W-1:0] PROMPT_I = 32'd20_000;
  localparam logic [ACC_W-1:0] PROMPT_Q = 32'd7_000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Design ports
  logic          [NUM_CHANNELS-1:0] pending;
  channel_t                         mbox_sel;
  dump_t                            mbox;
  logic                             mbox_pop;
  ffe_context_t                     dump_context;
  logic signed   [       NCO_W-1:0] carrier_start;
  logic                             start_write;
  channel_t                         start_channel;
  logic                             commit;
  channel_t                         commit_channel;
  run_tag_t                         commit_tag;
  logic                             commit_keep;
  logic                             commit_final;
  logic                             commit_weak;
  logic signed   [       NCO_W-1:0] carrier_step;
  logic          [       NCO_W-1:0] code_step;
  sample_index_t                    apply_index;

  mrl_ffe_dump dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_mbox_acquire   (pending),
      .o_mbox_sel       (mbox_sel),
      .i_mbox           (mbox),
      .o_mbox_pop       (mbox_pop),
      .i_context        (dump_context),
      .i_power_threshold(32'd1),
      .i_start_write    (start_write),
      .i_start_channel  (start_channel),
      .i_start_carrier  (carrier_start),
      .o_commit         (commit),
      .o_commit_channel (commit_channel),
      .o_commit_tag     (commit_tag),
      .i_commit_keep    (commit_keep),
      .o_commit_final   (commit_final),
      .o_commit_weak    (commit_weak),
      .o_carrier_step   (carrier_step),
      .o_code_step      (code_step),
      .o_apply_index    (apply_index)
  );

  // Mailboxes and contexts, read through the selected channel
  dump_t         mailbox [NUM_CHANNELS];
  sample_index_t index_of[NUM_CHANNELS];
  ffe_state_e    state_of[NUM_CHANNELS];
  run_tag_t      tag_of  [NUM_CHANNELS];

  assign mbox = mailbox[mbox_sel];
  assign dump_context = {state_of[mbox_sel], tag_of[mbox_sel]};
  assign commit_keep = commit && !commit_final;

  // Records of pops and commits
  string    test;
  int       cycle;
  int       pop_count;
  channel_t pop_log       [        1024];
  int       commit_count;
  int       sums_of       [NUM_CHANNELS];
  int       finals_of     [NUM_CHANNELS];
  channel_t commit_log    [        1024];
  logic     x_seen;
  int       expected_order[NUM_CHANNELS];

  initial begin
    cycle = 0;
    pop_count = 0;
    commit_count = 0;
    x_seen = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      sums_of[c]   = 0;
      finals_of[c] = 0;
    end
  end

  task automatic fail(input string reason);
    $display("FAIL ffe_pick.%s: %s", test, reason);
    $finish;
  endtask

  // Outputs checked for x
  logic [$bits(channel_t)*2+$bits(run_tag_t)+NCO_W*2+SAMPLE_INDEX_W+4-1:0] outputs;

  assign outputs = {
    mbox_sel,
    mbox_pop,
    commit,
    commit_channel,
    commit_tag,
    commit_final,
    commit_weak,
    carrier_step,
    code_step,
    apply_index
  };

  // Check every output after reset and log the pops and commits
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) fail($sformatf("no end after %0d cycles", WATCHDOG_CYCLES));
    if (rst_n) begin
      // Reduce with XOR, because $isunknown in a condition is wrong in Icarus 13
      if ((^outputs) === 1'bx) begin
        if (!x_seen) $display("ffe_pick: output x at cycle %0d (%b)", cycle, outputs);
        x_seen <= 1'b1;
      end
      if (mbox_pop) begin
        if (!pending[mbox_sel]) fail($sformatf("pop of channel %0d, not pending", mbox_sel));
        pending[mbox_sel] <= 1'b0;
        pop_log[pop_count] <= mbox_sel;
        pop_count <= pop_count + 1;
      end
      if (commit) begin
        check_commit();
        commit_log[commit_count] <= commit_channel;
        commit_count <= commit_count + 1;
        sums_of[commit_channel] <= sums_of[commit_channel] + 1;
        if (commit_final) begin
          finals_of[commit_channel] <= finals_of[commit_channel] + 1;
          state_of[commit_channel]  <= FFE_IDLE;
        end
      end
    end
  end

  // Expected code step and start carrier of a channel
  function automatic logic [NCO_W-1:0] expected_code(input logic signed [NCO_W-1:0] carrier);
    logic [63:0] product;
    product = 64'(carrier) * 64'(AID_MULT);
    return CODE_STEP_NOMINAL + NCO_W'(product >> AID_SHIFT);
  endfunction

  function automatic logic signed [NCO_W-1:0] start_carrier_of(input int channel);
    return CARRIER_BASE + NCO_W'(channel) * 32'sd4096;
  endfunction

  // Compare a commit with the run of its channel. Five equal prompts give no phase step, so the
  // refined carrier equals the start carrier.
  task automatic check_commit();
    channel_t c;
    logic signed [NCO_W-1:0] carrier;
    c = commit_channel;
    carrier = start_carrier_of(c);
    if (state_of[c] != FFE_ACQUIRE) fail($sformatf("commit on channel %0d outside a run", c));
    if (commit_tag != tag_of[c]) fail($sformatf("channel %0d commit tag %0d", c, commit_tag));
    if (commit_final != (sums_of[c] == PROMPT_SUMS - 1)) begin
      fail($sformatf("channel %0d sum %0d has final %b", c, sums_of[c] + 1, commit_final));
    end
    if (commit_final) begin
      if (commit_weak) fail($sformatf("channel %0d judged weak", c));
      if (carrier_step != carrier) begin
        fail($sformatf("channel %0d carrier step %h, not %h", c, carrier_step, carrier));
      end
      if (code_step != expected_code(carrier)) begin
        fail($sformatf("channel %0d code step %h, not %h", c, code_step, expected_code(carrier)));
      end
      if (apply_index != index_of[c] + UPDATE_DELAY_SAMPLES) begin
        fail($sformatf("channel %0d apply index %0d", c, apply_index));
      end
    end
  endtask

  // Post one dump into a channel's mailbox between clock edges
  task automatic post(input int channel, input run_tag_t tag, input sample_index_t index);
    dump_t dump;
    dump = '0;
    dump.tag = tag;
    dump.mode = MODE_ACQUIRE;
    dump.length_ms = DUMP_MS_W'(1);
    dump.sample_index = index;
    dump.ip = PROMPT_I + ACC_W'(channel);
    dump.qp = PROMPT_Q;
    mailbox[channel] = dump;
    index_of[channel] = index;
    pending[channel] = 1'b1;
  endtask

  // Wait for the pop count to reach count, with at most POP_TIMEOUT cycles between pops
  task automatic wait_pops(input int count, input string what);
    int waited;
    int seen;
    string reason;
    waited = 0;
    seen   = pop_count;
    while (pop_count < count) begin
      @(negedge clk);
      waited++;
      if (pop_count != seen) begin
        waited = 0;
        seen   = pop_count;
      end
      if (waited == POP_TIMEOUT) begin
        reason = $sformatf("no pop in %0d cycles, %0d of %0d", POP_TIMEOUT, pop_count, count);
        fail($sformatf("%s: %s, pending %b", what, reason, pending));
      end
    end
  endtask

  // Require count pops from first on to follow the expected order
  task automatic check_order(input int first, input int count, input string what);
    channel_t taken;
    for (int k = 0; k < count; k++) begin
      taken = pop_log[first+k];
      if (taken != channel_t'(expected_order[k])) begin
        fail($sformatf("%s: pop %0d took channel %0d, not %0d", what, k, taken, expected_order[k]));
      end
    end
  endtask

  // Reset with every mailbox empty and every channel idle
  task automatic reset();
    rst_n = 1'b0;
    pending = '0;
    start_write = 1'b0;
    start_channel = '0;
    carrier_start = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      mailbox[c]  = '0;
      index_of[c] = '0;
      state_of[c] = FFE_IDLE;
      tag_of[c]   = '0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  // All sixteen mailboxes at once, twice, with every dump dropped
  task automatic test_order_all();
    for (int c = 0; c < NUM_CHANNELS; c++) expected_order[c] = c;
    for (int round = 0; round < 2; round++) begin
      $display("ffe_pick: round %0d, all channels pending", round);
      for (int c = 0; c < NUM_CHANNELS; c++) post(c, '0, '0);
      wait_pops((round + 1) * NUM_CHANNELS, $sformatf("round %0d", round));
      check_order(round * NUM_CHANNELS, NUM_CHANNELS, $sformatf("round %0d", round));
    end
  endtask

  // Each channel alone, once with the scan starting three channels above it and once with the
  // scan starting six below it (modulo 16). The first scan starts at channel 0 after reset.
  task automatic test_single();
    for (int step = 0; step < NUM_CHANNELS; step++) begin
      int target;
      int other;
      target = (step * 5 + 12) % NUM_CHANNELS;
      $display("ffe_pick: channel %0d alone, scan from %0d", target,
               pop_count == 0 ? 0 : (pop_log[pop_count-1] + 1) % NUM_CHANNELS);
      post(target, '0, '0);
      wait_pops(pop_count + 1, $sformatf("channel %0d alone", target));
      expected_order[0] = target;
      check_order(pop_count - 1, 1, $sformatf("channel %0d alone", target));
      other = (target + 7) % NUM_CHANNELS;
      post(other, '0, '0);
      wait_pops(pop_count + 1, $sformatf("channel %0d alone", other));
      expected_order[0] = other;
      check_order(pop_count - 1, 1, $sformatf("channel %0d alone", other));
    end
  endtask

  // Pending channels on both sides of the scan start
  task automatic test_wrap();
    $display("ffe_pick: channel 9 alone, then 3, 8, 9, 12 and 15 together");
    post(9, '0, '0);
    wait_pops(1, "channel 9 alone");
    expected_order[0] = 12;
    expected_order[1] = 15;
    expected_order[2] = 3;
    expected_order[3] = 8;
    expected_order[4] = 9;
    for (int k = 0; k < 5; k++) post(expected_order[k], '0, '0);
    wait_pops(6, "five pending from channel 10");
    check_order(1, 5, "five pending from channel 10");
  endtask

  // A handover on all sixteen channels at once, five sums each
  task automatic test_handover();
    int waited;
    for (int c = 0; c < NUM_CHANNELS; c++) expected_order[c] = c;

    // Start every run
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      state_of[c] = FFE_ACQUIRE;
      tag_of[c] = run_tag_t'(100 + 3 * c);
      start_channel = channel_t'(c);
      carrier_start = start_carrier_of(c);
      start_write = 1'b1;
      @(negedge clk);
      start_write = 1'b0;
      repeat (8) @(negedge clk);
    end

    // Post one dump to every channel each round and wait for the sixteen commits
    for (int round = 0; round < PROMPT_SUMS; round++) begin
      $display("ffe_pick: sum %0d of every channel", round);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        post(c, tag_of[c], sample_index_t'(50_000 + round * SUM_PERIOD + c));
      end
      wait_pops((round + 1) * NUM_CHANNELS, $sformatf("sum %0d", round));
      check_order(round * NUM_CHANNELS, NUM_CHANNELS, $sformatf("sum %0d", round));
      waited = 0;
      while (commit_count < (round + 1) * NUM_CHANNELS) begin
        @(negedge clk);
        waited++;
        if (waited == ROUND_TIMEOUT) begin
          fail($sformatf("sum %0d: %0d commits after %0d cycles", round, commit_count, waited));
        end
      end
    end

    // Every run ends with its fifth sum
    repeat (10) @(negedge clk);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (sums_of[c] != PROMPT_SUMS || finals_of[c] != 1) begin
        fail($sformatf("channel %0d committed %0d sums, %0d final", c, sums_of[c], finals_of[c]));
      end
    end
    for (int k = 0; k < commit_count; k++) begin
      if (commit_log[k] != channel_t'(k % NUM_CHANNELS)) begin
        fail($sformatf("commit %0d from channel %0d", k, commit_log[k]));
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "order_all";
    $display("ffe_pick: test %s", test);
    reset();
    if (test == "order_all") test_order_all();
    else if (test == "single") test_single();
    else if (test == "wrap") test_wrap();
    else if (test == "handover") test_handover();
    else fail("no such test");
    repeat (4) @(negedge clk);
    if (x_seen) fail("an output was x after reset");
    $display("PASS ffe_pick.%s", test);
    $finish;
  end
endmodule
