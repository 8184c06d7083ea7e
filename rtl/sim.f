// Simulation-only sources: macro models and bound checkers
ram/model/fakeram7_256x256.sv
ram/model/fakeram7_256x32.sv
ram/model/fakeregfile_64x64.sv
check/scn_art_checker.sv
check/scn_epoch_count_checker.sv
check/scn_csr_checker.sv
check/scn_err_log_checker.sv
check/scn_core_port_checker.sv
check/scn_core_rob_checker.sv
check/scn_bank_xbar_checker.sv
check/scn_xbar_bank_arbiter_checker.sv
check/scn_xbar_queue_checker.sv
check/scn_tag_pipe_checker.sv
check/scn_queue_checker.sv
check/scn_data_bank_checker.sv
check/scn_scrubber_checker.sv
check/scn_event_checker.sv
check/scn_queue_follow_checker.sv
check/scn_noc_if_checker.sv
check/scn_ni_in_checker.sv
check/scn_ni_out_checker.sv
check/scn_ni_out_dma_checker.sv
