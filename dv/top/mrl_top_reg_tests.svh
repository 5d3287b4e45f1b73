// Register map tests

    typedef enum {
      ACCESS_R,
      ACCESS_RW,
      ACCESS_W,
      ACCESS_RW1C
    } reg_access_e;

    // Hold one register as the interface specification lists it
    typedef struct {
      string name;
      int index;
      reg_access_e access;
      bit [31:0] reset;
      bit [31:0] readback;
      bit directed;
      bit live;
    } reg_entry_t;

    reg_entry_t reg_map[$];

    localparam int NUM_LOOP_COEFFICIENTS = 7;
    localparam bit [31:0] PPS_PERIOD_LO_RESET = 32'hC780_0000;
    localparam bit [31:0] PPS_PERIOD_HI_RESET = 32'h0000_04E0;
    localparam bit [11:0] LOOP_RESERVED_FIRST = 12'h51C;
    localparam bit [11:0] LOOP_CH_STRIDE = 12'h020;
    localparam int MEAS_POP_WAIT_STATES = 2;
    localparam int COMMIT_WAIT_STATES = 2;
    localparam bit [31:0] LOOP_LOCK_CONFIG_RESET = 32'h593C_0014;
    localparam bit [31:0] LOOP_CN0_CONFIG_RESET = 32'hDE82_0014;
    localparam bit [31:0] LOOP_LOSE_CONFIG_RESET = 32'hBCEC_27AD;

    // Issue a START to channel 1 through CMD_ISSUE, and set bit 0 of ACQ_CONTROL and HO_REQUEST
    localparam bit [31:0] SUB_WORD_ACTION = 32'h0000_0201;
    localparam bit [31:0] REFUSED_OPS[3] = '{0, 6, 7};

    function void add_reg(string name, reg_access_e access, bit [31:0] reset, bit [31:0] readback,
                          int index = -1, bit directed = 0, bit live = 0);
      reg_map.push_back('{name: name, index: index, access: access, reset: reset,
                          readback: readback, directed: directed, live: live});
    endfunction

    function void add_indexed(string name, int count, reg_access_e access, bit [31:0] reset,
                              bit [31:0] readback);
      for (int k = 0; k < count; k++) add_reg(name, access, reset, readback, k);
    endfunction

    // Fill the table from the register tables of the interface specification
    function void build_reg_map();
      string coefficients[NUM_LOOP_COEFFICIENTS];
      string loop_channel[7];
      string results[9];
      if (reg_map.size() > 0) return;

      // Add the global and front end registers
      add_reg("ID", ACCESS_R, 32'h4D52_4C47, 0);
      add_reg("VERSION", ACCESS_R, 32'h0001_0000, 0);
      add_reg("SCRATCH", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("INT_STATUS", ACCESS_RW1C, 0, 0);
      add_reg("INT_ENABLE", ACCESS_RW, 0, 32'h0000_7FFF);
      add_reg("INT_PENDING", ACCESS_R, 0, 0);
      add_reg("FE_CONFIG", ACCESS_RW, 0, 32'h0000_0001);
      add_reg("FE_IF_STEP", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("FE_OVERRUN_COUNT", ACCESS_R, 0, 0);

      // Add the time, epoch and PPS registers
      add_reg("TIME_CYCLE_LO", ACCESS_R, 0, 0, .live(1));
      add_reg("TIME_CYCLE_HI", ACCESS_R, 0, 0);
      add_reg("TIME_SAMPLE_LO", ACCESS_R, 0, 0);
      add_reg("TIME_SAMPLE_HI", ACCESS_R, 0, 0);
      add_reg("EPOCH_CONTROL", ACCESS_RW, 0, 32'h0000_0003, .directed(1));
      add_reg("EPOCH_PERIOD", ACCESS_RW, 16368, 32'hFFFF_FFFF);
      add_reg("EPOCH_FIRST_LO", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("EPOCH_FIRST_HI", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("EPOCH_ONESHOT_LO", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("EPOCH_ONESHOT_HI", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("EPOCH_SEQUENCE", ACCESS_R, 0, 0);
      add_reg("EPOCH_DROPPED", ACCESS_R, 0, 0);
      add_reg("EPOCH_NEXT_LO", ACCESS_R, 0, 0);
      add_reg("EPOCH_NEXT_HI", ACCESS_R, 0, 0);
      add_reg("PPS_CONTROL", ACCESS_RW, 0, 32'h0000_0001, .directed(1));
      add_reg("PPS_STATUS", ACCESS_R, 0, 0);
      add_reg("PPS_WIDTH", ACCESS_RW, 8_184_000, 32'hFFFF_FFFF);
      add_reg("PPS_GUARD", ACCESS_RW, 81_840, 32'hFFFF_FFFF);
      add_reg("PPS_START_LO", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("PPS_START_HI", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("PPS_PERIOD_LO", ACCESS_RW, PPS_PERIOD_LO_RESET, 32'hFFFF_FFFF, .directed(1));
      add_reg("PPS_PERIOD_HI", ACCESS_RW, PPS_PERIOD_HI_RESET, 32'h0000_FFFF, .directed(1));
      add_reg("PPS_OFFSET_LO", ACCESS_RW, 0, 32'hFFFF_FFFF, .directed(1));
      add_reg("PPS_OFFSET_HI", ACCESS_RW, 0, 32'h0000_FFFF, .directed(1));
      add_reg("PPS_NEXT_FRAC", ACCESS_R, 0, 0);
      add_reg("PPS_NEXT_LO", ACCESS_R, 0, 0);
      add_reg("PPS_NEXT_HI", ACCESS_R, 0, 0);
      add_reg("PPS_EDGE_LO", ACCESS_R, 0, 0);
      add_reg("PPS_EDGE_HI", ACCESS_R, 0, 0);
      add_reg("PPS_RESIDUAL", ACCESS_R, 0, 0);

      // Add the event registers
      add_reg("EVENT_POP", ACCESS_R, 0, 0);
      add_reg("EVENT_STAMP_LO", ACCESS_R, 0, 0);
      add_reg("EVENT_STAMP_HI", ACCESS_R, 0, 0);
      add_reg("EVENT_LEVEL", ACCESS_R, 0, 0);
      add_reg("EVENT_CONTROL", ACCESS_RW, 0, 32'h0000_000F);
      add_reg("EVENT_MERGED", ACCESS_R, 0, 0);
      add_reg("EVENT_DROPPED", ACCESS_R, 0, 0);

      // Add the channel command and status registers
      add_reg("CMD_SEED", ACCESS_RW, 0, 32'h0000_03FF);
      add_reg("CMD_START_LO", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("CMD_START_HI", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("CMD_CODE_PHASE", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("CMD_CODE_STEP", ACCESS_RW, 32'h1000_0000, 32'hFFFF_FFFF);
      add_reg("CMD_CARRIER_STEP", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("CMD_CARRIER_PHASE", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("CMD_CONFIG", ACCESS_RW, 0, 32'h0000_0333);
      add_reg("CMD_ISSUE", ACCESS_W, 0, 0, .directed(1));
      add_reg("CH_BUSY", ACCESS_R, 0, 0);
      add_reg("CH_LATE_START", ACCESS_RW1C, 0, 0);
      add_reg("CH_LOCK_LOST", ACCESS_RW1C, 0, 0);
      add_indexed("CH_STATUS", NUM_CHANNELS, ACCESS_R, 0, 0);

      // Add the measurement FIFO registers
      add_reg("MEAS_DATA", ACCESS_R, 0, 0);
      add_reg("MEAS_LEVEL", ACCESS_R, 0, 0);
      add_reg("MEAS_CONTROL", ACCESS_RW, 0, 32'h0000_01FF);
      add_reg("MEAS_STATUS", ACCESS_R, 0, 0);

      // Add the loop registers, which read 0 after reset except dump_ms and the lock detector settings
      coefficients = '{"PLL_C0", "PLL_C1", "PLL_C2", "FLL_C1", "FLL_C2", "DLL_C0", "DLL_C1"};
      add_indexed("LOOP_PROFILE_ORDER", NUM_PROFILES, ACCESS_RW, 32'h0001_0000, 32'h001F_0333);
      foreach (coefficients[k])
        add_indexed({"LOOP_PROFILE_", coefficients[k]}, NUM_PROFILES, ACCESS_RW, 0, 32'h001F_FFFF);
      add_reg("LOOP_PROFILE_COMMIT", ACCESS_W, 0, 0, .directed(1));
      add_reg("LOOP_LOCK_CONFIG", ACCESS_RW, LOOP_LOCK_CONFIG_RESET, 32'hFFFF_00FF);
      add_reg("LOOP_CN0_CONFIG", ACCESS_RW, LOOP_CN0_CONFIG_RESET, 32'hFFFF_00FF);
      add_reg("LOOP_BITSYNC_CONFIG", ACCESS_RW, 0, 32'h0000_FFFF);
      add_reg("LOOP_BIT_FIFO_CONFIG", ACCESS_RW, 0, 32'h0000_00FF);
      add_reg("LOOP_BIT_FIFO_POP", ACCESS_R, 0, 0);
      add_reg("LOOP_BIT_FIFO_INDEX_LO", ACCESS_R, 0, 0);
      add_reg("LOOP_BIT_FIFO_INDEX_HI", ACCESS_R, 0, 0);
      add_reg("LOOP_BIT_FIFO_STATUS", ACCESS_R, 0, 0);
      add_reg("LOOP_BIT_FIFO_DROPPED", ACCESS_RW, 0, 0);
      add_reg("LOOP_BIT_FIFO_FLUSH", ACCESS_W, 0, 0, .directed(1));
      add_reg("LOOP_INIT_CARRIER_STEP", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("LOOP_INIT_CODE_STEP", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("LOOP_INIT_COMMIT", ACCESS_W, 0, 0, .directed(1));
      add_reg("LOOP_LOSE_CONFIG", ACCESS_RW, LOOP_LOSE_CONFIG_RESET, 32'hFFFF_FFFF);
      loop_channel = '{"STATUS", "LOCK_SUM", "CN0_SUM", "PROMPT_I", "PROMPT_Q", "CARRIER_STEP", "CODE_STEP"};
      foreach (loop_channel[k]) add_indexed({"LOOP_CH_", loop_channel[k]}, NUM_CHANNELS, ACCESS_R, 0, 0);

      // Add the acquisition registers
      add_reg("ACQ_CONTROL", ACCESS_W, 0, 0, .directed(1));
      add_reg("ACQ_PRN_MASK", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("ACQ_CONFIG", ACCESS_RW, 0, 32'h0003_FFFF);
      add_reg("ACQ_CENTER", ACCESS_RW, 0, 32'hFFFF_FFFF);
      add_reg("ACQ_DETECT", ACCESS_RW, 0, 32'h00FF_0FFF);
      add_reg("ACQ_STATUS", ACCESS_R, 0, 0);
      add_reg("ACQ_RESULT_PRN", ACCESS_RW, 0, 32'h0000_001F);
      results = '{"FLAGS", "CODE", "FREQ", "PEAK", "SECOND", "BEFORE", "AFTER", "START_LO", "START_HI"};
      foreach (results[k]) add_reg({"ACQ_RESULT_", results[k]}, ACCESS_R, 0, 0);

      // Add the handover registers
      add_reg("HO_TARGET", ACCESS_RW, 0, 32'h0033_0F1F);
      add_reg("HO_REQUEST", ACCESS_W, 0, 0, .directed(1));
      add_reg("HO_MIN_LEAD", ACCESS_RW, 1024, 32'h0000_FFFF);
      add_reg("HO_POWER_THRESHOLD", ACCESS_RW, 32'h0005_0000, 32'hFFFF_FFFF);
      add_reg("HO_STATUS", ACCESS_R, 32'h0000_0030, 0);
      add_indexed("HO_CH_STATUS", NUM_CHANNELS, ACCESS_R, 0, 0);
    endfunction

    function bit [11:0] reg_address(reg_entry_t entry);
      return entry.index < 0 ? regs.address(entry.name) : regs.indexed(entry.name, entry.index);
    endfunction

    function string reg_label(reg_entry_t entry);
      return entry.index < 0 ? entry.name : $sformatf("%s(%0d)", entry.name, entry.index);
    endfunction

    // List the word addresses that no register occupies
    function void unmapped_addresses(output bit [11:0] addresses[$]);
      bit mapped[bit [11:0]];
      foreach (reg_map[k]) mapped[reg_address(reg_map[k])] = 1;
      addresses.delete();
      for (int word = 0; word < 1024; word++)
        if (!mapped.exists(12'(word * 4))) addresses.push_back(12'(word * 4));
    endfunction

    // Run one transfer and check its response, and its wait states unless told -1
    task reg_access(string what, bit write, bit [11:0] address, inout bit [31:0] data, input bit refuse,
                    input int waits = -1, input bit [3:0] strobe = 4'hF);
      apb_transfer_t item;
      item = '{write: write, address: address, data: data, strobe: strobe, default: 0};
      apb.transfer(item);
      checks++;
      if (item.error !== refuse)
        fail($sformatf("%s %s 0x%03h: PSLVERR %b, expected %b", write ? "write" : "read", what, address,
                       item.error, refuse));
      if (waits >= 0) begin
        checks++;
        if (item.wait_states != waits)
          fail($sformatf("%s %s 0x%03h: o_pready after %0d wait states, expected %0d",
                         write ? "write" : "read", what, address, item.wait_states, waits));
      end
      if (!write) data = item.data;
    endtask

    task reg_read_check(reg_entry_t entry, bit [31:0] expected, string what);
      bit [31:0] data;
      reg_access(reg_label(entry), 0, reg_address(entry), data, 0);
      checks++;
      if (data !== expected)
        fail($sformatf("read %s %s: 0x%08h, expected 0x%08h", reg_label(entry), what, data, expected));
    endtask

    // Keep pattern writes inside the refusal rules of their registers
    function bit [31:0] legal_pattern(string name, bit [31:0] pattern);
      if ((name == "EPOCH_PERIOD" || name == "PPS_WIDTH" || name == "PPS_GUARD") && pattern < 32)
        return pattern | 32'h8000_0000;
      return pattern;
    endfunction

    // Move every register it can away from its reset value with channels, epochs and events running
    task dirty_registers();
      bit [63:0] last_start;
      bit [31:0] data;
      bit refused;
      int moved;
      start_traffic(2);
      start_channels(0, 3, 100, last_start);
      arm_oneshot(last_start + 50, refused);
      event_pulse(4, 100);
      wait_record(last_start + 50);

      // Write patterns behind the model's back, so stop comparing with it until the reset
      check_visits = 0;
      check_dumps = 0;
      check_pps = 0;
      foreach (reg_map[k]) begin
        if (reg_map[k].access != ACCESS_RW || reg_map[k].directed) continue;
        data = legal_pattern(reg_map[k].name, rng.next32() | 32'h0000_0100);
        reg_access(reg_label(reg_map[k]), 1, reg_address(reg_map[k]), data, 0);
      end

      // Enable PPS with a far edge and arm both epoch schedules
      write_reg("PPS_WIDTH", 1000);
      write_reg("PPS_GUARD", 100);
      write_reg("PPS_START_LO", 32'(now() + 1_000_000));
      write_reg("PPS_START_HI", 0);
      write_reg("PPS_CONTROL", 1);
      write_reg("PPS_PERIOD_LO", 32'h1234_5678);
      write_reg("PPS_PERIOD_HI", 32'h0000_0123);
      write_reg("EPOCH_FIRST_HI", 32'h0000_0100);
      write_reg("EPOCH_ONESHOT_HI", 32'h0000_0100);
      write_reg("EPOCH_CONTROL", 3);

      // Count the registers that no longer read their reset value
      moved = 0;
      foreach (reg_map[k]) begin
        if (reg_map[k].access == ACCESS_W || reg_map[k].live) continue;
        reg_access(reg_label(reg_map[k]), 0, reg_address(reg_map[k]), data, 0);
        if (data != reg_map[k].reset) moved++;
      end
      $display("  top.reg_reset: %0d registers read other than their reset value before the reset", moved);
    endtask

    // Read every register right after a reset in mid-traffic
    task test_reg_reset();
      apb_transfer_t item;
      build_reg_map();
      dirty_registers();
      reset_dut(4);
      stream_on = 0;
      check_visits = 1;
      check_dumps = 1;
      check_pps = 1;
      foreach (reg_map[k]) begin
        reg_entry_t entry;
        entry = reg_map[k];
        if (entry.live) begin
          item = '{write: 0, address: reg_address(entry), strobe: 4'h0, default: 0};
          apb.transfer(item);
          expect_equal({reg_label(entry), " PSLVERR"}, item.error, 0);
          expect_equal({reg_label(entry), " after reset (its first access cycle)"}, item.data,
                       item.setup_cycle + 1 - origin);
        end else begin
          reg_read_check(entry, entry.access == ACCESS_W ? 0 : entry.reset, "after reset");
        end
      end
    endtask

    // Write patterns into every read-write register and read them all back
    task test_reg_readback();
      bit [31:0] patterns[$];
      bit [31:0] written[$];
      bit [31:0] data;
      build_reg_map();
      stream_on = 0;
      reset_dut(4);
      patterns = '{32'hFFFF_FFFF, 32'h0000_0000, 32'h5A5A_A5A5, 32'hA5A5_5A5A};
      repeat (2) patterns.push_back(rng.next32());
      foreach (patterns[p]) begin
        written.delete();

        // Write every plain read-write register with its own pattern
        foreach (reg_map[k]) begin
          bit [31:0] value;
          value = legal_pattern(reg_map[k].name, patterns[p] ^ (p >= 2 ? {20'h0, reg_address(reg_map[k])} : 0));
          written.push_back(value);
          if (reg_map[k].access != ACCESS_RW || reg_map[k].directed) continue;
          reg_access(reg_label(reg_map[k]), 1, reg_address(reg_map[k]), value, 0);
        end

        // Read them back after every write, so that an aliased address shows
        foreach (reg_map[k]) begin
          if (reg_map[k].access != ACCESS_RW || reg_map[k].directed) continue;
          reg_read_check(reg_map[k], written[k] & reg_map[k].readback,
                         $sformatf("after pattern 0x%08h", written[k]));
        end
      end

      // Clear write-one-to-clear registers that hold nothing
      foreach (reg_map[k]) begin
        if (reg_map[k].access != ACCESS_RW1C) continue;
        data = 32'hFFFF_FFFF;
        reg_access(reg_label(reg_map[k]), 1, reg_address(reg_map[k]), data, 0);
        reg_read_check(reg_map[k], 0, "after writing ones");
      end

      // Read write-only registers as zero without an error
      foreach (reg_map[k]) if (reg_map[k].access == ACCESS_W) reg_read_check(reg_map[k], 0, "(write-only)");

      // Restore the PPS settings for the directed checks
      write_expect("PPS_WIDTH", 8_184_000, 0);
      write_expect("PPS_GUARD", 81_840, 0);
      check_epoch_control_readback();
      check_pps_readback();
    endtask

    task check_epoch_control_readback();
      bit [63:0] next;
      bit error;
      write_reg("EPOCH_FIRST_LO", 32'h0001_2345);
      write_reg("EPOCH_FIRST_HI", 32'h0000_0007);
      write_reg("EPOCH_ONESHOT_LO", 32'h0000_4000);
      write_reg("EPOCH_ONESHOT_HI", 32'h0000_0001);

      // Arm the periodic schedule and read the next index
      write_expect("EPOCH_CONTROL", regs.put_field("EPOCH_CONTROL_PERIODIC", 1), 0);
      read_expect("EPOCH_CONTROL", regs.put_field("EPOCH_CONTROL_PERIODIC", 1));
      regs.read64("EPOCH_NEXT", next, error);
      expect_equal("EPOCH_NEXT after arming", {error, next}, 64'h0000_0007_0001_2345);

      // Arm the one-shot epoch and refuse edits of its index while armed
      write_expect("EPOCH_CONTROL", 32'hFFFF_FFFF, 0);
      read_expect("EPOCH_CONTROL", 32'h0000_0003, "after writing ones");
      write_expect("EPOCH_ONESHOT_LO", 32'h1111_1111, 1, "(one-shot armed)");
      write_expect("EPOCH_ONESHOT_HI", 32'h2222_2222, 1, "(one-shot armed)");
      read_expect("EPOCH_ONESHOT_LO", 32'h0000_4000, "after a refused write");
      read_expect("EPOCH_ONESHOT_HI", 32'h0000_0001, "after a refused write");

      // Disarm both
      write_expect("EPOCH_CONTROL", 32'hFFFF_FFFC, 0);
      read_expect("EPOCH_CONTROL", 0, "after writing zeros to both bits");
      write_expect("EPOCH_ONESHOT_LO", 32'h1111_1111, 0, "(disarmed)");
      read_expect("EPOCH_ONESHOT_LO", 32'h1111_1111);
    endtask

    task check_pps_readback();
      bit [31:0] data;
      bit [63:0] start;
      longint margin;

      // Read the committed period, not the shadow, until the high word commits
      write_expect("PPS_PERIOD_LO", 32'h8765_4321, 0);
      read_expect("PPS_PERIOD_LO", PPS_PERIOD_LO_RESET, "(shadow written, not committed)");
      write_expect("PPS_PERIOD_HI", 32'hFFFF_1234, 0);
      read_expect("PPS_PERIOD_LO", 32'h8765_4321, "after the commit");
      read_expect("PPS_PERIOD_HI", 32'h0000_1234, "after the commit");

      // Refuse a period below the width and the guard
      write_expect("PPS_PERIOD_LO", 32'h0000_0001, 0);
      write_expect("PPS_PERIOD_HI", 32'h0000_0000, 1, "(period below width plus guard)");
      read_expect("PPS_PERIOD_LO", 32'h8765_4321, "after a refused commit");
      read_expect("PPS_PERIOD_HI", 32'h0000_1234, "after a refused commit");
      write_expect("PPS_PERIOD_LO", PPS_PERIOD_LO_RESET, 0);
      write_expect("PPS_PERIOD_HI", PPS_PERIOD_HI_RESET, 0);

      // Refuse an offset commit while PPS is disabled
      write_expect("PPS_OFFSET_LO", 32'h0003_8000, 0);
      read_expect("PPS_OFFSET_LO", 0, "(shadow written, nothing pending)");
      write_expect("PPS_OFFSET_HI", 0, 1, "(offset commit while disabled)");
      read_expect("PPS_OFFSET_LO", 0, "after a refused commit");

      // Refuse an enable whose start is not past the guard
      write_reg("PPS_START_LO", 0);
      write_reg("PPS_START_HI", 0);
      write_expect("PPS_CONTROL", 1, 1, "(start 0 is inside the guard)");
      read_expect("PPS_CONTROL", 0, "after a refused enable");

      // Enable with the first edge 100,000 cycles ahead
      start = 64'(now() + 100_000);
      write_reg("PPS_START_LO", start[31:0]);
      write_reg("PPS_START_HI", start[63:32]);
      write_expect("PPS_CONTROL", 32'hFFFF_FFFF, 0);
      read_expect("PPS_CONTROL", 1, "after the enable");
      read_expect("PPS_NEXT_LO", start[31:0], "after the enable");
      read_expect("PPS_NEXT_FRAC", 0, "after the enable");
      write_expect("PPS_WIDTH", 1000, 1, "(PPS enabled)");
      write_expect("PPS_GUARD", 1000, 1, "(PPS enabled)");
      read_expect("PPS_WIDTH", 8_184_000, "after a refused write");
      read_expect("PPS_GUARD", 81_840, "after a refused write");

      // Apply an offset of 3.5 cycles to the scheduled edge, which leaves nothing pending
      write_expect("PPS_OFFSET_LO", 32'h0003_8000, 0);
      write_expect("PPS_OFFSET_HI", 0, 0, "(applied offset)");
      read_expect("PPS_NEXT_LO", start[31:0] + 3, "after the applied offset");
      read_expect("PPS_NEXT_FRAC", 32'h0000_8000, "after the applied offset");
      read_expect("PPS_OFFSET_LO", 0, "after the applied offset");

      // Defer an offset of one cycle inside the guard, so that it reads as pending
      margin = longint'(start) + 3 - 81_840 + 50 - now();
      if (margin > 0) wait_cycles(int'(margin));
      write_expect("PPS_OFFSET_LO", 32'h0001_0000, 0);
      write_expect("PPS_OFFSET_HI", 32'hFFFF_0000, 0, "(deferred offset)");
      read_expect("PPS_OFFSET_LO", 32'h0001_0000, "after the deferred offset");
      read_expect("PPS_OFFSET_HI", 0, "after the deferred offset");
      read_expect("PPS_NEXT_LO", start[31:0] + 3, "after the deferred offset");

      // Disable before the edge
      write_expect("PPS_CONTROL", 0, 0);
      read_expect("PPS_CONTROL", 0, "after the disable");
      read_reg("PPS_STATUS", data);
      expect_equal("PPS_STATUS OUTPUT after the disable", regs.get_field("PPS_STATUS_OUTPUT", data), 0);
    endtask

    // Refuse writes to read-only registers, unmapped addresses and sub-word writes, changing nothing
    task test_reg_refusal();
      bit [31:0] saved[$];
      bit [11:0] addresses[$];
      bit [31:0] data;
      build_reg_map();
      stream_on = 0;
      reset_dut(4);

      // Move every plain read-write register away from its reset value
      foreach (reg_map[k]) begin
        if (reg_map[k].access != ACCESS_RW || reg_map[k].directed) continue;
        data = legal_pattern(reg_map[k].name, rng.next32());
        reg_access(reg_label(reg_map[k]), 1, reg_address(reg_map[k]), data, 0);
      end
      snapshot_registers(saved);

      // Write ones to every read-only register
      foreach (reg_map[k]) begin
        if (reg_map[k].access != ACCESS_R) continue;
        data = 32'hFFFF_FFFF;
        reg_access({reg_label(reg_map[k]), " (read-only)"}, 1, reg_address(reg_map[k]), data, 1);
      end

      // Write every writable register with partial strobes, with the action bits set in write-only ones
      foreach (reg_map[k]) begin
        bit [3:0] strobes[3];
        if (reg_map[k].access == ACCESS_R) continue;
        strobes = '{4'b0111, 4'b1011, 4'b0001};
        foreach (strobes[j]) begin
          data = reg_map[k].access == ACCESS_W ? SUB_WORD_ACTION : 32'h0F0F_F0F0;
          reg_access({reg_label(reg_map[k]), " (sub-word)"}, 1, reg_address(reg_map[k]), data, 1, -1,
                     strobes[j]);
        end
      end

      // Read and write every unmapped word, the reserved region and the last word of each loop channel window included
      unmapped_addresses(addresses);
      $display("  top.reg_refusal: %0d unmapped word addresses", addresses.size());
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        bit [11:0] reserved[$];
        reserved = addresses.find_first with (item == LOOP_RESERVED_FIRST + 12'(ch) * LOOP_CH_STRIDE);
        checks++;
        if (reserved.size() == 0)
          fail($sformatf("loop channel %0d: word 0x%03h is not in the unmapped list", ch,
                         LOOP_RESERVED_FIRST + 12'(ch) * LOOP_CH_STRIDE));
      end
      foreach (addresses[k]) begin
        reg_access("(unmapped)", 0, addresses[k], data, 1);
        checks++;
        if (data !== 0) fail($sformatf("read 0x%03h (unmapped): 0x%08h, expected 0", addresses[k], data));
        data = 32'hFFFF_FFFF;
        reg_access("(unmapped)", 1, addresses[k], data, 1);
      end
      compare_snapshot(saved, "after the refused accesses");
    endtask

    // Repeat the refused accesses while channels track, epochs fall and PPS edges run
    task test_reg_refusal_traffic();
      localparam int ROUNDS = 6;
      localparam int EPOCH_SPACING = 2000;
      localparam longint PPS_LIMIT = (40 + 64) * 65536;
      longint starts[LOCK_CHANNELS];
      bit [31:0] saved[$];
      bit [11:0] addresses[$];
      bit [31:0] data;
      bit carrier, code, refused, expected;
      int count, accesses;
      longint pps_start;
      build_reg_map();

      // Track four satellites in closed loop with lock detectors that decide within a few ms
      lock_settings = '{lock_window: 5, lock_declare: LOCK_DECLARE, lock_lose: LOCK_LOSE,
                        cn0_window: CN0_WINDOW, cn0_declare: CN0_DECLARE, cn0_lose: CN0_LOSE};
      place_lock_sky(starts);
      pps_edges_seen = 0;
      program_dump_lengths('{1, 1, 1, 1});
      write_reg("LOOP_BITSYNC_CONFIG", regs.put_field("LOOP_BITSYNC_CONFIG_THRESHOLD", 1) |
                                       regs.put_field("LOOP_BITSYNC_CONFIG_MARGIN", 1));
      write_lock_settings();
      stream_on = 1;
      wait_cycles(40);
      start_lock_channels(starts, '{0, 1, 2, 3}, 1);

      // Run PPS edges about every 3,000 cycles
      write_reg("PPS_WIDTH", 40);
      timing.pps_width = 40;
      write_reg("PPS_GUARD", 64);
      timing.pps_guard = 64;
      pps_commit(0, 3000 * 65536 + 24250);
      pps_start = now() + 400;
      write_reg("PPS_START_LO", pps_start[31:0]);
      write_reg("PPS_START_HI", pps_start[63:32]);
      regs.write("PPS_CONTROL", 1, refused);
      expect_equal("PPS enable PSLVERR", refused, timing.write_pps_enable(1, pps_start, last_access()));

      // Leave a past index in the one-shot registers for the refused arms below
      write_reg("EPOCH_ONESHOT_LO", 32'(starts[0]));
      write_reg("EPOCH_ONESHOT_HI", 0);
      timing.oneshot_index = 64'(starts[0]);

      // Wait for lock on every channel, then take a periodic epoch every 2,000 samples
      wait_sample(64'(starts[LOCK_CHANNELS-1] + 8 * SAMPLES_PER_MS));
      for (int ch = 0; ch < LOCK_CHANNELS; ch++) begin
        read_lock_flags(ch, carrier, code);
        expect_equal($sformatf("channel %0d flags before the refused accesses", ch), {carrier, code}, 2'b11);
      end
      arm_periodic(next_index + 500, EPOCH_SPACING);
      holding_snapshot(saved);
      unmapped_addresses(addresses);
      accesses = 0;

      for (int round = 0; round < ROUNDS; round++) begin
        // Write ones to every read-only register
        foreach (reg_map[k]) begin
          if (reg_map[k].access != ACCESS_R) continue;
          data = 32'hFFFF_FFFF;
          reg_access({reg_label(reg_map[k]), " (read-only)"}, 1, reg_address(reg_map[k]), data, 1);
          accesses++;
        end
        drain_records(count);

        // Write every writable register with partial strobes, with the action bits set in write-only ones
        foreach (reg_map[k]) begin
          if (reg_map[k].access == ACCESS_R) continue;
          data = reg_map[k].access == ACCESS_W ? SUB_WORD_ACTION : 32'h0F0F_F0F0;
          reg_access({reg_label(reg_map[k]), " (sub-word)"}, 1, reg_address(reg_map[k]), data, 1, -1,
                     round % 2 == 0 ? 4'b0111 : 4'b0001);
          accesses++;
        end
        drain_records(count);

        // Read and write every unmapped word
        foreach (addresses[k]) begin
          reg_access("(unmapped)", 0, addresses[k], data, 1);
          checks++;
          if (data !== 0) fail($sformatf("read 0x%03h (unmapped): 0x%08h, expected 0", addresses[k], data));
          data = 32'hFFFF_FFFF;
          reg_access("(unmapped)", 1, addresses[k], data, 1);
          accesses += 2;
          if (k % 128 == 127) drain_records(count);
        end
        drain_records(count);

        // Refuse commands with a reserved opcode and a START to a running channel
        foreach (REFUSED_OPS[j]) begin
          write_expect("CMD_ISSUE", regs.put_field("CMD_ISSUE_CHANNEL", 32'((round + j) % NUM_CHANNELS)) |
                                    regs.put_field("CMD_ISSUE_OP", REFUSED_OPS[j]), 1, "(reserved opcode)");
          accesses++;
        end
        write_expect("CMD_ISSUE", regs.put_field("CMD_ISSUE_CHANNEL", 32'(round % LOCK_CHANNELS)) |
                                  regs.put_field("CMD_ISSUE_OP", 32'(CMD_START)), 1, "(START to a running channel)");
        accesses++;

        // Refuse an epoch period below 32 and a one-shot arm on a past index
        write_expect("EPOCH_PERIOD", 31, 1, "(below 32)");
        regs.write("EPOCH_CONTROL", regs.put_field("EPOCH_CONTROL_PERIODIC", 1) |
                   regs.put_field("EPOCH_CONTROL_ONESHOT", 1), refused);
        expected = timing.write_epoch_control(1, 1, apply_index(last_access()));
        checks++;
        if (!refused || refused != expected)
          fail($sformatf("one-shot arm on a past index: PSLVERR %b, model %b", refused, expected));
        accesses += 2;

        // Refuse PPS commits and width and guard writes while enabled
        pps_wait_quiet();
        pps_commit(0, PPS_LIMIT - 1);
        pps_wait_quiet();
        pps_commit(1, -(timing.interval - PPS_LIMIT) - 65536 * longint'(rng.range(1, 50)));
        write_expect("PPS_WIDTH", 50, 1, "(while enabled)");
        write_expect("PPS_GUARD", 80, 1, "(while enabled)");
        accesses += 4;

        // Let the traffic run and compare everything that must hold still
        wait_cycles(rng.range(8000, 16000));
        drain_records(count);
        compare_holding(saved, $sformatf("after round %0d of refused accesses", round));
        $display("[%0d] round %0d: %0d refused accesses, %0d records, %0d PPS edges so far", now(), round,
                 accesses, records_checked, timing.edges.size());
      end

      // Check lock, samples, records and edges at the end
      for (int ch = 0; ch < LOCK_CHANNELS; ch++) begin
        read_lock_flags(ch, carrier, code);
        expect_equal($sformatf("channel %0d flags after the refused accesses", ch), {carrier, code}, 2'b11);
      end
      stop_epochs();
      wait_cycles(400);
      drain_records(count);
      write_reg("PPS_CONTROL", 0);
      void'(timing.write_pps_enable(0, 0, 0));
      wait_cycles(60);
      expect_equal("PPS edges seen", pps_edges_seen, timing.edges.size());
      pps_edges_seen = 0;
      expect_equal("visit errors", visit_errors, 0);
      expect_equal("dump errors", dump_errors, 0);
      checks++;
      if (records_checked < ROUNDS) fail($sformatf("only %0d records", records_checked));
    endtask

    // Registers that hold their value while channels track, epochs fall and PPS edges run
    function bit holds_under_traffic(reg_entry_t entry);
      if (entry.access == ACCESS_RW) return 1;
      return entry.name inside {"ID", "VERSION", "FE_OVERRUN_COUNT", "EPOCH_DROPPED", "EVENT_STAMP_LO",
                                "EVENT_STAMP_HI", "EVENT_LEVEL", "EVENT_MERGED", "EVENT_DROPPED", "CH_LATE_START",
                                "CH_LOCK_LOST", "LOOP_BIT_FIFO_STATUS", "ACQ_STATUS", "ACQ_RESULT_FLAGS",
                                "ACQ_RESULT_CODE", "ACQ_RESULT_FREQ", "ACQ_RESULT_PEAK", "ACQ_RESULT_SECOND",
                                "ACQ_RESULT_BEFORE", "ACQ_RESULT_AFTER", "ACQ_RESULT_START_LO", "HO_STATUS",
                                "HO_CH_STATUS"};
    endfunction

    task holding_snapshot(output bit [31:0] values[$]);
      values.delete();
      foreach (reg_map[k]) begin
        bit [31:0] data;
        data = 0;
        if (holds_under_traffic(reg_map[k])) reg_access(reg_label(reg_map[k]), 0, reg_address(reg_map[k]), data, 0);
        values.push_back(data);
      end
    endtask

    task compare_holding(bit [31:0] saved[$], string what);
      bit [31:0] current[$];
      holding_snapshot(current);
      foreach (reg_map[k]) begin
        if (!holds_under_traffic(reg_map[k])) continue;
        checks++;
        if (current[k] !== saved[k])
          fail($sformatf("%s %s: 0x%08h, was 0x%08h", reg_label(reg_map[k]), what, current[k], saved[k]));
      end
    endtask

    // Read every register that holds its value without traffic
    task snapshot_registers(output bit [31:0] values[$]);
      values.delete();
      foreach (reg_map[k]) begin
        bit [31:0] data;
        data = 0;
        if (reg_map[k].access != ACCESS_W && !reg_map[k].live)
          reg_access(reg_label(reg_map[k]), 0, reg_address(reg_map[k]), data, 0);
        values.push_back(data);
      end
    endtask

    task compare_snapshot(bit [31:0] saved[$], string what);
      bit [31:0] current[$];
      snapshot_registers(current);
      foreach (reg_map[k]) begin
        checks++;
        if (current[k] !== saved[k])
          fail($sformatf("%s %s: 0x%08h, was 0x%08h", reg_label(reg_map[k]), what, current[k], saved[k]));
      end
    endtask

    // Count the wait states of every access class of the APB table except the PPS commits
    task test_reg_wait_states();
      bit [11:0] addresses[$];
      bit [31:0] data;
      build_reg_map();
      stream_on = 0;
      reset_dut(4);

      // Read every register
      foreach (reg_map[k])
        reg_access(reg_label(reg_map[k]), 0, reg_address(reg_map[k]), data, 0,
                   reg_map[k].name == "MEAS_DATA" ? MEAS_POP_WAIT_STATES : 1);

      // Write every plain read-write and write-one-to-clear register
      foreach (reg_map[k]) begin
        if (!(reg_map[k].access inside {ACCESS_RW, ACCESS_RW1C}) || reg_map[k].directed) continue;
        data = legal_pattern(reg_map[k].name, 0);
        reg_access(reg_label(reg_map[k]), 1, reg_address(reg_map[k]), data, 0, 0);
      end

      // Time refused writes and reads
      data = 32'hFFFF_FFFF;
      reg_access("ID (read-only)", 1, regs.address("ID"), data, 1, 0);
      reg_access("SCRATCH (sub-word)", 1, regs.address("SCRATCH"), data, 1, 0, 4'b0001);
      unmapped_addresses(addresses);
      foreach (addresses[k]) begin
        if (k % 16 != 0 && k != addresses.size() - 1) continue;
        reg_access("(unmapped)", 0, addresses[k], data, 1, 1);
        data = 32'hFFFF_FFFF;
        reg_access("(unmapped)", 1, addresses[k], data, 1, 0);
      end

      // Time write-only registers with writes that do nothing or are refused
      data = 0;
      reg_access("CMD_ISSUE (op 0)", 1, regs.address("CMD_ISSUE"), data, 1, 0);
      reg_access("ACQ_CONTROL (no bit)", 1, regs.address("ACQ_CONTROL"), data, 0, 0);
      reg_access("HO_REQUEST (START clear)", 1, regs.address("HO_REQUEST"), data, 0, 0);
      reg_access("LOOP_PROFILE_COMMIT", 1, regs.address("LOOP_PROFILE_COMMIT"), data, 0, 0);
      data = 1;
      reg_access("LOOP_BIT_FIFO_FLUSH", 1, regs.address("LOOP_BIT_FIFO_FLUSH"), data, 0, 0);
      data = 32'(regs.value("PPS_PERIOD_LO_RESET"));
      reg_access("PPS_PERIOD_LO (shadow)", 1, regs.address("PPS_PERIOD_LO"), data, 0, 0);
      data = 0;
      reg_access("PPS_OFFSET_LO (shadow)", 1, regs.address("PPS_OFFSET_LO"), data, 0, 0);

      // Request a handover of an empty entry well after the target was written
      data = 32'h0000_0305;
      reg_access("HO_TARGET", 1, regs.address("HO_TARGET"), data, 0, 0);
      wait_cycles(10);
      data = 1;
      reg_access("HO_REQUEST (START, entry settled)", 1, regs.address("HO_REQUEST"), data, 1, 0);

      // Request one right after the target changes, while its entry is being read
      data = 32'h0000_0306;
      reg_access("HO_TARGET", 1, regs.address("HO_TARGET"), data, 0, 0);
      data = 1;
      reg_access("HO_REQUEST (START, right after HO_TARGET)", 1, regs.address("HO_REQUEST"), data, 1, 1);

      // Pop a whole measurement record
      check_record_pop_waits();
    endtask

    task check_record_pop_waits();
      bit [63:0] index;
      bit [31:0] data;
      bit refused;
      start_traffic(0);
      index = apply_index(now()) + 100;
      arm_oneshot(index, refused);
      if (refused) fail("one-shot epoch refused");
      wait_record(index);
      read_expect("MEAS_LEVEL", 86, "after one record");
      for (int word = 0; word < 86; word++) begin
        reg_access("MEAS_DATA (record word)", 0, regs.address("MEAS_DATA"), data, 0, MEAS_POP_WAIT_STATES);
        if (word == 0) expect_equal("record header VALID", regs.get_field("REC_HEADER_VALID", data), 1);
      end
      read_expect("MEAS_LEVEL", 0, "after popping the record");
    endtask

    // Time the commits of the PPS period and offset, accepted and refused
    task test_reg_pps_commit_wait();
      bit [31:0] data;
      bit [63:0] start;
      stream_on = 0;
      reset_dut(4);

      // Commit the period, then refuse a period below the width plus the guard
      data = PPS_PERIOD_LO_RESET;
      reg_access("PPS_PERIOD_LO", 1, regs.address("PPS_PERIOD_LO"), data, 0, 0);
      data = PPS_PERIOD_HI_RESET;
      reg_access("PPS_PERIOD_HI (commit)", 1, regs.address("PPS_PERIOD_HI"), data, 0, COMMIT_WAIT_STATES);
      data = 1;
      reg_access("PPS_PERIOD_LO", 1, regs.address("PPS_PERIOD_LO"), data, 0, 0);
      data = 0;
      reg_access("PPS_PERIOD_HI (refused commit)", 1, regs.address("PPS_PERIOD_HI"), data, 1, COMMIT_WAIT_STATES);

      // Refuse an offset commit while disabled
      reg_access("PPS_OFFSET_HI (refused commit)", 1, regs.address("PPS_OFFSET_HI"), data, 1, COMMIT_WAIT_STATES);

      // Enable and commit an offset
      start = 64'(now() + 200_000);
      write_reg("PPS_START_LO", start[31:0]);
      write_reg("PPS_START_HI", start[63:32]);
      write_reg("PPS_CONTROL", 1);
      data = 32'h0001_0000;
      reg_access("PPS_OFFSET_LO", 1, regs.address("PPS_OFFSET_LO"), data, 0, 0);
      data = 0;
      reg_access("PPS_OFFSET_HI (commit)", 1, regs.address("PPS_OFFSET_HI"), data, 0, COMMIT_WAIT_STATES);
      write_reg("PPS_CONTROL", 0);
    endtask

    // Reads whose setup phase falls in the last reset cycle

    localparam int RESET_READ_CHANNELS[4] = '{0, 6, 9, 15};
    localparam int RESET_READ_FIRST_CHIP = 400;
    localparam int RESET_READ_POLL_CYCLES = 1000;
    localparam string LOOP_STATUS_ITEMS[7] = '{"STATUS", "LOCK_SUM", "CN0_SUM", "PROMPT_I", "PROMPT_Q",
                                               "CARRIER_STEP", "CODE_STEP"};

    // One read placed across the end of a reset, with the register read before the reset to show
    // that it held something other than its reset value
    typedef struct {
      string name;
      string label;
      bit [11:0] address;
      bit [31:0] expected;
      bit refuse;
      int waits;
      bit loop_status;
      string witness;
      int witness_index;
      bit [31:0] witness_reset;
      bit moved;
    } reset_read_t;

    function bit find_reg(string name, int index, output reg_entry_t entry);
      foreach (reg_map[k]) begin
        if (reg_map[k].name == name && reg_map[k].index == index) begin
          entry = reg_map[k];
          return 1;
        end
      end
      fail($sformatf("%s(%0d) is not in the register model", name, index));
      return 0;
    endfunction

    function reset_read_t mapped_read(string name, int index = -1, bit moved = 1, string witness = "");
      reg_entry_t entry, seen;
      reset_read_t read;
      void'(find_reg(name, index, entry));
      read.name = name;
      read.label = reg_label(entry);
      read.address = reg_address(entry);
      read.expected = entry.access == ACCESS_W ? 0 : entry.reset;
      read.refuse = 0;
      read.waits = name == "MEAS_DATA" ? MEAS_POP_WAIT_STATES : 1;
      read.loop_status = name.len() > 8 && name.substr(0, 7) == "LOOP_CH_";
      read.witness = witness == "" ? name : witness;
      read.witness_index = witness == "" ? index : -1;
      void'(find_reg(read.witness, read.witness_index, seen));
      read.witness_reset = seen.reset;
      read.moved = moved;
      return read;
    endfunction

    function reset_read_t unmapped_read(bit [11:0] address);
      reset_read_t read;
      read = '{name: "", label: $sformatf("unmapped 0x%03h", address), address: address, expected: 0, refuse: 1,
               waits: 1, loop_status: 0, witness: "", witness_index: -1, witness_reset: 0, moved: 0};
      return read;
    endfunction

    // Pick two loop status words and one register of every other kind for a reset length
    function void reset_read_list(int length, output reset_read_t list[$]);
      int j, channel;
      string global_names[6] = '{"SCRATCH", "INT_ENABLE", "INT_STATUS", "INT_PENDING", "ID", "VERSION"};
      string fe_names[3] = '{"FE_IF_STEP", "FE_OVERRUN_COUNT", "FE_CONFIG"};
      string time_names[6] = '{"TIME_CYCLE_LO", "EPOCH_PERIOD", "PPS_NEXT_LO", "TIME_SAMPLE_LO", "PPS_WIDTH",
                               "EPOCH_SEQUENCE"};
      string schedule_names[6] = '{"PPS_CONTROL", "EPOCH_NEXT_LO", "PPS_PERIOD_HI", "PPS_STATUS", "EPOCH_CONTROL",
                                   "PPS_PERIOD_LO"};
      string event_names[5] = '{"EVENT_LEVEL", "EVENT_POP", "EVENT_MERGED", "EVENT_CONTROL", "EVENT_STAMP_LO"};
      string command_names[5] = '{"CMD_CODE_STEP", "CMD_SEED", "CMD_START_LO", "CMD_CONFIG", "CMD_ISSUE"};
      string meas_names[3] = '{"MEAS_LEVEL", "MEAS_CONTROL", "MEAS_STATUS"};
      string loop_names[4] = '{"LOOP_LOCK_CONFIG", "LOOP_CN0_CONFIG", "LOOP_LOSE_CONFIG", "LOOP_INIT_CODE_STEP"};
      string acq_names[6] = '{"ACQ_CONFIG", "ACQ_STATUS", "ACQ_PRN_MASK", "ACQ_RESULT_FLAGS", "ACQ_DETECT",
                              "ACQ_CENTER"};
      string handover_names[6] = '{"HO_STATUS", "HO_MIN_LEAD", "HO_POWER_THRESHOLD", "HO_TARGET", "HO_CH_STATUS",
                                   "HO_STATUS"};
      bit [11:0] unmapped[6] = '{LOOP_RESERVED_FIRST + 9 * LOOP_CH_STRIDE, 12'hE00, 12'h700, 12'hC80, 12'h00C, 12'h4B8};
      list.delete();
      j = length - 1;
      channel = RESET_READ_CHANNELS[j % 4];

      // Add two loop status words, so that every item and channel comes up over the six lengths
      for (int k = 0; k < 2; k++)
        list.push_back(mapped_read({"LOOP_CH_", LOOP_STATUS_ITEMS[(2 * j + k) % 7]},
                                   RESET_READ_CHANNELS[(2 * j + k) % 4]));

      // Add one register of every region
      list.push_back(mapped_read(global_names[j], -1, !(global_names[j] inside {"ID", "VERSION"})));
      list.push_back(mapped_read(fe_names[j % 3]));
      list.push_back(mapped_read(time_names[j]));
      list.push_back(mapped_read(schedule_names[j]));
      list.push_back(mapped_read(event_names[j % 5], -1, 1, event_names[j % 5] == "EVENT_POP" ? "EVENT_LEVEL" : ""));
      if (j == 5) list.push_back(mapped_read("CH_STATUS", channel));
      else list.push_back(mapped_read(command_names[j], -1, command_names[j] != "CMD_ISSUE"));
      list.push_back(mapped_read("MEAS_DATA", -1, 1, "MEAS_LEVEL"));
      list.push_back(mapped_read(meas_names[j % 3], -1, meas_names[j % 3] != "MEAS_STATUS"));
      if (j < 4) list.push_back(mapped_read(loop_names[j]));
      else list.push_back(mapped_read(j == 4 ? "LOOP_PROFILE_ORDER" : "LOOP_PROFILE_PLL_C0", j % 4));
      list.push_back(mapped_read(acq_names[j], -1, acq_names[j] != "ACQ_RESULT_FLAGS"));
      if (handover_names[j] == "HO_CH_STATUS") list.push_back(mapped_read("HO_CH_STATUS", channel, 0));
      else list.push_back(mapped_read(handover_names[j]));
      list.push_back(unmapped_read(unmapped[j]));
    endfunction

    // Reset and place four satellites whose chip 0 falls a few hundred samples after release
    task place_reset_read_sky();
      reset_dut(4);
      rf.sample_number = 0;
      rf.satellites.delete();
      rf.band_limited = 0;
      rf.format = FORMAT_REAL;
      rf.if_hz = 4.092e6;
      for (int s = 0; s < 4; s++) begin
        real doppler, rate, phase;
        doppler = real'(rng.range(-4000, 4000));
        rate = (CHIP_RATE_HZ + doppler / CARRIER_TO_CODE) / SAMPLE_RATE_HZ;
        phase = real'(CODE_LENGTH) - real'(RESET_READ_FIRST_CHIP + 60 * s) * rate;
        rf.add_satellite(2 * s + 3, 45.0, doppler, phase);
      end
    endtask

    // Set up the front end, the loops and four channels after a reset, and check one record
    task restart_reset_read_traffic();
      bit [31:0] words[86];
      bit [63:0] last_start, applied, epoch;
      bit refused;
      set_front_end(FORMAT_REAL, IF_STEP_4092);
      program_dump_lengths('{1, 1, 1, 1});
      write_lock_settings();

      // Start each channel on the next code epoch of its satellite
      last_start = 0;
      foreach (RESET_READ_CHANNELS[k]) begin
        command_t command;
        command = matched_start(apply_index(now()) + 16, rf.satellites[k]);
        command.carrier_phase = truth_carrier_phase(rf.satellites[k], longint'(command.start_index));
        issue(RESET_READ_CHANNELS[k], command, refused, applied);
        if (refused) fail($sformatf("start of channel %0d refused", RESET_READ_CHANNELS[k]));
        hand_rates(RESET_READ_CHANNELS[k], command);
        if (command.start_index > last_start) last_start = command.start_index;
      end

      // Take a record after every start and compare it with the model
      epoch = last_start + 64;
      arm_oneshot(epoch, refused);
      if (refused) fail($sformatf("one-shot epoch on sample %0d refused", epoch));
      wait_record(epoch);
      read_record(words);
      if (taken.size() == 0) fail("record read with none expected");
      else void'(check_record(words, taken.pop_front()));
      read_expect("MEAS_LEVEL", 0, "after the record");
    endtask

    // Poll a loop status word until the channel's dumps have made it non-zero
    task wait_loop_word(reset_read_t read);
      bit [31:0] data;
      bit error;
      longint limit;
      limit = now() + 6 * SAMPLES_PER_MS * FRAME_CYCLES;
      forever begin
        apb.read(read.address, data, error);
        if (error) fail($sformatf("read %s refused", read.label));
        if (data != 0) break;
        if (now() > limit) begin
          fail($sformatf("%s still 0 after 6 ms of tracking", read.label));
          break;
        end
        wait_cycles(RESET_READ_POLL_CYCLES);
      end
    endtask

    // Move the registers of every region away from their reset values with the channels running
    task disturb_before_reset(int count);
      bit [63:0] epoch;
      bit refused;
      longint pps_start;
      write_reg("SCRATCH", 32'hC0DE_0000 + 32'(count));
      write_reg("INT_ENABLE", 32'(regs.value("INT_EPOCH_READY_MASK")));
      write_reg("EVENT_CONTROL", regs.put_field("EVENT_CONTROL_THRESHOLD", 3));
      write_reg("MEAS_CONTROL", regs.put_field("MEAS_CONTROL_THRESHOLD", 200));

      // Write search settings without starting a search
      write_reg("ACQ_PRN_MASK", 32'h0000_0005);
      write_reg("ACQ_CONFIG", regs.put_field("ACQ_CONFIG_DOPPLER_STEP", 2) |
                              regs.put_field("ACQ_CONFIG_BIN_HALF_COUNT", 10));
      write_reg("ACQ_CENTER", 32'h0000_1234);
      write_reg("ACQ_DETECT", regs.put_field("ACQ_DETECT_DETECT_RATIO", 64) |
                              regs.put_field("ACQ_DETECT_GUARD_STEPS", 3));
      write_reg("ACQ_RESULT_PRN", 2);

      // Aim the handover at a running channel, so that HO_STATUS shows CHANNEL_BUSY
      write_reg("HO_TARGET", regs.put_field("HO_TARGET_PRN", 1) |
                             regs.put_field("HO_TARGET_CHANNEL", RESET_READ_CHANNELS[1]));
      write_reg("HO_MIN_LEAD", 2048);
      write_reg("HO_POWER_THRESHOLD", 32'h0006_0000);

      // Enable PPS with its first edge far away
      write_reg("PPS_WIDTH", 300);
      timing.pps_width = 300;
      write_reg("PPS_GUARD", 64);
      timing.pps_guard = 64;
      pps_commit(0, 1000 * 65536);
      pps_start = now() + 1_000_000;
      write_reg("PPS_START_LO", pps_start[31:0]);
      write_reg("PPS_START_HI", pps_start[63:32]);
      regs.write("PPS_CONTROL", 1, refused);
      expect_equal("PPS enable PSLVERR", refused, timing.write_pps_enable(1, pps_start, last_access()));

      // Arm a far periodic schedule, merge two events into one entry and leave a record in the FIFO
      arm_periodic(apply_index(now()) + 500_000, 1000);
      event_pulse(2, 10);
      event_pulse(2, 100);
      epoch = apply_index(now()) + 40;
      arm_oneshot(epoch, refused);
      if (refused) fail($sformatf("one-shot epoch on sample %0d refused", epoch));
      wait_record(epoch);
      expect_equal("o_irq before the reset", pins.irq, 1);
    endtask

    // Move the registers that the common disturbance leaves alone
    task prepare_reset_read(reset_read_t read);
      case (read.name)
        "FE_OVERRUN_COUNT": begin
          strobe_gap = 3;
          wait_cycles(40);
          strobe_gap = FRAME_CYCLES;
          wait_cycles(10);
        end
        "FE_CONFIG": begin
          set_front_end(FORMAT_COMPLEX, IF_STEP_4092);
          wait_cycles(10);
        end
        "EVENT_STAMP_LO": check_event_pops(1);
        "ACQ_STATUS": begin
          write_reg("ACQ_CONTROL", regs.put_field("ACQ_CONTROL_START", 1));
          wait_cycles(20);
        end
        default: ;
      endcase
    endtask

    // Read the witness of a read and require that it differs from its reset value
    task check_witness(reset_read_t read);
      bit [31:0] data;
      bit error;
      if (read.witness == "") return;
      if (read.witness_index < 0) apb.read(regs.address(read.witness), data, error);
      else apb.read(regs.indexed(read.witness, read.witness_index), data, error);
      if (error) fail($sformatf("read %s refused", read.witness));
      $display("[%0d] before the reset %s(%0d) reads 0x%08h, reset value 0x%08h", now(), read.witness,
               read.witness_index, data, read.witness_reset);
      if (!read.moved) return;
      checks++;
      if (data == read.witness_reset)
        fail($sformatf("%s(%0d) holds its reset value 0x%08h before the reset", read.witness, read.witness_index,
                       data));
    endtask

    // Check the pins that must be low in a cycle in which i_rst_n is low
    function void check_reset_pins(int cycle, int length);
      string where;
      where = $sformatf("in reset cycle %0d of %0d", cycle, length);
      expect_equal({"o_pready ", where}, apb.vif.pready, 0);
      expect_equal({"o_pslverr ", where}, apb.vif.pslverr, 0);
      expect_equal({"o_prdata ", where}, apb.vif.prdata, 0);
      expect_equal({"o_irq ", where}, pins.irq, 0);
      expect_equal({"o_pps ", where}, pins.pps, 0);
    endfunction

    // Hold reset for length cycles, drive the setup phase of the read in the last of them and its
    // access phase from the cycle in which i_rst_n is high again
    task reset_with_read(int length, reset_read_t read);
      apb_transfer_t item;
      longint completed;
      item = '{write: 0, address: read.address, strobe: 4'h0, default: 0};
      @(negedge pins.clk);
      pins.rst_n = 0;
      in_reset = 1;
      for (int cycle = 1; cycle < length; cycle++) begin
        #1 check_reset_pins(cycle, length);
        @(negedge pins.clk);
      end

      // Release on the falling edge that starts the access phase, so cycle 0 follows it
      fork
        apb.transfer_at_edge(item);
        begin
          #1 check_reset_pins(length, length);
          @(negedge pins.clk);
          pins.rst_n = 1;
          origin = bench_cycle + 1;
          reset_models();
          foreach (corr.dump_lengths[p]) corr.dump_lengths[p] = 1;
          rf.sample_number = 0;
          in_reset = 0;
        end
      join

      // Count the access cycles from the one in which i_rst_n is high again (cycle -1)
      completed = item.end_cycle - origin;
      $display("[%0d] reset of %0d cycles, %s from its last cycle: 0x%08h, PSLVERR %b, %0d wait states", now(),
               length, read.label, item.data, item.error, item.wait_states);
      expect_equal($sformatf("%s after a %0d-cycle reset", read.label, length), item.data, read.expected);
      expect_equal($sformatf("%s PSLVERR after a %0d-cycle reset", read.label, length), item.error, read.refuse);
      expect_equal($sformatf("%s wait states after a %0d-cycle reset", read.label, length), item.wait_states,
                   read.waits);
      expect_equal($sformatf("%s completing cycle after a %0d-cycle reset", read.label, length), completed,
                   read.waits - 1);
    endtask

    // Read the register again in the normal way
    task read_after_release(reset_read_t read);
      apb_transfer_t item;
      bit [31:0] expected;
      longint u;
      item = '{write: 0, address: read.address, strobe: 4'h0, default: 0};
      apb.transfer(item);
      u = item.setup_cycle + 1 - origin;
      expected = read.expected;
      if (read.name == "TIME_CYCLE_LO") expected = 32'(u);
      if (read.name == "TIME_SAMPLE_LO") expected = 32'(apply_index(u - 1));
      expect_equal($sformatf("%s read again in cycle %0d", read.label, u), item.data, expected);
      expect_equal($sformatf("%s PSLVERR read again", read.label), item.error, read.refuse);
      expect_equal($sformatf("%s wait states read again", read.label), item.wait_states, read.waits);
    endtask

    task test_reset_read();
      reset_read_t list[$];
      int count;
      build_reg_map();
      lock_settings = '{lock_window: 1, lock_declare: LOCK_DECLARE, lock_lose: LOCK_LOSE,
                        cn0_window: 1, cn0_declare: CN0_DECLARE, cn0_lose: CN0_LOSE};
      place_reset_read_sky();
      stream_on = 1;
      wait_cycles(20);
      restart_reset_read_traffic();
      count = 0;
      for (int length = 1; length <= 6; length++) begin
        reset_read_list(length, list);
        foreach (list[k]) begin
          count++;
          if (list[k].loop_status) wait_loop_word(list[k]);
          disturb_before_reset(count);
          prepare_reset_read(list[k]);
          check_witness(list[k]);
          reset_with_read(length, list[k]);
          read_after_release(list[k]);
          restart_reset_read_traffic();
        end
      end
      $display("[%0d] %0d resets, %0d records and %0d dumps checked", now(), count, records_checked, dumps_checked);
      checks++;
      if (records_checked != count + 1)
        fail($sformatf("%0d records checked, expected %0d", records_checked, count + 1));
      checks++;
      if (dumps_checked == 0) fail("no dump checked");
      stream_on = 0;
    endtask
