`verilator_config
// Lint waivers, each with its reason

// Package constants are shared by every unit and not all of them are used by each build
lint_off -rule UNUSEDPARAM -file "*mrl_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*mrl_tts_pkg.sv"
