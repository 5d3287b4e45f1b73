# Time-transfer core timing constraints

# Core, helper and reference clocks at 125 MHz
set clk_period 8.000
create_clock -name i_clk -period $clk_period [get_ports i_clk]
create_clock -name i_clk_dmtd -period $clk_period [get_ports i_clk_dmtd]
create_clock -name i_clk_ref -period $clk_period [get_ports i_clk_ref]

# The three clocks are unrelated. Every crossing passes a synchronizer or the handshake, and the
# helper domain samples i_clk and i_clk_ref as data, which is the phase detector's method.
set_clock_groups -asynchronous -group {i_clk} -group {i_clk_dmtd} -group {i_clk_ref}

# Port budgets
set input_max [expr {0.30 * $clk_period}]
set input_min 0.30
set output_max [expr {0.30 * $clk_period}]
set output_min -0.20

# Inputs of the core domain
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_name $port]
  if {$name ni {i_dmtd_rst_n i_ref_rst_n i_rx_mark i_pps_in}} {
    lappend core_inputs $port
  }
}
set_input_delay -max $input_max -clock i_clk $core_inputs
set_input_delay -min $input_min -clock i_clk $core_inputs

# Inputs of the helper and reference domains
set_input_delay -max $input_max -clock i_clk_dmtd [get_ports i_dmtd_rst_n]
set_input_delay -min $input_min -clock i_clk_dmtd [get_ports i_dmtd_rst_n]
set_input_delay -max $input_max -clock i_clk_ref [get_ports {i_ref_rst_n i_rx_mark}]
set_input_delay -min $input_min -clock i_clk_ref [get_ports {i_ref_rst_n i_rx_mark}]

# Every output is driven in the core domain
set_output_delay -max $output_max -clock i_clk [all_outputs]
set_output_delay -min $output_min -clock i_clk [all_outputs]

# Model the pad side
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.010 [all_outputs]

# The reference pulse is asynchronous and enters through the two-edge synchronizers.
set_false_path -from [get_ports i_pps_in]
