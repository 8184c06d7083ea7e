// Network output with a small region table and incarnation table, other ports flattened for the testbench.
module ni_out_tb
  import scn_pkg::*;
#(
    parameter int unsigned TableEntries = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,
    input logic [     31:0] remote_timeout_i,
    input logic [      7:0] incarnation_i,
    input logic [TileW-1:0] memory_tile_i,

    // COMMANDS AND DRAINS
    input  logic                        command_valid,
    input  logic [$bits(command_t)-1:0] command,
    output logic                        xfer_available,
    output logic                        xfer_released,
    input  logic                        notify_valid,
    output logic                        notify_ready,
    input  logic [    CounterSlotW-1:0] notify_slot,
    input  logic [          PaddrW-1:0] notify_line,
    output logic                        notify_done,
    output logic [    CounterSlotW-1:0] notify_done_slot,

    // CORE REMOTE OPS
    input  logic                           remote_req_valid,
    output logic                           remote_req_ready,
    input  logic [$bits(remote_req_t)-1:0] remote_req,
    output logic                           remote_rsp_valid,
    output logic                           remote_rsp_error,
    output logic [           CoreTagW-1:0] remote_rsp_tag,
    output logic [               RowW-1:0] remote_rsp_data,
    input  logic                           reply_valid,
    input  logic                           reply_error,
    input  logic [           CoreTagW-1:0] reply_tag,
    input  logic [               RowW-1:0] reply_data,

    // TABLE LOADING
    input logic                            region_we,
    input logic [$clog2(TableEntries)-1:0] region_index,
    input logic [     $bits(region_t)-1:0] region_value,
    input logic                            inc_we,
    input logic [               TileW-1:0] inc_index,
    input logic [        IncarnationW-1:0] inc_value,
    input logic                            removed_valid,
    input logic [     $bits(region_t)-1:0] removed_value,

    // BANKS
    output logic                bank_req_valid,
    input  logic                bank_req_ready,
    output logic [   BankW-1:0] bank_req_bank,
    output logic [         2:0] bank_req_op,
    output logic                bank_req_cached,
    output logic [    WayW-1:0] bank_req_way,
    output logic [    TagW-1:0] bank_req_tag,
    output logic [BankSetW-1:0] bank_req_bank_set,
    output logic                bank_req_row,
    output logic [ DomainW-1:0] bank_req_owner,
    output logic [ ReqTagW-1:0] bank_req_rtag,
    output logic [    RowW-1:0] bank_req_data,
    output logic [RowBytes-1:0] bank_req_strb,
    input  logic                bank_rsp_valid,
    output logic                bank_rsp_ready,
    input  logic [ ReqTagW-1:0] bank_rsp_rtag,
    input  logic [         1:0] bank_rsp_resp,
    input  logic [    RowW-1:0] bank_rsp_data,

    // REQUEST CLASS OUTPUT
    output logic             out_valid,
    input  logic             out_ready,
    output logic             out_cls,
    output logic             out_head,
    output logic             out_tail,
    output logic             out_poison,
    output logic [FlitW-1:0] out_data,

    // DRAM BURSTS
    output logic                dma_ar_valid,
    input  logic                dma_ar_ready,
    output logic [  PaddrW-1:0] dma_ar_addr,
    output logic [ AxiLenW-1:0] dma_ar_len,
    output logic [ DmaTagW-1:0] dma_ar_tag,
    input  logic                dma_r_valid,
    input  logic [AxiDataW-1:0] dma_r_data,
    input  logic [ DmaTagW-1:0] dma_r_tag,
    input  logic                dma_r_last,
    input  logic                dma_r_error,
    output logic                dma_aw_valid,
    input  logic                dma_aw_ready,
    output logic [  PaddrW-1:0] dma_aw_addr,
    output logic [ AxiLenW-1:0] dma_aw_len,
    output logic [ DmaTagW-1:0] dma_aw_tag,
    output logic                dma_w_valid,
    input  logic                dma_w_ready,
    output logic [AxiDataW-1:0] dma_w_data,
    output logic [AxiStrbW-1:0] dma_w_strb,
    output logic                dma_w_last,
    input  logic                dma_b_valid,
    input  logic [ DmaTagW-1:0] dma_b_tag,
    input  logic                dma_b_error,

    // ERROR LOG AND LOOKUP COUNT
    output logic                  err_valid,
    output logic [           3:0] err_cls,
    output logic [    PaddrW-1:0] err_addr,
    output logic [ErrSourceW-1:0] err_source,

    // WRITE FENCE
    input  logic       lookup_epoch,
    output logic [1:0] lookup_unlanded,

    // LOOKUPS, observed
    output logic [PaddrW-1:0] lookup_addr,
    output logic              lookup_counter_drain
);

  // The spm build of the unit comes from a define, as the test builds take no parameters.
`ifdef SCN_SPM_BUILD
  localparam bit Spm = 1'b1;
`else
  localparam bit Spm = 1'b0;
`endif

  // Simulation starts from random inputs, so the checkers stay off until the first clock edge has passed.
  // The flag needs a known value before the first edge, which only a testbench may give it.
  // verilator lint_off PROCASSINIT
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end
  // verilator lint_on PROCASSINIT

  assign rst_n = rst_ni && started;

  scn_ni_command_if command_port ();
  scn_remote_if remote_port ();
  scn_core_reply_if core_reply ();
  scn_art_lookup_if lookup ();

  assign lookup.epoch = lookup_epoch;
  assign lookup_unlanded = lookup.unlanded;
  assign lookup_addr = lookup.addr;
  assign lookup_counter_drain = lookup.counter_drain;
  scn_bank_req_if bank_req ();
  scn_bank_rsp_if bank_rsp ();
  scn_flit_if request_out ();
  scn_dma_if dma ();
  scn_err_if err ();

  csr_config_t                    config_value;
  logic                           inc_read;
  logic        [       TileW-1:0] inc_read_tile;
  logic        [IncarnationW-1:0] inc_read_data;

  assign config_value.incarnation = incarnation_i;
  assign config_value.remote_timeout = remote_timeout_i;
  assign config_value.memory_tile = memory_tile_i;

  // REGION TABLE
  // Lowest matching index wins, as in the region table; an entry below 1 KiB matches as 1 KiB.
  region_t regions[TableEntries];

  always_ff @(posedge clk_i) begin
    if (region_we) begin
      regions[region_index] <= region_t'(region_value);
    end
  end

  // A counter drain that finds no entry takes the removed entry when it covers the line, as index 63.
  region_t removed;
  logic    removed_covers;

  assign removed = region_t'(removed_value);
  assign removed_covers = removed_valid
      && ((lookup.addr >> removed.size_log2) == ({removed.base, {RegionMinLog2{1'b0}}} >> removed.size_log2));

  always_comb begin
    lookup.result = '0;
    if (lookup.counter_drain && removed_covers) begin
      lookup.result.hit = 1'b1;
      lookup.result.index = '1;
      lookup.result.region = removed;
    end
    for (int entry = TableEntries - 1; entry >= 0; entry--) begin
      logic [5:0] shift;
      logic [PaddrW-1:0] base;
      shift = (regions[entry].size_log2 < 6'(RegionMinLog2)) ? 6'(RegionMinLog2) : regions[entry].size_log2;
      base = {regions[entry].base, {RegionMinLog2{1'b0}}};
      if (regions[entry].valid && ((lookup.addr >> shift) == (base >> shift))) begin
        lookup.result.hit = 1'b1;
        lookup.result.index = RegionIdxW'(entry);
        lookup.result.region = regions[entry];
      end
    end
  end

  // INCARNATION TABLE
  logic [IncarnationW-1:0] inc_table[NumTiles];

  always_ff @(posedge clk_i) begin
    if (inc_we) begin
      inc_table[inc_index] <= inc_value;
    end
    if (inc_read) begin
      inc_read_data <= inc_table[inc_read_tile];
    end
  end

  // PORTS
  assign command_port.command_valid = command_valid;
  assign command_port.command = command_t'(command);
  assign command_port.xfer_claimed = command_valid;
  assign command_port.notify_valid = notify_valid;
  assign command_port.notify.slot = notify_slot;
  assign command_port.notify.line_addr = notify_line;
  assign xfer_available = command_port.xfer_available;
  assign xfer_released = command_port.xfer_released;
  assign notify_ready = command_port.notify_ready;
  assign notify_done = command_port.notify_done;
  assign notify_done_slot = command_port.notify_done_slot;

  assign remote_port.req_valid = remote_req_valid;
  assign remote_port.req = remote_req_t'(remote_req);
  assign remote_req_ready = remote_port.req_ready;
  assign remote_rsp_valid = remote_port.rsp_valid;
  assign remote_rsp_error = remote_port.rsp.error;
  assign remote_rsp_tag = remote_port.rsp.tag;
  assign remote_rsp_data = remote_port.rsp.data;

  assign core_reply.valid = reply_valid;
  assign core_reply.error = reply_error;
  assign core_reply.tag = reply_tag;
  assign core_reply.data = reply_data;

  assign bank_req_valid = bank_req.valid;
  assign bank_req.ready = bank_req_ready;
  assign bank_req_bank = bank_req.bank;
  assign bank_req_op = bank_req.req.op;
  assign bank_req_cached = bank_req.req.cached;
  assign bank_req_way = bank_req.req.way;
  assign bank_req_tag = bank_req.req.tag;
  assign bank_req_bank_set = bank_req.req.bank_set;
  assign bank_req_row = bank_req.req.row;
  assign bank_req_owner = bank_req.req.owner;
  assign bank_req_rtag = bank_req.req.rtag;
  assign bank_req_data = bank_req.req.data;
  assign bank_req_strb = bank_req.req.strb;

  assign bank_rsp.valid = bank_rsp_valid;
  assign bank_rsp_ready = bank_rsp.ready;
  assign bank_rsp.rsp.requester = ReqNiOut;
  assign bank_rsp.rsp.rtag = bank_rsp_rtag;
  assign bank_rsp.rsp.resp = bank_resp_e'(bank_rsp_resp);
  assign bank_rsp.rsp.data = bank_rsp_data;

  assign out_valid = request_out.valid;
  assign request_out.ready = out_ready;
  assign out_cls = request_out.flit.cls;
  assign out_head = request_out.flit.head;
  assign out_tail = request_out.flit.tail;
  assign out_poison = request_out.flit.poison;
  assign out_data = request_out.flit.data;

  assign dma_ar_valid = dma.ar_valid;
  assign dma.ar_ready = dma_ar_ready;
  assign dma_ar_addr = dma.ar_addr;
  assign dma_ar_len = dma.ar_len;
  assign dma_ar_tag = dma.ar_tag;
  assign dma.r_valid = dma_r_valid;
  assign dma.r_data = dma_r_data;
  assign dma.r_tag = dma_r_tag;
  assign dma.r_last = dma_r_last;
  assign dma.r_error = dma_r_error;
  assign dma_aw_valid = dma.aw_valid;
  assign dma.aw_ready = dma_aw_ready;
  assign dma_aw_addr = dma.aw_addr;
  assign dma_aw_len = dma.aw_len;
  assign dma_aw_tag = dma.aw_tag;
  assign dma_w_valid = dma.w_valid;
  assign dma.w_ready = dma_w_ready;
  assign dma_w_data = dma.w_data;
  assign dma_w_strb = dma.w_strb;
  assign dma_w_last = dma.w_last;
  assign dma.b_valid = dma_b_valid;
  assign dma.b_tag = dma_b_tag;
  assign dma.b_error = dma_b_error;

  assign err_valid = err.valid;
  assign err_cls = err.report.cls;
  assign err_addr = err.report.addr;
  assign err_source = err.report.source;

  scn_ni_out #(
      .Spm(Spm)
  ) u_ni_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .tile_id_i      (tile_id_i),
      .config_i       (config_value),
      .command        (command_port),
      .remote         (remote_port),
      .core_reply     (core_reply),
      .lookup         (lookup),
      .bank_req       (bank_req),
      .bank_rsp       (bank_rsp),
      .inc_read_o     (inc_read),
      .inc_read_tile_o(inc_read_tile),
      .inc_read_data_i(inc_read_data),
      .request_out    (request_out),
      .dma            (dma),
      .err            (err)
  );

endmodule
