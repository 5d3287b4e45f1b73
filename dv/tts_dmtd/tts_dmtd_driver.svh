// Register driver and result monitor

// Register port driven as mrl_tts_csr drives it: one strobe cycle, then at least one idle cycle. The
// cycle before the strobe carries the setup phase, which is driven just after the call so that the
// strobe keeps its cycle.
class DmtdRegs;
  local virtual tts_dmtd_if vif;

  // Time of the core edge that ends the latest access cycle, where a write takes effect
  real completed_at;

  function new(virtual tts_dmtd_if vif);
    this.vif = vif;
    completed_at = 0.0;
  endfunction

  task access (bit is_write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
               output bit refused);
    #0.05;
    vif.reg_setup.write = is_write;
    vif.reg_setup.read  = !is_write;
    vif.reg_setup.addr  = addr;
    vif.reg_setup.wdata = wdata;
    @(posedge vif.clk);
    #0.1;
    vif.reg_setup = '0;
    vif.reg_req.write = is_write;
    vif.reg_req.read  = !is_write;
    vif.reg_req.addr  = addr;
    vif.reg_req.wdata = wdata;
    @(negedge vif.clk);
    rdata   = vif.reg_rsp.rdata;
    refused = vif.reg_rsp.refused;
    @(posedge vif.clk);
    completed_at = $realtime;
    #0.1;
    vif.reg_req = '0;
  endtask

  task write(logic [11:0] addr, logic [31:0] wdata, output bit refused);
    logic [31:0] rdata;
    access (1'b1, addr, wdata, rdata, refused);
  endtask

  task read(logic [11:0] addr, output logic [31:0] rdata, output bit refused);
    access (1'b0, addr, '0, rdata, refused);
  endtask
endclass

typedef struct {
  real              time_ns;
  tts_dmtd_result_t result;
} dmtd_record_t;

// Results and events seen by the core, sampled in the middle of each core cycle
class DmtdMonitor;
  local virtual tts_dmtd_if vif;
  dmtd_record_t records[$];
  int lost_events;
  int mismatch_events;
  int mismatch_cycles;

  function new(virtual tts_dmtd_if vif);
    this.vif = vif;
    lost_events = 0;
    mismatch_events = 0;
    mismatch_cycles = 0;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (vif.rst_n && vif.result_valid) records.push_back('{$realtime, vif.result});
      if (vif.irq_ref_lost) lost_events++;
      if (vif.irq_mismatch) mismatch_events++;
      if (vif.mismatch) mismatch_cycles++;
    end
  endtask
endclass
