// Assertions on the queue rule of one tag pipe: ring pointers, signed count and follow-on records.
module scn_queue_checker
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic t2_valid_i,
    input logic t2_scrub_i,  // patrol check, decided outside the line rules
    input requester_e t2_requester_i,
    input logic nack_i,
    // Only the op kind, the cached flag and a few record fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_req_t t2_req_i,
    input tag_payload_t current_i,
    input logic current_poison_i,
    input tag_payload_t next_i,
    input logic [PaddrW-1:0] line_i,
    input logic follow_claim_i,
    input logic follow_grant_i,
    input logic follow_push_i,
    input queue_follow_t follow_record_i,
    input logic follow_release_i,
    input logic follow_pending_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Checks start with the first reset, so the random state before it is never judged. The flag
  // has an initial value on purpose: it is testbench state, never synthesized.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  logic checks_on;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  assign checks_on = rst_ni && reset_seen;

  // DECODED FIELDS
  // The unused metadata bits are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  queue_meta_t                   old_meta;
  queue_meta_t                   new_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          pass;
  logic                          queue_op;
  logic                          sized;
  logic signed [QueueCountW-1:0] entries;
  logic        [ QueueHeadW-1:0] mask;
  logic signed [  QueueCountW:0] step;
  logic        [     PaddrW-1:0] body_end;

  assign old_meta = queue_meta_t'(current_i.tag);
  assign new_meta = queue_meta_t'(next_i.tag);
  assign pass = t2_valid_i && !t2_scrub_i && !nack_i;
  // A queue op is a data write to a QUEUE line; state changes have their own rules.
  assign queue_op = pass && (t2_req_i.op == BopWrite) && !t2_req_i.cached && !current_poison_i
      && (current_i.state == StQueue);
  assign sized = (old_meta.size_code <= QueueSizeCodeW'(QueueSizeCodeMax));
  assign entries = QueueCountW'(8) <<< old_meta.size_code;
  assign mask = QueueHeadW'(entries - QueueCountW'(1));
  assign step = (QueueCountW + 1)'(new_meta.count) - (QueueCountW + 1)'(old_meta.count);
  assign body_end = line_i + PaddrW'(LineBytes) + (PaddrW'(entries) << 3);

  // RING
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      (queue_op && sized) |-> ((new_meta.count <= entries) && (new_meta.count >= -entries)
      && ((new_meta.head & ~mask) == '0)))
  else
    $error(
        "queue: count %0d or head %0d outside a ring of %0d", new_meta.count, new_meta.head, entries
    );

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      queue_op |-> ((step >= -1) && (step <= 1) && (next_i.state == StQueue)
      && (new_meta.size_code == old_meta.size_code)))
  else $error("queue: one op moved the count by %0d", step);

  a_head_step :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      queue_op |-> ((new_meta.head == old_meta.head)
      || (new_meta.head == ((old_meta.head + QueueHeadW'(1)) & mask))))
  else $error("queue: head jumped from %0d to %0d", old_meta.head, new_meta.head);

  // The head moves exactly when its entry is read for a delivery.
  a_head_with_delivery :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      queue_op |-> ((new_meta.head != old_meta.head) == (follow_push_i && follow_record_i.deliver
      && !follow_record_i.failure)))
  else $error("queue: head moved without a delivery from it, or a delivery left it");

  a_count_with_record :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      queue_op |-> ((step != 0) == (follow_push_i && !follow_record_i.failure)))
  else $error("queue: count changed without follow-on work, or work without a count change");

  a_failure_only_when_full :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      (follow_push_i && follow_record_i.failure) |-> (old_meta.count == -entries))
  else $error("queue: failure value delivered while the body had room");

  // FOLLOW-ON RECORDS
  a_record_in_body :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      (follow_push_i && sized) |-> ((follow_record_i.addr[2:0] == '0) && (follow_record_i.failure
      ? (follow_record_i.addr == line_i + PaddrW'(QueueFailureWord * 8))
      : ((follow_record_i.addr >= line_i + PaddrW'(LineBytes)) && (follow_record_i.addr < body_end)))))
  else $error("queue: follow-on record at %h outside the body of %h", follow_record_i.addr, line_i);

  // A late body write or delivery read must never meet the line's next use.
  a_leave_settled :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      (pass && !current_poison_i && (current_i.state == StQueue)
      && (t2_req_i.op inside {BopCtrlWrite, BopMaint}) && (next_i != current_i)) |-> !follow_pending_i)
  else $error("queue: line changed while a follow-on record of it was pending");

  a_push_passes :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      follow_push_i |-> (pass && (current_i.state == StQueue)))
  else $error("queue: follow-on record from an op that does not pass T2 on a queue");

  a_claim_or_nack :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      (follow_claim_i && !follow_grant_i) |-> nack_i)
  else $error("queue: core queue op went on without its follow-on entry");

  a_release_or_push :
  assert property (@(posedge clk_i) disable iff (!checks_on) !(follow_push_i && follow_release_i))
  else $error("queue: a reserved entry both used and given back");

  a_parked_stay :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      (pass && !current_poison_i && (current_i.state == StQueue) && (old_meta.count < 0))
      |-> (next_i.state == StQueue))
  else $error("queue: line left QUEUE with reads parked");

  // COVER POINTS
  c_count_full :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      queue_op && sized && (new_meta.count == entries));
  c_count_parked_full :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      queue_op && sized && (new_meta.count == -entries));
  c_count_zero :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      queue_op && (old_meta.count != '0) && (new_meta.count == '0));
  c_head_wrap :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      queue_op && (old_meta.head == mask) && (new_meta.head == '0) && (mask != '0));

  // One cover per size code and per change, as Verilator merges the covers of a generate loop
  c_size_code_0 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      queue_op && (old_meta.size_code == QueueSizeCodeW'(0)));
  c_size_code_1 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      queue_op && (old_meta.size_code == QueueSizeCodeW'(1)));
  c_size_code_2 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      queue_op && (old_meta.size_code == QueueSizeCodeW'(2)));
  c_size_code_3 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      queue_op && (old_meta.size_code == QueueSizeCodeW'(3)));
  c_size_code_4 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      queue_op && (old_meta.size_code == QueueSizeCodeW'(4)));
  c_size_code_5 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      queue_op && (old_meta.size_code == QueueSizeCodeW'(5)));
  c_size_code_6 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      queue_op && (old_meta.size_code == QueueSizeCodeW'(6)));

  // Changes between two locked states, which only the control alias makes
  function automatic logic changes(line_state_e from, line_state_e to);
    return pass && (current_i.state == from) && (next_i.state == to);
  endfunction

  c_scratchpad_to_command :
  cover property (@(posedge clk_i) disable iff (!checks_on) changes(StScratchpad, StCommand));
  c_scratchpad_to_counter :
  cover property (@(posedge clk_i) disable iff (!checks_on) changes(StScratchpad, StCounter));
  c_scratchpad_to_queue :
  cover property (@(posedge clk_i) disable iff (!checks_on) changes(StScratchpad, StQueue));
  c_command_to_scratchpad :
  cover property (@(posedge clk_i) disable iff (!checks_on) changes(StCommand, StScratchpad));
  c_command_to_counter :
  cover property (@(posedge clk_i) disable iff (!checks_on) changes(StCommand, StCounter));
  c_command_to_queue :
  cover property (@(posedge clk_i) disable iff (!checks_on) changes(StCommand, StQueue));
  c_counter_to_scratchpad :
  cover property (@(posedge clk_i) disable iff (!checks_on) changes(StCounter, StScratchpad));
  c_counter_to_command :
  cover property (@(posedge clk_i) disable iff (!checks_on) changes(StCounter, StCommand));
  c_counter_to_queue :
  cover property (@(posedge clk_i) disable iff (!checks_on) changes(StCounter, StQueue));
  c_queue_to_scratchpad :
  cover property (@(posedge clk_i) disable iff (!checks_on) changes(StQueue, StScratchpad));
  c_queue_to_command :
  cover property (@(posedge clk_i) disable iff (!checks_on) changes(StQueue, StCommand));
  c_queue_to_counter :
  cover property (@(posedge clk_i) disable iff (!checks_on) changes(StQueue, StCounter));

  // FORMAL PROPERTIES
  // Each is also an assertion of a proof in dv/formal. A parked read waits in the body slot at head
  // plus its place, every enqueue answers the oldest one, and a dequeue finding the ring full of
  // parked reads is refused at once.
  localparam int unsigned WordBytes = WordW / 8;
  localparam logic [RowBytes-1:0] EnqueueStrobes =
      RowBytes'({WordBytes{1'b1}}) << (QueueEnqueueWord * WordBytes);
  localparam logic [RowBytes-1:0] DequeueStrobes =
      RowBytes'({WordBytes{1'b1}}) << (QueueDequeueWord * WordBytes);

  logic                  enqueue;
  logic                  dequeue;
  logic                  allowed;
  logic [QueueHeadW-1:0] park_slot;

  assign enqueue = queue_op && sized && !t2_req_i.row && (t2_req_i.strb == EnqueueStrobes);
  assign dequeue = queue_op && sized && !t2_req_i.row && (t2_req_i.strb == DequeueStrobes);
  assign allowed = (t2_requester_i == ReqCore) || ((t2_requester_i == ReqNiIn)
      && !t2_req_i.rtag[NiInReplyTagBit] && t2_req_i.rtag[NiInQueueTagBit]);
  assign park_slot = (old_meta.head - QueueHeadW'(old_meta.count)) & mask;

  a_enqueue_takes_parked :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      enqueue && allowed && (old_meta.count < 0) |-> follow_push_i && follow_record_i.deliver
      && follow_record_i.from_entry && (follow_record_i.addr
      == line_i + PaddrW'(LineBytes) + PaddrW'({old_meta.head, 3'b000})))
  else $error("queue: enqueue did not answer the oldest parked read");

  a_read_parks_at_tail :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      dequeue && follow_push_i && !follow_record_i.deliver |-> (old_meta.count <= 0)
      && (old_meta.count > -entries) && (new_meta.count == old_meta.count - 1'b1)
      && (follow_record_i.addr == line_i + PaddrW'(LineBytes) + PaddrW'({park_slot, 3'b000})))
  else $error("queue: read parked outside the free end of the ring");

  a_full_parked_refused :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      dequeue && follow_push_i && (old_meta.count == -entries) |-> follow_record_i.failure)
  else $error("queue: read parked in a ring full of parked reads");

endmodule

bind scn_tag_pipe scn_queue_checker u_queue_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .t2_valid_i      (t2_valid),
    .t2_scrub_i      (t2_scrub),
    .t2_requester_i  (t2_requester),
    .nack_i          (nack),
    .t2_req_i        (t2_req),
    .current_i       (t2_payload[t2_way]),
    .current_poison_i(t2_poison[t2_way]),
    .next_i          (t2_meta),
    .line_i          (event_port.slot_line),
    .follow_claim_i  (event_port.follow_claim),
    .follow_grant_i  (event_port.follow_grant),
    .follow_push_i   (event_port.follow_push),
    .follow_record_i (event_port.follow_record),
    .follow_release_i(event_port.follow_release),
    .follow_pending_i(event_port.follow_pending)
);
