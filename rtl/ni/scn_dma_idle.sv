// Memory side of the DRAM burst interface where no memory port serves it: nothing is accepted or answered.
module scn_dma_idle
  import scn_pkg::*;
(
    scn_dma_if.mem mem
);

  assign mem.ar_ready = 1'b0;
  assign mem.r_valid  = 1'b0;
  assign mem.r_data   = '0;
  assign mem.r_tag    = '0;
  assign mem.r_last   = 1'b0;
  assign mem.r_error  = 1'b0;
  assign mem.aw_ready = 1'b0;
  assign mem.w_ready  = 1'b0;
  assign mem.b_valid  = 1'b0;
  assign mem.b_tag    = '0;
  assign mem.b_error  = 1'b0;

  logic unused_requests;
  assign unused_requests = ^{mem.ar_valid, mem.ar_addr, mem.ar_len, mem.ar_tag, mem.aw_valid, mem.aw_addr, mem.aw_len,
      mem.aw_tag, mem.w_valid, mem.w_data, mem.w_strb, mem.w_last};

endmodule
