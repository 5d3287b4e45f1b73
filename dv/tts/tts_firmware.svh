// Firmware on the APB slave

localparam real POLL_NS = 40.0;

class TtsFirmware;
  virtual tts_if vif;
  mrl_apb_driver apb;
  TtsStampBoard board;
  semaphore bus;
  string failures[$];

  // Interrupt service
  bit handler_on;
  bit pop_on_ready;
  int irq_count[IRQ_SOURCES];
  longint irq_first_cycle[IRQ_SOURCES];
  stamp_t popped[$];
  longint handled;

  function new(virtual tts_if pins, virtual mrl_apb_if apb_pins);
    vif = pins;
    apb = new(apb_pins);
    bus = new(1);
    handler_on = 0;
    pop_on_ready = 1;
    clear_counts();
  endfunction

  function void clear_counts();
    foreach (irq_count[i]) begin
      irq_count[i] = 0;
      irq_first_cycle[i] = -1;
    end
    handled = 0;
  endfunction

  // Turn the interrupt service on or off
  function void set_handler(bit on);
    handler_on = on;
  endfunction

  function void fail(string text);
    if (failures.size() < 32) failures.push_back(text);
  endfunction

  task write(bit [11:0] address, bit [31:0] data, output bit error, input bit [3:0] strobe = 4'hF);
    bus.get(1);
    apb.write(address, data, error, strobe);
    bus.put(1);
  endtask

  task read(bit [11:0] address, output bit [31:0] data, output bit error);
    bus.get(1);
    apb.read(address, data, error);
    bus.put(1);
  endtask

  // Write that must be accepted
  task set(bit [11:0] address, bit [31:0] data);
    bit error;
    write(address, data, error);
    if (error) fail($sformatf("write of 0x%08h to 0x%03h refused", data, address));
  endtask

  // Read that must be accepted
  task get(bit [11:0] address, output bit [31:0] data);
    bit error;
    read(address, data, error);
    if (error) fail($sformatf("read of 0x%03h refused", address));
  endtask

  // Read the time of day, low word first, in one bus hold
  task read_time(output tod_t t);
    bit [31:0] ns;
    bit [31:0] sec_lo;
    bit [31:0] sec_hi;
    bit [31:0] frac;
    bit error;
    bit any_error;
    bus.get(1);
    apb.read(TOD_NS, ns, error);
    any_error = error;
    apb.read(TOD_SEC_LO, sec_lo, error);
    any_error |= error;
    apb.read(TOD_SEC_HI, sec_hi, error);
    any_error |= error;
    apb.read(TOD_FRAC, frac, error);
    any_error |= error;
    bus.put(1);
    if (any_error) fail("time of day read refused");
    t.sec  = {sec_hi[15:0], sec_lo};
    t.ns   = ns[29:0];
    t.frac = frac;
  endtask

  // Read the residual and seconds of the latest PPS edge
  task read_pps(output bit [19:0] residual, output bit [47:0] seconds);
    bit [31:0] words[3];
    bit error;
    bit any_error;
    bus.get(1);
    apb.read(PPS_RESIDUAL, words[0], error);
    any_error = error;
    apb.read(PPS_SEC_LO, words[1], error);
    any_error |= error;
    apb.read(PPS_SEC_HI, words[2], error);
    any_error |= error;
    bus.put(1);
    if (any_error) fail("PPS read refused");
    residual = words[0][19:0];
    seconds  = {words[2][15:0], words[1]};
  endtask

  // Read the latest DDMTD average
  task read_average(output longint average);
    bit [31:0] low;
    bit [31:0] high;
    bit error;
    bit any_error;
    bus.get(1);
    apb.read(DMTD_AVERAGE_LO, low, error);
    any_error = error;
    apb.read(DMTD_AVERAGE_HI, high, error);
    any_error |= error;
    bus.put(1);
    if (any_error) fail("DDMTD average read refused");
    average = TtsModel::sign_extend({high[15:0], low}, 48);
  endtask

  // Pop one entry whole; the rest of the entry is read only when it is valid
  task pop(output stamp_t stamp, output bit valid);
    bit [31:0] words[4];
    bit error;
    bit any_error;
    bus.get(1);
    apb.read(TS_POP, words[0], error);
    any_error = error;
    valid = words[0][31];
    if (valid) begin
      apb.read(TS_NS, words[1], error);
      any_error |= error;
      apb.read(TS_SEC_LO, words[2], error);
      any_error |= error;
      apb.read(TS_SEC_HI, words[3], error);
      any_error |= error;
    end
    bus.put(1);
    if (any_error) fail("timestamp pop refused");
    stamp.fine = words[0][30];
    stamp.source = words[0][29:28];
    stamp.seq = words[0][23:16];
    stamp.frac = words[0][15:0];
    stamp.ns = words[1][29:0];
    stamp.sec = {words[3][15:0], words[2]};
  endtask

  // Pop until the FIFO is empty
  task drain();
    stamp_t stamp;
    bit valid;
    do begin
      pop(stamp, valid);
      if (valid) begin
        popped.push_back(stamp);
        if (board != null) board.score(stamp);
      end
    end while (valid);
  endtask

  // Write a time into the shadow and commit it as a set (1) or a step (2)
  task commit_time(tod_t t, bit [1:0] command, output bit error);
    bus.get(1);
    apb.write(TOD_SHADOW_NS, 32'(t.ns), error);
    apb.write(TOD_SHADOW_SEC_LO, t.sec[31:0], error);
    apb.write(TOD_SHADOW_SEC_HI, 32'(t.sec[47:32]), error);
    apb.write(TOD_SHADOW_FRAC, 32'(t.frac[31:16]), error);
    apb.write(TOD_COMMIT, 32'(command), error);
    bus.put(1);
  endtask

  // Start a slew of a signed offset in 2^-16 ns at a rate in 2^-32 ns per cycle
  task start_slew(longint offset, bit [31:0] rate, output bit error);
    bit [47:0] value;
    value = 48'(offset);
    bus.get(1);
    apb.write(TOD_SLEW_LO, value[31:0], error);
    apb.write(TOD_SLEW_HI, 32'(value[47:32]), error);
    apb.write(TOD_SLEW_RATE, rate, error);
    apb.write(TOD_SLEW_COMMIT, 32'h1, error);
    bus.put(1);
  endtask

  // Hand the servo one firmware error in 2^-16 ns
  task firmware_error(longint error_value, output bit error);
    bit [47:0] value;
    value = 48'(error_value);
    bus.get(1);
    apb.write(SERVO_FW_ERROR_LO, value[31:0], error);
    apb.write(SERVO_FW_ERROR_HI, 32'(value[47:32]), error);
    bus.put(1);
  endtask

  // Serve the interrupt line: read and clear the status, count each source, pop stamps
  task service();
    bit [31:0] status;
    bit error;
    forever begin
      // Poll the line with a delay, which costs less in Verilator than waiting on its edge
      if (!handler_on || vif.irq !== 1'b1) begin
        #(POLL_NS);
        continue;
      end
      read(INT_STATUS, status, error);
      if (error) fail("INT_STATUS read refused");
      if (status != 0) write(INT_STATUS, status, error);
      for (int i = 0; i < IRQ_SOURCES; i++)
      if (status[i]) begin
        irq_count[i]++;
        if (irq_first_cycle[i] < 0) irq_first_cycle[i] = mrl_apb_pkg::bench_cycle;
      end
      handled++;
      if (pop_on_ready && status[0]) drain();
      @(posedge vif.clk);
    end
  endtask
endclass
