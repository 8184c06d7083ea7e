// Counter add of a finished DRAM burst, after its error reports, checked like a store of its owner.
module scn_ni_out_counter_add
  import scn_pkg::*;
#(
    parameter int unsigned BytesW = PacketLenW + 1,
    parameter logic [ReqTagW-1:0] AddTag = '0  // rtag of the adds, answered and ignored
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,

    // BURST AT THE HEAD
    input  logic               valid_i,
    output logic               done_o,
    input  logic [ PaddrW-1:0] ack_i,
    input  logic [DomainW-1:0] owner_i,
    input  logic [ BytesW-1:0] bytes_i,
    input  logic               failure_i,
    input  logic               memory_error_i,  // logged first, as a local access error
    input  logic [ PaddrW-1:0] memory_addr_i,
    input  logic               refused_i,       // logged next, as a remote access error
    input  logic [ PaddrW-1:0] refused_addr_i,

    // COUNTER LOOKUP
    output logic                     lookup_o,
    output logic        [PaddrW-1:0] lookup_addr_o,
    input  logic                     lookup_grant_i,
    input  region_hit_t              lookup_result_i,
    input  logic                     lookup_epoch_i,

    // COUNTER ADD
    output logic                  bank_valid_o,
    input  logic                  bank_ready_i,
    output logic      [BankW-1:0] bank_o,
    output bank_req_t             bank_req_o,
    output logic      [      1:0] unlanded_o,    // looked up, not yet taken, per epoch

    // ERRORS
    output logic        err_valid_o,
    input  logic        err_ready_i,
    output err_report_t err_report_o
);

  typedef enum logic [2:0] {
    AddIdle,
    AddMemoryReport,
    AddRefusedReport,
    AddLookup,
    AddIssue
  } add_state_e;

  add_state_e            add_state_q;
  add_state_e            after_memory;
  add_state_e            after_refused;
  logic                  allowed;
  logic                  allowed_q;
  logic       [WayW-1:0] way_q;
  logic                  epoch_q;
  logic       [RowW-1:0] add_data;
  logic                  no_ack;

  assign no_ack = (ack_i == '0);
  assign after_refused = no_ack ? AddIdle : AddLookup;
  assign after_memory = refused_i ? AddRefusedReport : after_refused;

  assign lookup_o = (add_state_q == AddLookup);
  assign lookup_addr_o = ack_i;

  scn_ni_out_permit u_permit (
      .tile_id_i(tile_id_i),
      .addr_i   (ack_i),
      .domain_i (owner_i),
      .write_i  (1'b1),
      .dram_i   (1'b0),
      .result_i (lookup_result_i),
      .allowed_o(allowed)
  );

  // A failed burst adds nothing and marks the counter
  always_comb begin
    add_data = '0;
    if (failure_i) begin
      add_data[CounterSetWord*WordW] = 1'b1;
    end else begin
      add_data[CounterValueWord*WordW+:WordW] = WordW'(bytes_i);
    end
  end

  assign bank_valid_o = (add_state_q == AddIssue) && allowed_q;
  assign unlanded_o[0] = bank_valid_o && !epoch_q;
  assign unlanded_o[1] = bank_valid_o && epoch_q;
  assign bank_o = ack_i[BankLsb+:BankW];

  always_comb begin
    bank_req_o          = '0;
    bank_req_o.op       = BopAckAdd;
    bank_req_o.cached   = 1'b0;
    bank_req_o.way      = way_q;
    bank_req_o.tag      = ack_i[TileBit-1:TagLsb];
    bank_req_o.bank_set = ack_i[SetLsb+BankW+:BankSetW];
    bank_req_o.row      = 1'b0;
    bank_req_o.owner    = owner_i;
    bank_req_o.strb     = RowBytes'({(WordW / 8) {1'b1}});
    bank_req_o.data     = add_data;
    bank_req_o.rtag     = AddTag | ReqTagW'(epoch_q);  // epoch in bit 0, counted until the answer
  end

  // A counter the domain may not write is logged at the ack address.
  assign err_valid_o = (add_state_q inside {AddMemoryReport, AddRefusedReport})
      || ((add_state_q == AddIssue) && !allowed_q);

  always_comb begin
    err_report_o.source = report_source(ReqNiOut, tile_id_i, owner_i);
    unique case (add_state_q)
      AddMemoryReport: begin
        err_report_o.cls  = ErrLocalAccess;
        err_report_o.addr = memory_addr_i;
      end
      AddRefusedReport: begin
        err_report_o.cls  = ErrRemoteAccess;
        err_report_o.addr = refused_addr_i;
      end
      default: begin
        err_report_o.cls  = ErrReplyDropped;
        err_report_o.addr = ack_i;
      end
    endcase
  end

  always_comb begin
    done_o = 1'b0;
    unique case (add_state_q)
      AddIdle:          done_o = valid_i && !memory_error_i && !refused_i && no_ack;
      AddMemoryReport:  done_o = err_ready_i && (after_memory == AddIdle);
      AddRefusedReport: done_o = err_ready_i && no_ack;
      AddIssue:         done_o = allowed_q ? bank_ready_i : err_ready_i;
      default:          done_o = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      add_state_q <= AddIdle;
    end else begin
      unique case (add_state_q)
        AddIdle: begin
          if (valid_i && memory_error_i) begin
            add_state_q <= AddMemoryReport;
          end else if (valid_i && refused_i) begin
            add_state_q <= AddRefusedReport;
          end else if (valid_i && !no_ack) begin
            add_state_q <= AddLookup;
          end
        end
        AddMemoryReport: begin
          if (err_ready_i) begin
            add_state_q <= after_memory;
          end
        end
        AddRefusedReport: begin
          if (err_ready_i) begin
            add_state_q <= after_refused;
          end
        end
        AddLookup: begin
          if (lookup_grant_i) begin
            add_state_q <= AddIssue;
          end
        end
        AddIssue: begin
          if (done_o) begin
            add_state_q <= AddIdle;
          end
        end
        default: add_state_q <= AddIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((add_state_q == AddLookup) && lookup_grant_i) begin
      allowed_q <= allowed;
      way_q     <= lookup_result_i.region.way;
      epoch_q   <= lookup_epoch_i;
    end
  end

endmodule
