// Time counter tests

    localparam longint unsigned LOW_CARRY = 64'h1_0000_0000;

    // Reset values of the high-word holding registers
    task test_hold_reset();
      reset_dut(4);
      wait_cycles(10);
      read_expect("TIME_CYCLE_HI", 0, "after reset with no low-word read");
      read_expect("TIME_SAMPLE_HI", 0, "after reset with no low-word read");
      read_expect("EPOCH_NEXT_HI", 0, "after reset with no low-word read");
      read_expect("PPS_NEXT_HI", 0, "after reset with no low-word read");
      read_expect("PPS_NEXT_FRAC", 0, "after reset with no low-word read");
      read_expect("PPS_EDGE_HI", 0, "after reset with no low-word read");
      read_expect("EVENT_STAMP_HI", 0, "after reset with no low-word read");
    endtask

    // Overwrite a DUT counter and move the model with it
    task deposit_counter(mrl_time_deposit_pkg::deposit_kind_e kind, longint unsigned value);
      mrl_time_deposit_pkg::value = value;
      mrl_time_deposit_pkg::request = kind;
      wait (mrl_time_deposit_pkg::request == mrl_time_deposit_pkg::DEPOSIT_NONE);
      if (kind == mrl_time_deposit_pkg::DEPOSIT_CYCLE) origin -= longint'(value - mrl_time_deposit_pkg::replaced);
      else next_index = value;
      $display("  top.counter_carry: %s counter moved from 0x%0h to 0x%0h", kind.name(),
               mrl_time_deposit_pkg::replaced, value);
    endtask

    // Read a low and high word pair; returns the first access cycle of each word
    task read_pair(string name, output bit [63:0] data, output longint sampled, output longint high_sampled);
      apb_transfer_t low, high;
      low = '{write: 0, address: regs.address({name, "_LO"}), strobe: 4'h0, default: 0};
      high = '{write: 0, address: regs.address({name, "_HI"}), strobe: 4'h0, default: 0};
      apb.transfer(low);
      apb.transfer(high);
      if (low.error || high.error) fail($sformatf("%s pair read refused", name));
      data = {high.data, low.data};
      sampled = low.setup_cycle + 1 - origin;
      high_sampled = high.setup_cycle + 1 - origin;
    endtask

    // Read cycle counter pairs from a few cycles below the carry until past it
    task carry_cycle_pairs(int below, ref int straddles);
      bit [63:0] pair;
      bit [63:0] expected;
      longint sampled, high_sampled;
      wait_cycles(2);
      deposit_counter(mrl_time_deposit_pkg::DEPOSIT_CYCLE, LOW_CARRY - below);
      do begin
        read_pair("TIME_CYCLE", pair, sampled, high_sampled);
        expected = 64'(sampled);
        expect_equal("TIME_CYCLE pair", pair, expected);
        if (expected < LOW_CARRY && 64'(high_sampled) >= LOW_CARRY) straddles++;
      end while (expected < LOW_CARRY + 16);
    endtask

    // Read sample index pairs across the carry with the stream running
    task carry_sample_pairs(int below, ref int straddles);
      bit [63:0] pair;
      bit [63:0] expected;
      longint sampled, high_sampled;
      stream_on = 0;
      wait_cycles(20);
      deposit_counter(mrl_time_deposit_pkg::DEPOSIT_SAMPLE, LOW_CARRY - below);
      stream_on = 1;
      do begin
        read_pair("TIME_SAMPLE", pair, sampled, high_sampled);
        expected = apply_index(sampled - 1);
        expect_equal("TIME_SAMPLE pair", pair, expected);
        if (expected < LOW_CARRY && apply_index(high_sampled - 1) >= LOW_CARRY) straddles++;
      end while (expected < LOW_CARRY + 8);
    endtask

    // Stamp events on both sides of a cycle counter carry
    task carry_events(int below);
      wait_cycles(2);
      deposit_counter(mrl_time_deposit_pkg::DEPOSIT_CYCLE, LOW_CARRY - below);
      event_pulse(2, 100);
      event_pulse(2, 100);
      foreach (timing.event_fifo[k])
        $display("  top.counter_carry: event stamped 0x%0h", timing.event_fifo[k].stamp);
      check_event_pops(timing.event_fifo.size() + 1);
    endtask

    // 64-bit reads across a carry of the low word
    task test_counter_carry();
      int straddles;
      reset_dut(4);
      wait_cycles(10);

      // Cycle counter
      straddles = 0;
      for (int below = 12; below < 20; below++) carry_cycle_pairs(below, straddles);
      $display("  top.counter_carry: %0d cycle pairs straddled the carry", straddles);
      checks++;
      if (straddles == 0) fail("no TIME_CYCLE pair straddled the carry");

      // Sample index counter
      straddles = 0;
      for (int below = 2; below < 6; below++) carry_sample_pairs(below, straddles);
      $display("  top.counter_carry: %0d sample pairs straddled the carry", straddles);
      checks++;
      if (straddles == 0) fail("no TIME_SAMPLE pair straddled the carry");
      stream_on = 0;

      // Event stamps
      for (int below = 30; below < 90; below += 20) carry_events(below);
    endtask
