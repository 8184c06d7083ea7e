// DRAM-destination packets of the cache build as write bursts, each credited to its counter after BRESP.
module scn_ni_out_dma_write
  import scn_pkg::*;
#(
    parameter logic [ReqTagW-1:0] AddTag = '0  // rtag of the counter adds, answered and ignored
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,

    // PACKETS WITH A DRAM TARGET
    input  logic  flit_valid_i,
    output logic  flit_ready_o,
    input  flit_t flit_i,

    // WRITE BURSTS
    output logic                aw_valid_o,
    input  logic                aw_ready_i,
    output logic [  PaddrW-1:0] aw_addr_o,
    output logic [ AxiLenW-1:0] aw_len_o,
    output logic [ DmaTagW-1:0] aw_tag_o,
    output logic                w_valid_o,
    input  logic                w_ready_i,
    output logic [AxiDataW-1:0] w_data_o,
    output logic [AxiStrbW-1:0] w_strb_o,
    output logic                w_last_o,
    input  logic                b_valid_i,
    input  logic [ DmaTagW-1:0] b_tag_i,
    input  logic                b_error_i,

    // COUNTER LOOKUP
    output logic                     lookup_o,
    output logic        [PaddrW-1:0] lookup_addr_o,
    input  logic                     lookup_grant_i,
    input  region_hit_t              lookup_result_i,

    // COUNTER ADDS
    output logic                  bank_valid_o,
    input  logic                  bank_ready_i,
    output logic      [BankW-1:0] bank_o,
    output bank_req_t             bank_req_o,

    // ERRORS
    output logic        err_valid_o,
    input  logic        err_ready_i,
    output err_report_t err_report_o
);

  localparam int unsigned LaneW = RowOffsetW;
  localparam int unsigned SpanW = PacketLenW + 1;
  localparam int unsigned CountW = $clog2(NumDmaBursts + 1);

  // BURSTS IN FLIGHT
  logic [NumDmaBursts-1:0] busy_q;
  logic [NumDmaBursts-1:0] failed_q;
  logic [NumDmaBursts-1:0] mem_error_q;
  logic [      PaddrW-1:0] ack_q        [NumDmaBursts];
  logic [      PaddrW-1:0] addr_q       [NumDmaBursts];
  logic [     DomainW-1:0] owner_q      [NumDmaBursts];
  logic [  PacketLenW-1:0] length_q     [NumDmaBursts];
  logic [NumDmaBursts-1:0] free_first;
  logic [     DmaTagW-1:0] first_free;
  logic [     DmaTagW-1:0] free_tag;
  logic                    tag_free;
  logic                    aw_waiting_q;
  logic [     DmaTagW-1:0] aw_tag_q;

  assign free_first = ~busy_q & (busy_q + 1'b1);
  assign tag_free   = (busy_q != '1);

  always_comb begin
    first_free = '0;
    for (int tag = 0; tag < NumDmaBursts; tag++) begin
      if (free_first[tag]) begin
        first_free |= DmaTagW'(tag);
      end
    end
  end

  // A waiting AW keeps its tag, although a lower one may free meanwhile.
  assign free_tag = aw_waiting_q ? aw_tag_q : first_free;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_waiting_q <= 1'b0;
    end else begin
      aw_waiting_q <= aw_valid_o && !aw_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    aw_tag_q <= free_tag;
  end

  // ADDRESS AND DATA
  // A packet's head flit becomes the AW, and its data flits, already in the target's byte lanes,
  // become the W beats. A poisoned flit is written with no strobe and fails the burst.
  noc_header_t               header;
  logic                      in_data_q;
  logic        [DmaTagW-1:0] cur_tag_q;
  logic        [AxiLenW-1:0] beat_q;
  logic        [AxiLenW-1:0] last_beat_q;
  logic        [  LaneW-1:0] first_lane_q;
  logic        [  LaneW-1:0] end_lane_q;
  logic        [  SpanW-1:0] span;
  logic                      aw_fire;
  logic                      w_fire;
  logic        [  LaneW-1:0] low_lane;
  logic        [  LaneW-1:0] high_lane;

  assign header = noc_header_t'(flit_i.data);

  logic unused_flit;
  assign unused_flit = ^{flit_i.cls, flit_i.head, header};
  assign span = SpanW'(header.target[LaneW-1:0]) + SpanW'(header.length);

  assign aw_valid_o = flit_valid_i && !in_data_q && tag_free;
  assign aw_addr_o = {header.target[PaddrW-1:LaneW], {LaneW{1'b0}}};
  assign aw_len_o = AxiLenW'(span >> LaneW);
  assign aw_tag_o = free_tag;
  assign aw_fire = aw_valid_o && aw_ready_i;

  assign w_valid_o = flit_valid_i && in_data_q;
  assign w_data_o = flit_i.data;
  assign w_last_o = flit_i.tail;
  assign w_fire = w_valid_o && w_ready_i;
  assign flit_ready_o = in_data_q ? w_ready_i : (aw_ready_i && tag_free);

  assign low_lane = (beat_q == '0) ? first_lane_q : '0;
  assign high_lane = (beat_q == last_beat_q) ? end_lane_q : '1;

  always_comb begin
    for (int lane = 0; lane < AxiStrbW; lane++) begin
      w_strb_o[lane] = !flit_i.poison && (LaneW'(lane) >= low_lane) && (LaneW'(lane) <= high_lane);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_data_q <= 1'b0;
    end else if (aw_fire) begin
      in_data_q <= 1'b1;
    end else if (w_fire && flit_i.tail) begin
      in_data_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      cur_tag_q    <= free_tag;
      beat_q       <= '0;
      last_beat_q  <= aw_len_o;
      first_lane_q <= header.target[LaneW-1:0];
      end_lane_q   <= span[LaneW-1:0];
    end else if (w_fire) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // RESPONSES
  // Bursts queue for their counter add in the order of their BRESP; a tag stays busy until its add.
  logic [DmaTagW-1:0] done_q       [NumDmaBursts];
  logic [DmaTagW-1:0] done_head_q;
  logic [DmaTagW-1:0] done_tail_q;
  logic [ CountW-1:0] done_count_q;
  logic               done_pop;
  logic [DmaTagW-1:0] tag;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_head_q  <= '0;
      done_tail_q  <= '0;
      done_count_q <= '0;
    end else begin
      if (b_valid_i) begin
        done_tail_q <= done_tail_q + 1'b1;
      end
      if (done_pop) begin
        done_head_q <= done_head_q + 1'b1;
      end
      done_count_q <= done_count_q + CountW'(b_valid_i) - CountW'(done_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_i) begin
      done_q[done_tail_q] <= b_tag_i;
    end
  end

  assign tag = done_q[done_head_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      if (aw_fire) begin
        busy_q[free_tag] <= 1'b1;
      end
      if (done_pop) begin
        busy_q[tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      ack_q[free_tag]    <= header.ack_addr;
      addr_q[free_tag]   <= aw_addr_o;
      owner_q[free_tag]  <= header.domain;
      length_q[free_tag] <= header.length;
      failed_q[free_tag] <= 1'b0;
    end
    if (w_fire && flit_i.poison) begin
      failed_q[cur_tag_q] <= 1'b1;
    end
    if (b_valid_i) begin
      mem_error_q[b_tag_i] <= b_error_i;
    end
  end

  // COUNTER ADDS
  typedef enum logic [1:0] {
    AddIdle,
    AddReport,
    AddLookup,
    AddIssue
  } add_state_e;

  add_state_e              add_state_q;
  logic                    allowed;
  logic                    allowed_q;
  logic       [  WayW-1:0] way_q;
  logic                    failure;
  logic       [  RowW-1:0] add_data;
  logic       [PaddrW-1:0] ack;
  logic                    no_ack;

  assign ack = ack_q[tag];
  assign no_ack = (ack == '0);
  assign failure = failed_q[tag] || mem_error_q[tag];

  assign lookup_o = (add_state_q == AddLookup);
  assign lookup_addr_o = ack;

  scn_ni_out_permit u_permit (
      .tile_id_i(tile_id_i),
      .addr_i   (ack),
      .domain_i (owner_q[tag]),
      .write_i  (1'b1),
      .dram_i   (1'b0),
      .result_i (lookup_result_i),
      .allowed_o(allowed)
  );

  always_comb begin
    add_data = '0;
    if (failure) begin
      add_data[CounterSetWord*WordW] = 1'b1;
    end else begin
      add_data[CounterValueWord*WordW+:WordW] = WordW'(length_q[tag]) + WordW'(1);
    end
  end

  assign bank_valid_o = (add_state_q == AddIssue) && allowed_q;
  assign bank_o = ack[BankLsb+:BankW];

  always_comb begin
    bank_req_o          = '0;
    bank_req_o.op       = BopAckAdd;
    bank_req_o.cached   = 1'b0;
    bank_req_o.way      = way_q;
    bank_req_o.tag      = ack[TileBit-1:TagLsb];
    bank_req_o.bank_set = ack[SetLsb+BankW+:BankSetW];
    bank_req_o.row      = 1'b0;
    bank_req_o.owner    = owner_q[tag];
    bank_req_o.strb     = RowBytes'({(WordW / 8) {1'b1}});
    bank_req_o.data     = add_data;
    bank_req_o.rtag     = AddTag;
  end

  // A memory error is logged at the burst's address; a counter the domain may not write at the ack address.
  assign err_valid_o = (add_state_q == AddReport) || ((add_state_q == AddIssue) && !allowed_q);

  always_comb begin
    err_report_o.source = report_source(ReqNiOut, tile_id_i, owner_q[tag]);
    if (add_state_q == AddReport) begin
      err_report_o.cls  = ErrLocalAccess;
      err_report_o.addr = addr_q[tag];
    end else begin
      err_report_o.cls  = ErrReplyDropped;
      err_report_o.addr = ack;
    end
  end

  always_comb begin
    done_pop = 1'b0;
    unique case (add_state_q)
      AddIdle:   done_pop = (done_count_q != '0) && !mem_error_q[tag] && no_ack;
      AddReport: done_pop = err_ready_i && no_ack;
      AddIssue:  done_pop = allowed_q ? bank_ready_i : err_ready_i;
      default:   done_pop = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      add_state_q <= AddIdle;
    end else begin
      unique case (add_state_q)
        AddIdle: begin
          if ((done_count_q != '0) && mem_error_q[tag]) begin
            add_state_q <= AddReport;
          end else if ((done_count_q != '0) && !no_ack) begin
            add_state_q <= AddLookup;
          end
        end
        AddReport: begin
          if (err_ready_i) begin
            add_state_q <= no_ack ? AddIdle : AddLookup;
          end
        end
        AddLookup: begin
          if (lookup_grant_i) begin
            add_state_q <= AddIssue;
          end
        end
        AddIssue: begin
          if (done_pop) begin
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
    end
  end

endmodule
