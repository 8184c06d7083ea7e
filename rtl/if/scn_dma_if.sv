// NI-out DRAM bursts to the memory port of the cache build.
interface scn_dma_if;
  import scn_pkg::*;

  // READ BURSTS
  logic                ar_valid;
  logic                ar_ready;
  logic [  PaddrW-1:0] ar_addr;
  logic [ AxiLenW-1:0] ar_len;  // beats less one, at most 15
  logic [ DmaTagW-1:0] ar_tag;

  // Read data always sinks: NI-out holds buffer space for every beat before it asks
  logic                r_valid;
  logic [AxiDataW-1:0] r_data;
  logic [ DmaTagW-1:0] r_tag;
  logic                r_last;
  logic                r_error;

  // WRITE BURSTS
  logic                aw_valid;
  logic                aw_ready;
  logic [  PaddrW-1:0] aw_addr;
  logic [ AxiLenW-1:0] aw_len;
  logic [ DmaTagW-1:0] aw_tag;

  logic                w_valid;
  logic                w_ready;
  logic [AxiDataW-1:0] w_data;
  logic [AxiStrbW-1:0] w_strb;
  logic                w_last;

  logic                b_valid;
  logic [ DmaTagW-1:0] b_tag;
  logic                b_error;

  modport dma(
      output ar_valid,
      input ar_ready,
      output ar_addr,
      output ar_len,
      output ar_tag,
      input r_valid,
      input r_data,
      input r_tag,
      input r_last,
      input r_error,
      output aw_valid,
      input aw_ready,
      output aw_addr,
      output aw_len,
      output aw_tag,
      output w_valid,
      input w_ready,
      output w_data,
      output w_strb,
      output w_last,
      input b_valid,
      input b_tag,
      input b_error
  );
  modport mem(
      input ar_valid,
      output ar_ready,
      input ar_addr,
      input ar_len,
      input ar_tag,
      output r_valid,
      output r_data,
      output r_tag,
      output r_last,
      output r_error,
      input aw_valid,
      output aw_ready,
      input aw_addr,
      input aw_len,
      input aw_tag,
      input w_valid,
      output w_ready,
      input w_data,
      input w_strb,
      input w_last,
      output b_valid,
      output b_tag,
      output b_error
  );
endinterface
