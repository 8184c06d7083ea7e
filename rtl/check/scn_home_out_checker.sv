// Assertions on the reply output: whole packets, held offers, round robin and one sent per reply.
module scn_home_out_checker
  import scn_pkg::*;
  import scn_home_pkg::*;
#(
    parameter int unsigned Jobs     = 4,
    parameter int unsigned DataRows = 3,
    parameter int unsigned CountW   = $clog2(DataRows + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // REPLIES
    input logic       entry_valid,
    input logic       entry_ready,
    input logic       entry_sent,
    input logic [4:0] entry_tag,
    input logic [4:0] entry_sent_tag,
    input logic       slot_valid,
    input logic       slot_ready,
    input logic       slot_sent,
    input logic [4:0] slot_tag,
    input logic [4:0] slot_sent_tag,

    // ROW READS
    input logic      read_valid,
    input logic      read_ready,
    input row_addr_t read_addr,
    input logic      read_rvalid,

    // FLITS
    input logic  flit_valid,
    input logic  flit_ready,
    input flit_t flit,

    // INTERNALS
    input logic [CountW-1:0] data_count_q,
    input logic              data_push
);

  localparam int unsigned FlitCountW = 4;
  localparam int unsigned OwedMax = Jobs + 2;  // taken, queued, and the one in the output register
  localparam int unsigned Owed = 1 << $clog2(OwedMax + 1);
  localparam int unsigned OwedW = $clog2(Owed) + 1;
  localparam int unsigned OwedPtrW = $clog2(Owed);

  // Checks start at the first reset, as state is random before it. The flag's initial value is testbench
  // state, never synthesized.
  /* verilator lint_off PROCASSINIT */
  logic armed_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_q <= 1'b1;
    end
  end
  /* verilator lint_on PROCASSINIT */

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !armed_q);

  logic entry_take;
  logic slot_take;
  logic read_fire;
  logic flit_fire;

  assign entry_take = entry_valid && entry_ready;
  assign slot_take  = slot_valid && slot_ready;
  assign read_fire  = read_valid && read_ready;
  assign flit_fire  = flit_valid && flit_ready;

  // HELD OFFERS
  // Only what this unit offers is held; a source may change its offer while it waits, as the unit
  // samples a reply only when it takes it. Compared by hand, as Verilator's $stable misjudges structs.
  logic      read_waiting_q;
  logic      flit_waiting_q;
  row_addr_t read_addr_q;
  flit_t     flit_q;

  always_ff @(posedge clk_i) begin
    read_waiting_q <= rst_ni && read_valid && !read_ready;
    flit_waiting_q <= rst_ni && flit_valid && !flit_ready;
    read_addr_q    <= read_addr;
    flit_q         <= flit;
  end

  a_read_held :
  assert property (read_waiting_q |-> read_valid && read_addr == read_addr_q)
  else $error("home_out: row read changed before it was taken");

  a_flit_held :
  assert property (flit_waiting_q |-> flit_valid && flit == flit_q)
  else $error("home_out: flit changed before it was taken");

  // ROW DATA
  a_rvalid_after_read :
  assert property (read_rvalid == $past(read_fire))
  else $error("home_out: row data without a read one cycle before");

  a_row_space :
  assert property (data_push |-> data_count_q < CountW'(DataRows))
  else $error("home_out: row queue overflow");

  // ROUND ROBIN
  // A source passed over once while it offered is taken before the other is chosen over it again.
  logic entry_passed_q;
  logic slot_passed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_passed_q <= 1'b0;
      slot_passed_q  <= 1'b0;
    end else begin
      if (entry_take) begin
        entry_passed_q <= 1'b0;
      end else if (slot_take && entry_valid) begin
        entry_passed_q <= 1'b1;
      end
      if (slot_take) begin
        slot_passed_q <= 1'b0;
      end else if (entry_take && slot_valid) begin
        slot_passed_q <= 1'b1;
      end
    end
  end

  a_entry_fair :
  assert property (slot_take && entry_valid |-> !entry_passed_q)
  else $error("home_out: slots chosen twice over a waiting entry reply");

  a_slot_fair :
  assert property (entry_take && slot_valid |-> !slot_passed_q)
  else $error("home_out: entries chosen twice over a waiting slot reply");

  a_one_taken :
  assert property (!(entry_take && slot_take))
  else $error("home_out: two replies taken in one cycle");

  // PACKETS
  // The flit count follows from the header as the coherence and interface specifications give it.
  // Only the fields that set the flit count are read
  /* verilator lint_off UNUSEDSIGNAL */
  noc_header_t                  header;
  coh_header_t                  coh_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         open_q;
  logic        [FlitCountW-1:0] flits_left_q;
  logic        [FlitCountW-1:0] flits_expected;
  logic        [  PacketLenW:0] span;

  assign header = noc_header_t'(flit.data);
  assign coh_header = coh_header_t'(flit.data);
  assign span = (PacketLenW + 1)'(header.target[RowOffsetW-1:0]) + (PacketLenW + 1)'(header.length);

  always_comb begin
    flits_expected = FlitCountW'(1);
    if (coh_header.opcode == OpCohReply && coh_header.sub_op == SubData && !header.flags.failure) begin
      flits_expected = FlitCountW'(1 + RowsPerLine);
    end else if (header.opcode == OpRdata && !header.flags.failure) begin
      flits_expected = FlitCountW'(span >> RowOffsetW) + FlitCountW'(2);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      flits_left_q <= '0;
    end else if (flit_fire) begin
      open_q <= !flit.tail;
      if (flit.head) begin
        flits_left_q <= flits_expected - 1'b1;
      end else begin
        flits_left_q <= flits_left_q - 1'b1;
      end
    end
  end

  a_head_first :
  assert property (flit_fire |-> flit.head == !open_q)
  else $error("home_out: head flit inside a packet, or data flit outside one");

  a_tail_last :
  assert property (flit_fire && flit.head |-> flit.tail == (flits_expected == FlitCountW'(1)))
  else $error("home_out: single-flit reply with a wrong tail");

  a_tail_counted :
  assert property (flit_fire && !flit.head |-> flit.tail == (flits_left_q == FlitCountW'(1)))
  else $error("home_out: reply tail does not match its header's length");

  a_reply_class :
  assert property (flit_valid |-> flit.cls == ClassReply && !flit.poison)
  else $error("home_out: flit of another class or poisoned");

  a_reply_opcode :
  assert property (flit_valid && flit.head |-> header.opcode == OpAck || header.opcode == OpRdata
      || (coh_header.opcode == OpCohReply && (coh_header.sub_op == SubData
      || coh_header.sub_op == SubPutAck)))
  else $error("home_out: head flit is no reply the home sends");

  // SENT
  // Each taken reply is sent once; the replies of one source leave in the order they were taken.
  logic [OwedW-1:0] entry_owed_q;
  logic [OwedW-1:0] slot_owed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_owed_q <= '0;
      slot_owed_q  <= '0;
    end else begin
      entry_owed_q <= entry_owed_q + OwedW'(entry_take) - OwedW'(entry_sent);
      slot_owed_q  <= slot_owed_q + OwedW'(slot_take) - OwedW'(slot_sent);
    end
  end

  a_entry_sent_owed :
  assert property (entry_sent |-> entry_owed_q != '0)
  else $error("home_out: entry reply sent that was never taken");

  a_slot_sent_owed :
  assert property (slot_sent |-> slot_owed_q != '0)
  else $error("home_out: slot reply sent that was never taken");

  a_owed_bound :
  assert property (entry_owed_q <= OwedW'(OwedMax) && slot_owed_q <= OwedW'(OwedMax))
  else $error("home_out: more replies held than the unit has room for");

  // Tags of the replies owed, oldest first
  logic [         4:0] entry_tags_q [Owed];
  logic [         4:0] slot_tags_q  [Owed];
  logic [OwedPtrW-1:0] entry_head_q;
  logic [OwedPtrW-1:0] entry_tail_q;
  logic [OwedPtrW-1:0] slot_head_q;
  logic [OwedPtrW-1:0] slot_tail_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_head_q <= '0;
      entry_tail_q <= '0;
      slot_head_q  <= '0;
      slot_tail_q  <= '0;
    end else begin
      if (entry_take) begin
        entry_tail_q <= entry_tail_q + 1'b1;
      end
      if (entry_sent) begin
        entry_head_q <= entry_head_q + 1'b1;
      end
      if (slot_take) begin
        slot_tail_q <= slot_tail_q + 1'b1;
      end
      if (slot_sent) begin
        slot_head_q <= slot_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_take) begin
      entry_tags_q[entry_tail_q] <= entry_tag;
    end
    if (slot_take) begin
      slot_tags_q[slot_tail_q] <= slot_tag;
    end
  end

  a_entry_sent_in_order :
  assert property (entry_sent |-> entry_sent_tag == entry_tags_q[entry_head_q])
  else $error("home_out: entry sent tag is not the oldest entry reply's");

  a_slot_sent_in_order :
  assert property (slot_sent |-> slot_sent_tag == slot_tags_q[slot_head_q])
  else $error("home_out: slot sent tag is not the oldest slot reply's");

  a_sent_alone :
  assert property (!(entry_sent && slot_sent))
  else $error("home_out: two replies sent in one cycle");

  a_sent_at_tail :
  assert property (entry_sent || slot_sent |-> (flit_fire && flit.tail) || !flit_valid)
  else $error("home_out: reply counted as sent before its tail left");

  a_tail_sent :
  assert property (flit_fire && flit.tail |-> entry_sent || slot_sent)
  else $error("home_out: reply tail left with no sent");

  // COVER POINTS
  c_both_waiting :
  cover property (entry_valid && slot_valid);
  c_realigned :
  cover property (flit_fire && flit.head && header.opcode == OpRdata && !header.flags.failure
      && header.target[RowOffsetW-1:0] != '0);
  c_held :
  cover property (flit_waiting_q);

endmodule

bind scn_home_out scn_home_out_checker #(
    .Jobs    (Jobs),
    .DataRows(DataRows)
) u_home_out_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .entry_valid   (entry_reply.valid),
    .entry_ready   (entry_reply.ready),
    .entry_sent    (entry_reply.sent),
    .entry_tag     (entry_reply.request.entries[0]),
    .entry_sent_tag(entry_reply.sent_tag),
    .slot_valid    (slot_reply.valid),
    .slot_ready    (slot_reply.ready),
    .slot_sent     (slot_reply.sent),
    .slot_tag      (slot_reply.request.slot),
    .slot_sent_tag (slot_reply.sent_tag),
    .read_valid    (row_read.valid),
    .read_ready    (row_read.ready),
    .read_addr     (row_read.addr),
    .read_rvalid   (row_read.rvalid),
    .flit_valid    (flit_out.valid),
    .flit_ready    (flit_out.ready),
    .flit          (flit_out.flit),
    .data_count_q  (data_count_q),
    .data_push     (data_push)
);
