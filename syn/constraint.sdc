# Murrelet-GNSS timing constraints

# Core clock at 81.84 MHz
set clk_period 12.219
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# Port budgets
set input_max [expr {0.30 * $clk_period}]
set input_min 0.30
set output_max [expr {0.30 * $clk_period}]
set output_min -0.20

# Apply the budgets to every synchronous port
set sync_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "i_event"} {
    lappend sync_inputs $port
  }
}
set_input_delay -max $input_max -clock i_clk $sync_inputs
set_input_delay -min $input_min -clock i_clk $sync_inputs
set_output_delay -max $output_max -clock i_clk [all_outputs]
set_output_delay -min $output_min -clock i_clk [all_outputs]

# Model the pad side
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.010 [all_outputs]

# The time mark is asynchronous and enters through the two-flop synchronizer, so only its first flop sees it.
if {[llength [get_ports -quiet i_event]] > 0} {
  set_false_path -from [get_ports i_event]
}
