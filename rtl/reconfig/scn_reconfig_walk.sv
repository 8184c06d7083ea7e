// Line walk of a reconfiguration: one maintenance op per line of a region, refused lines retried.
module scn_reconfig_walk
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // WALK
    input  logic                    clear_i,       // a new walk starts
    input  logic                    run_i,
    input  logic                    stop_i,        // abort: no new op, no retry
    input  maint_op_e               code_i,
    input  logic      [   WayW-1:0] way_i,
    input  logic      [DomainW-1:0] owner_i,
    input  logic      [   SetW-1:0] set_base_i,
    input  logic      [   TagW-1:0] tag_i,         // the region's address bits above the set
    input  logic      [     SetW:0] line_count_i,
    output logic                    finished_o,    // every line answered OK
    output logic                    drained_o,     // no op waiting to issue or in flight

    // MAINTENANCE OPS
    scn_bank_req_if.requester bank_req,
    scn_bank_rsp_if.requester bank_rsp
);

  // Slots cover the round trip through crossbar, tag pipe and return arbiter with margin.
  localparam int unsigned NumSlots = 32;
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned RetryCountW = SlotW + 1;
  localparam int unsigned StampW = 6;
  localparam logic [StampW-1:0] RetryDelay = StampW'(16);

  // SLOTS
  logic [NumSlots-1:0] slot_busy_q;
  logic [    SetW-1:0] slot_set_q  [NumSlots];
  logic                free_any;
  logic [   SlotW-1:0] free_slot;

  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int slot = NumSlots - 1; slot >= 0; slot--) begin
      if (!slot_busy_q[slot]) begin
        free_any  = 1'b1;
        free_slot = SlotW'(slot);
      end
    end
  end

  // COUNTERS
  logic [SetW:0] issue_count_q;
  logic [SetW:0] answered_count_q;
  logic [StampW-1:0] now_q;

  assign finished_o = answered_count_q == line_count_i;

  // RETRY FIFO
  // A refused slot keeps its line and waits RetryDelay cycles, so a busy counter slot is not
  // hammered while its notifications drain.
  logic [      SlotW-1:0] retry_slot_q    [NumSlots];
  logic [     StampW-1:0] retry_stamp_q   [NumSlots];
  logic [      SlotW-1:0] retry_head_q;
  logic [      SlotW-1:0] retry_tail_q;
  logic [RetryCountW-1:0] retry_count_q;
  logic                   retry_due;
  logic                   retry_push;
  logic                   retry_pop;
  logic [      SlotW-1:0] retry_head_slot;

  assign retry_head_slot = retry_slot_q[retry_head_q];
  assign retry_due = (retry_count_q != '0) && (now_q - retry_stamp_q[retry_head_q] >= RetryDelay);

  // RESPONSES
  logic             response_ok;
  logic [SlotW-1:0] response_slot;

  assign bank_rsp.ready = 1'b1;
  assign response_slot  = bank_rsp.rsp.rtag[SlotW-1:0];
  assign response_ok    = bank_rsp.valid && (bank_rsp.rsp.resp == BrspOkay);
  assign retry_push     = bank_rsp.valid && (bank_rsp.rsp.resp != BrspOkay);

  // Maintenance ops answer with the response code only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_response;
  assign unused_response = ^{bank_rsp.rsp.requester, bank_rsp.rsp.data,
                             bank_rsp.rsp.rtag[ReqTagW-1:SlotW]};
  /* verilator lint_on UNUSEDSIGNAL */

  // ISSUE
  // Retries go first; they hold slots that new lines would otherwise wait for.
  logic             request_valid_q;
  logic [ SetW-1:0] request_set_q;
  logic [SlotW-1:0] request_slot_q;
  logic             load;
  logic             take_retry;
  logic             take_new;
  logic [ SetW-1:0] new_set;

  assign load = !request_valid_q || bank_req.ready;
  assign take_retry = run_i && !stop_i && load && retry_due;
  assign take_new   = run_i && !stop_i && load && !retry_due && free_any
      && (issue_count_q != line_count_i);
  assign retry_pop = take_retry;
  assign new_set = set_base_i | issue_count_q[SetW-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
      request_set_q   <= '0;
      request_slot_q  <= '0;
    end else if (take_retry) begin
      request_valid_q <= 1'b1;
      request_set_q   <= slot_set_q[retry_head_slot];
      request_slot_q  <= retry_head_slot;
    end else if (take_new) begin
      request_valid_q <= 1'b1;
      request_set_q   <= new_set;
      request_slot_q  <= free_slot;
    end else if (bank_req.ready) begin
      request_valid_q <= 1'b0;
    end
  end

  // REQUEST
  // The op names its line by set and way and carries the line's address bits above the set, so the
  // bank reports a tag error of the line at the line's address.
  always_comb begin
    bank_req.valid        = request_valid_q;
    bank_req.bank         = request_set_q[BankW-1:0];
    bank_req.req          = '0;
    bank_req.req.op       = BopMaint;
    bank_req.req.cached   = 1'b0;
    bank_req.req.way      = way_i;
    bank_req.req.tag      = tag_i;
    bank_req.req.bank_set = request_set_q[SetW-1:BankW];
    bank_req.req.owner    = owner_i;
    bank_req.req.data     = RowW'(code_i);
    bank_req.req.rtag     = ReqTagW'(request_slot_q);
  end

  // SLOT STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
    end else if (clear_i) begin
      slot_busy_q <= '0;
    end else begin
      if (take_new) begin
        slot_busy_q[free_slot] <= 1'b1;
      end
      if (response_ok) begin
        slot_busy_q[response_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_new) begin
      slot_set_q[free_slot] <= new_set;
    end
  end

  // OPS IN FLIGHT
  logic [SlotW:0] inflight_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + (SlotW + 1)'(bank_req.valid && bank_req.ready)
          - (SlotW + 1)'(bank_rsp.valid);
    end
  end

  assign drained_o = (inflight_q == '0) && !request_valid_q;

  // COUNTER STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issue_count_q    <= '0;
      answered_count_q <= '0;
      now_q            <= '0;
    end else begin
      now_q <= now_q + StampW'(1);
      if (clear_i) begin
        issue_count_q    <= '0;
        answered_count_q <= '0;
      end else begin
        if (take_new) begin
          issue_count_q <= issue_count_q + (SetW + 1)'(1);
        end
        if (response_ok) begin
          answered_count_q <= answered_count_q + (SetW + 1)'(1);
        end
      end
    end
  end

  // RETRY STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      retry_head_q  <= '0;
      retry_tail_q  <= '0;
      retry_count_q <= '0;
    end else if (clear_i) begin
      retry_head_q  <= '0;
      retry_tail_q  <= '0;
      retry_count_q <= '0;
    end else begin
      if (retry_push) begin
        retry_tail_q <= retry_tail_q + SlotW'(1);
      end
      if (retry_pop) begin
        retry_head_q <= retry_head_q + SlotW'(1);
      end
      retry_count_q <= retry_count_q + RetryCountW'(retry_push) - RetryCountW'(retry_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (retry_push) begin
      retry_slot_q[retry_tail_q]  <= response_slot;
      retry_stamp_q[retry_tail_q] <= now_q;
    end
  end

endmodule
