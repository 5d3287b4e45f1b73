// Register block and APB4 slave

module mrl_csr
  import mrl_pkg::*;
  import mrl_loop_pkg::*;
  import mrl_acq_pkg::*;
  import mrl_ffe_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // APB4 slave
    input  logic                              i_psel,
    input  logic                              i_penable,
    input  logic                              i_pwrite,
    input  logic           [            11:0] i_paddr,
    input  logic           [            31:0] i_pwdata,
    input  logic           [             3:0] i_pstrb,
    input  logic           [             2:0] i_pprot,
    output logic           [            31:0] o_prdata,
    output logic                              o_pready,
    output logic                              o_pslverr,
    output logic                              o_irq,
    // front end
    output fe_cfg_t                           o_fe_cfg,
    input  logic                              i_overrun,
    // time unit register port and events
    output logic                              o_time_sel,
    output logic                              o_time_write,
    output logic           [            11:0] o_time_addr,
    output logic           [            31:0] o_time_wdata,
    input  logic           [            31:0] i_time_rdata,
    input  logic                              i_time_ready,
    input  logic                              i_time_error,
    input  logic                              i_epoch_dropped,
    input  logic                              i_pps_edge,
    input  logic                              i_event_push,
    input  cycle_t                            i_event_stamp,
    input  logic           [             7:0] i_event_merged,
    input  logic                              i_event_merge,
    // epoch record
    input  sample_index_t                     i_epoch_index,
    input  cycle_t                            i_epoch_stamp,
    input  logic           [            31:0] i_epoch_sequence,
    input  logic           [            31:0] i_epoch_drop_count,
    output logic                              o_meas_room,
    // correlator
    output logic                              o_cmd_valid,
    output ch_cmd_t                           o_cmd,
    input  logic           [NUM_CHANNELS-1:0] i_cmd_busy,
    input  ch_status_t     [NUM_CHANNELS-1:0] i_ch_status,
    input  logic           [NUM_CHANNELS-1:0] i_late_start,
    input  logic           [NUM_CHANNELS-1:0] i_code_lock,
    input  logic           [NUM_CHANNELS-1:0] i_carrier_lock,
    input  logic                              i_latch_done,
    output logic                              o_latch_release,
    output channel_t                          o_latch_rd_channel,
    input  ch_meas_t                          i_latch_rd_data,
    // loop engine
    output loop_cfg_t                         o_loop_cfg,
    input  logic           [NUM_CHANNELS-1:0] i_lock_lost,
    output loop_stat_req_t                    o_stat_req,
    input  logic           [            31:0] i_stat,
    output logic                              o_bit_pop,
    output logic                              o_bit_flush,
    input  logic                              i_bit_valid,
    input  data_bit_t                         i_bit,
    input  logic           [             7:0] i_bit_level,
    input  logic                              i_bit_overflow,
    input  logic                              i_ffe_init_valid,
    input  loop_init_t                        i_ffe_init,
    output logic                              o_init_valid,
    output loop_init_t                        o_init,
    // acquisition engine
    output acq_cfg_t                          o_acq_cfg,
    output logic                              o_acq_start,
    output logic                              o_acq_abort,
    input  logic                              i_acq_busy,
    input  logic                              i_acq_done,
    input  acq_status_t                       i_acq_status,
    output logic           [       PRN_W-1:0] o_result_prn,
    input  acq_result_t                       i_result,
    // handover unit
    output ffe_cfg_t                          o_ffe_cfg,
    output logic                              o_ffe_request,
    input  ffe_refusal_e                      i_ffe_refusal,
    input  logic                              i_ffe_result_fresh,
    input  ffe_status_t                       i_ffe_status,
    input  ffe_ch_status_t [NUM_CHANNELS-1:0] i_ffe_ch_status,
    input  logic                              i_ffe_done,
    input  logic                              i_ffe_failed
);

  localparam logic [31:0] ID_VALUE = 32'h4D52_4C47;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam int INT_W = 15;

  // Interrupt bits
  localparam int INT_ACQ_DONE = 0;
  localparam int INT_HANDOVER_DONE = 1;
  localparam int INT_HANDOVER_FAILED = 2;
  localparam int INT_LOCK_LOST = 3;
  localparam int INT_EPOCH_READY = 4;
  localparam int INT_MEAS_LEVEL = 5;
  localparam int INT_EVENT_LEVEL = 6;
  localparam int INT_BIT_LEVEL = 7;
  localparam int INT_PPS = 8;
  localparam int INT_EVENT = 9;
  localparam int INT_EPOCH_DROPPED = 10;
  localparam int INT_EVENT_OVERFLOW = 11;
  localparam int INT_BIT_OVERFLOW = 12;
  localparam int INT_LATE_START = 13;
  localparam int INT_SAMPLE_OVERRUN = 14;

  // Local register offsets
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_VERSION = 12'h004;
  localparam logic [11:0] ADDR_SCRATCH = 12'h008;
  localparam logic [11:0] ADDR_INT_STATUS = 12'h010;
  localparam logic [11:0] ADDR_INT_ENABLE = 12'h014;
  localparam logic [11:0] ADDR_INT_PENDING = 12'h018;
  localparam logic [11:0] ADDR_FE_CONFIG = 12'h040;
  localparam logic [11:0] ADDR_FE_IF_STEP = 12'h044;
  localparam logic [11:0] ADDR_FE_OVERRUN_COUNT = 12'h048;
  localparam logic [11:0] ADDR_CH_LATE_START = 12'h228;
  localparam logic [11:0] ADDR_CH_LOCK_LOST = 12'h22C;

  // Access decode
  logic                          access;
  logic                          unit_access;
  logic       [            11:0] address;
  logic       [            11:0] address_r;
  logic                          bad_strobe;
  logic                          region_time;
  logic                          region_meas;
  logic                          region_loop;
  logic                          region_acq;
  logic                          region_ffe;
  logic                          region_local;
  logic                          local_known;
  logic                          local_read_only;
  logic                          local_refused;
  logic                          local_write;
  logic                          local_read;
  logic       [            31:0] local_rdata;
  logic                          meas_sel;
  logic                          loop_sel;
  logic                          acq_sel;
  logic                          ffe_sel;
  logic       [            31:0] meas_rdata;
  logic                          meas_ready;
  logic                          meas_error;
  logic       [            31:0] loop_rdata;
  logic                          loop_ready;
  logic                          loop_error;
  logic       [            31:0] acq_rdata;
  logic                          acq_ready;
  logic                          acq_error;
  logic       [            31:0] ffe_rdata;
  logic                          ffe_ready;
  logic                          ffe_error;
  logic                          block_ready;
  logic                          block_error;
  logic       [            31:0] block_rdata;
  logic                          read_complete;
  logic                          read_held_r;
  logic                          read_error_r;
  logic       [            31:0] read_data_r;

  // Global and front end state
  logic       [            31:0] scratch_r;
  logic       [       INT_W-1:0] int_status_r;
  logic       [       INT_W-1:0] int_enable_r;
  logic       [       INT_W-1:0] int_set;
  fe_cfg_t                       fe_cfg_r;
  logic       [            31:0] overrun_count_r;

  // Channel flags and commands
  logic       [NUM_CHANNELS-1:0] late_start_r;
  logic       [NUM_CHANNELS-1:0] lock_lost_r;
  logic                          command_refused;
  logic                          start_init_valid;
  loop_init_t                    start_init;
  logic                          loop_init_busy;
  logic                          channel_known;
  logic                          channel_read_only;
  logic       [            31:0] channel_rdata;

  // Event FIFO
  logic                          event_known;
  logic                          event_read_only;
  logic       [            31:0] event_rdata;
  logic                          event_store;
  logic                          event_overflow;
  logic                          event_level_hit;
  logic                          meas_level_hit;
  logic                          bit_level_hit;
  logic                          record_done;

  // Capture the address in the setup phase
  // The register has no reset because every access phase follows a setup phase that loads it.
  always_ff @(posedge i_clk) begin
    if (i_psel && !i_penable) begin
      address_r <= {i_paddr[11:2], 2'b00};
    end
  end

  // Split the address map
  assign access = i_psel && i_penable && i_rst_n;
  assign unit_access = access && !read_held_r;
  assign address = address_r;
  assign bad_strobe = i_pwrite && i_pstrb != 4'hF;
  assign region_time = address[11:7] == 5'b0001_0;
  assign region_meas = address[11:8] == 4'h3;
  assign region_loop = address[11:10] == 2'b01;
  assign region_acq = address[11:10] == 2'b10;
  assign region_ffe = address[11:9] == 3'b110;
  assign region_local = !region_time && !region_meas && !region_loop && !region_acq && !region_ffe;

  assign o_time_sel = unit_access && !bad_strobe && region_time;
  assign meas_sel = unit_access && !bad_strobe && region_meas;
  assign loop_sel = unit_access && !bad_strobe && region_loop;
  assign acq_sel = unit_access && !bad_strobe && region_acq;
  assign ffe_sel = unit_access && !bad_strobe && region_ffe;
  assign o_time_write = i_pwrite;
  assign o_time_addr = address;
  assign o_time_wdata = i_pwdata;

  // Classify the local registers, with the event and channel blocks classifying their own
  logic own_known;
  logic own_read_only;

  always_comb begin
    own_known = 1'b1;
    own_read_only = 1'b0;
    case (address)
      ADDR_ID, ADDR_VERSION, ADDR_INT_PENDING, ADDR_FE_OVERRUN_COUNT: own_read_only = 1'b1;
      ADDR_SCRATCH, ADDR_INT_STATUS, ADDR_INT_ENABLE, ADDR_FE_CONFIG, ADDR_FE_IF_STEP,
          ADDR_CH_LATE_START, ADDR_CH_LOCK_LOST:
      ;
      default: own_known = 1'b0;
    endcase
  end

  assign local_known = own_known || event_known || channel_known;
  assign local_read_only = own_read_only || event_read_only || channel_read_only;
  assign local_refused = !local_known || bad_strobe || (i_pwrite && local_read_only) ||
      (i_pwrite && command_refused);
  assign local_write = unit_access && region_local && i_pwrite && !local_refused;
  assign local_read = unit_access && region_local && !i_pwrite && !local_refused;

  // Complete the transfer
  always_comb begin
    block_ready = 1'b1;
    block_error = 1'b0;
    if (bad_strobe) begin
      block_error = 1'b1;
    end else if (region_time) begin
      block_ready = i_time_ready;
      block_error = i_time_error;
    end else if (region_meas) begin
      block_ready = meas_ready;
      block_error = meas_error;
    end else if (region_loop) begin
      block_ready = loop_ready;
      block_error = loop_error;
    end else if (region_acq) begin
      block_ready = acq_ready;
      block_error = acq_error;
    end else if (region_ffe) begin
      block_ready = ffe_ready;
      block_error = ffe_error;
    end else begin
      block_error = local_refused;
    end
  end

  // Select the read data of the addressed unit
  always_comb begin
    block_rdata = '0;
    if (!block_error) begin
      if (region_time) begin
        block_rdata = i_time_rdata;
      end else if (region_meas) begin
        block_rdata = meas_rdata;
      end else if (region_loop) begin
        block_rdata = loop_rdata;
      end else if (region_acq) begin
        block_rdata = acq_rdata;
      end else if (region_ffe) begin
        block_rdata = ffe_rdata;
      end else begin
        block_rdata = local_rdata;
      end
    end
  end

  // Register the read data and complete the read one cycle later
  assign read_complete = unit_access && !i_pwrite && block_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_held_r  <= 1'b0;
      read_error_r <= 1'b0;
      read_data_r  <= '0;
    end else begin
      read_held_r  <= read_complete;
      read_error_r <= read_complete && block_error;
      read_data_r  <= read_complete ? block_rdata : '0;
    end
  end

  assign o_pready  = access && (i_pwrite ? block_ready : read_held_r);
  assign o_pslverr = o_pready && (i_pwrite ? block_error : read_error_r);
  assign o_prdata  = read_data_r;

  // Event FIFO
  mrl_csr_event u_event (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_event_push  (i_event_push),
      .i_event_stamp (i_event_stamp),
      .i_event_merged(i_event_merged),
      .i_event_merge (i_event_merge),
      .i_write       (local_write),
      .i_read        (local_read),
      .i_addr        (address),
      .i_wdata       (i_pwdata),
      .o_known       (event_known),
      .o_read_only   (event_read_only),
      .o_rdata       (event_rdata),
      .o_store       (event_store),
      .o_overflow    (event_overflow),
      .o_level_hit   (event_level_hit)
  );

  // Channel command staging, issue and status
  mrl_csr_channel u_channel (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_write          (local_write),
      .i_addr           (address),
      .i_wdata          (i_pwdata),
      .o_known          (channel_known),
      .o_read_only      (channel_read_only),
      .o_command_refused(command_refused),
      .o_rdata          (channel_rdata),
      .o_cmd_valid      (o_cmd_valid),
      .o_cmd            (o_cmd),
      .i_cmd_busy       (i_cmd_busy),
      .i_ch_status      (i_ch_status),
      .i_code_lock      (i_code_lock),
      .i_carrier_lock   (i_carrier_lock),
      .i_ffe_ch_status  (i_ffe_ch_status),
      .i_init_busy      (loop_init_busy)
  );

  // Collect interrupt sources
  always_comb begin
    int_set = '0;
    int_set[INT_ACQ_DONE] = i_acq_done;
    int_set[INT_HANDOVER_DONE] = i_ffe_done;
    int_set[INT_HANDOVER_FAILED] = i_ffe_failed;
    int_set[INT_LOCK_LOST] = |i_lock_lost;
    int_set[INT_EPOCH_READY] = record_done;
    int_set[INT_MEAS_LEVEL] = meas_level_hit;
    int_set[INT_EVENT_LEVEL] = event_level_hit;
    int_set[INT_BIT_LEVEL] = bit_level_hit;
    int_set[INT_PPS] = i_pps_edge;
    int_set[INT_EVENT] = event_store;
    int_set[INT_EPOCH_DROPPED] = i_epoch_dropped;
    int_set[INT_EVENT_OVERFLOW] = event_overflow;
    int_set[INT_BIT_OVERFLOW] = i_bit_overflow;
    int_set[INT_LATE_START] = |i_late_start;
    int_set[INT_SAMPLE_OVERRUN] = i_overrun;
  end

  // Hold global, front end and channel flag registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_r <= '0;
      int_status_r <= '0;
      int_enable_r <= '0;
      fe_cfg_r <= '0;
      overrun_count_r <= '0;
      late_start_r <= '0;
      lock_lost_r <= '0;
    end else begin
      if (i_overrun) begin
        overrun_count_r <= overrun_count_r + 1'b1;
      end

      int_status_r <= (int_status_r & ~((local_write && address == ADDR_INT_STATUS) ?
          i_pwdata[INT_W-1:0] : '0) | int_set);
      late_start_r <= late_start_r & ~((local_write && address == ADDR_CH_LATE_START) ?
          i_pwdata[NUM_CHANNELS-1:0] : '0) | i_late_start;
      lock_lost_r <= lock_lost_r & ~((local_write && address == ADDR_CH_LOCK_LOST) ?
          i_pwdata[NUM_CHANNELS-1:0] : '0) | i_lock_lost;

      if (local_write) begin
        case (address)
          ADDR_SCRATCH: scratch_r <= i_pwdata;
          ADDR_INT_ENABLE: int_enable_r <= i_pwdata[INT_W-1:0];
          ADDR_FE_CONFIG: fe_cfg_r.format <= sample_format_e'(i_pwdata[0]);
          ADDR_FE_IF_STEP: fe_cfg_r.if_step <= i_pwdata;
          default: ;
        endcase
      end
    end
  end

  assign o_fe_cfg = fe_cfg_r;
  assign o_irq = i_rst_n && |(int_status_r & int_enable_r);

  // Read the local registers
  logic [31:0] own_rdata;

  always_comb begin
    case (address)
      ADDR_ID:               own_rdata = ID_VALUE;
      ADDR_VERSION:          own_rdata = VERSION_VALUE;
      ADDR_SCRATCH:          own_rdata = scratch_r;
      ADDR_INT_STATUS:       own_rdata = 32'(int_status_r);
      ADDR_INT_ENABLE:       own_rdata = 32'(int_enable_r);
      ADDR_INT_PENDING:      own_rdata = 32'(int_status_r & int_enable_r);
      ADDR_FE_CONFIG:        own_rdata = {31'h0, fe_cfg_r.format};
      ADDR_FE_IF_STEP:       own_rdata = fe_cfg_r.if_step;
      ADDR_FE_OVERRUN_COUNT: own_rdata = overrun_count_r;
      ADDR_CH_LATE_START:    own_rdata = 32'(late_start_r);
      ADDR_CH_LOCK_LOST:     own_rdata = 32'(lock_lost_r);
      default:               own_rdata = '0;
    endcase
  end

  assign local_rdata = own_rdata | event_rdata | channel_rdata;

  // Measurement FIFO
  mrl_csr_meas u_meas (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_epoch_index     (i_epoch_index),
      .i_epoch_stamp     (i_epoch_stamp),
      .i_epoch_sequence  (i_epoch_sequence),
      .i_epoch_drop_count(i_epoch_drop_count),
      .o_room            (o_meas_room),
      .i_latch_done      (i_latch_done),
      .o_latch_release   (o_latch_release),
      .o_latch_rd_channel(o_latch_rd_channel),
      .i_latch_rd_data   (i_latch_rd_data),
      .o_record_done     (record_done),
      .o_level_hit       (meas_level_hit),
      .i_reg_sel         (meas_sel),
      .i_reg_write       (i_pwrite),
      .i_reg_addr        (address),
      .i_reg_wdata       (i_pwdata),
      .o_reg_rdata       (meas_rdata),
      .o_reg_ready       (meas_ready),
      .o_reg_error       (meas_error)
  );

  // Send a TRACK start its init for the run it opens
  assign start_init_valid = o_cmd_valid && o_cmd.op == CMD_START && o_cmd.mode == MODE_TRACK;
  always_comb begin
    start_init.channel = o_cmd.channel;
    start_init.tag = i_ch_status[o_cmd.channel].tag + 1'b1;
    start_init.carrier_step = o_cmd.carrier_step;
    start_init.code_step = o_cmd.code_step;
  end

  // Loop region
  mrl_csr_loop u_loop (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_cfg             (o_loop_cfg),
      .o_stat_req        (o_stat_req),
      .i_stat            (i_stat),
      .o_bit_pop         (o_bit_pop),
      .o_bit_flush       (o_bit_flush),
      .i_bit_valid       (i_bit_valid),
      .i_bit             (i_bit),
      .i_bit_level       (i_bit_level),
      .i_bit_overflow    (i_bit_overflow),
      .i_ffe_init_valid  (i_ffe_init_valid),
      .i_ffe_init        (i_ffe_init),
      .o_init_valid      (o_init_valid),
      .o_init            (o_init),
      .i_ch_status       (i_ch_status),
      .i_cmd_busy        (i_cmd_busy),
      .i_start_init_valid(start_init_valid),
      .i_start_init      (start_init),
      .o_init_busy       (loop_init_busy),
      .o_level_hit       (bit_level_hit),
      .i_reg_setup       (i_psel && !i_penable && i_rst_n),
      .i_setup_addr      ({i_paddr[11:2], 2'b00}),
      .i_reg_sel         (loop_sel),
      .i_reg_write       (i_pwrite),
      .i_reg_addr        (address),
      .i_reg_wdata       (i_pwdata),
      .o_reg_rdata       (loop_rdata),
      .o_reg_ready       (loop_ready),
      .o_reg_error       (loop_error)
  );

  // Acquisition region
  mrl_csr_acq u_acq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_cfg       (o_acq_cfg),
      .o_start     (o_acq_start),
      .o_abort     (o_acq_abort),
      .i_busy      (i_acq_busy),
      .i_status    (i_acq_status),
      .o_result_prn(o_result_prn),
      .i_result    (i_result),
      .i_reg_sel   (acq_sel),
      .i_reg_write (i_pwrite),
      .i_reg_addr  (address),
      .i_reg_wdata (i_pwdata),
      .o_reg_rdata (acq_rdata),
      .o_reg_ready (acq_ready),
      .o_reg_error (acq_error)
  );

  // Handover region
  mrl_csr_ffe u_ffe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_cfg         (o_ffe_cfg),
      .o_request     (o_ffe_request),
      .i_refusal     (i_ffe_refusal),
      .i_result_fresh(i_ffe_result_fresh),
      .i_status      (i_ffe_status),
      .i_ch_status   (i_ffe_ch_status),
      .i_reg_sel     (ffe_sel),
      .i_reg_write   (i_pwrite),
      .i_reg_addr    (address),
      .i_reg_wdata   (i_pwdata),
      .o_reg_rdata   (ffe_rdata),
      .o_reg_ready   (ffe_ready),
      .o_reg_error   (ffe_error)
  );

`ifndef SYNTHESIS
  // APB4 protocol
  property p_enable_after_setup;
    @(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> i_psel && i_penable;
  endproperty
  assume property (p_enable_after_setup);

  property p_stable_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) i_psel && i_penable && !o_pready |=> $stable(
        i_paddr
    ) && $stable(
        i_pwrite
    ) && $stable(
        i_pwdata
    );
  endproperty
  assume property (p_stable_in_access);

  property p_error_with_ready;
    @(posedge i_clk) o_pslverr |-> o_pready;
  endproperty
  assert property (p_error_with_ready);

  property p_ready_in_access;
    @(posedge i_clk) o_pready |-> i_psel && i_penable && i_rst_n;
  endproperty
  assert property (p_ready_in_access);

  property p_write_wait;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_psel && i_penable && i_pwrite && !o_pready ##1 !o_pready |=> o_pready;
  endproperty
  assert property (p_write_wait);

  property p_read_after_block;
    @(posedge i_clk) disable iff (!i_rst_n) read_complete |=> o_pready && !read_complete;
  endproperty
  assert property (p_read_after_block);

  property p_read_data_held;
    @(posedge i_clk) disable iff (!i_rst_n) read_held_r |-> i_psel && i_penable && !i_pwrite;
  endproperty
  assert property (p_read_data_held);

  // Interrupt rule
  property p_irq_off_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_irq && !o_pready;
  endproperty
  assert property (p_irq_off_in_reset);
`endif

  wire unused_ok = &{1'b0, i_pprot};

endmodule
