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
  localparam int EVENT_DEPTH = 8;
  localparam int EVENT_PTR_W = 4;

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
  localparam logic [11:0] ADDR_EVENT_POP = 12'h180;
  localparam logic [11:0] ADDR_EVENT_STAMP_LO = 12'h184;
  localparam logic [11:0] ADDR_EVENT_STAMP_HI = 12'h188;
  localparam logic [11:0] ADDR_EVENT_LEVEL = 12'h18C;
  localparam logic [11:0] ADDR_EVENT_CONTROL = 12'h190;
  localparam logic [11:0] ADDR_EVENT_MERGED = 12'h194;
  localparam logic [11:0] ADDR_EVENT_DROPPED = 12'h198;
  localparam logic [11:0] ADDR_CMD_SEED = 12'h200;
  localparam logic [11:0] ADDR_CMD_START_LO = 12'h204;
  localparam logic [11:0] ADDR_CMD_START_HI = 12'h208;
  localparam logic [11:0] ADDR_CMD_CODE_PHASE = 12'h20C;
  localparam logic [11:0] ADDR_CMD_CODE_STEP = 12'h210;
  localparam logic [11:0] ADDR_CMD_CARRIER_STEP = 12'h214;
  localparam logic [11:0] ADDR_CMD_CARRIER_PHASE = 12'h218;
  localparam logic [11:0] ADDR_CMD_CONFIG = 12'h21C;
  localparam logic [11:0] ADDR_CMD_ISSUE = 12'h220;
  localparam logic [11:0] ADDR_CH_BUSY = 12'h224;
  localparam logic [11:0] ADDR_CH_LATE_START = 12'h228;
  localparam logic [11:0] ADDR_CH_LOCK_LOST = 12'h22C;
  localparam logic [11:0] ADDR_CH_STATUS_FIRST = 12'h240;
  localparam logic [11:0] ADDR_CH_STATUS_LAST = 12'h27C;

  // Access decode
  logic                             access;
  logic                             unit_access;
  logic          [            11:0] address;
  logic          [            11:0] address_r;
  logic                             bad_strobe;
  logic                             region_time;
  logic                             region_meas;
  logic                             region_loop;
  logic                             region_acq;
  logic                             region_ffe;
  logic                             region_local;
  logic                             local_known;
  logic                             local_read_only;
  logic                             local_refused;
  logic                             local_write;
  logic                             local_read;
  logic          [            31:0] local_rdata;
  logic                             meas_sel;
  logic                             loop_sel;
  logic                             acq_sel;
  logic                             ffe_sel;
  logic          [            31:0] meas_rdata;
  logic                             meas_ready;
  logic                             meas_error;
  logic          [            31:0] loop_rdata;
  logic                             loop_ready;
  logic                             loop_error;
  logic          [            31:0] acq_rdata;
  logic                             acq_ready;
  logic                             acq_error;
  logic          [            31:0] ffe_rdata;
  logic                             ffe_ready;
  logic                             ffe_error;
  logic                             block_ready;
  logic                             block_error;
  logic          [            31:0] block_rdata;
  logic                             read_complete;
  logic                             read_held_r;
  logic                             read_error_r;
  logic          [            31:0] read_data_r;

  // Global and front end state
  logic          [            31:0] scratch_r;
  logic          [       INT_W-1:0] int_status_r;
  logic          [       INT_W-1:0] int_enable_r;
  logic          [       INT_W-1:0] int_set;
  fe_cfg_t                          fe_cfg_r;
  logic          [            31:0] overrun_count_r;

  // Channel staging
  logic          [   G2_SEED_W-1:0] cmd_seed_r;
  sample_index_t                    cmd_start_r;
  logic          [       NCO_W-1:0] cmd_code_phase_r;
  logic          [       NCO_W-1:0] cmd_code_step_r;
  logic          [       NCO_W-1:0] cmd_carrier_step_r;
  logic          [       NCO_W-1:0] cmd_carrier_phase_r;
  logic          [             9:0] cmd_config_r;
  logic          [NUM_CHANNELS-1:0] late_start_r;
  logic          [NUM_CHANNELS-1:0] lock_lost_r;
  channel_t                         issue_channel;
  logic          [             2:0] issue_op;
  logic                             issue_refused;
  logic                             start_init_valid;
  loop_init_t                       start_init;
  logic                             loop_init_busy;
  channel_t                         status_channel;
  logic          [            31:0] status_word;

  // Event FIFO
  cycle_t                           event_stamp_mem_r   [EVENT_DEPTH];
  logic          [             7:0] event_merged_mem_r  [EVENT_DEPTH];
  logic          [ EVENT_PTR_W-1:0] event_write_ptr_r;
  logic          [ EVENT_PTR_W-1:0] event_read_ptr_r;
  cycle_t                           event_stamp_r;
  logic          [            31:0] event_stamp_hold_r;
  logic          [             3:0] event_threshold_r;
  logic          [            31:0] event_merge_count_r;
  logic          [            31:0] event_drop_count_r;
  logic          [ EVENT_PTR_W-1:0] event_level;
  logic                             event_full;
  logic                             event_store;
  logic                             event_pop;
  logic                             meas_level_hit;
  logic                             bit_level_hit;
  logic                             record_done;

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

  // Classify the local registers
  always_comb begin
    local_known = 1'b1;
    local_read_only = 1'b0;
    if (address >= ADDR_CH_STATUS_FIRST && address <= ADDR_CH_STATUS_LAST) begin
      local_read_only = 1'b1;
    end else begin
      case (address)
        ADDR_ID, ADDR_VERSION, ADDR_INT_PENDING, ADDR_FE_OVERRUN_COUNT, ADDR_EVENT_POP,
            ADDR_EVENT_STAMP_LO, ADDR_EVENT_STAMP_HI, ADDR_EVENT_LEVEL, ADDR_EVENT_MERGED,
            ADDR_EVENT_DROPPED, ADDR_CH_BUSY:
        local_read_only = 1'b1;
        ADDR_SCRATCH, ADDR_INT_STATUS, ADDR_INT_ENABLE, ADDR_FE_CONFIG, ADDR_FE_IF_STEP,
            ADDR_EVENT_CONTROL, ADDR_CMD_SEED, ADDR_CMD_START_LO, ADDR_CMD_START_HI,
            ADDR_CMD_CODE_PHASE, ADDR_CMD_CODE_STEP, ADDR_CMD_CARRIER_STEP, ADDR_CMD_CARRIER_PHASE,
            ADDR_CMD_CONFIG, ADDR_CMD_ISSUE, ADDR_CH_LATE_START, ADDR_CH_LOCK_LOST:
        ;
        default: local_known = 1'b0;
      endcase
    end
  end

  // Judge a channel command
  assign issue_channel = channel_t'(i_pwdata[3:0]);
  assign issue_op = i_pwdata[10:8];
  always_comb begin
    issue_refused = 1'b0;
    if (issue_op == CMD_NONE || issue_op > CMD_SPACING) begin
      issue_refused = 1'b1;
    end else if (issue_op != CMD_IDLE && i_cmd_busy[issue_channel]) begin
      issue_refused = 1'b1;
    end else if (issue_op == CMD_START && i_ch_status[issue_channel].mode != MODE_IDLE) begin
      issue_refused = 1'b1;
    end else if (issue_op != CMD_IDLE && i_ffe_ch_status[issue_channel].state != FFE_IDLE) begin
      issue_refused = 1'b1;
    end else if (issue_op == CMD_START && loop_init_busy) begin
      issue_refused = 1'b1;
    end
  end

  assign local_refused = !local_known || bad_strobe || (i_pwrite && local_read_only) ||
      (i_pwrite && address == ADDR_CMD_ISSUE && issue_refused);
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

  assign o_pready = access && (i_pwrite ? block_ready : read_held_r);
  assign o_pslverr = o_pready && (i_pwrite ? block_error : read_error_r);
  assign o_prdata = read_data_r;

  // Send the channel command
  assign o_cmd_valid = local_write && address == ADDR_CMD_ISSUE;
  always_comb begin
    o_cmd.op = ch_cmd_op_e'(issue_op);
    o_cmd.channel = issue_channel;
    o_cmd.tag_valid = 1'b0;
    o_cmd.tag = '0;
    o_cmd.mode = ch_mode_e'(cmd_config_r[1:0]);
    o_cmd.g2_seed = cmd_seed_r;
    o_cmd.start_index = cmd_start_r;
    o_cmd.code_phase = cmd_code_phase_r;
    o_cmd.code_step = cmd_code_step_r;
    o_cmd.carrier_step = cmd_carrier_step_r;
    o_cmd.carrier_phase = cmd_carrier_phase_r;
    o_cmd.spacing = spacing_e'(cmd_config_r[5:4]);
    o_cmd.profile = cmd_config_r[9:8];
  end

  // Collect interrupt sources
  assign event_level = event_write_ptr_r - event_read_ptr_r;
  assign event_full  = event_level == EVENT_PTR_W'(EVENT_DEPTH);
  assign event_store = i_event_push && !event_full;

  always_comb begin
    int_set = '0;
    int_set[INT_ACQ_DONE] = i_acq_done;
    int_set[INT_HANDOVER_DONE] = i_ffe_done;
    int_set[INT_HANDOVER_FAILED] = i_ffe_failed;
    int_set[INT_LOCK_LOST] = |i_lock_lost;
    int_set[INT_EPOCH_READY] = record_done;
    int_set[INT_MEAS_LEVEL] = meas_level_hit;
    int_set[INT_EVENT_LEVEL] = event_threshold_r != '0 && event_level >= event_threshold_r;
    int_set[INT_BIT_LEVEL] = bit_level_hit;
    int_set[INT_PPS] = i_pps_edge;
    int_set[INT_EVENT] = event_store;
    int_set[INT_EPOCH_DROPPED] = i_epoch_dropped;
    int_set[INT_EVENT_OVERFLOW] = i_event_push && event_full;
    int_set[INT_BIT_OVERFLOW] = i_bit_overflow;
    int_set[INT_LATE_START] = |i_late_start;
    int_set[INT_SAMPLE_OVERRUN] = i_overrun;
  end

  // Hold global, front end and channel registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_r <= '0;
      int_status_r <= '0;
      int_enable_r <= '0;
      fe_cfg_r <= '0;
      overrun_count_r <= '0;
      cmd_seed_r <= '0;
      cmd_start_r <= '0;
      cmd_code_phase_r <= '0;
      cmd_code_step_r <= CODE_STEP_NOMINAL;
      cmd_carrier_step_r <= '0;
      cmd_carrier_phase_r <= '0;
      cmd_config_r <= '0;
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
          ADDR_CMD_SEED: cmd_seed_r <= i_pwdata[G2_SEED_W-1:0];
          ADDR_CMD_START_LO: cmd_start_r[31:0] <= i_pwdata;
          ADDR_CMD_START_HI: cmd_start_r[63:32] <= i_pwdata;
          ADDR_CMD_CODE_PHASE: cmd_code_phase_r <= i_pwdata;
          ADDR_CMD_CODE_STEP: cmd_code_step_r <= i_pwdata;
          ADDR_CMD_CARRIER_STEP: cmd_carrier_step_r <= i_pwdata;
          ADDR_CMD_CARRIER_PHASE: cmd_carrier_phase_r <= i_pwdata;
          ADDR_CMD_CONFIG:
          cmd_config_r <= {i_pwdata[9:8], 2'b00, i_pwdata[5:4], 2'b00, i_pwdata[1:0]};
          default: ;
        endcase
      end
    end
  end

  assign o_fe_cfg = fe_cfg_r;
  assign o_irq = i_rst_n && |(int_status_r & int_enable_r);

  // Run the event FIFO
  assign event_pop = local_read && address == ADDR_EVENT_POP && event_level != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_write_ptr_r <= '0;
      event_read_ptr_r <= '0;
      event_stamp_r <= '0;
      event_stamp_hold_r <= '0;
      event_threshold_r <= '0;
      event_merge_count_r <= '0;
      event_drop_count_r <= '0;
    end else begin
      if (event_store) begin
        event_write_ptr_r <= event_write_ptr_r + 1'b1;
      end
      if (i_event_merge) begin
        event_merge_count_r <= event_merge_count_r + 1'b1;
      end
      if (i_event_push && event_full) begin
        event_drop_count_r <= event_drop_count_r + 1'b1;
      end

      if (event_pop) begin
        event_read_ptr_r <= event_read_ptr_r + 1'b1;
        event_stamp_r <= event_stamp_mem_r[event_read_ptr_r[EVENT_PTR_W-2:0]];
      end
      if (local_read && address == ADDR_EVENT_STAMP_LO) begin
        event_stamp_hold_r <= event_stamp_r[63:32];
      end

      if (local_write && address == ADDR_EVENT_CONTROL) begin
        event_threshold_r <= i_pwdata[3:0];
        if (i_pwdata[8]) begin
          event_read_ptr_r <= event_write_ptr_r;
        end
      end
    end
  end

  // Store event entries without reset, the pointers guard them
  always_ff @(posedge i_clk) begin
    if (event_store) begin
      event_stamp_mem_r[event_write_ptr_r[EVENT_PTR_W-2:0]]  <= i_event_stamp;
      event_merged_mem_r[event_write_ptr_r[EVENT_PTR_W-2:0]] <= i_event_merged;
    end
  end

  // Assemble channel status
  assign status_channel = channel_t'(address[5:2]);
  assign status_word = {
    4'h0,
    i_ch_status[status_channel].tag,
    5'h0,
    i_cmd_busy[status_channel],
    i_carrier_lock[status_channel],
    i_code_lock[status_channel],
    i_ch_status[status_channel].spacing,
    i_ch_status[status_channel].profile,
    1'b0,
    i_ch_status[status_channel].bit_synced,
    i_ch_status[status_channel].mode
  };

  // Read the local registers
  always_comb begin
    local_rdata = '0;
    if (address >= ADDR_CH_STATUS_FIRST && address <= ADDR_CH_STATUS_LAST) begin
      local_rdata = status_word;
    end else begin
      case (address)
        ADDR_ID:                local_rdata = ID_VALUE;
        ADDR_VERSION:           local_rdata = VERSION_VALUE;
        ADDR_SCRATCH:           local_rdata = scratch_r;
        ADDR_INT_STATUS:        local_rdata = 32'(int_status_r);
        ADDR_INT_ENABLE:        local_rdata = 32'(int_enable_r);
        ADDR_INT_PENDING:       local_rdata = 32'(int_status_r & int_enable_r);
        ADDR_FE_CONFIG:         local_rdata = {31'h0, fe_cfg_r.format};
        ADDR_FE_IF_STEP:        local_rdata = fe_cfg_r.if_step;
        ADDR_FE_OVERRUN_COUNT:  local_rdata = overrun_count_r;
        ADDR_EVENT_POP: begin
          if (event_level != '0) begin
            local_rdata = {1'b1, 23'h0, event_merged_mem_r[event_read_ptr_r[EVENT_PTR_W-2:0]]};
          end
        end
        ADDR_EVENT_STAMP_LO:    local_rdata = event_stamp_r[31:0];
        ADDR_EVENT_STAMP_HI:    local_rdata = event_stamp_hold_r;
        ADDR_EVENT_LEVEL:       local_rdata = 32'(event_level);
        ADDR_EVENT_CONTROL:     local_rdata = {28'h0, event_threshold_r};
        ADDR_EVENT_MERGED:      local_rdata = event_merge_count_r;
        ADDR_EVENT_DROPPED:     local_rdata = event_drop_count_r;
        ADDR_CMD_SEED:          local_rdata = {22'h0, cmd_seed_r};
        ADDR_CMD_START_LO:      local_rdata = cmd_start_r[31:0];
        ADDR_CMD_START_HI:      local_rdata = cmd_start_r[63:32];
        ADDR_CMD_CODE_PHASE:    local_rdata = cmd_code_phase_r;
        ADDR_CMD_CODE_STEP:     local_rdata = cmd_code_step_r;
        ADDR_CMD_CARRIER_STEP:  local_rdata = cmd_carrier_step_r;
        ADDR_CMD_CARRIER_PHASE: local_rdata = cmd_carrier_phase_r;
        ADDR_CMD_CONFIG:        local_rdata = {22'h0, cmd_config_r};
        ADDR_CH_BUSY:           local_rdata = 32'(i_cmd_busy);
        ADDR_CH_LATE_START:     local_rdata = 32'(late_start_r);
        ADDR_CH_LOCK_LOST:      local_rdata = 32'(lock_lost_r);
        default:                local_rdata = '0;
      endcase
    end
  end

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
    start_init.channel = issue_channel;
    start_init.tag = i_ch_status[issue_channel].tag + 1'b1;
    start_init.carrier_step = cmd_carrier_step_r;
    start_init.code_step = cmd_code_step_r;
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

  // Event FIFO and command rules
  property p_event_level;
    @(posedge i_clk) disable iff (!i_rst_n) event_level <= EVENT_PTR_W'(EVENT_DEPTH);
  endproperty
  assert property (p_event_level);

  property p_command_slot_free;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && o_cmd.op != CMD_IDLE |-> !i_cmd_busy[o_cmd.channel];
  endproperty
  assert property (p_command_slot_free);

  property p_irq_off_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_irq && !o_pready;
  endproperty
  assert property (p_irq_off_in_reset);
`endif

  wire unused_ok = &{1'b0, i_pprot};

endmodule
