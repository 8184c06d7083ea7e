// Formal wrapper of the queue rule on one descriptor: a parked read is answered by the enqueues in its turn, or refused at once.
module queue_parked_reads
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input requester_e requester_i,
    input logic row_i,
    input logic [RowBytes-1:0] strb_i,
    input logic [RowW-1:0] data_i,
    input logic [ReqTagW-1:0] rtag_i,
    input logic [DomainW-1:0] owner_i,
    input logic [WayW-1:0] way_i,
    input logic accept_i,  // the op passes T2 with its follow-on entry
    input logic [QueueSizeCodeW-1:0] size_code_i,
    input logic track_i
);

  localparam logic [PaddrW-1:0] Line = {1'b1, {(PaddrW - 1 - LineOffsetW) {1'b0}}, LineOffsetW'(0)};
  localparam int unsigned CountW = QueueCountW;

  bank_req_t     req;
  queue_meta_t   meta_q;
  data_op_e      op;
  bank_resp_e    resp;
  queue_meta_t   meta_next;
  logic          follow;
  logic          full;
  queue_follow_t record;

  always_comb begin
    req       = '0;
    req.op    = BopWrite;
    req.row   = row_i;
    req.strb  = strb_i;
    req.data  = data_i;
    req.rtag  = rtag_i;
    req.owner = owner_i;
    req.way   = way_i;
  end

  scn_queue_rule u_rule (
      .requester_i(requester_i),
      .req_i      (req),
      .meta_i     (meta_q),
      .line_i     (Line),
      .op_o       (op),
      .resp_o     (resp),
      .meta_o     (meta_next),
      .follow_o   (follow),
      .full_o     (full),
      .record_o   (record)
  );

  // ENVIRONMENT
  // The first cycle is in reset, where the line becomes an empty queue of a fixed size. An op with
  // follow-on work takes effect only when accept_i says it passed T2; the rest leave the line alone.
  localparam int unsigned WordBytes = WordW / 8;

  logic started_q = 1'b0;
  logic [QueueSizeCodeW-1:0] size_code_q;
  logic performed;
  logic enqueue;
  logic dequeue;
  logic allowed;
  logic signed [CountW-1:0] entries;
  logic [QueueHeadW-1:0] mask;

  assign enqueue = !row_i && (strb_i == (RowBytes'({WordBytes{1'b1}}) << (QueueEnqueueWord * WordBytes)));
  assign dequeue = !row_i && (strb_i == (RowBytes'({WordBytes{1'b1}}) << (QueueDequeueWord * WordBytes)));
  assign allowed = (requester_i == ReqCore) || ((requester_i == ReqNiIn)
      && !rtag_i[NiInReplyTagBit] && rtag_i[NiInQueueTagBit]);
  assign performed = follow && accept_i;
  assign entries = CountW'(8) <<< size_code_q;
  assign mask = QueueHeadW'(entries - CountW'(1));

  always_ff @(posedge clk_i) begin
    started_q   <= 1'b1;
    size_code_q <= size_code_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (size_code_i == size_code_q);
    end
    assume (size_code_i <= QueueSizeCodeW'(6));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      meta_q <= '{unused: '0, size_code: size_code_i, count: '0, head: '0};
    end else if (performed) begin
      meta_q <= meta_next;
    end
  end

  // REFERENCE
  // One parked read, chosen by track_i when it parks, is followed with the count of reads parked
  // ahead of it until an enqueue delivers to it.
  logic              tracking_q;
  logic [PaddrW-1:0] tracked_q;
  logic [CountW-1:0] ahead_q;
  logic              parks;
  logic              answers;

  assign parks   = performed && dequeue && !record.deliver;
  assign answers = performed && record.deliver && record.from_entry;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else if (tracking_q) begin
      if (answers) begin
        tracking_q <= (ahead_q != '0);
        ahead_q    <= ahead_q - 1'b1;
      end
    end else if (parks && track_i) begin
      tracking_q <= 1'b1;
      tracked_q  <= record.addr;
      ahead_q    <= -meta_q.count;
    end
  end

  // PROPERTIES
  always_comb begin
    if (started_q && rst_ni) begin
      // Parked reads never past the ring, and a dequeue is served, refused or parked
      assert ((meta_q.count >= -entries) && (meta_q.count <= entries));
      assert (meta_q.size_code == size_code_q);
      assert ((meta_q.head & ~mask) == '0);
      if (dequeue && allowed && (resp == BrspOkay)) begin
        assert (follow);
        assert (record.failure == (meta_q.count == -entries));
        assert (record.deliver || (meta_next.count == meta_q.count - 1'b1));
      end
      if (parks) begin
        assert (record.addr == Line + PaddrW'(LineBytes)
                + PaddrW'({(meta_q.head - QueueHeadW'(meta_q.count)) & mask, 3'b000}));
      end

      // An enqueue is never refused while reads are parked, and the oldest parked read takes it
      if (enqueue && allowed && (meta_q.count < 0)) begin
        assert (follow && !full && record.deliver && record.from_entry);
      end
      if (tracking_q) begin
        assert (meta_q.count < 0);
        assert (ahead_q < -meta_q.count);
        assert (tracked_q == Line + PaddrW'(LineBytes) + PaddrW'({(meta_q.head + ahead_q[QueueHeadW-1:0]) & mask, 3'b000}));
        if (answers) begin
          assert ((record.addr == tracked_q) == (ahead_q == '0));
        end
        if (performed && !record.deliver) begin
          assert (record.addr != tracked_q);
        end
      end
    end
  end

endmodule
