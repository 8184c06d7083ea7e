// Bound checkers of units only in the cache build
check/scn_reconfig_checker.sv
check/scn_reconfig_walk_checker.sv
check/scn_miss_checker.sv
check/scn_miss_slice_checker.sv
check/scn_mem_isolator_checker.sv
