// Shared ports of the network output: region lookups, bank requests, request flits and error reports.
module scn_ni_out_arbiter
  import scn_pkg::*;
#(
    parameter bit Spm = 1'b0,
    parameter int unsigned NotifyBit = ReqTagW - 1,  // rtag of a counter line read
    parameter int unsigned DmaBit = ReqTagW - 2,  // rtag of a DRAM counter add
    parameter int unsigned DirectBit = ReqTagW - 3,  // with DmaBit, rtag of a direct row write
    localparam int unsigned LookupClients = 5,
    localparam int unsigned FlitSources = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // PORTS CLOSED IN RESET
    input  logic xfer_available_i,
    input  logic notify_ready_i,
    input  logic remote_ready_i,
    output logic xfer_available_o,
    output logic notify_ready_o,
    output logic remote_ready_o,

    // REGION LOOKUPS
    input logic check_lookup_i,
    input logic [PaddrW-1:0] check_addr_i,
    input logic sched_lookup_i,
    input logic [PaddrW-1:0] sched_addr_i,
    input logic notify_lookup_i,
    input logic [PaddrW-1:0] notify_addr_i,
    input logic notify_line_i,  // the notifier looks up its counter line
    input logic add_lookup_i,
    input logic [PaddrW-1:0] add_addr_i,
    input logic direct_lookup_i,
    input logic [PaddrW-1:0] direct_addr_i,
    output logic [LookupClients-1:0] lookup_grant_o,
    output logic [PaddrW-1:0] lookup_addr_o,
    output logic lookup_counter_drain_o,

    // UNLANDED WRITES
    input  logic [1:0] table_unlanded_i,
    input  logic [1:0] source_unlanded_i,
    input  logic [1:0] notify_unlanded_i,
    input  logic [1:0] direct_unlanded_i,
    input  logic [1:0] add_unlanded_i,
    output logic [1:0] lookup_unlanded_o,

    // BANK REQUESTS
    input  logic                  source_bank_valid_i,
    output logic                  source_bank_ready_o,
    input  logic      [BankW-1:0] source_bank_i,
    input  bank_req_t             source_bank_req_i,
    input  logic                  notify_bank_valid_i,
    output logic                  notify_bank_ready_o,
    input  logic      [BankW-1:0] notify_bank_i,
    input  bank_req_t             notify_bank_req_i,
    input  logic                  add_bank_valid_i,
    output logic                  add_bank_ready_o,
    input  logic      [BankW-1:0] add_bank_i,
    input  bank_req_t             add_bank_req_i,
    input  logic                  direct_bank_valid_i,
    output logic                  direct_bank_ready_o,
    input  logic      [BankW-1:0] direct_bank_i,
    input  bank_req_t             direct_bank_req_i,
    output logic                  bank_valid_o,
    input  logic                  bank_ready_i,
    output logic      [BankW-1:0] bank_o,
    output bank_req_t             bank_req_o,

    // BANK RESPONSES
    input  logic                     bank_rsp_valid_i,
    input  logic       [ReqTagW-1:0] bank_rsp_tag_i,
    input  bank_resp_e               bank_rsp_resp_i,
    output logic                     bank_rsp_ready_o,
    output logic                     source_row_valid_o,
    output logic                     notify_row_valid_o,
    output logic                     direct_rsp_valid_o,
    output logic                     row_poison_o,

    // REQUEST FLITS
    // Source 0 is the packetizer, ahead of the split into DRAM write bursts.
    input  logic  [FlitSources-1:0] flit_valid_i,
    output logic  [FlitSources-1:0] flit_ready_o,
    input  flit_t                   flits_i          [FlitSources],
    output logic                    dram_flit_valid_o,
    input  logic                    dram_flit_ready_i,
    output logic                    out_valid_o,
    input  logic                    out_ready_i,
    output flit_t                   out_flit_o,

    // ERROR REPORTS
    input  logic        stale_valid_i,
    input  err_report_t stale_report_i,
    input  logic        core_err_valid_i,
    output logic        core_err_ready_o,
    input  err_report_t core_err_report_i,
    input  logic        table_err_valid_i,
    output logic        table_err_ready_o,
    input  err_report_t table_err_report_i,
    input  logic        notify_err_valid_i,
    output logic        notify_err_ready_o,
    input  err_report_t notify_err_report_i,
    input  logic        read_err_valid_i,
    output logic        read_err_ready_o,
    input  err_report_t read_err_report_i,
    input  logic        write_err_valid_i,
    output logic        write_err_ready_o,
    input  err_report_t write_err_report_i,
    input  logic        direct_err_valid_i,
    output logic        direct_err_ready_o,
    input  err_report_t direct_err_report_i,
    output logic        err_valid_o,
    output err_report_t err_report_o
);

  // BANK RESPONSES
  assign row_poison_o = (bank_rsp_resp_i != BrspOkay);
  assign source_row_valid_o = bank_rsp_valid_i && !bank_rsp_tag_i[NotifyBit] && !bank_rsp_tag_i[DmaBit];
  assign notify_row_valid_o = bank_rsp_valid_i && bank_rsp_tag_i[NotifyBit];
  assign direct_rsp_valid_o = bank_rsp_valid_i && !bank_rsp_tag_i[NotifyBit] && bank_rsp_tag_i[DmaBit]
      && bank_rsp_tag_i[DirectBit];

  // DRAM ROUTE
  logic                   dram_route;
  logic                   dram_route_q;
  logic                   packet_flit_valid;
  logic                   packet_flit_ready;
  logic [FlitSources-1:0] flit_valid;
  logic [FlitSources-1:0] flit_ready;

  assign packet_flit_valid = flit_valid_i[0];
  assign flit_valid[FlitSources-1:1] = flit_valid_i[FlitSources-1:1];
  assign flit_ready_o = {flit_ready[FlitSources-1:1], packet_flit_ready};

  // Transfer packets with a DRAM target leave as write bursts in the cache build.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dram_route_q <= 1'b0;
    end else if (packet_flit_valid && flits_i[0].head) begin
      dram_route_q <= dram_route;
    end
  end

  noc_header_t packet_flit_header;

  assign packet_flit_header = noc_header_t'(flits_i[0].data);

  logic unused_header;
  assign unused_header = ^packet_flit_header;
  assign dram_route = flits_i[0].head ? (!Spm && !packet_flit_header.target[TileBit]) : dram_route_q;
  assign flit_valid[0] = packet_flit_valid && !dram_route;
  assign dram_flit_valid_o = packet_flit_valid && dram_route;
  assign packet_flit_ready = dram_route ? dram_flit_ready_i : flit_ready[0];

  // REGION LOOKUP PORT
  // Rotating priority between the checker, the scheduler, the notifier, the counter adds and the direct path.
  logic [LookupClients-1:0] lookup_request;
  logic [LookupClients-1:0] lookup_mask_q;
  logic [LookupClients-1:0] lookup_masked;
  logic [LookupClients-1:0] lookup_candidates;
  logic [LookupClients-1:0] lookup_grant;

  assign lookup_request = {
    direct_lookup_i, add_lookup_i, notify_lookup_i, sched_lookup_i, check_lookup_i
  };
  assign lookup_masked = lookup_request & lookup_mask_q;
  assign lookup_candidates = (lookup_masked != '0) ? lookup_masked : lookup_request;
  assign lookup_grant = lookup_candidates & (~lookup_candidates + 1'b1);
  assign lookup_grant_o = lookup_grant;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lookup_mask_q <= '1;
    end else if (lookup_grant != '0) begin
      lookup_mask_q <= ~(lookup_grant | (lookup_grant - 1'b1));
    end
  end

  always_comb begin
    if (lookup_grant[4]) begin
      lookup_addr_o = direct_addr_i;
    end else if (lookup_grant[3]) begin
      lookup_addr_o = add_addr_i;
    end else if (lookup_grant[2]) begin
      lookup_addr_o = notify_addr_i;
    end else if (lookup_grant[1]) begin
      lookup_addr_o = sched_addr_i;
    end else begin
      lookup_addr_o = check_addr_i;
    end
  end

  assign lookup_counter_drain_o = lookup_grant[2] && notify_line_i;

  // BANK PORT
  // The notifier goes first, then the counter adds, and the direct path and the source rows take turns.
  // A request waiting for ready keeps the port.
  logic bank_held_q;
  logic bank_notify_q;
  logic bank_add_q;
  logic bank_direct_q;
  logic bank_notify;
  logic bank_add;
  logic bank_direct;
  logic bank_turn_q;  // the direct path wins the next conflict with the source rows

  assign bank_notify = bank_held_q ? bank_notify_q : notify_bank_valid_i;
  assign bank_add = bank_held_q ? bank_add_q : (!notify_bank_valid_i && add_bank_valid_i);
  assign bank_direct = bank_held_q ? bank_direct_q
      : (!notify_bank_valid_i && !add_bank_valid_i && direct_bank_valid_i
         && (!source_bank_valid_i || bank_turn_q));

  always_comb begin
    bank_valid_o = source_bank_valid_i;
    bank_o       = source_bank_i;
    bank_req_o   = source_bank_req_i;
    if (bank_notify) begin
      bank_valid_o = notify_bank_valid_i;
      bank_o = notify_bank_i;
      bank_req_o = notify_bank_req_i;
      bank_req_o.rtag[NotifyBit] = 1'b1;
    end else if (bank_add) begin
      bank_valid_o = add_bank_valid_i;
      bank_o       = add_bank_i;
      bank_req_o   = add_bank_req_i;
    end else if (bank_direct) begin
      bank_valid_o = direct_bank_valid_i;
      bank_o       = direct_bank_i;
      bank_req_o   = direct_bank_req_i;
    end
  end

  assign source_bank_ready_o = bank_ready_i && !bank_notify && !bank_add && !bank_direct;
  assign notify_bank_ready_o = bank_ready_i && bank_notify;
  assign add_bank_ready_o = bank_ready_i && bank_add;
  assign direct_bank_ready_o = bank_ready_i && bank_direct;
  assign bank_rsp_ready_o = 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bank_held_q   <= 1'b0;
      bank_notify_q <= 1'b0;
      bank_add_q    <= 1'b0;
      bank_direct_q <= 1'b0;
      bank_turn_q   <= 1'b0;
    end else begin
      bank_held_q   <= bank_valid_o && !bank_ready_i;
      bank_notify_q <= bank_notify;
      bank_add_q    <= bank_add;
      bank_direct_q <= bank_direct;
      if (bank_valid_o && bank_ready_i && direct_bank_valid_i && source_bank_valid_i) begin
        bank_turn_q <= !bank_direct;
      end
    end
  end

  // UNLANDED COUNTER ADDS
  // Adds carry the epoch of their lookup in bit 0 of the return tag and count until answered.
  localparam int unsigned AddsW = 7;  // ops in flight through every bank queue and pipeline

  logic       add_sent;
  logic       add_answered;
  logic [1:0] adds_unlanded;

  assign add_sent = bank_valid_o && bank_ready_i && !bank_req_o.rtag[NotifyBit]
      && bank_req_o.rtag[DmaBit] && !bank_req_o.rtag[DirectBit];
  assign add_answered = bank_rsp_valid_i && !bank_rsp_tag_i[NotifyBit] && bank_rsp_tag_i[DmaBit]
      && !bank_rsp_tag_i[DirectBit];

  scn_epoch_count #(
      .CountW(AddsW)
  ) u_adds_unlanded (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .add_i         (add_sent),
      .add_epoch_i   (bank_req_o.rtag[0]),
      .remove_i      (add_answered),
      .remove_epoch_i(bank_rsp_tag_i[0]),
      .unlanded_o    (adds_unlanded)
  );

  assign lookup_unlanded_o = table_unlanded_i | source_unlanded_i | notify_unlanded_i | direct_unlanded_i
      | add_unlanded_i | adds_unlanded;

  // REQUEST OUTPUT
  // Rotating priority between packets; a packet keeps the output from its head to its tail.
  logic [FlitSources-1:0] flit_mask_q;
  logic [FlitSources-1:0] flit_masked;
  logic [FlitSources-1:0] flit_candidates;
  logic [FlitSources-1:0] flit_pick;
  logic [FlitSources-1:0] flit_owner_q;
  logic                   flit_locked_q;
  logic                   flit_fire;

  assign flit_masked = flit_valid & flit_mask_q;
  assign flit_candidates = (flit_masked != '0) ? flit_masked : flit_valid;
  assign flit_pick = flit_locked_q ? flit_owner_q : (flit_candidates & (~flit_candidates + 1'b1));

  always_comb begin
    out_valid_o = 1'b0;
    out_flit_o  = flits_i[0];
    for (int source = 0; source < FlitSources; source++) begin
      if (flit_pick[source]) begin
        out_valid_o = flit_valid[source];
        out_flit_o  = flits_i[source];
      end
    end
  end

  assign flit_ready = flit_pick & {FlitSources{out_ready_i}};
  assign flit_fire  = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flit_locked_q <= 1'b0;
      flit_owner_q  <= '0;
      flit_mask_q   <= '1;
    end else begin
      flit_owner_q <= flit_pick;
      if (flit_fire && out_flit_o.tail) begin
        flit_locked_q <= 1'b0;
        flit_mask_q   <= ~(flit_pick | (flit_pick - 1'b1));
      end else if (out_valid_o || flit_locked_q) begin
        flit_locked_q <= 1'b1;
      end
    end
  end

  // ERROR REPORTS
  // Stale replies come from a port that never waits, so they go first.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
    end else begin
      err_valid_o <= stale_valid_i || core_err_valid_i || table_err_valid_i || notify_err_valid_i
          || read_err_valid_i || write_err_valid_i || direct_err_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stale_valid_i) begin
      err_report_o <= stale_report_i;
    end else if (core_err_valid_i) begin
      err_report_o <= core_err_report_i;
    end else if (table_err_valid_i) begin
      err_report_o <= table_err_report_i;
    end else if (notify_err_valid_i) begin
      err_report_o <= notify_err_report_i;
    end else if (read_err_valid_i) begin
      err_report_o <= read_err_report_i;
    end else if (write_err_valid_i) begin
      err_report_o <= write_err_report_i;
    end else begin
      err_report_o <= direct_err_report_i;
    end
  end

  assign core_err_ready_o = !stale_valid_i;
  assign table_err_ready_o = !stale_valid_i && !core_err_valid_i;
  assign notify_err_ready_o = !stale_valid_i && !core_err_valid_i && !table_err_valid_i;
  assign read_err_ready_o = !stale_valid_i && !core_err_valid_i && !table_err_valid_i && !notify_err_valid_i;
  assign write_err_ready_o = read_err_ready_o && !read_err_valid_i;
  assign direct_err_ready_o = write_err_ready_o && !write_err_valid_i;

  // PORTS CLOSED IN RESET
  assign xfer_available_o = rst_ni && xfer_available_i;
  assign notify_ready_o = rst_ni && notify_ready_i;
  assign remote_ready_o = rst_ni && remote_ready_i;

endmodule
