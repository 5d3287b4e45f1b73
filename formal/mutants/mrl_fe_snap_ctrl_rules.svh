// Snapshot control proof rules

  // Match the word slot while a capture runs or closes (states 2 and 3). Every capture start
  // clears the slot, so the reset value is overwritten before the first sample is packed.
  always @(posedge i_clk) begin
    if (checking_r && u_gold.state_r[1]) begin
      assert (u_gold.slot_r == u_mutant.slot_r);
    end
  end
