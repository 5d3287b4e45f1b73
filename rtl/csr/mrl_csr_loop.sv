// Loop register region

module mrl_csr_loop
  import mrl_pkg::*;
  import mrl_loop_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // loop engine
    output loop_cfg_t                         o_cfg,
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
    input  ch_status_t     [NUM_CHANNELS-1:0] i_ch_status,
    input  logic           [NUM_CHANNELS-1:0] i_cmd_busy,
    input  logic                              i_start_init_valid,
    input  loop_init_t                        i_start_init,
    output logic                              o_init_busy,
    output logic                              o_level_hit,
    // register port, 0x400 to 0x7FF
    input  logic                              i_reg_setup,
    input  logic           [            11:0] i_setup_addr,
    input  logic                              i_reg_sel,
    input  logic                              i_reg_write,
    input  logic           [            11:0] i_reg_addr,
    input  logic           [            31:0] i_reg_wdata,
    output logic           [            31:0] o_reg_rdata,
    output logic                              o_reg_ready,
    output logic                              o_reg_error
);

  localparam logic [9:0] ADDR_PROFILE_COMMIT = 10'h080;
  localparam logic [9:0] ADDR_LOCK_CONFIG = 10'h084;
  localparam logic [9:0] ADDR_CN0_CONFIG = 10'h088;
  localparam logic [9:0] ADDR_BITSYNC_CONFIG = 10'h08C;
  localparam logic [9:0] ADDR_BIT_FIFO_CONFIG = 10'h090;
  localparam logic [9:0] ADDR_BIT_FIFO_POP = 10'h094;
  localparam logic [9:0] ADDR_BIT_FIFO_INDEX_LO = 10'h098;
  localparam logic [9:0] ADDR_BIT_FIFO_INDEX_HI = 10'h09C;
  localparam logic [9:0] ADDR_BIT_FIFO_STATUS = 10'h0A0;
  localparam logic [9:0] ADDR_BIT_FIFO_DROPPED = 10'h0A4;
  localparam logic [9:0] ADDR_BIT_FIFO_FLUSH = 10'h0A8;
  localparam logic [9:0] ADDR_INIT_CARRIER_STEP = 10'h0AC;
  localparam logic [9:0] ADDR_INIT_CODE_STEP = 10'h0B0;
  localparam logic [9:0] ADDR_INIT_COMMIT = 10'h0B4;
  localparam logic [9:0] ADDR_LOSE_CONFIG = 10'h0C0;

  // Lock detectors at reset declare at 35 dB-Hz and lose at 29 dB-Hz with 1 ms dumps. The values
  // come from scripts/lock_thresholds.py, which make lint runs against the register header.
  localparam logic [WINDOW_W-1:0] LOCK_WINDOW_RESET = WINDOW_W'(20);
  localparam logic signed [THRESHOLD_W-1:0] LOCK_THRESHOLD_RESET = THRESHOLD_W'(22844);
  localparam logic signed [THRESHOLD_W-1:0] LOCK_LOSE_RESET = THRESHOLD_W'(10157);
  localparam logic [WINDOW_W-1:0] CN0_WINDOW_RESET = WINDOW_W'(20);
  localparam logic [THRESHOLD_W-1:0] CN0_THRESHOLD_RESET = THRESHOLD_W'(56962);
  localparam logic [THRESHOLD_W-1:0] CN0_LOSE_RESET = THRESHOLD_W'(48364);

  loop_profile_t [    NUM_PROFILES-1:0] shadow_r;
  loop_profile_t [    NUM_PROFILES-1:0] profile_r;
  logic          [        WINDOW_W-1:0] lock_window_r;
  logic signed   [     THRESHOLD_W-1:0] lock_threshold_r;
  logic signed   [     THRESHOLD_W-1:0] lock_lose_r;
  logic          [        WINDOW_W-1:0] cn0_window_r;
  logic          [     THRESHOLD_W-1:0] cn0_threshold_r;
  logic          [     THRESHOLD_W-1:0] cn0_lose_r;
  logic          [     BIN_COUNT_W-1:0] bitsync_threshold_r;
  logic          [     BIN_COUNT_W-1:0] bitsync_margin_r;
  logic          [BIT_FIFO_LEVEL_W-1:0] bit_level_r;
  sample_index_t                        bit_index_r;
  logic          [                31:0] bit_index_hold_r;
  logic          [                15:0] bit_dropped_r;
  logic signed   [           NCO_W-1:0] init_carrier_r;
  logic          [           NCO_W-1:0] init_code_r;
  logic                                 init_pending_r;
  loop_init_t                           init_queued_r;
  logic                                 init_commit;

  logic          [                 9:0] offset;
  logic                                 in_profiles;
  logic                                 in_status;
  logic          [                 1:0] profile_index;
  logic          [                 2:0] profile_word;
  logic                                 known;
  logic                                 read_only;
  logic                                 refused;
  logic                                 reg_write;
  logic                                 reg_read;
  logic          [                 9:0] setup_offset;
  logic                                 setup_in_status;
  logic          [                31:0] profile_rdata;

  // Split the region offset
  assign offset = i_reg_addr[9:0];
  assign in_profiles = offset < 10'h080;
  assign in_status = offset >= 10'h100 && offset < 10'h300;
  assign profile_index = offset[6:5];
  assign profile_word = offset[4:2];

  // Start a status read in the setup phase, so the word is ready in the access phase
  // The setup address comes straight from the bus, because the access address is registered.
  assign setup_offset = i_setup_addr[9:0];
  assign setup_in_status = setup_offset >= 10'h100 && setup_offset < 10'h300;
  assign o_stat_req.valid = i_reg_setup && !i_reg_write && i_setup_addr[11:10] == 2'b01 && setup_in_status;
  assign o_stat_req.channel = channel_t'(setup_offset[9:5] - 5'd8);
  assign o_stat_req.item = loop_stat_item_e'(setup_offset[4:2]);

  always_comb begin
    known = 1'b1;
    read_only = 1'b0;
    if (i_reg_addr[11:10] != 2'b01) begin
      known = 1'b0;
    end else if (in_profiles) begin
      known = 1'b1;
    end else if (in_status && loop_stat_item_e'(offset[4:2]) == STAT_RESERVED) begin
      known = 1'b0;
    end else if (in_status) begin
      read_only = 1'b1;
    end else begin
      case (offset)
        ADDR_PROFILE_COMMIT, ADDR_BIT_FIFO_FLUSH, ADDR_INIT_COMMIT, ADDR_LOCK_CONFIG, ADDR_CN0_CONFIG, ADDR_BITSYNC_CONFIG, ADDR_BIT_FIFO_CONFIG,
            ADDR_BIT_FIFO_DROPPED, ADDR_INIT_CARRIER_STEP, ADDR_INIT_CODE_STEP, ADDR_LOSE_CONFIG:
        ;
        ADDR_BIT_FIFO_POP, ADDR_BIT_FIFO_INDEX_LO, ADDR_BIT_FIFO_INDEX_HI, ADDR_BIT_FIFO_STATUS:
        read_only = 1'b1;
        default: known = 1'b0;
      endcase
    end
  end

  assign refused = !known || (i_reg_write && read_only) ||
      (i_reg_write && offset == ADDR_INIT_COMMIT &&
       (init_pending_r || i_cmd_busy[channel_t'(i_reg_wdata[3:0])]));
  assign o_reg_ready = i_reg_sel;
  assign o_reg_error = i_reg_sel && refused;
  assign reg_write = i_reg_sel && i_reg_write && !refused;
  assign reg_read = i_reg_sel && !i_reg_write && !refused;

  // Pulse the engine controls
  assign o_bit_pop = reg_read && offset == ADDR_BIT_FIFO_POP;
  assign o_bit_flush = reg_write && offset == ADDR_BIT_FIFO_FLUSH && i_reg_wdata[0];
  assign init_commit = reg_write && offset == ADDR_INIT_COMMIT;

  // Queue a firmware init for one cycle, the handover unit has the port first
  // A TRACK start carries its own init tagged for the run it opens. INIT_COMMIT is refused while
  // the channel has a command in flight, so its tag is always the current run's.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_pending_r <= 1'b0;
      init_queued_r  <= '0;
    end else begin
      if (init_commit) begin
        init_pending_r <= 1'b1;
        init_queued_r.channel <= channel_t'(i_reg_wdata[3:0]);
        init_queued_r.tag <= i_ch_status[channel_t'(i_reg_wdata[3:0])].tag;
        init_queued_r.carrier_step <= init_carrier_r;
        init_queued_r.code_step <= init_code_r;
      end else if (i_start_init_valid) begin
        init_pending_r <= 1'b1;
        init_queued_r  <= i_start_init;
      end else if (!i_ffe_init_valid) begin
        init_pending_r <= 1'b0;
      end
    end
  end

  assign o_init_valid = i_ffe_init_valid || init_pending_r;
  assign o_init_busy = init_pending_r;
  assign o_init = i_ffe_init_valid ? i_ffe_init : init_queued_r;

  // Hold the settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PROFILES; p++) begin
        shadow_r[p] <= '0;
        shadow_r[p].dump_ms <= DUMP_MS_W'(1);
        profile_r[p] <= '0;
        profile_r[p].dump_ms <= DUMP_MS_W'(1);
      end
      lock_window_r <= LOCK_WINDOW_RESET;
      lock_threshold_r <= LOCK_THRESHOLD_RESET;
      lock_lose_r <= LOCK_LOSE_RESET;
      cn0_window_r <= CN0_WINDOW_RESET;
      cn0_threshold_r <= CN0_THRESHOLD_RESET;
      cn0_lose_r <= CN0_LOSE_RESET;
      bitsync_threshold_r <= '0;
      bitsync_margin_r <= '0;
      bit_level_r <= '0;
      bit_index_r <= '0;
      bit_index_hold_r <= '0;
      bit_dropped_r <= '0;
      init_carrier_r <= '0;
      init_code_r <= '0;
    end else begin
      if (i_bit_overflow && bit_dropped_r != '1) begin
        bit_dropped_r <= bit_dropped_r + 1'b1;
      end

      if (reg_read && offset == ADDR_BIT_FIFO_POP && i_bit_valid) begin
        bit_index_r <= i_bit.end_index;
      end
      if (reg_read && offset == ADDR_BIT_FIFO_INDEX_LO) begin
        bit_index_hold_r <= bit_index_r[63:32];
      end

      if (reg_write && in_profiles) begin
        case (profile_word)
          3'd0: begin
            shadow_r[profile_index].pll_order <= i_reg_wdata[1:0];
            shadow_r[profile_index].fll_order <= i_reg_wdata[5:4];
            shadow_r[profile_index].dll_order <= i_reg_wdata[9:8];
            shadow_r[profile_index].dump_ms   <= i_reg_wdata[20:16];
          end
          3'd1: shadow_r[profile_index].pll_c0 <= {i_reg_wdata[20:16], i_reg_wdata[15:0]};
          3'd2: shadow_r[profile_index].pll_c1 <= {i_reg_wdata[20:16], i_reg_wdata[15:0]};
          3'd3: shadow_r[profile_index].pll_c2 <= {i_reg_wdata[20:16], i_reg_wdata[15:0]};
          3'd4: shadow_r[profile_index].fll_c1 <= {i_reg_wdata[20:16], i_reg_wdata[15:0]};
          3'd5: shadow_r[profile_index].fll_c2 <= {i_reg_wdata[20:16], i_reg_wdata[15:0]};
          3'd6: shadow_r[profile_index].dll_c0 <= {i_reg_wdata[20:16], i_reg_wdata[15:0]};
          default: shadow_r[profile_index].dll_c1 <= {i_reg_wdata[20:16], i_reg_wdata[15:0]};
        endcase
      end else if (reg_write) begin
        case (offset)
          ADDR_PROFILE_COMMIT: begin
            if (i_reg_wdata[0]) begin
              profile_r <= shadow_r;
            end
          end
          ADDR_LOCK_CONFIG: begin
            lock_window_r <= i_reg_wdata[7:0];
            lock_threshold_r <= i_reg_wdata[31:16];
          end
          ADDR_CN0_CONFIG: begin
            cn0_window_r <= i_reg_wdata[7:0];
            cn0_threshold_r <= i_reg_wdata[31:16];
          end
          ADDR_LOSE_CONFIG: begin
            lock_lose_r <= i_reg_wdata[15:0];
            cn0_lose_r  <= i_reg_wdata[31:16];
          end
          ADDR_BITSYNC_CONFIG: begin
            bitsync_threshold_r <= i_reg_wdata[7:0];
            bitsync_margin_r <= i_reg_wdata[15:8];
          end
          ADDR_BIT_FIFO_CONFIG:   bit_level_r <= i_reg_wdata[7:0];
          ADDR_BIT_FIFO_DROPPED:  bit_dropped_r <= 16'(i_bit_overflow);
          ADDR_INIT_CARRIER_STEP: init_carrier_r <= i_reg_wdata;
          ADDR_INIT_CODE_STEP:    init_code_r <= i_reg_wdata;
          default: ;
        endcase
      end
    end
  end

  always_comb begin
    o_cfg.profile = profile_r;
    o_cfg.lock_window = lock_window_r;
    o_cfg.lock_threshold = lock_threshold_r;
    o_cfg.lock_lose = lock_lose_r;
    o_cfg.cn0_window = cn0_window_r;
    o_cfg.cn0_threshold = cn0_threshold_r;
    o_cfg.cn0_lose = cn0_lose_r;
    o_cfg.bitsync_threshold = bitsync_threshold_r;
    o_cfg.bitsync_margin = bitsync_margin_r;
    o_cfg.bit_fifo_level = bit_level_r;
  end

  assign o_level_hit = bit_level_r != '0 && i_bit_level >= bit_level_r;

  // Read a profile shadow word
  always_comb begin
    case (profile_word)
      3'd0: begin
        profile_rdata = {
          11'h0,
          shadow_r[profile_index].dump_ms,
          6'h0,
          shadow_r[profile_index].dll_order,
          2'h0,
          shadow_r[profile_index].fll_order,
          2'h0,
          shadow_r[profile_index].pll_order
        };
      end
      3'd1:    profile_rdata = {11'h0, shadow_r[profile_index].pll_c0};
      3'd2:    profile_rdata = {11'h0, shadow_r[profile_index].pll_c1};
      3'd3:    profile_rdata = {11'h0, shadow_r[profile_index].pll_c2};
      3'd4:    profile_rdata = {11'h0, shadow_r[profile_index].fll_c1};
      3'd5:    profile_rdata = {11'h0, shadow_r[profile_index].fll_c2};
      3'd6:    profile_rdata = {11'h0, shadow_r[profile_index].dll_c0};
      default: profile_rdata = {11'h0, shadow_r[profile_index].dll_c1};
    endcase
  end

  // Return read data
  always_comb begin
    o_reg_rdata = '0;
    if (reg_read) begin
      if (in_profiles) begin
        o_reg_rdata = profile_rdata;
      end else if (in_status) begin
        o_reg_rdata = i_stat;
      end else begin
        case (offset)
          ADDR_LOCK_CONFIG:       o_reg_rdata = {lock_threshold_r, 8'h0, lock_window_r};
          ADDR_CN0_CONFIG:        o_reg_rdata = {cn0_threshold_r, 8'h0, cn0_window_r};
          ADDR_LOSE_CONFIG:       o_reg_rdata = {cn0_lose_r, lock_lose_r};
          ADDR_BITSYNC_CONFIG:    o_reg_rdata = {16'h0, bitsync_margin_r, bitsync_threshold_r};
          ADDR_BIT_FIFO_CONFIG:   o_reg_rdata = {24'h0, bit_level_r};
          ADDR_BIT_FIFO_POP: begin
            o_reg_rdata = {i_bit_valid, 11'h0, i_bit.channel, 15'h0, i_bit.sign};
            if (!i_bit_valid) begin
              o_reg_rdata = '0;
            end
          end
          ADDR_BIT_FIFO_INDEX_LO: o_reg_rdata = bit_index_r[31:0];
          ADDR_BIT_FIFO_INDEX_HI: o_reg_rdata = bit_index_hold_r;
          ADDR_BIT_FIFO_STATUS:   o_reg_rdata = {24'h0, i_bit_level};
          ADDR_BIT_FIFO_DROPPED:  o_reg_rdata = {16'h0, bit_dropped_r};
          ADDR_INIT_CARRIER_STEP: o_reg_rdata = init_carrier_r;
          ADDR_INIT_CODE_STEP:    o_reg_rdata = init_code_r;
          default:                o_reg_rdata = '0;
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  // Register port invariants
  property p_pop_single;
    @(posedge i_clk) disable iff (!i_rst_n) o_bit_pop |-> !o_bit_flush && !init_commit;
  endproperty
  assert property (p_pop_single);

  property p_one_init_source;
    @(posedge i_clk) disable iff (!i_rst_n) !(init_commit && i_start_init_valid);
  endproperty
  assert property (p_one_init_source);

  property p_queue_not_lost;
    @(posedge i_clk) disable iff (!i_rst_n) init_pending_r |-> !init_commit && !i_start_init_valid;
  endproperty
  assert property (p_queue_not_lost);

  property p_handover_first;
    @(posedge i_clk) disable iff (!i_rst_n) i_ffe_init_valid |-> o_init_valid && o_init == i_ffe_init;
  endproperty
  assert property (p_handover_first);

  // Every status read in the access phase follows its own setup phase. The request is gated by
  // the reset, so an access phase whose setup phase was a reset cycle is not checked.
  logic stat_req_r;
  logic setup_out_of_reset_r;
  always_ff @(posedge i_clk) begin
    stat_req_r <= i_rst_n && o_stat_req.valid;
    setup_out_of_reset_r <= i_rst_n;
  end

  property p_status_requested;
    @(posedge i_clk) disable iff (!i_rst_n) reg_read && in_status && setup_out_of_reset_r |-> stat_req_r;
  endproperty
  assert property (p_status_requested);

  property p_status_window;
    @(posedge i_clk) disable iff (!i_rst_n) reg_read && in_status |-> offset[9:5] >= 5'd8;
  endproperty
  assert property (p_status_window);
`endif

endmodule
