`verilator_config
// Package constants serve both builds and later units, so some are unused in one build.
lint_off -rule UNUSEDPARAM -file "*scn_pkg.sv"
// Package constants serve every unit of the memory tile, so some are unused in one unit.
lint_off -rule UNUSEDPARAM -file "*scn_home_pkg.sv"
// line_set and line_tag each return one part of the squeezed line number.
lint_off -rule UNUSEDSIGNAL -file "*scn_home_pkg.sv" -match "*squeezed*"
