// Bound checkers of the memory tile
check/scn_home_csr_checker.sv
check/scn_home_dir_checker.sv
check/scn_home_in_checker.sv
check/scn_home_link_checker.sv
check/scn_home_mem_checker.sv
check/scn_home_nc_checker.sv
check/scn_home_out_checker.sv
check/scn_home_probe_checker.sv
check/scn_home_rows_checker.sv
check/scn_home_tbe_checker.sv
check/scn_mem_isolator_checker.sv
