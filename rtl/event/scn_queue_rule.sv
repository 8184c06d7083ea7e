// Queue rule of a write to a QUEUE descriptor, decided in T2.
module scn_queue_rule
  import scn_pkg::*;
(
    input requester_e               requester_i,
    // Op kind, tag and set are the caller's
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_req_t                req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input queue_meta_t              meta_i,
    input logic        [PaddrW-1:0] line_i,       // descriptor line, own window

    output data_op_e      op_o,
    output bank_resp_e    resp_o,
    output queue_meta_t   meta_o,
    output logic          follow_o,  // needs one follow-on entry
    output logic          full_o,    // enqueue refused by a full queue
    output queue_follow_t record_o
);

  localparam int unsigned WordBytes = WordW / 8;

  typedef logic [RowBytes-1:0] strobes_t;
  typedef logic [QueueHeadW-1:0] index_t;

  localparam strobes_t EnqueueStrobes = strobes_t'({WordBytes{1'b1}}) << (QueueEnqueueWord * WordBytes);
  localparam strobes_t DequeueStrobes = strobes_t'({WordBytes{1'b1}}) << (QueueDequeueWord * WordBytes);
  localparam strobes_t QueueWordStrobes = EnqueueStrobes | DequeueStrobes;

  // SHAPE
  logic queue_word;
  logic enqueue;
  logic dequeue;
  logic reply_class;
  logic reserved;
  logic allowed;

  assign queue_word = !req_i.row && |(req_i.strb & QueueWordStrobes);
  assign enqueue = !req_i.row && (req_i.strb == EnqueueStrobes);
  assign dequeue = !req_i.row && (req_i.strb == DequeueStrobes);
  assign reply_class = (requester_i == ReqNiIn) && req_i.rtag[NiInReplyTagBit];
  assign reserved = (requester_i == ReqNiIn) && !req_i.rtag[NiInReplyTagBit]
      && req_i.rtag[NiInQueueTagBit];
  assign allowed = (requester_i == ReqCore) || reserved;

  // OPERANDS
  logic         [ WordW-1:0] item;
  logic         [PaddrW-1:0] response;
  queue_side_t               side;
  logic                      response_ok;
  queue_entry_t              entry;

  assign item = req_i.data[QueueEnqueueWord*WordW+:WordW];
  assign response = req_i.data[QueueDequeueWord*WordW+:PaddrW];
  assign side = queue_side_t'(req_i.data[QueueSideSlot*WordW+:WordW]);
  assign response_ok = response[TileBit] && !((requester_i == ReqNiIn) && side.ack_used);

  // The core port and NI-in stamp a dequeue as it issues and pass the stamp in the side word.
  assign entry = '{
          unused: '0,
          domain: req_i.owner,
          incarnation: side.incarnation,
          addr: {response[PaddrW-1:3], 3'b000}
      };

  // RING
  logic signed [QueueCountW-1:0] count;
  logic signed [QueueCountW-1:0] entries;
  index_t                        mask;
  index_t                        head_next;
  index_t                        tail;
  index_t                        slot;
  logic                          size_ok;
  logic                          items_full;
  logic                          reads_full;

  assign count = meta_i.count;
  assign size_ok = (meta_i.size_code <= QueueSizeCodeW'(QueueSizeCodeMax));
  assign entries = QueueCountW'(8) <<< meta_i.size_code;
  assign mask = index_t'(entries - QueueCountW'(1));
  assign items_full = (count == entries);
  assign reads_full = (count == -entries);
  assign head_next = (meta_i.head + index_t'(1)) & mask;

  // Items wait from the head, parked reads too, so the free end is head plus the absolute count.
  always_comb begin
    if (count < 0) begin
      tail = (meta_i.head - index_t'(count)) & mask;
    end else begin
      tail = (meta_i.head + index_t'(count)) & mask;
    end
  end

  // OUTCOME
  logic deliver;
  logic from_entry;
  logic failure;

  always_comb begin
    op_o = DopNone;
    resp_o = BrspOkay;
    meta_o = meta_i;
    follow_o = 1'b0;
    full_o = 1'b0;
    deliver = 1'b0;
    from_entry = 1'b0;
    failure = 1'b0;
    slot = tail;

    if (reply_class) begin
      resp_o = BrspError;
    end else if (!queue_word) begin
      op_o = (&req_i.strb) ? DopWrite : DopMerge;
      if ((requester_i != ReqCore) && (requester_i != ReqNiIn)) begin
        op_o   = DopNone;
        resp_o = BrspError;
      end
    end else if (!(enqueue || dequeue) || !allowed || !size_ok) begin
      resp_o = BrspError;
    end else if (enqueue) begin
      if (items_full) begin
        // Full is no error: the core gets SLVERR, a packet a failure ACK without the error flag.
        resp_o = (requester_i == ReqCore) ? BrspError : BrspMiss;
        full_o = 1'b1;
      end else if (count < 0) begin
        follow_o = 1'b1;
        deliver = 1'b1;
        from_entry = 1'b1;
        slot = meta_i.head;
        meta_o.head = head_next;
        meta_o.count = count + QueueCountW'(1);
      end else begin
        follow_o = 1'b1;
        meta_o.count = count + QueueCountW'(1);
      end
    end else if (!response_ok) begin
      resp_o = BrspError;
    end else if (count > 0) begin
      follow_o = 1'b1;
      deliver = 1'b1;
      slot = meta_i.head;
      meta_o.head = head_next;
      meta_o.count = count - QueueCountW'(1);
    end else if (reads_full) begin
      follow_o = 1'b1;
      deliver  = 1'b1;
      failure  = 1'b1;
    end else begin
      follow_o = 1'b1;
      meta_o.count = count - QueueCountW'(1);
    end
  end

  // FOLLOW-ON RECORD
  logic [PaddrW-1:0] entry_addr;

  assign entry_addr = line_i + PaddrW'(LineBytes) + PaddrW'({slot, 3'b000});

  assign record_o = '{
          line_set: line_i[SetLsb+:SetW],
          deliver: deliver,
          from_entry: from_entry,
          failure: failure,
          addr: failure ? (line_i + PaddrW'(QueueFailureWord * WordBytes)) : entry_addr,
          way: req_i.way,
          owner: req_i.owner,
          value: (enqueue ? item : WordW'(entry))
      };

  logic unused;
  assign unused = ^{side.unused, side.core, side.source_tile, meta_i.unused};

endmodule
