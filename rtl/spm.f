// Scratchpad build of the tile, shipped sources in compile order
pkg/scn_pkg.sv
if/scn_art_lookup_if.sv
if/scn_art_config_if.sv
if/scn_bank_req_if.sv
if/scn_bank_rsp_if.sv
if/scn_bank_port_if.sv
if/scn_data_pipe_if.sv
if/scn_event_if.sv
if/scn_queue_follow_if.sv
if/scn_bank_event_if.sv
if/scn_ni_command_if.sv
if/scn_remote_if.sv
if/scn_core_reply_if.sv
if/scn_err_if.sv
if/scn_flit_if.sv
if/scn_dma_if.sv
if/scn_scrub_if.sv
if/scn_miss_bank_if.sv
if/scn_miss_rsp_if.sv
ecc/scn_secded_encode.sv
ecc/scn_secded_decode.sv
ram/scn_ram_1p.sv
ram/scn_ram_1r1w.sv
art/scn_art.sv
art/scn_epoch_count.sv
csr/scn_err_log.sv
csr/scn_scrub_regs.sv
csr/scn_csr.sv
core_port/scn_core_burst.sv
core_port/scn_core_decode.sv
core_port/scn_core_rob.sv
core_port/scn_core_write.sv
core_port/scn_core_port.sv
xbar/scn_xbar_queue.sv
xbar/scn_xbar_bank_arbiter.sv
xbar/scn_xbar_return.sv
xbar/scn_xbar_steer.sv
xbar/scn_bank_xbar.sv
bank/scn_row_encode.sv
bank/scn_row_decode.sv
bank/scn_bank_fifo.sv
event/scn_queue_rule.sv
miss/scn_miss_replace.sv
bank/scn_tag_decode.sv
bank/scn_scrubber.sv
bank/scn_tag_pipe.sv
bank/scn_data_bank.sv
event/scn_event_arbiter.sv
event/scn_counter_slots.sv
event/scn_queue_follow.sv
event/scn_event_claims.sv
event/scn_event.sv
noc/scn_noc_fifo.sv
noc/scn_noc_in_buffer.sv
noc/scn_noc_in_merge.sv
noc/scn_noc_out_arbiter.sv
noc/scn_noc_if.sv
ni/scn_ni_in_decode.sv
ni/scn_ni_in_tracker.sv
ni/scn_ni_in_align.sv
ni/scn_ni_in_adds.sv
ni/scn_ni_in_err.sv
ni/scn_ni_in_follow.sv
ni/scn_ni_in_request.sv
ni/scn_ni_in_reply.sv
ni/scn_ni_in_arbiter.sv
ni/scn_ni_in.sv
ni/scn_ni_out_permit.sv
ni/scn_ni_out_table.sv
ni/scn_ni_out_source.sv
ni/scn_ni_out_packetizer.sv
ni/scn_ni_out_notifier.sv
ni/scn_ni_out_core.sv
ni/scn_ni_out_tag_fifo.sv
ni/scn_ni_out_counter_add.sv
ni/scn_ni_out_dma_direct.sv
ni/scn_ni_out_dma_burst.sv
ni/scn_ni_out_dma_read.sv
ni/scn_ni_out_dma_write.sv
ni/scn_ni_out_arbiter.sv
ni/scn_ni_out.sv
miss/scn_miss_arbiter.sv
miss/scn_miss_ops.sv
miss/scn_miss_memory.sv
miss/scn_miss_answers.sv
miss/scn_miss_address.sv
miss/scn_miss_axi.sv
miss/scn_miss_slice.sv
miss/scn_miss_maint.sv
miss/scn_miss.sv
reconfig/scn_reconfig_walk.sv
reconfig/scn_reconfig.sv
top/scn_tile.sv
top/scn_spm_top.sv
