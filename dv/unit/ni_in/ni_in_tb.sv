// NI-in with its interfaces flattened and a small region table for the testbench.
module ni_in_tb
  import scn_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic [                TileW-1:0] tile_id_i,
    input logic [         IncarnationW-1:0] incarnation_i,
    input logic [NumTiles*IncarnationW-1:0] inc_table_i,    // entry t at bits 8t+7:8t

    // Region table, written while in reset
    input logic                       region_write,
    input logic [                2:0] region_index,
    input logic [$bits(region_t)-1:0] region_entry,

    input  logic             request_valid,
    input  logic             request_head,
    input  logic             request_tail,
    input  logic             request_poison,
    input  logic [FlitW-1:0] request_data,
    output logic             request_ready,

    input  logic             reply_valid,
    input  logic             reply_head,
    input  logic             reply_tail,
    input  logic             reply_poison,
    input  logic [FlitW-1:0] reply_data,
    output logic             reply_ready,

    output logic             out_valid,
    output logic             out_cls,
    output logic             out_head,
    output logic             out_tail,
    output logic             out_poison,
    output logic [FlitW-1:0] out_data,
    input  logic             out_ready,

    output logic                bank_valid,
    input  logic                bank_ready,
    output logic [   BankW-1:0] bank_bank,
    output logic [         2:0] bank_op,
    output logic                bank_cached,
    output logic [    WayW-1:0] bank_way,
    output logic [    TagW-1:0] bank_tag,
    output logic [BankSetW-1:0] bank_set,
    output logic                bank_row,
    output logic [ DomainW-1:0] bank_owner,
    output logic [RowBytes-1:0] bank_strb,
    output logic [    RowW-1:0] bank_data,
    output logic [ ReqTagW-1:0] bank_rtag,

    input  logic               rsp_valid,
    output logic               rsp_ready,
    input  logic [ReqTagW-1:0] rsp_rtag,
    input  logic [        1:0] rsp_resp,
    input  logic [   RowW-1:0] rsp_data,

    output logic                core_valid,
    output logic                core_error,
    output logic [CoreTagW-1:0] core_tag,
    output logic [    RowW-1:0] core_data,

    output logic                             follow_reserve,
    output logic [                BankW-1:0] follow_reserve_bank,
    input  logic                             follow_reserve_ready,
    input  logic                             follow_valid,
    input  logic [$bits(queue_follow_t)-1:0] follow_record,
    output logic                             follow_ready,
    output logic                             engine_busy,
    output logic [                 WayW-1:0] engine_way,
    output logic [                 SetW-1:0] engine_set,

    output logic                  err_valid,
    output logic [           3:0] err_cls,
    output logic [    PaddrW-1:0] err_addr,
    output logic [ErrSourceW-1:0] err_source,

    // WRITE FENCE
    input  logic       lookup_epoch,
    output logic [1:0] lookup_unlanded
);

  localparam int unsigned NumTableEntries = 8;

  scn_flit_if request_in ();
  scn_flit_if reply_in ();
  scn_flit_if reply_out ();
  scn_bank_req_if bank_req ();
  scn_bank_rsp_if bank_rsp ();
  scn_art_lookup_if art_lookup ();

  assign art_lookup.epoch = lookup_epoch;
  assign lookup_unlanded  = art_lookup.unlanded;
  scn_core_reply_if core_reply ();
  scn_err_if err ();
  scn_queue_follow_if follow ();

  csr_config_t config_value;

  assign config_value = '{incarnation: incarnation_i, remote_timeout: '0, memory_tile: '0};

  assign request_in.valid = request_valid;
  assign request_in.flit = '{
          cls: ClassRequest,
          head: request_head,
          tail: request_tail,
          poison: request_poison,
          data: request_data
      };
  assign request_ready = request_in.ready;

  assign reply_in.valid = reply_valid;
  assign reply_in.flit = '{
          cls: ClassReply,
          head: reply_head,
          tail: reply_tail,
          poison: reply_poison,
          data: reply_data
      };
  assign reply_ready = reply_in.ready;

  assign out_valid = reply_out.valid;
  assign out_cls = reply_out.flit.cls;
  assign out_head = reply_out.flit.head;
  assign out_tail = reply_out.flit.tail;
  assign out_poison = reply_out.flit.poison;
  assign out_data = reply_out.flit.data;
  assign reply_out.ready = out_ready;

  assign bank_valid = bank_req.valid;
  assign bank_req.ready = bank_ready;
  assign bank_bank = bank_req.bank;
  assign bank_op = bank_req.req.op;
  assign bank_cached = bank_req.req.cached;
  assign bank_way = bank_req.req.way;
  assign bank_tag = bank_req.req.tag;
  assign bank_set = bank_req.req.bank_set;
  assign bank_row = bank_req.req.row;
  assign bank_owner = bank_req.req.owner;
  assign bank_strb = bank_req.req.strb;
  assign bank_data = bank_req.req.data;
  assign bank_rtag = bank_req.req.rtag;

  assign bank_rsp.valid = rsp_valid;
  assign bank_rsp.rsp = '{
          poison: '0,
          requester: ReqNiIn,
          rtag: rsp_rtag,
          resp: bank_resp_e'(rsp_resp),
          data: rsp_data
      };
  assign rsp_ready = bank_rsp.ready;

  assign core_valid = core_reply.valid;
  assign core_error = core_reply.error;
  assign core_tag = core_reply.tag;
  assign core_data = core_reply.data;

  assign follow_reserve = follow.reserve;
  assign engine_busy = follow.engine_busy;
  assign engine_way = follow.engine_way;
  assign engine_set = follow.engine_set;
  assign follow_reserve_bank = follow.reserve_bank;
  assign follow.reserve_ready = follow_reserve_ready;
  assign follow.valid = follow_valid;
  assign follow.record = queue_follow_t'(follow_record);
  assign follow_ready = follow.ready;

  assign err_valid = err.valid;
  assign err_cls = err.report.cls;
  assign err_addr = err.report.addr;
  assign err_source = err.report.source;

  // REGION TABLE, lowest matching index wins
  region_t table_entry[NumTableEntries];

  always_ff @(posedge clk_i) begin
    if (region_write) begin
      table_entry[region_index] <= region_t'(region_entry);
    end
  end

  always_comb begin
    art_lookup.result = '0;
    for (int entry = NumTableEntries - 1; entry >= 0; entry--) begin
      if (table_entry[entry].valid && region_match(table_entry[entry], art_lookup.addr)) begin
        art_lookup.result.hit = 1'b1;
        art_lookup.result.index = RegionIdxW'(entry);
        art_lookup.result.region = table_entry[entry];
      end
    end
  end

  // Only size and base take part in the match
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic region_match(region_t entry, logic [PaddrW-1:0] addr);
    int unsigned size;
    size = (int'(entry.size_log2) < RegionMinLog2) ? RegionMinLog2 : int'(entry.size_log2);
    for (int unsigned bit_index = RegionMinLog2; bit_index < PaddrW; bit_index++) begin
      if ((bit_index >= size) && (addr[bit_index] != entry.base[bit_index-RegionMinLog2])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  scn_ni_in u_ni_in (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_id_i      (tile_id_i),
      .config_i       (config_value),
      .request_in     (request_in),
      .reply_in       (reply_in),
      .reply_out      (reply_out),
      .bank_req       (bank_req),
      .bank_rsp       (bank_rsp),
      .art_lookup     (art_lookup),
      .core_reply     (core_reply),
      .follow         (follow),
      .err            (err),
      .inc_read_o     (inc_read),
      .inc_read_tile_o(inc_read_tile),
      .inc_read_data_i(inc_read_data)
  );

  // INCARNATION TABLE, read like the register block's port
  logic                    inc_read;
  logic [       TileW-1:0] inc_read_tile;
  logic [IncarnationW-1:0] inc_read_data;

  always_ff @(posedge clk_i) begin
    if (inc_read) begin
      inc_read_data <= inc_table_i[inc_read_tile*IncarnationW+:IncarnationW];
    end
  end

endmodule
