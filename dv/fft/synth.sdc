# FFT unit timing constraints

current_design mrl_fft

# Core clock at 81.84 MHz
set clk_period 12.219
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# Port budgets as for the full design
set_input_delay -max [expr {0.30 * $clk_period}] -clock i_clk [all_inputs -no_clocks]
set_input_delay -min 0.30 -clock i_clk [all_inputs -no_clocks]
set_output_delay -max [expr {0.30 * $clk_period}] -clock i_clk [all_outputs]
set_output_delay -min -0.20 -clock i_clk [all_outputs]
