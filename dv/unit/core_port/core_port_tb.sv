// Flat wrapper around the core port with a small region table the test programs.
module core_port_tb
  import scn_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,
    input logic             init_done_i,

    // AXI4 SLAVE
    input  logic [ CoreIdW-1:0] s_axi_awid,
    input  logic [  PaddrW-1:0] s_axi_awaddr,
    input  logic [         7:0] s_axi_awlen,
    input  logic [         2:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    input  logic                s_axi_awlock,
    input  logic [         3:0] s_axi_awcache,
    input  logic [         2:0] s_axi_awprot,
    input  logic [AxiUserW-1:0] s_axi_awuser,
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    input  logic [AxiDataW-1:0] s_axi_wdata,
    input  logic [AxiStrbW-1:0] s_axi_wstrb,
    input  logic                s_axi_wlast,
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    output logic [ CoreIdW-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,
    input  logic [ CoreIdW-1:0] s_axi_arid,
    input  logic [  PaddrW-1:0] s_axi_araddr,
    input  logic [         7:0] s_axi_arlen,
    input  logic [         2:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    input  logic                s_axi_arlock,
    input  logic [         3:0] s_axi_arcache,
    input  logic [         2:0] s_axi_arprot,
    input  logic [AxiUserW-1:0] s_axi_aruser,
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    output logic [ CoreIdW-1:0] s_axi_rid,
    output logic [AxiDataW-1:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,

    // REGION TABLE PROGRAMMING
    input logic                   table_write,
    input logic [            2:0] table_index,
    input logic                   table_valid,
    input logic [            1:0] table_kind,
    input logic [  SizeLog2W-1:0] table_size_log2,
    input logic [RegionBaseW-1:0] table_base,
    input logic [       WayW-1:0] table_way,
    input logic [    DomainW-1:0] table_owner,
    input logic                   table_read,
    input logic                   table_write_perm,

    // BANK REQUEST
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

    // BANK RETURN
    input  logic               return_valid,
    output logic               return_ready,
    input  logic [ReqTagW-1:0] return_rtag,
    input  logic [        1:0] return_resp,
    input  logic [   RowW-1:0] return_data,

    // NI-OUT
    output logic                remote_valid,
    input  logic                remote_ready,
    output logic                remote_write,
    output logic [  PaddrW-1:0] remote_addr,
    output logic [ DomainW-1:0] remote_domain,
    output logic [RowBytes-1:0] remote_strb,
    output logic [    RowW-1:0] remote_data,
    output logic [CoreTagW-1:0] remote_tag,
    input  logic                remote_rsp_valid,
    input  logic                remote_rsp_error,
    input  logic [CoreTagW-1:0] remote_rsp_tag,
    input  logic [    RowW-1:0] remote_rsp_data,

    // MISS UNIT ANSWERS
    input  logic                miss_valid,
    output logic                miss_ready,
    input  logic [CoreTagW-1:0] miss_tag,
    input  logic                miss_error,
    input  logic [    RowW-1:0] miss_data,

    // ERROR LOG
    output logic                             err_valid,
    output logic [                      3:0] err_cls,
    output logic [               PaddrW-1:0] err_addr,
    output logic [           ErrSourceW-1:0] err_source,
    // INCARNATION TABLE, entry t at bits 8t+7:8t, answered the next cycle
    input  logic [         IncarnationW-1:0] incarnation_i,
    input  logic [NumTiles*IncarnationW-1:0] inc_table_i,

    // WRITE FENCE
    input  logic       lookup_epoch,
    output logic [1:0] lookup_unlanded
);

  localparam int unsigned Entries = 8;

`ifdef SCN_SPM_BUILD
  localparam bit Spm = 1'b1;
`else
  localparam bit Spm = 1'b0;
`endif

  scn_art_lookup_if lookup ();

  assign lookup.epoch = lookup_epoch;
  assign lookup_unlanded = lookup.unlanded;
  scn_bank_req_if bank_req ();
  scn_bank_rsp_if bank_rsp ();
  scn_remote_if remote ();
  scn_miss_rsp_if miss_rsp ();

  // MISS UNIT ANSWERS
  assign miss_rsp.valid = miss_valid;
  assign miss_ready = miss_rsp.ready;
  assign miss_rsp.rsp.tag = miss_tag;
  assign miss_rsp.rsp.error = miss_error;
  assign miss_rsp.rsp.data = miss_data;
  scn_err_if err ();

  // REGION TABLE
  region_t table_q[Entries];

  always_ff @(posedge clk_i) begin
    if (table_write) begin
      table_q[table_index].valid <= table_valid;
      table_q[table_index].kind <= region_kind_e'(table_kind);
      table_q[table_index].size_log2 <= table_size_log2;
      table_q[table_index].base <= table_base;
      table_q[table_index].way <= table_way;
      table_q[table_index].owner <= table_owner;
      table_q[table_index].local_perm <= '{read: table_read, write: table_write_perm};
      table_q[table_index].remote_perm <= '0;
    end
  end

  always_comb begin
    lookup.result = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      logic [PaddrW-1:0] base;
      base = {table_q[entry].base, {RegionMinLog2{1'b0}}};
      if (table_q[entry].valid
          && ((lookup.addr >> table_q[entry].size_log2) == (base >> table_q[entry].size_log2))) begin
        lookup.result.hit = 1'b1;
        lookup.result.index = RegionIdxW'(entry);
        lookup.result.region = table_q[entry];
      end
    end
  end

  // BANK SIDE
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

  assign bank_rsp.valid = return_valid;
  assign return_ready = bank_rsp.ready;
  assign bank_rsp.rsp.requester = ReqCore;
  assign bank_rsp.rsp.rtag = return_rtag;
  assign bank_rsp.rsp.resp = bank_resp_e'(return_resp);
  assign bank_rsp.rsp.data = return_data;

  // NI-OUT SIDE
  assign remote_valid = remote.req_valid;
  assign remote.req_ready = remote_ready;
  assign remote_write = remote.req.write;
  assign remote_addr = remote.req.addr;
  assign remote_domain = remote.req.domain;
  assign remote_strb = remote.req.strb;
  assign remote_data = remote.req.data;
  assign remote_tag = remote.req.tag;
  assign remote.rsp_valid = remote_rsp_valid;
  assign remote.rsp.error = remote_rsp_error;
  assign remote.rsp.tag = remote_rsp_tag;
  assign remote.rsp.data = remote_rsp_data;

  // ERROR LOG SIDE
  assign err_valid = err.valid;
  assign err_cls = err.report.cls;
  assign err_addr = err.report.addr;
  assign err_source = err.report.source;

  scn_core_port #(
      .Spm(Spm)
  ) u_core_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_id_i      (tile_id_i),
      .init_done_i    (init_done_i),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awlock   (s_axi_awlock),
      .s_axi_awcache  (s_axi_awcache),
      .s_axi_awprot   (s_axi_awprot),
      .s_axi_awuser   (s_axi_awuser),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arlock   (s_axi_arlock),
      .s_axi_arcache  (s_axi_arcache),
      .s_axi_arprot   (s_axi_arprot),
      .s_axi_aruser   (s_axi_aruser),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .lookup         (lookup),
      .bank_req       (bank_req),
      .bank_rsp       (bank_rsp),
      .remote         (remote),
      .miss_rsp       (miss_rsp),
      .err            (err),
      .incarnation_i  (incarnation_i),
      .inc_read_o     (inc_read),
      .inc_read_tile_o(inc_read_tile),
      .inc_read_data_i(inc_read_data)
  );

  logic                    inc_read;
  logic [       TileW-1:0] inc_read_tile;
  logic [IncarnationW-1:0] inc_read_data;

  always_ff @(posedge clk_i) begin
    if (inc_read) begin
      inc_read_data <= inc_table_i[inc_read_tile*IncarnationW+:IncarnationW];
    end
  end

endmodule
