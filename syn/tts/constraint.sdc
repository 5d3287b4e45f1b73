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

# Find the data pin of a synchronizer's first flop
# A design that has the stamp's port must have the flop, so a failed match stops the run instead of
# leaving the path on its default bound.
proc mrl_first_flop_d {pattern} {
  set cells [get_cells -quiet -hierarchical $pattern]
  if {[llength $cells] != 1} {
    error "constraint.sdc: [llength $cells] cells match $pattern, expected one"
  }
  return [get_pins -of_objects $cells -filter "lib_pin_name == D"]
}

# Name each stamp window for the timing reports
set ::mrl_window_checks {}

# Hold the receive toggle to a 1 ns window
# The merge dates a mark by the chain whose sampling edge is at least a quarter cycle (2 ns) from
# the reference edge, judged by the DDMTD position p. The 1 ns bound of fine stamps covers the error
# of p, and the other 1 ns is left to the toggle. Each first flop must therefore see the toggle
# change 0 to 1 ns after the reference edge that turned it, with the two clock edges aligned at
# their ports. Clock latency stays in, and the window replaces the period bound and the hold check
# of these two paths. Before placement the clocks are ideal, so only the layout checks the latency.
if {[llength [get_ports -quiet i_rx_mark]] > 0} {
  set toggle_first [list \
    [mrl_first_flop_d {*u_rx?u_rise_sync?stage_r?0?*}] \
    [mrl_first_flop_d {*u_rx?u_fall_sync?first_r*}]]
  set_max_delay 1.000 -from [get_clocks i_clk_ref] -to $toggle_first
  set_min_delay 0.000 -from [get_clocks i_clk_ref] -to $toggle_first
  lappend ::mrl_window_checks \
    [list rx_rise [get_clocks i_clk_ref] [lindex $toggle_first 0]] \
    [list rx_fall [get_clocks i_clk_ref] [lindex $toggle_first 1]]
}

# Sample the pulse at the same offset on both edges
# The pulse stamp is the middle of the half cycle between two sampling edges, and its quarter-cycle
# bound needs both first flops to see i_pps_in at the same offset from their own clock edge. A
# difference adds half of itself to the error. Both flops must see the pulse between 0 and 0.4 ns
# after their clock edge, setup and hold included, and PULSE_DELAY can take up the offset that the
# two share. These windows replace the false path of the input.
if {[llength [get_ports -quiet i_pps_in]] > 0} {
  # Count the window from the port, since the pulse has no clock relation
  set_input_delay 0.000 -clock i_clk [get_ports i_pps_in]

  set pulse_first [list \
    [mrl_first_flop_d {*u_pulse?u_rise_sync?stage_r?0?*}] \
    [mrl_first_flop_d {*u_pulse?u_fall_sync?first_r*}]]
  set_max_delay 0.400 -from [get_ports i_pps_in] -to $pulse_first
  set_min_delay 0.000 -from [get_ports i_pps_in] -to $pulse_first
  lappend ::mrl_window_checks \
    [list pulse_rise [get_ports i_pps_in] [lindex $pulse_first 0]] \
    [list pulse_fall [get_ports i_pps_in] [lindex $pulse_first 1]]
}
