// Synchronizer wrapper, falling-edge first stage

module mrl_sync_fall #(
    parameter int   STAGES      = 3,
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_async,
    output logic o_sync
);

  logic              first_r;
  logic [STAGES-2:0] stage_r;

  // Sample on the falling edge. This flop has no reset, so that the input reaches its D pin by wire
  // alone and hold repair can add delay there. It keeps sampling through a reset.
  always_ff @(negedge i_clk) begin
    first_r <= i_async;
  end

  // Shift through the rising-edge stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= {(STAGES - 1) {RESET_VALUE}};
    end else begin
      stage_r <= {stage_r[STAGES-3:0], first_r};
    end
  end

  assign o_sync = stage_r[STAGES-2];

`ifndef SYNTHESIS
  // The first flop settles for half a cycle only, so a full-cycle stage must follow it
  initial begin
    assert (STAGES >= 3)
    else $error("mrl_sync_fall needs at least three stages");
  end
`endif

endmodule
