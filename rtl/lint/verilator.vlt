`verilator_config
// Package constants serve both builds and every unit; each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*/tnv_pkg.sv"
