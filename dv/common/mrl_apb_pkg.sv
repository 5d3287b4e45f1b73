// APB4 driver and register access

package mrl_apb_pkg;

  // Rising edges since the bench started, advanced by the bench clock
  longint bench_cycle;

  typedef struct {
    bit write;
    bit [11:0] address;
    bit [31:0] data;
    bit [3:0] strobe;
    bit error;
    int wait_states;
    longint setup_cycle;
    longint end_cycle;
  } apb_transfer_t;

  // Driver of the APB4 master side. Signals change on the falling clock edge, and outputs are
  // read one time unit later, so every value seen is the one the next rising edge will sample.
  class mrl_apb_driver;
    virtual mrl_apb_if vif;
    int max_wait_states;
    longint last_end_cycle;
    realtime free_time;

    function new(virtual mrl_apb_if apb);
      vif = apb;
      max_wait_states = 16;
      free_time = -1;
    endfunction

    task idle();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = 0;
      vif.pwdata = 0;
      vif.pstrb = 0;
      vif.pprot = 0;
    endtask

    // Run one transfer, starting at the next falling edge
    task transfer(inout apb_transfer_t item);
      int waits;

      // Start at once when the previous transfer has just ended on this falling edge
      if ($realtime != free_time) @(negedge vif.clk);

      // Drive the setup phase
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = item.write;
      vif.paddr = item.address;
      vif.pwdata = item.write ? item.data : 32'h0;
      vif.pstrb = item.write ? item.strobe : 4'h0;
      vif.pprot = 3'b000;
      item.setup_cycle = bench_cycle;

      // Drive the access phase and wait for PREADY
      @(negedge vif.clk);
      vif.penable = 1;
      waits = 0;
      #1;
      while (vif.pready !== 1'b1) begin
        if (waits >= max_wait_states) begin
          $display("FAIL apb: no PREADY after %0d wait states at 0x%03h", waits, item.address);
          item.error = 1;
          item.wait_states = waits;
          idle();
          return;
        end
        @(negedge vif.clk);
        #1;
        waits++;
      end
      item.error = vif.pslverr;
      if (!item.write) item.data = vif.prdata;
      item.wait_states = waits;
      item.end_cycle = bench_cycle;
      last_end_cycle = bench_cycle;
      @(negedge vif.clk);
      idle();
      free_time = $realtime;
    endtask

    // Run one transfer whose setup phase is driven on the falling edge the caller is at
    task transfer_at_edge(inout apb_transfer_t item);
      free_time = $realtime;
      transfer(item);
    endtask

    task write(bit [11:0] address, bit [31:0] data, output bit error, input bit [3:0] strobe = 4'hF);
      apb_transfer_t item;
      item = '{write: 1, address: address, data: data, strobe: strobe, default: 0};
      transfer(item);
      error = item.error;
    endtask

    task read(bit [11:0] address, output bit [31:0] data, output bit error);
      apb_transfer_t item;
      item = '{write: 0, address: address, strobe: 4'h0, default: 0};
      transfer(item);
      data = item.data;
      error = item.error;
    endtask
  endclass

endpackage
