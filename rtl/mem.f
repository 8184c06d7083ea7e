// Memory tile build, shipped sources in compile order
pkg/scn_pkg.sv
if/scn_flit_if.sv
home/scn_home_pkg.sv
home/scn_home_dir_pkg.sv
home/if/scn_home_answer_if.sv
home/if/scn_home_busy_if.sv
home/if/scn_home_dir_if.sv
home/if/scn_home_dram_if.sv
home/if/scn_home_err_if.sv
home/if/scn_home_probe_if.sv
home/if/scn_home_reply_if.sv
home/if/scn_home_req_if.sv
home/if/scn_home_row_read_if.sv
home/if/scn_home_row_write_if.sv
home/if/scn_home_slot_dram_if.sv
ecc/scn_secded_encode.sv
ecc/scn_secded_decode.sv
ram/scn_ram_1r1w.sv
ram/scn_ram_1r1w_mask.sv
noc/scn_noc_fifo.sv
noc/scn_noc_in_buffer.sv
home/scn_home_csr.sv
home/scn_home_dir.sv
home/scn_home_dir_decide.sv
home/scn_home_err_log.sv
home/scn_home_in.sv
home/scn_home_in_check.sv
home/scn_home_in_decode.sv
home/scn_home_in_err.sv
home/scn_home_in_reply.sv
home/scn_home_in_request.sv
home/scn_home_link.sv
home/scn_home_mem.sv
home/scn_home_mem_fifo.sv
home/scn_home_mem_write.sv
home/scn_home_nc.sv
home/scn_home_out.sv
home/scn_home_probe.sv
home/scn_home_rows.sv
home/scn_home_tbe.sv
home/scn_home_tbe_alloc.sv
home/scn_home_tbe_issue.sv
home/scn_home_tbe_packet.sv
home/scn_home_tbe_timer.sv
top/scn_mem_slice.sv
top/scn_mem_isolator.sv
top/scn_mem_top.sv
