// Acquisition unit testbench

module acq_tb;
  import mrl_pkg::*;
  import mrl_acq_pkg::*;
  import mrl_signal_pkg::*;
  import acq_model_pkg::*;
  import acq_scene_pkg::*;

  localparam int SEARCH_CYCLE_LIMIT = 40_000_000;
  localparam int COLD_TARGET_CYCLES = 3_273_600;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Unit ports
  acq_cfg_t cfg;
  logic start;
  logic abort;
  logic busy;
  logic done;
  acq_status_t status;
  logic bb_valid;
  sample_index_t bb_index;
  logic snap_capture;
  sample_index_t snap_start_index;
  logic [3:0] snap_ms;
  logic snap_cancel;
  logic snap_refused;
  logic snap_busy;
  logic snap_done;
  logic snap_read_lock;
  logic snap_read_granted;
  logic snap_rd_en;
  logic [11:0] snap_rd_addr;
  logic [63:0] snap_rd_data;
  logic [63:0] snap_word;
  logic snap_read_d;
  logic [PRN_W-1:0] result_prn;
  acq_result_t result;
  logic [PRN_W-1:0] ffe_result_prn;
  acq_result_t ffe_result;
  logic ffe_result_fresh;

  mrl_acq u_acq (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cfg              (cfg),
      .i_start            (start),
      .i_abort            (abort),
      .o_busy             (busy),
      .o_done             (done),
      .o_status           (status),
      .i_bb_valid         (bb_valid),
      .i_bb_index         (bb_index),
      .o_snap_capture     (snap_capture),
      .o_snap_start_index (snap_start_index),
      .o_snap_ms          (snap_ms),
      .o_snap_cancel      (snap_cancel),
      .i_snap_refused     (snap_refused),
      .i_snap_busy        (snap_busy),
      .i_snap_done        (snap_done),
      .o_snap_read_lock   (snap_read_lock),
      .i_snap_read_granted(snap_read_granted),
      .o_snap_rd_en       (snap_rd_en),
      .o_snap_rd_addr     (snap_rd_addr),
      .i_snap_rd_data     (snap_rd_data),
      .i_result_prn       (result_prn),
      .o_result           (result),
      .i_ffe_result_prn   (ffe_result_prn),
      .o_ffe_result       (ffe_result),
      .o_ffe_result_fresh (ffe_result_fresh)
  );

  // Baseband strobe one cycle in five
  longint cycle;
  longint strobes;
  assign bb_valid = rst_n && (cycle % FRAME_CYCLES == FRAME_CYCLES - 1);
  assign bb_index = sample_index_t'(strobes);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      strobes <= 0;
    end else begin
      cycle <= cycle + 1;
      if (bb_valid) strobes <= strobes + 1;
    end
  end

  // Snapshot side of the front end
  acq_scene scene;
  longint capture_start;
  int capture_ms;
  bit done_next;
  int refuse_requests;
  int accepted_requests;
  int refused_requests;
  int ownership_errors;
  longint done_cycle;
  longint accept_cycle;
  bit snap_running;
  int cancelled_requests;
  int last_request_ms;
  longint search_limit;
  longint longest_wait;

  always_ff @(posedge clk) begin
    longint next_sample;
    next_sample = strobes + (bb_valid ? 1 : 0);
    if (!rst_n) begin
      snap_busy <= 1'b0;
      snap_read_granted <= 1'b0;
      snap_refused <= 1'b0;
      snap_done <= 1'b0;
      done_next <= 1'b0;
      snap_running <= 1'b0;
      snap_read_d <= 1'b0;
    end else begin
      snap_refused <= 1'b0;
      snap_done <= done_next;
      done_next <= 1'b0;
      if (snap_done) begin
        snap_busy <= 1'b0;
        snap_running <= 1'b0;
      end

      // Release an armed capture, which wins over its start sample in the same cycle
      if (snap_cancel && snap_busy && !snap_running) begin
        snap_busy <= 1'b0;
        cancelled_requests++;
      end else if (snap_busy && !snap_running && bb_valid && longint'(bb_index) == capture_start) begin
        snap_running <= 1'b1;
      end

      // Accept or refuse a capture request
      if (snap_capture) begin
        last_request_ms = int'(snap_ms);
        if (!snap_busy && !snap_read_granted && !snap_read_lock && snap_ms >= 1 && snap_ms <= 10 &&
            longint'(snap_start_index) >= next_sample && refuse_requests == 0) begin
          snap_busy <= 1'b1;
          capture_start = longint'(snap_start_index);
          capture_ms = int'(snap_ms);
          accept_cycle = cycle;
          accepted_requests++;
          if (scene != null) scene.capture(capture_start, capture_ms);
        end else begin
          snap_refused <= 1'b1;
          refused_requests++;
          if (refuse_requests > 0) refuse_requests--;
        end
      end

      // Finish two cycles after the strobe of the last input sample
      if (snap_busy && bb_valid &&
          longint'(bb_index) == capture_start + longint'(SAMPLES_PER_MS) * capture_ms - 1) begin
        done_next <= 1'b1;
        done_cycle = cycle + 2;
      end

      snap_read_granted <= snap_read_lock && (snap_read_granted || !snap_busy);

      // Serve reads and check ownership
      if (snap_rd_en) begin
        if (!snap_read_granted || snap_rd_addr > 12'd2559) begin
          ownership_errors++;
          $display("acq: snapshot read at address %0d without grant (granted %0b)", snap_rd_addr,
                   snap_read_granted);
        end else if (scene != null) begin
          snap_word <= scene.snapshot.words[snap_rd_addr];
        end
      end

      // Present the word two cycles after its read, as the front end does
      snap_read_d <= snap_rd_en;
      if (snap_read_d) begin
        snap_rd_data <= snap_word;
      end
      if (snap_capture && snap_read_granted) begin
        ownership_errors++;
        $display("acq: capture requested while the reader holds the snapshot");
      end
    end
  end

  // Busy and done protocol
  int done_count;
  int protocol_errors;
  logic done_seen;
  longint finish_cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_seen <= 1'b0;
    end else begin
      done_seen <= done;
      if (done) begin
        done_count++;
        finish_cycle = cycle;
        if (!busy) begin
          protocol_errors++;
          $display("acq: o_busy low in the cycle of o_done");
        end
      end
      if (done_seen && busy && !start) begin
        protocol_errors++;
        $display("acq: o_busy still high the cycle after o_done");
      end
      if (busy != status.busy) begin
        protocol_errors++;
        $display("acq: status busy differs from o_busy");
      end
    end
  end

  // Test bookkeeping
  int map_prn = 0;
  string test_name;
  acq_log log = new();
  int total_failures;

  task automatic begin_test(string name);
    test_name = name;
    log.start(name);
    ownership_errors = 0;
    protocol_errors = 0;
    $display("acq: %s: start", name);
  endtask

  task automatic end_test(string failure = "");
    if (ownership_errors > 0) log.error($sformatf("%0d snapshot ownership errors", ownership_errors));
    if (failure != "") log.error(failure);
    if (log.errors == 0) begin
      $display("PASS acq.%s", test_name);
    end else begin
      $display("FAIL acq.%s: %0d errors", test_name, log.errors);
      total_failures++;
    end
    $fflush();
  endtask

  task automatic reset_unit(int cycles = 8);
    @(negedge clk);
    rst_n = 1'b0;
    start = 1'b0;
    abort = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Start a search and wait for o_done
  task automatic run_search(acq_cfg_t settings, output longint start_cycle, output bit finished);
    int first_done;
    @(negedge clk);
    cfg = settings;
    start = 1'b1;
    start_cycle = cycle;
    first_done = done_count;
    @(negedge clk);
    start = 1'b0;
    if (!busy) log.error("o_busy low the cycle after the start");
    if (status.aborted || status.capture_error || status.saturated || status.detected_count != 0)
      log.error("sticky status not cleared by the start");
    wait_done(first_done, finished);
  endtask

  task automatic wait_done(int first_done, output bit finished);
    longint first_cycle;
    first_cycle = cycle;
    while (done_count == first_done && cycle < first_cycle + search_limit) @(negedge clk);
    finished = (done_count > first_done);
    if (finished && cycle - first_cycle > longest_wait) longest_wait = cycle - first_cycle;

    // Report where the search stopped, then reset so that later tests can run
    if (!finished) begin
      log.error($sformatf("watchdog: no o_done within %0d cycles, phase %0d PRN index %0d bin %0d, lock %0b grant %0b",
                          search_limit, status.phase, status.prn, status.bin, snap_read_lock,
                          snap_read_granted));
      log.error($sformatf("%0d captures accepted, %0d refused, last request %0d ms", accepted_requests,
                          refused_requests, last_request_ms));
      reset_unit();
    end
    @(negedge clk);
  endtask

  // Read every entry through both ports
  task automatic read_results(output acq_result_t entries[PRN_COUNT]);
    acq_result_t handover[PRN_COUNT];
    for (int prn = 0; prn < PRN_COUNT; prn++) begin
      @(negedge clk);
      result_prn = PRN_W'(prn);
      ffe_result_prn = PRN_W'(prn);
      @(negedge clk);
      entries[prn] = result;
      @(negedge clk);
      if (!ffe_result_fresh) log.error($sformatf("handover port not fresh two cycles after PRN %0d", prn + 1));
      handover[prn] = ffe_result;
    end
    foreach (handover[prn])
      if (handover[prn] !== entries[prn])
        log.error($sformatf("handover port differs from the register port for PRN %0d", prn + 1));
  endtask



  function automatic acq_cfg_t base_cfg();
    acq_cfg_t c;
    c = '0;
    c.coherent = COHERENT_1MS;
    c.doppler_step = DOPPLER_STEP_1000;
    c.bin_half_count = 6'd10;
    c.detect_ratio = 8'd64;
    c.guard_steps = 4'd4;
    c.xcorr_margin = 8'd64;
    return c;
  endfunction


  // Search, model and compare, return the model
  task automatic exact_search(acq_cfg_t settings, output acq_model model, output acq_result_t seen[PRN_COUNT],
                              output longint search_cycles);
    longint start_cycle;
    bit finished;
    int mismatches;
    int first_capture;
    $display("acq: %s: search %s", test_name, cfg_text(settings));
    $fflush();
    first_capture = scene.history.size();
    run_search(settings, start_cycle, finished);
    search_cycles = finish_cycle - done_cycle;
    model = new();
    for (int k = first_capture; k < scene.history.size(); k++) model.captures.push_back(scene.history[k]);
    if (map_prn > 0) begin
      string directory;
      if (!$value$plusargs("dump_dir=%s", directory)) directory = "build/acq";
      model.dump_prn = map_prn - 1;
      model.dump_fd = $fopen({directory, "/map.txt"}, "w");
      scene.snapshot.dump({directory, "/snapshot.txt"});
    end
    model.run(scene.snapshot, settings);
    if (model.dump_fd != 0) $fclose(model.dump_fd);
    read_results(seen);
    if (!finished) return;
    if (status.saturated !== model.saturated)
      log.error($sformatf("saturated flag %0b, model %0b", status.saturated, model.saturated));
    mismatches = log.compare(model.results, seen);
    $display("acq: %s: %0d transforms in the model, %0d cycles after the snapshot, %0d entries differ",
             test_name, model.transforms, search_cycles, mismatches);
  endtask

  function automatic void report_sats(acq_result_t seen[PRN_COUNT]);
    foreach (scene.sats[k]) begin
      acq_result_t e;
      e = seen[scene.sats[k].prn-1];
      $display("acq: %s: PRN %0d at %.1f dB-Hz, %.0f Hz, code phase %.2f: d%0b x%0b n=%0d %.0f Hz",
               test_name, scene.sats[k].prn, scene.sats[k].cn0, scene.sats[k].doppler_hz,
               scene.expected_code_phase(k), e.detected, e.xcorr, e.code_phase, nco_to_hz(e.frequency));
    end
  endfunction


  `include "acq_tests.svh"

  // Run the listed tests
  initial begin
    string list;
    string names[$];
    int seed;
    cfg = '0;
    start = 1'b0;
    abort = 1'b0;
    result_prn = '0;
    ffe_result_prn = '0;
    refuse_requests = 0;
    total_failures = 0;
    if (!$value$plusargs("tests=%s", list)) list = "exact_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("search_limit=%d", search_limit)) search_limit = SEARCH_CYCLE_LIMIT;
    longest_wait = 0;
    split_list(list, names);
    reset_unit();
    foreach (names[k]) run_test(names[k], seed);
    $display("acq: longest wait for o_done %0d cycles, limit %0d", longest_wait, search_limit);
    $display("acq: %0d tests, %0d failed", names.size(), total_failures);
    $finish;
  end

  function automatic void split_list(string list, ref string names[$]);
    string word;
    word = "";
    for (int k = 0; k < list.len(); k++) begin
      if (list[k] == ",") begin
        if (word != "") names.push_back(word);
        word = "";
      end else begin
        word = {word, string'(list[k])};
      end
    end
    if (word != "") names.push_back(word);
  endfunction

endmodule
