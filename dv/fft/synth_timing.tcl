# FFT slow corner timing after buffering

set netlist $::env(MRL_NETLIST)
set reports $::env(MRL_REPORTS)
set fft_dir [file dirname [file normalize [info script]]]
set platform $::env(PLATFORM_DIR)
set sram $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# Read the technology and the slow corner libraries
puts "fft: reading LEF and slow corner libraries"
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
puts "fft: linking $netlist"
read_verilog $netlist
link_design mrl_fft
read_sdc $fft_dir/synth.sdc
source $platform/setRC.tcl
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}

# Buffer by gain, as the full design flow does before placement
puts "fft: buffering high-fanout nets and fixing slew and load"
repair_design -pre_placement -buffer_gain 4.0

# Report the unit and the registers that end the twiddle multiplies
puts "fft: worst setup slack [format %.3f [worst_slack -max]] ns"
set ends [get_cells -hierarchical {*u_mult*re_sum_r* *u_mult*im_sum_r* *u_mult*re_carry_r* *u_mult*im_carry_r*}]
set worst [find_timing_paths -path_delay max -to $ends -group_path_count 1]
foreach path_end $worst {
  puts "fft: worst setup slack into the carry-save registers [format %.3f [get_property $path_end slack]] ns"
}
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 > $reports/setup_paths.rpt
report_checks -path_delay max -to $ends -group_path_count 1 -fields {fanout} -digits 3 > $reports/twiddle_path.rpt
puts "fft: reports in $reports"
