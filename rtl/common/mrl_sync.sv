// Synchronizer wrapper

module mrl_sync #(
    parameter int   STAGES      = 2,
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_async,
    output logic o_sync
);

  logic [STAGES-1:0] stage_r;

  // Sample the input. This flop has no reset, so that the input reaches its D pin by wire alone and
  // hold repair can add delay there. It keeps sampling through a reset.
  always_ff @(posedge i_clk) begin
    stage_r[0] <= i_async;
  end

  // Shift through the later stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r[STAGES-1:1] <= {(STAGES - 1) {RESET_VALUE}};
    end else begin
      stage_r[STAGES-1:1] <= stage_r[STAGES-2:0];
    end
  end

  assign o_sync = stage_r[STAGES-1];

`ifndef SYNTHESIS
  // One flop is no synchronizer
  initial begin
    assert (STAGES >= 2)
    else $error("mrl_sync needs at least two stages");
  end
`endif

endmodule
