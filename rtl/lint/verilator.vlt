`verilator_config

// Package constants and types are shared by every unit and build, so each build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*thn_pkg.sv"
