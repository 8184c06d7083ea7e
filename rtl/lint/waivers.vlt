`verilator_config
// Package constants serve both builds and later units, so some are unused in one build.
lint_off -rule UNUSEDPARAM -file "*scn_pkg.sv"
