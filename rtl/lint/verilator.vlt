`verilator_config
// Package constants are shared by every unit, and not every build uses each one.
lint_off -rule UNUSEDPARAM -file "*/pkg/kh_pkg.sv"
