// Time counter deposit

module mrl_time_deposit (
    input logic i_clk
);
  import mrl_time_deposit_pkg::*;

  initial bound_deposits++;

  // Overwrite a counter on a falling edge, so the next rising edge counts on from the new value.
  // The product has no preload, so a carry of the low word is reached only this way.
  always @(negedge i_clk) begin
    case (request)
      DEPOSIT_CYCLE: begin
        replaced = mrl_time_base.cycle_r;
        mrl_time_base.cycle_r = value;
        request = DEPOSIT_NONE;
      end
      DEPOSIT_SAMPLE: begin
        replaced = mrl_time_base.sample_r;
        mrl_time_base.sample_r = value;
        mrl_time_base.sample_plus_one_r = value + 1;
        request = DEPOSIT_NONE;
      end
      default: ;
    endcase
  end
endmodule

bind mrl_time_base mrl_time_deposit u_time_deposit (.i_clk(i_clk));
