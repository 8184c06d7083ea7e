// Assertions on the packet slots: each slot taken once, burst once, freed once, and held reply offers.
module scn_home_nc_checker
  import scn_pkg::*;
  import scn_home_pkg::*;
#(
    parameter int unsigned Slots = 24,
    parameter int unsigned DueCountW = $clog2(2 * Slots + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // PACKETS
    input logic               accept,
    input logic               is_write,
    input logic [NcSlotW-1:0] free_slot,
    input logic               data_done,
    input logic [        4:0] data_tag,
    input logic               data_malformed,

    // DRAM
    input logic               dram_valid,
    input logic               dram_ready,
    input logic               dram_write,
    input logic [NcSlotW-1:0] dram_slot,
    input logic               dram_done,
    input logic               dram_done_write,
    input logic [NcSlotW-1:0] dram_done_slot,

    // REPLIES
    input logic                 reply_valid,
    input logic                 reply_ready,
    input reply_request_t       reply_request,
    input logic                 reply_sent,
    input logic           [4:0] reply_sent_tag,

    // INTERNALS
    input logic [    Slots-1:0] read_taken_q,
    input logic [    Slots-1:0] write_taken_q,
    input logic [    Slots-1:0] data_done_q,
    input logic                 sent_read,
    input logic                 sent_write,
    input logic                 write_silent,
    input logic                 handed_valid,
    input logic [DueCountW-1:0] due_count
);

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

  logic burst_take;

  assign burst_take = dram_valid && dram_ready;

  // PROGRESS OF EACH SLOT
  // A slot's burst leaves once and completes once between its taking and its freeing.
  logic [Slots-1:0] read_burst_q;
  logic [Slots-1:0] write_burst_q;
  logic [Slots-1:0] read_done_q;
  logic [Slots-1:0] write_done_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_burst_q  <= '0;
      write_burst_q <= '0;
      read_done_q   <= '0;
      write_done_q  <= '0;
    end else begin
      if (accept && !is_write) begin
        read_burst_q[free_slot] <= 1'b0;
        read_done_q[free_slot]  <= 1'b0;
      end
      if (accept && is_write) begin
        write_burst_q[free_slot] <= 1'b0;
        write_done_q[free_slot]  <= 1'b0;
      end
      if (burst_take && !dram_write) begin
        read_burst_q[dram_slot] <= 1'b1;
      end
      if (burst_take && dram_write) begin
        write_burst_q[dram_slot] <= 1'b1;
      end
      if (dram_done && !dram_done_write) begin
        read_done_q[dram_done_slot] <= 1'b1;
      end
      if (dram_done && dram_done_write) begin
        write_done_q[dram_done_slot] <= 1'b1;
      end
    end
  end

  // TAKING AND FREEING
  a_slot_in_range :
  assert property (accept |-> (free_slot < NcSlotW'(Slots)))
  else $error("home nc: slot out of range");

  a_take_free_slot :
  assert property (accept |-> !(is_write ? write_taken_q[free_slot] : read_taken_q[free_slot]))
  else $error("home nc: a taken slot given again");

  a_free_read_taken :
  assert property (sent_read |-> read_taken_q[reply_sent_tag] && read_done_q[reply_sent_tag])
  else $error("home nc: a READ slot freed that holds no answered READ");

  a_free_write_taken :
  assert property (sent_write |-> write_taken_q[reply_sent_tag] && write_done_q[reply_sent_tag])
  else $error("home nc: a WRITE slot freed that holds no answered WRITE");

  a_free_silent_taken :
  assert property (write_silent |-> write_taken_q[dram_done_slot])
  else $error("home nc: a silent WRITE freed a free slot");

  a_free_once :
  assert property (sent_write && write_silent |-> (reply_sent_tag != 5'(dram_done_slot)))
  else $error("home nc: one WRITE slot freed twice in a cycle");

  a_sent_handed :
  assert property (reply_sent |-> handed_valid)
  else $error("home nc: a reply sent that was never handed over");

  a_data_for_taken :
  assert property (data_done |-> write_taken_q[data_tag] && !data_done_q[data_tag])
  else $error("home nc: write data done for a slot that waits for none");

  // BURSTS
  a_burst_taken_slot :
  assert property (burst_take |-> (dram_write ? write_taken_q[dram_slot] && data_done_q[dram_slot]
      : read_taken_q[dram_slot]))
  else $error("home nc: a burst for a free slot, or a WRITE before its data");

  a_burst_once :
  assert property (burst_take |-> !(dram_write ? write_burst_q[dram_slot] : read_burst_q[dram_slot]))
  else $error("home nc: a slot asked for a second burst");

  a_done_once :
  assert property (dram_done |-> (dram_done_write ? write_burst_q[dram_done_slot] && !write_done_q[dram_done_slot]
      : read_burst_q[dram_done_slot] && !read_done_q[dram_done_slot]))
  else $error("home nc: a completion for a slot with no burst out");

  a_due_bound :
  assert property (due_count <= DueCountW'(2 * Slots))
  else $error("home nc: more replies due than slots");

  // MALFORMED WRITES
  // A WRITE whose tail showed it malformed gets no reply.
  logic [Slots-1:0] malformed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      malformed_q <= '0;
    end else begin
      if (accept && is_write) begin
        malformed_q[free_slot] <= 1'b0;
      end
      if (data_done) begin
        malformed_q[data_tag] <= data_malformed;
      end
    end
  end

  a_malformed_silent :
  assert property (reply_valid && reply_ready && (reply_request.pool == PoolNcWrite)
      |-> !malformed_q[reply_request.slot])
  else $error("home nc: a reply for a malformed WRITE");

  // HELD REPLY OFFER
  logic           reply_waiting_q;
  reply_request_t reply_request_q;

  always_ff @(posedge clk_i) begin
    reply_waiting_q <= rst_ni && reply_valid && !reply_ready;
    reply_request_q <= reply_request;
  end

  a_reply_held :
  assert property (reply_waiting_q |-> reply_valid && (reply_request == reply_request_q))
  else $error("home nc: reply changed before it was taken");

  // COVER
  c_both_pools_full :
  cover property ((&read_taken_q) && (&write_taken_q));

  c_silent_write :
  cover property (write_silent);

endmodule

bind scn_home_nc scn_home_nc_checker #(
    .Slots(Slots)
) u_home_nc_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .accept         (accept),
    .is_write       (is_write),
    .free_slot      (free_slot),
    .data_done      (requests.data_done),
    .data_tag       (requests.data_tag),
    .data_malformed (requests.data_malformed),
    .dram_valid     (dram.valid),
    .dram_ready     (dram.ready),
    .dram_write     (dram.write),
    .dram_slot      (dram.slot),
    .dram_done      (dram.done),
    .dram_done_write(dram.done_write),
    .dram_done_slot (dram.done_slot),
    .reply_valid    (replies.valid),
    .reply_ready    (replies.ready),
    .reply_request  (replies.request),
    .reply_sent     (replies.sent),
    .reply_sent_tag (replies.sent_tag),
    .read_taken_q   (read_taken_q),
    .write_taken_q  (write_taken_q),
    .data_done_q    (data_done_q),
    .sent_read      (sent_read),
    .sent_write     (sent_write),
    .write_silent   (write_silent),
    .handed_valid   (handed_valid),
    .due_count      (due_count)
);
