// Counter drains: reads a counter line and sends its notification word to each nonzero address.
module scn_ni_out_notifier
  import scn_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [       TileW-1:0] tile_id_i,
    input logic [IncarnationW-1:0] incarnation_i,

    // DRAINS
    input  logic                       notify_valid_i,
    output logic                       notify_ready_o,
    input  notify_t                    notify_i,
    output logic                       notify_done_o,
    output logic    [CounterSlotW-1:0] notify_done_slot_o,

    // REGION LOOKUP
    output logic                     lookup_o,
    output logic                     lookup_line_o,    // of the counter line
    output logic        [PaddrW-1:0] lookup_addr_o,
    input  logic                     lookup_grant_i,
    input  region_hit_t              lookup_result_i,
    input  logic                     lookup_epoch_i,
    output logic        [       1:0] unlanded_o,       // counter line rows not yet answered

    // BANK READS
    output logic                  bank_valid_o,
    input  logic                  bank_ready_i,
    output logic      [BankW-1:0] bank_o,
    output bank_req_t             bank_req_o,
    input  logic                  row_valid_i,
    input  logic                  row_index_i,
    input  logic                  row_poison_i,
    input  logic      [ RowW-1:0] row_data_i,

    // FLITS
    output logic  flit_valid_o,
    input  logic  flit_ready_i,
    output flit_t flit_o,

    // REFUSALS
    output logic        err_valid_o,
    input  logic        err_ready_i,
    output err_report_t err_report_o
);

  localparam int unsigned NotifyWords = 4;
  localparam int unsigned WordIndexW = $clog2(NotifyWords);
  localparam int unsigned WordBytes = WordW / 8;

  typedef enum logic [2:0] {
    NotifyIdle,
    NotifyLine,
    NotifyRead,
    NotifyWait,
    NotifyAddress,
    NotifyRefuse,
    NotifySend,
    NotifyDone
  } notify_state_e;

  notify_state_e                    state_q;
  logic          [CounterSlotW-1:0] slot_q;
  logic          [      PaddrW-1:0] line_q;
  logic          [        WayW-1:0] way_q;
  logic                             epoch_q;
  logic          [     DomainW-1:0] owner_q;
  logic                             read_row_q;
  logic          [             1:0] rows_back_q;
  logic                             rows_bad_q;
  logic          [       WordW-1:0] word_q;
  logic          [        RowW-1:0] addresses_q;
  logic          [  WordIndexW-1:0] index_q;
  logic          [      PaddrW-1:0] target;
  logic                             allowed;
  logic                             crosses;
  logic                             line_ok;
  logic                             last_index;
  logic                             two_flits;
  logic          [             1:0] flit_q;
  logic          [      2*RowW-1:0] spread;
  logic                             fire;
  logic                             sent;

  assign notify_ready_o = (state_q == NotifyIdle);
  assign target = addresses_q[index_q*WordW+:PaddrW];
  assign crosses = (target[$clog2(MaxPacketBytes)-1:0] > 8'(MaxPacketBytes - WordBytes));
  assign last_index = (index_q == WordIndexW'(NotifyWords - 1));
  assign two_flits = (target[RowOffsetW-1:0] > 5'(RowBytes - WordBytes));

  // LOOKUPS
  // The line first, for its way and owner, then each notification address with that owner. The
  // table may answer the line's lookup with the entry of the last unlock, which no address lookup
  // may use.
  assign lookup_o = (state_q == NotifyLine) || ((state_q == NotifyAddress) && (target != '0));
  assign lookup_line_o = (state_q == NotifyLine);
  assign lookup_addr_o = (state_q == NotifyLine) ? line_q : target;

  scn_ni_out_permit u_permit (
      .tile_id_i(tile_id_i),
      .addr_i   (target),
      .domain_i (owner_q),
      .write_i  (1'b1),
      .dram_i   (1'b0),
      .result_i (lookup_result_i),
      .allowed_o(allowed)
  );

  assign line_ok = lookup_result_i.hit && lookup_result_i.region.valid
      && (lookup_result_i.region.kind == KindScratchpad);

  // BANK READS OF BOTH ROWS
  always_comb begin
    bank_req_o          = '0;
    bank_req_o.op       = BopRead;
    bank_req_o.way      = way_q;
    bank_req_o.tag      = line_q[TileBit-1:TagLsb];
    bank_req_o.bank_set = line_q[TagLsb-1:SetLsb+BankW];
    bank_req_o.row      = read_row_q;
    bank_req_o.owner    = owner_q;
    bank_req_o.rtag     = ReqTagW'(read_row_q);
  end

  assign bank_o = line_q[BankLsb+:BankW];
  assign bank_valid_o = (state_q == NotifyRead);

  // UNLANDED READS
  logic line_reading;

  assign line_reading = state_q inside {NotifyRead, NotifyWait};
  assign unlanded_o[0] = line_reading && !epoch_q;
  assign unlanded_o[1] = line_reading && epoch_q;

  // FLITS
  assign spread = (2 * RowW)'(word_q) << {target[RowOffsetW-1:0], 3'b000};

  always_comb begin
    flit_o     = '0;
    flit_o.cls = ClassRequest;
    if (flit_q == 2'd0) begin
      flit_o.head = 1'b1;
      flit_o.data = {
        (FlitW - HdrUsedW)'(0),
        3'b000,
        incarnation_i,
        CoreTagW'(0),
        PaddrW'(0),
        PaddrW'(0),
        target,
        owner_q,
        PacketLenW'(WordBytes - 1),
        OpWrite,
        tile_id_i,
        target[TileBit-1:TileLsb]
      };
    end else begin
      flit_o.tail = (flit_q == 2'd2) || !two_flits;
      flit_o.data = (flit_q == 2'd1) ? spread[RowW-1:0] : spread[2*RowW-1:RowW];
    end
  end

  assign flit_valid_o = (state_q == NotifySend);
  assign fire = flit_valid_o && flit_ready_i;
  assign sent = fire && flit_o.tail;

  // REFUSALS
  assign err_valid_o = (state_q == NotifyRefuse);
  assign err_report_o.cls = ErrCommandRefused;
  assign err_report_o.addr = (rows_back_q == 2'd0) ? line_q : target;
  assign err_report_o.source = report_source(ReqNiOut, tile_id_i, owner_q);

  assign notify_done_o = (state_q == NotifyDone);
  assign notify_done_slot_o = slot_q;

  // SEQUENCE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= NotifyIdle;
    end else begin
      unique case (state_q)
        NotifyIdle: begin
          if (notify_valid_i) begin
            state_q <= NotifyLine;
          end
        end
        NotifyLine: begin
          if (lookup_grant_i) begin
            state_q <= line_ok ? NotifyRead : NotifyRefuse;
          end
        end
        NotifyRead: begin
          if (bank_ready_i && read_row_q) begin
            state_q <= NotifyWait;
          end
        end
        NotifyWait: begin
          if (rows_back_q == 2'd2) begin
            state_q <= rows_bad_q ? NotifyDone : NotifyAddress;
          end
        end
        NotifyAddress: begin
          if (target == '0) begin
            state_q <= last_index ? NotifyDone : NotifyAddress;
          end else if (lookup_grant_i) begin
            state_q <= (allowed && !crosses) ? NotifySend : NotifyRefuse;
          end
        end
        NotifyRefuse: begin
          if (err_ready_i) begin
            state_q <= ((rows_back_q == 2'd0) || last_index) ? NotifyDone : NotifyAddress;
          end
        end
        NotifySend: begin
          if (sent) begin
            state_q <= last_index ? NotifyDone : NotifyAddress;
          end
        end
        NotifyDone: state_q <= NotifyIdle;
        default: state_q <= NotifyIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      index_q     <= '0;
      rows_back_q <= '0;
      read_row_q  <= 1'b0;
      flit_q      <= '0;
    end else begin
      if (state_q == NotifyIdle) begin
        index_q     <= '0;
        rows_back_q <= '0;
        read_row_q  <= 1'b0;
        flit_q      <= '0;
      end
      if ((state_q == NotifyRead) && bank_ready_i) begin
        read_row_q <= 1'b1;
      end
      if (row_valid_i) begin
        rows_back_q <= rows_back_q + 1'b1;
      end
      if (((state_q == NotifyAddress) && (target == '0)) || ((state_q == NotifyRefuse) && err_ready_i)
          || sent) begin
        index_q <= index_q + 1'b1;
      end
      if (fire) begin
        flit_q <= sent ? 2'd0 : flit_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == NotifyIdle) && notify_valid_i) begin
      slot_q  <= notify_i.slot;
      line_q  <= {notify_i.line_addr[PaddrW-1:LineOffsetW], {LineOffsetW{1'b0}}};
      owner_q <= '0;
    end
    if ((state_q == NotifyLine) && lookup_grant_i) begin
      way_q   <= lookup_result_i.region.way;
      owner_q <= lookup_result_i.region.owner;
      epoch_q <= lookup_epoch_i;
    end
    if ((state_q == NotifyIdle) && notify_valid_i) begin
      rows_bad_q <= 1'b0;
    end else if (row_valid_i && row_poison_i) begin
      rows_bad_q <= 1'b1;
    end
    if (row_valid_i && !row_index_i) begin
      word_q <= row_data_i[CounterNotifyWord*WordW+:WordW];
    end
    if (row_valid_i && row_index_i) begin
      addresses_q <= row_data_i;
    end
  end

endmodule
