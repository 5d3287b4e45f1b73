# Slow corner timing after buffering the netlist

set netlist $::env(MRL_NETLIST)
set reports $::env(MRL_REPORTS)
set syn_dir [file dirname [file normalize [info script]]]
source $syn_dir/windows.tcl
set platform $::env(PLATFORM_DIR)
set sram $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# Take the constraints and the timing margin of the configuration, the baseband's by default
set sdc [expr {[info exists ::env(MRL_SDC)] ? $::env(MRL_SDC) : "$syn_dir/constraint.sdc"}]
set margin [expr {[info exists ::env(MRL_MARGIN)] ? $::env(MRL_MARGIN) : 1.222}]

# Read the technology and the slow corner libraries
puts "repair: reading LEF and slow corner libraries"
read_lef $platform/lef/sg13g2_tech.lef
read_lef $platform/lef/sg13g2_stdcell.lef
foreach lef [glob $sram/lef/RM_IHPSG13_*.lef] {
  read_lef $lef
}
read_liberty $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach lib [glob $sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib] {
  read_liberty $lib
}

# Link the netlist and apply the constraints
puts "repair: linking $netlist"
read_verilog $netlist
link_design $::env(MRL_TOP)
read_sdc $sdc
source $platform/setRC.tcl

# Keep the resizer away from the cells the platform bars
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# Buffer fanout, slew and load by gain, because no cell is placed yet
puts "repair: buffering high-fanout nets and fixing slew and load"
repair_design -pre_placement -buffer_gain 4.0

# Write the figures after buffering
puts "repair: timing setup and hold"
set summary [open $reports/summary.rpt w]
puts $summary "worst_setup_slack [format %.3f [worst_slack -max]]"
puts $summary "total_negative_setup_slack [format %.3f [total_negative_slack -max]]"
puts $summary "worst_hold_slack [format %.3f [worst_slack -min]]"
puts $summary "total_negative_hold_slack [format %.3f [total_negative_slack -min]]"
set tight [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1 -slack_max $margin]
puts $summary "setup_endpoints_under_margin [llength $tight]"

# List the tight endpoints before the next search frees them
set listing [open $reports/tight_endpoints.rpt w]
foreach path_end $tight {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts $listing [format "%8.3f  %s  ->  %s" [get_property $path_end slack] $start $end]
}
close $listing

set failing [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
puts $summary "setup_endpoints_failing [llength $failing]"
puts $summary "instances [llength [get_cells -hierarchical *]]"

# Check the stamp windows
mrl_report_windows $reports $summary
close $summary


report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end > $reports/setup_top20.rpt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -fields {fanout cap slew input_pins} -digits 3 > $reports/setup_paths.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $reports/drv.rpt

puts "repair: reports in $reports"
