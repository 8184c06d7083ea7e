# One 360 MHz clock shared with the network; ASAP7 units are picoseconds.
set clk_period 2778
set clock_port clk_i

create_clock -name clk -period $clk_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks clk]

# PORTS
# A port leaves half the cycle to the other side, in and out, so the budgets of two neighbouring runs
# sum to one cycle.
set outside_share 0.5
set input_min 20
set output_min 20

# Port delays count from the clock at one of the unit's own flops, not at clk_i. A unit laid out alone
# has a clock tree of its own, and the neighbouring units in the tile launch and capture at about the
# same insertion delay. Counted from clk_i, every input to a flop would need the whole tree delay in
# hold buffers, which overruns the resizer's buffer limit on the crossbar queue.
set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
set reference {}
if {[llength $reference_pin] > 0} {
  set reference [list -reference_pin $reference_pin]
}

# PATHS THROUGH RUNS
# Region lookups, grants, ready signals and flit outputs pass through several runs in one cycle. Each port
# on such a path has the share of the cycle outside its run given below, by run top, direction and ports.
# The launch, the share of every run on the path and the capture sum to at most one cycle, and a driver's
# output share and the input share of each of its loads sum to at least one. The shares follow each
# run's own delays before placement, in proportion. Ports of the tops are the tile's, and a tile port on
# such a path leaves at least 30% of the cycle to the tile's surroundings.
set port_budgets {
  scn_art_pnr {
    input  0.286 {removed_entry_i}
    input  0.347 {core_unlanded_i}
    input  0.372 {ni_in_unlanded_i}
    input  0.374 {ni_out_unlanded_i}
    input  0.383 {ni_out_addr_i}
    input  0.399 {removed_valid_i}
    input  0.429 {ni_out_counter_drain_i}
    input  0.507 {commit_index_i}
    input  0.543 {core_addr_i}
    input  0.545 {fence_i}
    input  0.577 {ni_in_addr_i}
    input  0.734 {shadow_write_i}
    input  0.747 {commit_i}
    input  0.775 {read_index_i}
    input  0.843 {shadow_index_i}
    input  0.919 {shadow_entry_i}
    output 0.047 {ni_in_result_o}
    output 0.049 {core_result_o}
    output 0.250 {ni_out_result_o}
    output 0.551 {fence_busy_o}
    output 0.667 {read_shadow_o}
    output 0.672 {read_active_o}
  }
  scn_bank_pnr {
    input  0.113 {miss_view_i}
    input  0.121 {miss_blocked_ways_i}
    input  0.135 {miss_wb_free_i}
    input  0.288 {scrub_enable_i}
    input  0.300 {rst_ni}
    input  0.321 {follow_pending_i}
    input  0.372 {miss_wb_set_i}
    input  0.406 {miss_wb_way_i}
    input  0.410 {miss_wb_tag_i}
    input  0.479 {scrub_grant_i}
    input  0.536 {slot_none_free_i}
    input  0.588 {grant_i}
    input  0.601 {scrub_resume_i}
    input  0.620 {follow_grant_i}
    input  0.658 {grant_requester_i}
    input  0.665 {slot_grant_i}
    input  0.670 {xfer_grant_i}
    input  0.672 {grant_req_i}
    input  0.680 {slot_granted_i}
    input  0.782 {rsp_pop_i}
    input  0.936 {busy_i}
    output 0.082 {follow_record_o}
    output 0.113 {nack_o}
    output 0.150 {follow_push_o}
    output 0.157 {follow_release_o}
    output 0.183 {miss_claim_o}
    output 0.225 {miss_claim_info_o}
    output 0.358 {busy_slot_o}
    output 0.430 {follow_claim_o}
    output 0.482 {scrub_checked_o}
    output 0.518 {xfer_claim_o}
    output 0.529 {slot_claim_o}
    output 0.539 {rsp_o}
    output 0.615 {command_poison_o}
    output 0.618 {command_valid_o}
    output 0.622 {scrub_row_o}
    output 0.642 {scrub_request_o}
    output 0.710 {data_err_report_o tag_err_report_o}
    output 0.716 {rsp_valid_o}
    output 0.729 {scrub_tag_uncorrected_o}
    output 0.753 {scrub_data_uncorrected_o}
    output 0.765 {scrub_data_corrected_o}
    output 0.776 {data_err_valid_o tag_err_valid_o}
    output 0.778 {scrub_tag_corrected_o}
    output 0.865 {follow_query_way_o}
    output 0.878 {follow_query_set_o}
    output 0.896 {fire_slot_o}
    output 0.897 {fire_o}
    output 0.903 {ready_o}
  }
  scn_cache_top {
    input  0.300 {apb_paddr m_axi_rid rst_ni s_axi_araddr s_axi_arlen s_axi_awlen s_axi_awvalid}
    input  0.309 {s_axi_awaddr}
    input  0.312 {s_axi_arsize s_axi_awsize}
    input  0.340 {m_axi_awready}
    input  0.362 {apb_psel}
    input  0.363 {apb_penable}
    input  0.375 {mem_rst_ni}
    input  0.392 {apb_pwrite}
    input  0.397 {apb_pstrb}
    input  0.418 {m_axi_wready}
    input  0.465 {m_axi_arready}
    output 0.300 {apb_prdata apb_pslverr}
    output 0.382 {noc_in_credit noc_out_valid}
    output 0.386 {m_axi_rready}
    output 0.387 {m_axi_bready}
    output 0.411 {apb_pready}
  }
  scn_core_port_pnr {
    input  0.194 {init_done_i}
    input  0.300 {rst_ni s_axi_araddr s_axi_arlen s_axi_awlen s_axi_awvalid}
    input  0.309 {s_axi_awaddr}
    input  0.312 {s_axi_arsize s_axi_awsize}
    input  0.473 {remote_rsp_valid_i}
    input  0.504 {miss_rsp_valid_i}
    input  0.554 {remote_rsp_i}
    input  0.561 {remote_req_ready_i}
    input  0.626 {bank_rsp_valid_i}
    input  0.654 {bank_rsp_rsp_i}
    input  0.688 {bank_req_ready_i}
    input  0.695 {miss_rsp_rsp_i}
    input  0.952 {lookup_result_i}
    output 0.249 {bank_req_valid_o}
    output 0.319 {remote_req_valid_o}
    output 0.343 {bank_req_req_o}
    output 0.358 {miss_rsp_ready_o}
    output 0.458 {lookup_addr_o}
    output 0.518 {remote_req_o}
    output 0.654 {lookup_unlanded_o}
    output 0.710 {err_report_o}
    output 0.776 {err_valid_o}
  }
  scn_counter_slots_pnr {
    input  0.104 {fire_i}
    input  0.105 {fire_slot_i}
    input  0.213 {notify_done_slot_i}
    input  0.246 {notify_done_i}
    input  0.561 {notify_ready_i}
    input  0.643 {busy_slot_i}
    input  0.744 {claim_i}
    input  0.805 {claim_line_i}
    output 0.117 {busy_o}
    output 0.321 {free_slot_o}
    output 0.465 {none_free_o}
    output 0.710 {overflow_line_o}
    output 0.776 {overflow_o}
  }
  scn_csr_pnr {
    input  0.223 {scrub_tag_corrected_i}
    input  0.225 {err_valid_i}
    input  0.236 {scrub_data_corrected_i}
    input  0.248 {scrub_data_uncorrectable_i}
    input  0.272 {scrub_tag_uncorrectable_i}
    input  0.291 {err_report_i}
    input  0.300 {paddr}
    input  0.353 {init_done_i}
    input  0.361 {rst_ni}
    input  0.362 {psel}
    input  0.363 {maint_busy_i penable}
    input  0.368 {reconf_busy_i}
    input  0.380 {read_active_i}
    input  0.382 {read_shadow_i}
    input  0.392 {pwrite}
    input  0.397 {pstrb}
    input  0.488 {fence_busy_i}
    input  0.519 {scrub_checked_i}
    input  0.631 {inc_follow_read_i}
    input  0.633 {inc_read_i}
    input  0.643 {maint_refused_i}
    input  0.686 {inc_read_tile_i}
    input  0.873 {reconf_refused_i}
    input  0.948 {maint_done_i}
    output 0.135 {shadow_entry_o}
    output 0.268 {read_index_o}
    output 0.300 {prdata pslverr}
    output 0.303 {commit_o}
    output 0.321 {shadow_write_o}
    output 0.400 {scrub_resume_o}
    output 0.411 {pready}
    output 0.590 {commit_index_o}
    output 0.602 {removed_valid_o}
    output 0.713 {scrub_enable_o}
    output 0.715 {removed_entry_o}
    output 0.941 {config_o}
  }
  scn_event_claims_pnr {
    input  0.383 {command_valid_i}
    input  0.386 {command_poison_i}
    input  0.472 {claim_i}
    input  0.483 {xfer_request_i}
    input  0.536 {none_free_i}
    input  0.588 {xfer_available_i}
    input  0.643 {busy_slot_i}
    input  0.776 {xfer_released_i}
    input  0.884 {table_busy_i}
    output 0.065 {busy_o}
    output 0.196 {granted_line_o}
    output 0.257 {claim_any_o}
    output 0.331 {xfer_grant_o}
    output 0.336 {claim_grant_o}
    output 0.382 {command_o}
    output 0.387 {command_valid_o}
  }
  scn_mem_isolator {
    input  0.300 {m_axi_rid}
    input  0.340 {m_axi_awready}
    input  0.375 {mem_rst_ni}
    input  0.376 {rst_ni}
    input  0.418 {m_axi_wready}
    input  0.465 {m_axi_arready}
    input  0.552 {s_axi_bready s_axi_rready}
    input  0.605 {s_axi_wlast}
    input  0.626 {s_axi_arvalid s_axi_awvalid}
    input  0.692 {s_axi_wvalid}
    input  0.743 {s_axi_wstrb}
    input  0.749 {s_axi_wdata}
    output 0.386 {m_axi_rready}
    output 0.387 {m_axi_bready}
    output 0.423 {s_axi_wready}
    output 0.432 {s_axi_arready}
    output 0.448 {s_axi_bvalid s_axi_rvalid}
    output 0.449 {s_axi_bid s_axi_bresp s_axi_rdata s_axi_rlast s_axi_rresp}
    output 0.472 {s_axi_awready}
    output 0.667 {s_axi_rid}
  }
  scn_miss_answers_pnr {
    input  0.159 {answerable_i}
    input  0.177 {store_done_i}
    input  0.439 {buffer_row_i}
    input  0.473 {answer_error_i}
    input  0.495 {store_error_i}
    input  0.643 {ready_i}
    input  0.776 {claim_maint_i claim_mshr_i claim_row_i claim_rtag_i claim_write_i}
    input  0.818 {claim_valid_i}
    output 0.213 {store_taken_o}
    output 0.306 {rsp_o}
    output 0.497 {valid_o}
  }
  scn_miss_axi_pnr {
    input  0.334 {m_axi_rid}
    input  0.529 {m_axi_awready}
    input  0.536 {miss_aw_valid_i}
    input  0.552 {dma_aw_addr_i dma_w_data_i dma_w_last_i m_axi_bid m_axi_bresp m_axi_rdata m_axi_rlast
                  m_axi_rresp}
    input  0.553 {m_axi_bvalid m_axi_rvalid}
    input  0.569 {m_axi_arready}
    input  0.576 {dma_aw_valid_i}
    input  0.578 {m_axi_wready}
    input  0.581 {dma_w_valid_i}
    input  0.587 {miss_ar_valid_i}
    input  0.621 {dma_ar_valid_i}
    input  0.644 {miss_w_strb_i}
    input  0.675 {miss_w_data_i}
    input  0.690 {dma_w_strb_i}
    input  0.764 {miss_aw_cached_i}
    input  0.767 {miss_aw_id_i}
    input  0.777 {miss_aw_addr_i}
    input  0.784 {miss_aw_len_i}
    input  0.831 {dma_aw_len_i}
    input  0.833 {miss_ar_id_i}
    input  0.836 {miss_ar_cached_i}
    input  0.850 {miss_ar_addr_i}
    input  0.856 {miss_ar_len_i}
    input  0.857 {dma_ar_len_i}
    output 0.248 {miss_ar_ready_o}
    output 0.252 {m_axi_wdata}
    output 0.258 {m_axi_wstrb}
    output 0.293 {dma_ar_ready_o}
    output 0.299 {miss_aw_ready_o}
    output 0.309 {m_axi_wvalid}
    output 0.333 {dma_aw_ready_o}
    output 0.343 {dma_w_ready_o miss_w_ready_o}
    output 0.373 {miss_b_error_o miss_r_error_o}
    output 0.375 {m_axi_arvalid m_axi_awvalid}
    output 0.387 {miss_b_valid_o}
    output 0.391 {dma_b_error_o dma_r_error_o}
    output 0.393 {dma_b_valid_o dma_r_valid_o miss_r_valid_o}
    output 0.396 {m_axi_wlast}
    output 0.398 {dma_b_tag_o dma_r_data_o dma_r_last_o miss_b_id_o miss_r_data_o miss_r_last_o}
    output 0.449 {m_axi_bready m_axi_rready}
    output 0.633 {dma_r_tag_o}
  }
  scn_miss_maint {
    input  0.654 {op_rsp_i}
    input  0.765 {op_ready_i}
    input  0.767 {op_rsp_valid_i}
    input  0.892 {copy_started_i}
    input  0.899 {copy_done_i}
    output 0.053 {done_o}
    output 0.358 {refused_o}
    output 0.514 {op_bank_o}
    output 0.638 {busy_o}
    output 0.766 {op_valid_o}
  }
  scn_miss_memory_pnr {
    input  0.376 {aw_valid_i}
    input  0.453 {ar_valid_i}
    input  0.603 {miss_b_bank_i}
    input  0.608 {miss_r_valid_i}
    input  0.614 {miss_b_valid_i}
    input  0.656 {read_error_addr_i}
    input  0.658 {miss_w_ready_i}
    input  0.702 {miss_aw_ready_i}
    input  0.724 {write_error_addr_i}
    input  0.744 {write_error_i}
    input  0.753 {miss_ar_ready_i}
    input  0.778 {read_error_i}
    output 0.128 {ar_ready_o}
    output 0.142 {aw_ready_o}
    output 0.145 {miss_ar_len_o}
    output 0.151 {miss_ar_addr_o}
    output 0.165 {miss_ar_cached_o}
    output 0.168 {miss_ar_id_o}
    output 0.217 {miss_aw_len_o}
    output 0.224 {miss_aw_addr_o}
    output 0.234 {miss_aw_id_o}
    output 0.237 {miss_aw_cached_o}
    output 0.310 {b_valid_o}
    output 0.315 {r_valid_o}
    output 0.326 {miss_w_data_o}
    output 0.357 {miss_w_strb_o}
    output 0.414 {miss_ar_valid_o}
    output 0.465 {miss_aw_valid_o}
    output 0.710 {read_err_report_o write_err_report_o}
    output 0.776 {read_err_valid_o write_err_valid_o}
  }
  scn_miss_ops_pnr {
    input  0.210 {walk_valid_i}
    input  0.235 {engine_valid_i}
    input  0.258 {op_valid_i}
    input  0.487 {engine_bank_i}
    input  0.626 {bank_rsp_valid_i}
    input  0.654 {bank_rsp_i}
    input  0.688 {bank_ready_i}
    input  0.776 {claim_maint_i claim_walk_i}
    input  0.818 {claim_valid_i}
    input  0.821 {slice_maint_done_i}
    output 0.102 {copy_done_o}
    output 0.109 {copy_started_o}
    output 0.197 {op_ready_o}
    output 0.234 {engine_rsp_valid_o}
    output 0.236 {engine_ready_o}
    output 0.249 {walk_ready_o}
    output 0.251 {op_rsp_valid_o}
    output 0.284 {walk_rsp_valid_o}
    output 0.299 {walk_rsp_o}
    output 0.308 {bank_req_o}
    output 0.416 {bank_bank_o}
  }
  scn_miss_slice_pnr {
    input  0.603 {b_store_i r_data_i r_last_i}
    input  0.628 {b_error_i r_error_i}
    input  0.654 {op_rsp_i}
    input  0.686 {r_valid_i}
    input  0.691 {b_valid_i}
    input  0.750 {op_rsp_valid_i}
    input  0.776 {pipe_claim_info_i}
    input  0.788 {store_taken_i}
    input  0.804 {op_ready_i}
    input  0.818 {pipe_claim_i}
    input  0.859 {aw_ready_i}
    input  0.873 {ar_ready_i}
    output 0.180 {maint_done_o}
    output 0.223 {read_error_o}
    output 0.257 {write_error_o}
    output 0.277 {write_error_addr_o}
    output 0.345 {read_error_addr_o}
    output 0.506 {store_error_o}
    output 0.528 {answer_error_o}
    output 0.548 {ar_valid_o}
    output 0.562 {buffer_row_o}
    output 0.591 {pipe_wb_tag_o}
    output 0.595 {pipe_wb_way_o}
    output 0.625 {aw_valid_o}
    output 0.629 {pipe_wb_set_o}
    output 0.743 {op_valid_o}
    output 0.824 {store_done_o}
    output 0.842 {answerable_o}
    output 0.866 {pipe_wb_free_o}
    output 0.880 {pipe_blocked_ways_o}
    output 0.888 {pipe_view_o}
  }
  scn_ni_in_arbiter {
    input  0.189 {follow_op_valid_i}
    input  0.264 {reply_op_valid_i}
    input  0.267 {request_op_valid_i}
    input  0.295 {follow_out_valid_i}
    input  0.300 {request_out_valid_i}
    input  0.330 {reply_unlanded_i request_unlanded_i}
    input  0.405 {ack_lookup_i}
    input  0.457 {follow_out_flit_i}
    input  0.478 {request_out_flit_i}
    input  0.481 {reply_lookup_addr_i request_lookup_i}
    input  0.488 {reply_lookup_i}
    input  0.509 {reply_op_bank_i}
    input  0.563 {reply_op_i}
    input  0.626 {bank_rsp_valid_i}
    input  0.654 {bank_rsp_tag_i}
    input  0.688 {bank_ready_i}
    input  0.760 {out_ready_i}
    input  0.777 {request_op_i}
    output 0.188 {follow_out_ready_o}
    output 0.211 {request_out_ready_o}
    output 0.287 {reply_rsp_o}
    output 0.292 {follow_rsp_o}
    output 0.293 {request_rsp_o}
    output 0.388 {reply_grant_o}
    output 0.424 {lookup_addr_o}
    output 0.460 {request_grant_o}
    output 0.469 {out_flit_o}
    output 0.477 {out_valid_o}
    output 0.624 {request_op_taken_o}
    output 0.629 {lookup_unlanded_o}
    output 0.637 {reply_op_taken_o}
  }
  scn_ni_in_err_pnr {
    input  0.677 {report_i}
    input  0.887 {valid_i}
    output 0.710 {report_o}
    output 0.776 {valid_o}
    output 0.865 {ready_o}
  }
  scn_ni_in_follow {
    input  0.654 {rsp_i}
    input  0.709 {rsp_valid_i}
    input  0.813 {out_ready_i}
    output 0.544 {out_flit_o}
    output 0.706 {out_valid_o}
    output 0.812 {op_valid_o}
    output 0.849 {busy_o}
    output 0.884 {busy_way_o}
    output 0.887 {busy_set_o}
  }
  scn_ni_in_reply {
    input  0.060 {incarnation_i}
    input  0.136 {land_err_ready_i}
    input  0.245 {head_err_ready_i}
    input  0.364 {op_taken_i}
    input  0.390 {flit_valid_i}
    input  0.394 {flit_i}
    input  0.613 {lookup_grant_i}
    input  0.654 {rsp_i}
    input  0.714 {rsp_valid_i}
    input  0.954 {lookup_result_i}
    output 0.299 {flit_ready_o}
    output 0.438 {op_req_o}
    output 0.473 {land_err_valid_o}
    output 0.479 {land_err_o}
    output 0.492 {op_bank_o}
    output 0.513 {lookup_request_o}
    output 0.520 {lookup_addr_o}
    output 0.596 {ack_lookup_request_o}
    output 0.671 {unlanded_o}
    output 0.737 {op_valid_o}
    output 0.744 {core_valid_o}
    output 0.894 {core_tag_o}
  }
  scn_ni_in_request {
    input  0.321 {flit_valid_i}
    input  0.360 {head_err_ready_i}
    input  0.377 {op_taken_i}
    input  0.421 {flit_i}
    input  0.541 {lookup_grant_i}
    input  0.577 {follow_ready_i}
    input  0.654 {rsp_i}
    input  0.708 {rsp_valid_i}
    input  0.790 {reply_ready_i}
    input  0.954 {lookup_result_i}
    output 0.114 {job_err_valid_o}
    output 0.224 {op_req_o}
    output 0.286 {flit_ready_o}
    output 0.324 {job_err_o}
    output 0.370 {inc_read_o}
    output 0.520 {lookup_request_o}
    output 0.523 {reply_flit_o}
    output 0.561 {follow_reserve_o}
    output 0.599 {op_bank_o}
    output 0.671 {unlanded_o}
    output 0.701 {reply_valid_o}
    output 0.734 {op_valid_o}
  }
  scn_ni_out_arbiter_pnr {
    input  0.094 {add_lookup_i}
    input  0.154 {direct_lookup_i}
    input  0.157 {check_lookup_i}
    input  0.187 {sched_lookup_i}
    input  0.198 {notify_lookup_i}
    input  0.223 {stale_valid_i}
    input  0.242 {add_unlanded_i}
    input  0.243 {sched_addr_i}
    input  0.244 {direct_unlanded_i}
    input  0.247 {notify_unlanded_i table_unlanded_i}
    input  0.249 {source_unlanded_i}
    input  0.258 {check_addr_i}
    input  0.272 {notify_bank_valid_i}
    input  0.283 {notify_addr_i}
    input  0.290 {add_bank_valid_i}
    input  0.306 {add_addr_i}
    input  0.320 {source_bank_valid_i}
    input  0.325 {direct_addr_i}
    input  0.377 {direct_bank_valid_i notify_line_i}
    input  0.422 {flit_valid_i}
    input  0.423 {notify_err_valid_i}
    input  0.439 {direct_bank_i}
    input  0.440 {source_bank_i}
    input  0.462 {flits_i}
    input  0.468 {add_bank_i}
    input  0.474 {rst_ni}
    input  0.495 {core_err_valid_i}
    input  0.514 {table_err_valid_i}
    input  0.547 {table_err_report_i}
    input  0.552 {xfer_available_i}
    input  0.612 {read_err_valid_i}
    input  0.626 {bank_rsp_valid_i}
    input  0.654 {bank_rsp_resp_i bank_rsp_tag_i}
    input  0.658 {add_bank_req_i}
    input  0.666 {write_err_report_i}
    input  0.688 {bank_ready_i}
    input  0.716 {dram_flit_ready_i}
    input  0.724 {direct_bank_req_i}
    input  0.727 {read_err_report_i}
    input  0.743 {out_ready_i}
    output 0.151 {bank_req_o}
    output 0.198 {flit_ready_o}
    output 0.254 {add_bank_ready_o}
    output 0.260 {notify_bank_ready_o}
    output 0.263 {direct_err_ready_o source_bank_ready_o}
    output 0.271 {direct_bank_ready_o}
    output 0.276 {write_err_ready_o}
    output 0.282 {direct_rsp_valid_o}
    output 0.290 {row_poison_o}
    output 0.295 {notify_row_valid_o}
    output 0.301 {source_row_valid_o}
    output 0.347 {out_valid_o}
    output 0.360 {out_flit_o}
    output 0.381 {notify_err_ready_o}
    output 0.393 {table_err_ready_o}
    output 0.401 {read_err_ready_o}
    output 0.413 {xfer_available_o}
    output 0.416 {bank_o}
    output 0.440 {notify_ready_o remote_ready_o}
    output 0.472 {dram_flit_valid_o}
    output 0.483 {bank_valid_o}
    output 0.535 {lookup_grant_o}
    output 0.572 {lookup_counter_drain_o}
    output 0.618 {lookup_addr_o}
    output 0.627 {lookup_unlanded_o}
    output 0.657 {core_err_ready_o}
    output 0.710 {err_report_o}
    output 0.776 {err_valid_o}
  }
  scn_ni_out_core {
    input  0.107 {reply_tag_i}
    input  0.257 {reply_valid_i}
    input  0.344 {err_ready_i}
    input  0.438 {timeout_i}
    input  0.483 {req_i}
    input  0.682 {req_valid_i}
    input  0.803 {flit_ready_i}
    output 0.447 {rsp_o}
    output 0.506 {err_valid_o}
    output 0.528 {rsp_valid_o}
    output 0.539 {flit_o}
    output 0.579 {flit_valid_o}
    output 0.778 {stale_valid_o}
  }
  scn_ni_out_dma_burst {
    input  0.214 {job_i}
    input  0.368 {r_tag_i}
    input  0.450 {direct_read_i}
    input  0.600 {err_ready_i}
    input  0.603 {r_data_i}
    input  0.608 {direct_row_i r_valid_i}
    input  0.610 {r_error_i}
    input  0.708 {ar_ready_i}
    input  0.840 {direct_free_i}
    input  0.861 {release_ready_i}
    input  0.873 {head_pop_i}
    input  0.903 {row_pop_i}
    output 0.144 {ar_len_o}
    output 0.156 {direct_start_rows_o}
    output 0.198 {direct_start_o}
    output 0.215 {direct_start_last_lane_o}
    output 0.244 {direct_grant_o}
    output 0.252 {direct_beat_o}
    output 0.274 {err_report_o}
    output 0.380 {ar_valid_o}
    output 0.389 {err_valid_o}
    output 0.619 {row_poison_o}
    output 0.679 {head_valid_o}
    output 0.695 {row_valid_o}
    output 0.782 {row_data_o}
    output 0.837 {head_header_o}
    output 0.843 {head_source_lane_o}
  }
  scn_ni_out_dma_direct_pnr {
    input  0.610 {r_error_i}
    input  0.654 {rsp_resp_i rsp_tag_i}
    input  0.719 {rsp_valid_i}
    input  0.730 {bank_ready_i}
    input  0.738 {err_ready_i}
    input  0.749 {r_valid_i}
    input  0.751 {lookup_result_i}
    input  0.757 {read_grant_i}
    input  0.786 {start_last_lane_i}
    input  0.803 {start_i}
    input  0.845 {start_rows_i}
    output 0.161 {free_o}
    output 0.277 {bank_req_o}
    output 0.393 {read_row_o}
    output 0.551 {read_o}
    output 0.562 {bank_o}
    output 0.624 {bank_valid_o}
    output 0.676 {lookup_addr_o}
    output 0.757 {unlanded_o}
    output 0.847 {lookup_o}
  }
  scn_ni_out_dma_write_pnr {
    input  0.529 {flit_valid_i}
    input  0.603 {b_tag_i}
    input  0.608 {b_valid_i}
    input  0.610 {b_error_i}
    input  0.658 {w_ready_i}
    input  0.668 {aw_ready_i}
    input  0.725 {err_ready_i}
    input  0.747 {bank_ready_i}
    input  0.751 {lookup_result_i}
    output 0.170 {aw_len_o}
    output 0.285 {flit_ready_o}
    output 0.311 {w_strb_o}
    output 0.335 {err_report_o}
    output 0.343 {bank_req_o}
    output 0.420 {w_valid_o}
    output 0.425 {aw_valid_o}
    output 0.449 {aw_addr_o w_data_o w_last_o}
    output 0.533 {bank_o}
    output 0.695 {lookup_addr_o}
    output 0.711 {bank_valid_o}
    output 0.759 {unlanded_o}
    output 0.907 {lookup_o}
  }
  scn_ni_out_notifier {
    input  0.386 {incarnation_i}
    input  0.620 {err_ready_i}
    input  0.654 {row_data_i row_index_i}
    input  0.706 {row_valid_i}
    input  0.711 {row_poison_i}
    input  0.741 {bank_ready_i}
    input  0.751 {lookup_result_i}
    input  0.803 {flit_ready_i}
    output 0.539 {flit_o}
    output 0.578 {err_valid_o}
    output 0.579 {flit_valid_o}
    output 0.624 {lookup_line_o}
    output 0.718 {lookup_addr_o}
    output 0.729 {bank_valid_o}
    output 0.754 {unlanded_o}
    output 0.755 {notify_done_o}
    output 0.788 {notify_done_slot_o}
    output 0.803 {lookup_o}
  }
  scn_ni_out_packetizer {
    input  0.158 {head_source_lane_i}
    input  0.164 {head_header_i}
    input  0.219 {row_data_i}
    input  0.306 {row_valid_i}
    input  0.322 {head_valid_i}
    input  0.382 {row_poison_i}
    input  0.418 {head_local_i}
    input  0.803 {flit_ready_i}
    output 0.098 {row_pop_o}
    output 0.128 {head_pop_o}
    output 0.539 {flit_o}
    output 0.579 {flit_valid_o}
  }
  scn_ni_out_source {
    input  0.606 {packet_header_i}
    input  0.654 {row_data_i row_index_i}
    input  0.700 {row_valid_i}
    input  0.711 {row_poison_i}
    input  0.738 {bank_ready_i}
    input  0.873 {head_pop_i}
    input  0.903 {row_out_pop_i}
    output 0.561 {bank_o}
    output 0.583 {head_local_o}
    output 0.619 {row_out_poison_o}
    output 0.621 {packet_ready_o}
    output 0.679 {head_valid_o}
    output 0.681 {bank_valid_o}
    output 0.695 {row_out_valid_o}
    output 0.752 {unlanded_o}
    output 0.782 {row_out_data_o}
    output 0.837 {head_header_o}
    output 0.843 {head_source_lane_o}
  }
  scn_ni_out_table_pnr {
    input  0.380 {packet_ready_i}
    input  0.466 {sched_grant_i}
    input  0.608 {err_ready_i}
    input  0.614 {command_valid_i}
    input  0.619 {command_i}
    input  0.751 {lookup_result_i}
    output 0.140 {dma_release_ready_o}
    output 0.225 {xfer_released_o}
    output 0.315 {inc_read_tile_o}
    output 0.368 {inc_read_o}
    output 0.395 {packet_header_o}
    output 0.449 {xfer_available_o}
    output 0.454 {err_report_o}
    output 0.487 {err_valid_o}
    output 0.743 {check_addr_o}
    output 0.754 {unlanded_o}
    output 0.758 {sched_addr_o}
    output 0.787 {job_o}
    output 0.814 {sched_lookup_o}
    output 0.844 {check_lookup_o}
  }
  scn_noc_if_pnr {
    input  0.524 {reply_out_valid_i}
    input  0.532 {reply_out_flit_i}
    input  0.641 {request_out_flit_i}
    input  0.654 {request_out_valid_i}
    input  0.702 {reply_in_ready_i}
    input  0.715 {request_in_ready_i}
    output 0.241 {reply_out_ready_o}
    output 0.258 {request_out_ready_o}
    output 0.382 {noc_in_credit noc_out_valid}
    output 0.580 {request_in_flit_o}
    output 0.607 {reply_in_flit_o}
    output 0.611 {reply_in_valid_o}
    output 0.680 {request_in_valid_o}
  }
  scn_queue_follow_pnr {
    input  0.114 {engine_set_i}
    input  0.117 {engine_way_i}
    input  0.123 {query_set_i}
    input  0.136 {query_way_i}
    input  0.152 {engine_busy_i}
    input  0.402 {reserve_bank_i}
    input  0.440 {reserve_i}
    input  0.571 {claim_i}
    input  0.844 {release_i}
    input  0.851 {push_i}
    input  0.919 {record_i}
    output 0.381 {grant_o}
    output 0.424 {reserve_ready_o}
    output 0.680 {pending_o}
  }
  scn_reconfig_pnr {
    input  0.329 {art_config_read_active_i}
    input  0.334 {art_config_read_shadow_i}
    input  0.411 {csr_config_commit_index_i}
    input  0.450 {art_config_fence_busy_i}
    input  0.680 {csr_config_shadow_write_i}
    input  0.698 {csr_config_commit_i}
    input  0.702 {bank_rsp_rsp_i}
    input  0.717 {bank_rsp_valid_i}
    input  0.733 {csr_config_read_index_i}
    input  0.752 {bank_req_ready_i}
    input  0.866 {csr_config_shadow_entry_i}
    output 0.082 {art_config_shadow_entry_o}
    output 0.128 {refused_o}
    output 0.158 {art_config_shadow_index_o}
    output 0.226 {art_config_read_index_o}
    output 0.254 {art_config_commit_o}
    output 0.267 {art_config_shadow_write_o}
    output 0.456 {art_config_fence_o}
    output 0.494 {art_config_commit_index_o}
    output 0.513 {csr_config_fence_busy_o}
    output 0.602 {art_config_removed_valid_o}
    output 0.619 {csr_config_read_shadow_o}
    output 0.621 {csr_config_read_active_o}
    output 0.633 {busy_o}
    output 0.715 {art_config_removed_entry_o}
    output 0.791 {bank_req_valid_o}
  }
  scn_spm_top {
    input  0.300 {apb_paddr rst_ni s_axi_araddr s_axi_arlen s_axi_awlen s_axi_awvalid}
    input  0.309 {s_axi_awaddr}
    input  0.312 {s_axi_arsize s_axi_awsize}
    input  0.362 {apb_psel}
    input  0.363 {apb_penable}
    input  0.392 {apb_pwrite}
    input  0.397 {apb_pstrb}
    output 0.300 {apb_prdata apb_pslverr}
    output 0.382 {noc_in_credit noc_out_valid}
    output 0.411 {apb_pready}
  }
  scn_xbar_arbiter_pnr {
    input  0.295 {cand_slot_i}
    input  0.333 {cand_reads_i}
    input  0.340 {cand_writes_i}
    input  0.343 {cand_valid_i}
    input  0.359 {scrub_request_i}
    input  0.366 {bank_ready_i}
    input  0.379 {scrub_row_i}
    input  0.782 {rsp_pop_i}
    input  0.830 {push_i}
    input  0.888 {nack_i}
    output 0.329 {grant_req_o}
    output 0.330 {issue_o}
    output 0.343 {grant_requester_o}
    output 0.413 {grant_o}
    output 0.522 {scrub_grant_o}
  }
  scn_xbar_queue_plain_pnr {
    input  0.671 {issue_i}
    input  0.830 {push_i}
    input  0.850 {push_req_i}
    output 0.658 {cand_valid_o}
    output 0.661 {cand_writes_o}
    output 0.668 {cand_reads_o}
    output 0.706 {cand_slot_o}
  }
  scn_xbar_queue_pnr {
    input  0.658 {push_req_i}
    input  0.671 {issue_i}
    input  0.830 {push_i}
    output 0.658 {cand_valid_o}
    output 0.661 {cand_writes_o}
    output 0.668 {cand_reads_o}
    output 0.706 {cand_slot_o}
  }
  scn_xbar_return_pnr {
    input  0.285 {rsp_valid_i}
    input  0.462 {rsp_i}
    output 0.274 {pop_o}
    output 0.347 {rsp_o}
    output 0.375 {valid_o}
  }
  scn_xbar_steer_pnr {
    input  0.098 {bank_ready_i}
    input  0.585 {req_bank_i}
    input  0.727 {pop_i}
    input  0.752 {req_valid_i}
    output 0.171 {push_o}
    output 0.219 {rsp_pop_o}
    output 0.313 {req_ready_o}
    output 0.807 {init_done_o}
  }
}

set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set_input_delay -clock clk -max [expr {$outside_share * $clk_period}] {*}$reference $data_inputs
set_input_delay -clock clk -min $input_min {*}$reference $data_inputs
set_output_delay -clock clk -max [expr {$outside_share * $clk_period}] {*}$reference [all_outputs]
set_output_delay -clock clk -min $output_min {*}$reference [all_outputs]

set design [current_design]
if {[dict exists $port_budgets $design]} {
  foreach {direction share names} [dict get $port_budgets $design] {
    foreach name $names {
      set ports [get_ports -quiet $name]
      if {[llength $ports] == 0} {
        error "constraint.sdc: $design has no port $name"
      }
      set_${direction}_delay -clock clk -max [expr {$share * $clk_period}] {*}$reference $ports
    }
  }
}

# EXCEPTIONS
# The tile number is a strap held constant while rst_ni is high (interface specification, Ports),
# so no path from it is timed.
set strap_ports [get_ports -quiet tile_id_i*]
if {[llength $strap_ports] > 0} {
  set_false_path -from $strap_ports
}
