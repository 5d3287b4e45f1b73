# Time-transfer core timing constraints

# Core, helper and reference clocks at 125 MHz
set clk_period 8.000
set clocks {}
foreach clock {i_clk i_clk_dmtd i_clk_ref} {
  if {[llength [get_ports -quiet $clock]] > 0} {
    create_clock -name $clock -period $clk_period [get_ports $clock]
    lappend clocks $clock
  }
}

# Bound every crossing by one period of the receiving clock
# The three clocks are asynchronous. set_clock_groups would drop these bounds in OpenSTA, so each
# ordered pair gets its own max delay, which also replaces the single-cycle check. OpenSTA has no
# -datapath_only, and -ignore_clock_latency stands in for it.
foreach launch $clocks {
  foreach capture $clocks {
    if {$launch ne $capture} {
      set_max_delay $clk_period -ignore_clock_latency \
        -from [get_clocks $launch] -to [get_clocks $capture]
    }
  }
}

# Leave the clocks that the helper domain samples as data untimed
# The delays of these two nets must be matched in layout instead.
if {[lsearch $clocks i_clk_dmtd] >= 0} {
  foreach sampled {i_clk i_clk_ref} {
    if {[lsearch $clocks $sampled] >= 0} {
      set_false_path -from [get_ports $sampled] -to [get_clocks i_clk_dmtd]
    }
  }
}

# Port budgets
set input_max [expr {0.30 * $clk_period}]
set input_min 0.30
set output_max [expr {0.30 * $clk_period}]
set output_min -0.20

# Give each synchronous input the budget of its own clock
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_name $port]
  if {$name eq "i_dmtd_rst_n"} {
    set_input_delay -max $input_max -clock i_clk_dmtd $port
    set_input_delay -min $input_min -clock i_clk_dmtd $port
  } elseif {$name eq "i_ref_rst_n" || $name eq "i_rx_mark"} {
    set_input_delay -max $input_max -clock i_clk_ref $port
    set_input_delay -min $input_min -clock i_clk_ref $port
  } elseif {$name ne "i_pps_in"} {
    lappend core_inputs $port
  }
}
set_input_delay -max $input_max -clock i_clk $core_inputs
set_input_delay -min $input_min -clock i_clk $core_inputs
set_output_delay -max $output_max -clock i_clk [all_outputs]
set_output_delay -min $output_min -clock i_clk [all_outputs]

# Model the pad side
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.010 [all_outputs]

# The reference pulse is asynchronous and enters through the pulse synchronizers
if {[llength [get_ports -quiet i_pps_in]] > 0} {
  set_false_path -from [get_ports i_pps_in]
}
