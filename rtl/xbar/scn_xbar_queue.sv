// One requester's op queue to one bank; the core queue keeps ops until they pass T2.
module scn_xbar_queue
  import scn_pkg::*;
#(
    parameter bit Replay = 1'b0,
    localparam int unsigned SlotW = $clog2(BankQueueDepth),
    localparam int unsigned CountW = $clog2(BankQueueDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // ENQUEUE
    input  logic                  push_i,
    input  bank_req_t             push_req_i,
    output logic                  space_o,
    output logic      [SlotW-1:0] tail_o,

    // CANDIDATE
    output logic                        cand_valid_o,
    output logic      [      SlotW-1:0] cand_slot_o,
    output bank_req_t                   cand_req_o,
    output logic      [RowsPerLine-1:0] cand_reads_o,
    output logic      [RowsPerLine-1:0] cand_writes_o,
    input  logic                        issue_i,

    // CORE RETIRE AND REPLAY
    input logic retire_i,
    input logic rewind_i
);

  // STORAGE
  bank_req_t entry_req[BankQueueDepth];
  logic [RowsPerLine-1:0] entry_reads[BankQueueDepth];
  logic [RowsPerLine-1:0] entry_writes[BankQueueDepth];

  logic [SlotW-1:0] head_q;
  logic [SlotW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_next;
  logic space_q;
  logic pop;

  // Halves a request touches in D1 and D3
  logic [RowsPerLine-1:0] push_rows;
  logic [RowsPerLine-1:0] push_reads;
  logic [RowsPerLine-1:0] push_writes;

  assign push_rows   = bop_both_rows(push_req_i.op) ? '1 : RowsPerLine'(1) << push_req_i.row;
  assign push_reads  = bop_reads_d1(push_req_i.op) ? push_rows : '0;
  assign push_writes = bop_writes_d3(push_req_i.op) ? push_rows : '0;

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entry_req[tail_q] <= push_req_i;
      entry_reads[tail_q] <= push_reads;
      entry_writes[tail_q] <= push_writes;
    end
  end

  // OCCUPANCY
  // Ready comes from a register so that it never depends on valid.
  assign count_next = count_q + CountW'(push_i) - CountW'(pop);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      space_q <= 1'b0;
    end else begin
      if (push_i) begin
        tail_q <= tail_q + SlotW'(1);
      end
      if (pop) begin
        head_q <= head_q + SlotW'(1);
      end
      count_q <= count_next;
      space_q <= count_next != CountW'(BankQueueDepth);
    end
  end

  assign space_o = space_q;
  assign tail_o  = tail_q;

  // ISSUE
  logic [ SlotW-1:0] issue_slot;
  logic [CountW-1:0] issued;  // issued and not yet retired

  if (Replay) begin : g_replay

    // Core ops leave at retire; the issue pointer walks ahead and a nack rewinds it to the head.
    logic [ SlotW-1:0] issue_q;
    logic [CountW-1:0] issued_q;

    assign pop = retire_i;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        issue_q  <= '0;
        issued_q <= '0;
      end else if (rewind_i) begin
        issue_q  <= head_q;
        issued_q <= '0;
      end else begin
        if (issue_i) begin
          issue_q <= issue_q + SlotW'(1);
        end
        issued_q <= issued_q + CountW'(issue_i) - CountW'(retire_i);
      end
    end

    assign issue_slot = issue_q;
    assign issued = issued_q;

  end else begin : g_plain

    logic unused_replay;

    assign unused_replay = retire_i | rewind_i;
    assign pop = issue_i;
    assign issue_slot = head_q;
    assign issued = '0;

  end

  assign cand_valid_o = count_q != issued;
  assign cand_slot_o = issue_slot;
  assign cand_req_o = entry_req[issue_slot];
  assign cand_reads_o = entry_reads[issue_slot];
  assign cand_writes_o = entry_writes[issue_slot];

endmodule
