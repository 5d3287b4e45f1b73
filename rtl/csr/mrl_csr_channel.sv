// Channel command staging, issue and status registers

module mrl_csr_channel
  import mrl_pkg::*;
  import mrl_ffe_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // local register access, 0x200 to 0x27F
    input  logic                              i_write,
    input  logic           [            11:0] i_addr,
    input  logic           [            31:0] i_wdata,
    output logic                              o_known,
    output logic                              o_read_only,
    output logic                              o_command_refused,
    output logic           [            31:0] o_rdata,
    // correlator
    output logic                              o_cmd_valid,
    output ch_cmd_t                           o_cmd,
    input  logic           [NUM_CHANNELS-1:0] i_cmd_busy,
    input  ch_status_t     [NUM_CHANNELS-1:0] i_ch_status,
    input  logic           [NUM_CHANNELS-1:0] i_code_lock,
    input  logic           [NUM_CHANNELS-1:0] i_carrier_lock,
    // handover unit and starting rates
    input  ffe_ch_status_t [NUM_CHANNELS-1:0] i_ffe_ch_status,
    input  logic                              i_init_busy
);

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
  localparam logic [11:0] ADDR_CH_STATUS_FIRST = 12'h240;
  localparam logic [11:0] ADDR_CH_STATUS_LAST = 12'h27C;

  logic          [G2_SEED_W-1:0] cmd_seed_r;
  sample_index_t                 cmd_start_r;
  logic          [    NCO_W-1:0] cmd_code_phase_r;
  logic          [    NCO_W-1:0] cmd_code_step_r;
  logic          [    NCO_W-1:0] cmd_carrier_step_r;
  logic          [    NCO_W-1:0] cmd_carrier_phase_r;
  logic          [          9:0] cmd_config_r;
  channel_t                      issue_channel;
  logic          [          2:0] issue_op;
  logic                          issue_refused;
  channel_t                      status_channel;
  logic          [         31:0] status_word;

  // Classify the channel registers
  always_comb begin
    o_known = 1'b1;
    o_read_only = 1'b0;
    if (i_addr >= ADDR_CH_STATUS_FIRST && i_addr <= ADDR_CH_STATUS_LAST) begin
      o_read_only = 1'b1;
    end else begin
      case (i_addr)
        ADDR_CH_BUSY: o_read_only = 1'b1;
        ADDR_CMD_SEED, ADDR_CMD_START_LO, ADDR_CMD_START_HI, ADDR_CMD_CODE_PHASE, ADDR_CMD_CODE_STEP,
            ADDR_CMD_CARRIER_STEP, ADDR_CMD_CARRIER_PHASE, ADDR_CMD_CONFIG, ADDR_CMD_ISSUE:
        ;
        default: o_known = 1'b0;
      endcase
    end
  end

  // Judge a channel command
  assign issue_channel = channel_t'(i_wdata[3:0]);
  assign issue_op = i_wdata[10:8];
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
    end else if (issue_op == CMD_START && i_init_busy) begin
      issue_refused = 1'b1;
    end
  end

  assign o_command_refused = i_addr == ADDR_CMD_ISSUE && issue_refused;

  // Send the channel command
  assign o_cmd_valid = i_write && i_addr == ADDR_CMD_ISSUE;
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

  // Hold the staged command
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_seed_r <= '0;
      cmd_start_r <= '0;
      cmd_code_phase_r <= '0;
      cmd_code_step_r <= CODE_STEP_NOMINAL;
      cmd_carrier_step_r <= '0;
      cmd_carrier_phase_r <= '0;
      cmd_config_r <= '0;
    end else if (i_write) begin
      case (i_addr)
        ADDR_CMD_SEED: cmd_seed_r <= i_wdata[G2_SEED_W-1:0];
        ADDR_CMD_START_LO: cmd_start_r[31:0] <= i_wdata;
        ADDR_CMD_START_HI: cmd_start_r[63:32] <= i_wdata;
        ADDR_CMD_CODE_PHASE: cmd_code_phase_r <= i_wdata;
        ADDR_CMD_CODE_STEP: cmd_code_step_r <= i_wdata;
        ADDR_CMD_CARRIER_STEP: cmd_carrier_step_r <= i_wdata;
        ADDR_CMD_CARRIER_PHASE: cmd_carrier_phase_r <= i_wdata;
        ADDR_CMD_CONFIG: cmd_config_r <= {i_wdata[9:8], 2'b00, i_wdata[5:4], 2'b00, i_wdata[1:0]};
        default: ;
      endcase
    end
  end

  // Assemble channel status
  assign status_channel = channel_t'(i_addr[5:2]);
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

  // Read the channel registers
  always_comb begin
    o_rdata = '0;
    if (i_addr >= ADDR_CH_STATUS_FIRST && i_addr <= ADDR_CH_STATUS_LAST) begin
      o_rdata = status_word;
    end else begin
      case (i_addr)
        ADDR_CMD_SEED:          o_rdata = {22'h0, cmd_seed_r};
        ADDR_CMD_START_LO:      o_rdata = cmd_start_r[31:0];
        ADDR_CMD_START_HI:      o_rdata = cmd_start_r[63:32];
        ADDR_CMD_CODE_PHASE:    o_rdata = cmd_code_phase_r;
        ADDR_CMD_CODE_STEP:     o_rdata = cmd_code_step_r;
        ADDR_CMD_CARRIER_STEP:  o_rdata = cmd_carrier_step_r;
        ADDR_CMD_CARRIER_PHASE: o_rdata = cmd_carrier_phase_r;
        ADDR_CMD_CONFIG:        o_rdata = {22'h0, cmd_config_r};
        ADDR_CH_BUSY:           o_rdata = 32'(i_cmd_busy);
        default:                o_rdata = '0;
      endcase
    end
  end

`ifndef SYNTHESIS
  property p_command_slot_free;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && o_cmd.op != CMD_IDLE |-> !i_cmd_busy[o_cmd.channel];
  endproperty
  assert property (p_command_slot_free);
`endif

endmodule
