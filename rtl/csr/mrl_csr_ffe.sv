// Handover register region

module mrl_csr_ffe
  import mrl_pkg::*;
  import mrl_ffe_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // handover unit
    output ffe_cfg_t                          o_cfg,
    output logic                              o_request,
    input  ffe_refusal_e                      i_refusal,
    input  logic                              i_result_fresh,
    input  ffe_status_t                       i_status,
    input  ffe_ch_status_t [NUM_CHANNELS-1:0] i_ch_status,
    // register port, 0xC00 to 0xDFF
    input  logic                              i_reg_sel,
    input  logic                              i_reg_write,
    input  logic           [            11:0] i_reg_addr,
    input  logic           [            31:0] i_reg_wdata,
    output logic           [            31:0] o_reg_rdata,
    output logic                              o_reg_ready,
    output logic                              o_reg_error
);

  localparam logic [11:0] ADDR_TARGET = 12'hC00;
  localparam logic [11:0] ADDR_REQUEST = 12'hC04;
  localparam logic [11:0] ADDR_MIN_LEAD = 12'hC08;
  localparam logic [11:0] ADDR_POWER_THRESHOLD = 12'hC0C;
  localparam logic [11:0] ADDR_STATUS = 12'hC10;
  localparam logic [11:0] ADDR_CH_STATUS_FIRST = 12'hC40;
  localparam logic [11:0] ADDR_CH_STATUS_LAST = 12'hC7C;
  localparam logic [LEAD_W-1:0] MIN_LEAD_RESET = 16'd1024;

  logic           [            PRN_W-1:0] prn_r;
  channel_t                               channel_r;
  spacing_e                               spacing_r;
  logic           [        PROFILE_W-1:0] profile_r;
  logic           [           LEAD_W-1:0] min_lead_r;
  logic           [POWER_THRESHOLD_W-1:0] threshold_r;

  logic                                   in_channels;
  channel_t                               status_channel;
  ffe_ch_status_t                         channel_status;
  logic                                   known;
  logic                                   read_only;
  logic                                   refused;
  logic                                   reg_write;
  logic                                   reg_read;
  logic                                   result_wait;

  // Classify the address
  assign in_channels = i_reg_addr >= ADDR_CH_STATUS_FIRST && i_reg_addr <= ADDR_CH_STATUS_LAST;
  assign status_channel = channel_t'(i_reg_addr[5:2]);
  assign channel_status = i_ch_status[status_channel];

  always_comb begin
    known = 1'b1;
    read_only = 1'b0;
    if (in_channels) begin
      read_only = 1'b1;
    end else begin
      case (i_reg_addr)
        ADDR_TARGET, ADDR_REQUEST, ADDR_MIN_LEAD, ADDR_POWER_THRESHOLD: ;
        ADDR_STATUS:                                                    read_only = 1'b1;
        default:                                                        known = 1'b0;
      endcase
    end
  end

  // Refuse a request the unit would not take
  assign refused = !known || (i_reg_write && read_only) ||
      (i_reg_write && i_reg_addr == ADDR_REQUEST && i_reg_wdata[0] && i_refusal != REFUSE_NONE);
  // Hold a request until the result entry of the target PRN is in its register
  assign result_wait = i_reg_write && i_reg_addr == ADDR_REQUEST && i_reg_wdata[0] && !i_result_fresh;
  assign o_reg_ready = i_reg_sel && !result_wait;
  assign o_reg_error = o_reg_ready && refused;
  assign reg_write = o_reg_ready && i_reg_write && !refused;
  assign reg_read = o_reg_ready && !i_reg_write && !refused;

  assign o_request = reg_write && i_reg_addr == ADDR_REQUEST && i_reg_wdata[0];

  // Hold the target and the settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prn_r <= '0;
      channel_r <= '0;
      spacing_r <= SPACING_HALF;
      profile_r <= '0;
      min_lead_r <= MIN_LEAD_RESET;
      threshold_r <= POWER_THRESHOLD_RESET;
    end else if (reg_write) begin
      case (i_reg_addr)
        ADDR_TARGET: begin
          prn_r <= i_reg_wdata[4:0];
          channel_r <= channel_t'(i_reg_wdata[11:8]);
          spacing_r <= spacing_e'(i_reg_wdata[17:16]);
          profile_r <= i_reg_wdata[21:20];
        end
        ADDR_MIN_LEAD:        min_lead_r <= i_reg_wdata[LEAD_W-1:0];
        ADDR_POWER_THRESHOLD: threshold_r <= i_reg_wdata;
        default:              ;
      endcase
    end
  end

  always_comb begin
    o_cfg.prn = prn_r;
    o_cfg.channel = channel_r;
    o_cfg.spacing = spacing_r;
    o_cfg.profile = profile_r;
    o_cfg.min_lead = min_lead_r;
    o_cfg.power_threshold = threshold_r;
  end

  // Return read data
  always_comb begin
    o_reg_rdata = '0;
    if (reg_read) begin
      if (in_channels) begin
        o_reg_rdata = {
          19'h0, channel_status.prn, 1'b0, channel_status.outcome, 2'h0, channel_status.state
        };
      end else begin
        case (i_reg_addr)
          ADDR_TARGET: begin
            o_reg_rdata = {10'h0, profile_r, 2'h0, spacing_r, 4'h0, channel_r, 3'h0, prn_r};
          end
          ADDR_MIN_LEAD:        o_reg_rdata = {16'h0, min_lead_r};
          ADDR_POWER_THRESHOLD: o_reg_rdata = threshold_r;
          ADDR_STATUS:          o_reg_rdata = {25'h0, i_status.refusal, 3'h0, i_status.start_busy};
          default:              o_reg_rdata = '0;
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  // Request handshake
  property p_request_accepted;
    @(posedge i_clk) disable iff (!i_rst_n) o_request |-> i_refusal == REFUSE_NONE;
  endproperty
  assert property (p_request_accepted);
`endif

endmodule
