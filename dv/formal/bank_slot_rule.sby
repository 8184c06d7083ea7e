[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang scn_pkg.sv scn_bank_port_if.sv scn_data_pipe_if.sv scn_event_if.sv scn_miss_bank_if.sv scn_err_if.sv scn_scrub_if.sv scn_bank_event_if.sv scn_secded_encode.sv scn_secded_decode.sv ram_free.sv scn_row_encode.sv scn_row_decode.sv scn_bank_fifo.sv scn_queue_rule.sv scn_miss_replace.sv scn_tag_decode.sv scn_scrubber.sv scn_tag_pipe.sv scn_data_bank.sv bank_slot_rule.sv --top bank_slot_rule -D SCN_SETS=16
prep -top bank_slot_rule
memory_map

[files]
../../rtl/pkg/scn_pkg.sv
../../rtl/if/scn_bank_port_if.sv
../../rtl/if/scn_data_pipe_if.sv
../../rtl/if/scn_event_if.sv
../../rtl/if/scn_miss_bank_if.sv
../../rtl/if/scn_err_if.sv
../../rtl/if/scn_scrub_if.sv
../../rtl/if/scn_bank_event_if.sv
../../rtl/ecc/scn_secded_encode.sv
../../rtl/ecc/scn_secded_decode.sv
ram_free.sv
../../rtl/bank/scn_row_encode.sv
../../rtl/bank/scn_row_decode.sv
../../rtl/bank/scn_bank_fifo.sv
../../rtl/event/scn_queue_rule.sv
../../rtl/miss/scn_miss_replace.sv
../../rtl/bank/scn_tag_decode.sv
../../rtl/bank/scn_scrubber.sv
../../rtl/bank/scn_tag_pipe.sv
../../rtl/bank/scn_data_bank.sv
bank_slot_rule.sv
