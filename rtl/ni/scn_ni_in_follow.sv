// Queue follow-on work in NI-in: body writes, and row reads that end in a delivery on the reply class.
module scn_ni_in_follow
  import scn_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [TileW-1:0] tile_id_i,

    // Records from the event unit
    input  logic          record_valid_i,
    input  queue_follow_t record_i,
    output logic          record_ready_o,

    // Descriptor line of the record in work
    output logic            busy_o,
    output logic [WayW-1:0] busy_way_o,
    output logic [SetW-1:0] busy_set_o,

    // Bank ops
    output logic                  op_valid_o,
    output logic      [BankW-1:0] op_bank_o,
    output bank_req_t             op_req_o,
    input  logic                  op_taken_i,
    input  logic                  op_held_i,   // a taken op still waits in NI-in's port

    // Bank responses of follow-on ops
    input logic      rsp_valid_i,
    // Only the return tag, response and row are read
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_rsp_t rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Deliveries
    output logic  out_valid_o,
    output flit_t out_flit_o,
    input  logic  out_ready_i
);

  localparam int unsigned WordSelW = $clog2(WordsPerRow);
  localparam int unsigned ReadTagBit = 0;

  typedef enum logic [2:0] {
    FollowIdle,
    FollowIssue,
    FollowLeave,
    FollowWait,
    FollowHead,
    FollowData
  } follow_state_e;

  follow_state_e             state_q;
  queue_follow_t             record_q;
  queue_entry_t              entry_q;
  logic          [WordW-1:0] item_q;
  logic                      poison_q;

  // RECORD
  // The record counts as pending until the crossbar takes its body write, or its read is answered.
  assign record_ready_o = (state_q == FollowIdle);
  assign busy_o = (state_q == FollowIssue) || (state_q == FollowLeave) || (state_q == FollowWait);
  assign busy_way_o = record_q.way;
  assign busy_set_o = record_q.line_set;

  // BANK OP
  logic [WordSelW-1:0] word;

  assign word = record_q.addr[RowOffsetW-1:3];
  assign op_valid_o = (state_q == FollowIssue);
  assign op_bank_o = record_q.addr[BankLsb+:BankW];
  assign op_req_o = '{
          tile: tile_id_i,
          domain: record_q.owner,
          offset: '0,
          op: record_q.deliver ? BopRead : BopWrite,
          uncached: 1'b0,
          cached: 1'b0,
          way: record_q.way,
          tag: record_q.addr[TagLsb+:TagW],
          bank_set: record_q.addr[SetLsb+BankW+:BankSetW],
          row: record_q.addr[RowOffsetW],
          owner: record_q.owner,
          strb: RowBytes'({(WordW / 8) {1'b1}}) << (word * (WordW / 8)),
          data: {WordsPerRow{record_q.value}},
          rtag:
          ReqTagW
          '(
          (1 << NiInReplyTagBit) | (1 << NiInFollowTagBit) | (int'(record_q.deliver) << ReadTagBit)
          )
      };

  // READ ANSWER
  // A parked read that cannot be read has no address to answer, so it is dropped; a bad item is
  // sent poisoned. The bank logs either.
  logic             answer;
  logic [WordW-1:0] read_word;
  logic             answer_drop;

  assign answer = (state_q == FollowWait) && rsp_valid_i && rsp_i.rtag[ReadTagBit];
  assign read_word = rsp_i.data[word*WordW+:WordW];
  assign answer_drop = record_q.from_entry ? (rsp_i.resp != BrspOkay) : (rsp_i.resp == BrspError);

  // DELIVERY
  noc_header_t header;

  always_comb begin
    header = '0;
    header.dest_tile = entry_q.addr[TileBit-1:TileLsb];
    header.source_tile = tile_id_i;
    header.opcode = OpRdata;
    header.length = PacketLenW'(WordW / 8 - 1);
    header.domain = entry_q.domain;
    header.target = entry_q.addr;
    header.incarnation = entry_q.incarnation;
    header.flags.failure = record_q.failure;
  end

  always_comb begin
    out_valid_o = 1'b0;
    out_flit_o  = '{cls: ClassReply, head: 1'b1, tail: 1'b0, poison: 1'b0, data: FlitW'(header)};
    if (state_q == FollowHead) begin
      out_valid_o = 1'b1;
    end else if (state_q == FollowData) begin
      out_valid_o = 1'b1;
      out_flit_o = '{
          cls: ClassReply,
          head: 1'b0,
          tail: 1'b1,
          poison: poison_q,
          data: {WordsPerRow{item_q}}
      };
    end
  end

  // STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= FollowIdle;
    end else begin
      unique case (state_q)
        FollowIdle: begin
          if (record_valid_i) begin
            state_q <= FollowIssue;
          end
        end
        FollowIssue: begin
          if (op_taken_i) begin
            state_q <= record_q.deliver ? FollowWait : FollowLeave;
          end
        end
        FollowLeave: begin
          if (!op_held_i) begin
            state_q <= FollowIdle;
          end
        end
        FollowWait: begin
          if (answer) begin
            state_q <= answer_drop ? FollowIdle : FollowHead;
          end
        end
        FollowHead: begin
          if (out_ready_i) begin
            state_q <= FollowData;
          end
        end
        FollowData: begin
          if (out_ready_i) begin
            state_q <= FollowIdle;
          end
        end
        default: begin
          state_q <= FollowIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == FollowIdle) && record_valid_i) begin
      record_q <= record_i;
    end
    if (answer) begin
      entry_q  <= queue_entry_t'(record_q.from_entry ? read_word : record_q.value);
      item_q   <= record_q.from_entry ? record_q.value : read_word;
      poison_q <= (rsp_i.resp == BrspEcc);
    end
  end

  logic unused;
  assign unused = ^{entry_q.unused};

endmodule
