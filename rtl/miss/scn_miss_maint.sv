// Clean and invalidate of one line by address or by set and way, from the maintenance registers.
module scn_miss_maint
  import scn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // COMMAND AND STATUS
    input  logic              start_i,
    input  logic              clean_i,
    input  logic              invalidate_i,
    input  logic              set_way_i,
    input  logic [  WayW-1:0] way_i,
    input  logic [PaddrW-1:0] addr_i,
    output logic              busy_o,
    output logic              done_o,        // one cycle
    output logic              refused_o,     // one cycle, in the start cycle

    // BANK OP
    output logic                  op_valid_o,
    input  logic                  op_ready_i,
    output bank_req_t             op_req_o,
    output logic      [BankW-1:0] op_bank_o,
    input  logic                  op_rsp_valid_i,
    input  bank_rsp_t             op_rsp_i,

    // COPY-OUT OF A DIRTY LINE
    input logic copy_started_i,  // the op's T2 took the bank's write-back line
    input logic copy_done_i      // that line's write response arrived
);

  typedef enum logic [1:0] {
    StepIdle  = 2'd0,
    StepIssue = 2'd1,
    StepWait  = 2'd2,
    StepCopy  = 2'd3
  } step_e;

  step_e                  step_q;
  logic                   copy_q;
  logic      [  WayW-1:0] way_q;
  logic      [PaddrW-1:0] addr_q;
  logic                   set_way_q;
  maint_op_e              code_q;
  logic                   accept;

  assign accept = start_i && (step_q == StepIdle) && (clean_i || invalidate_i);
  assign refused_o = start_i && !accept;
  assign busy_o = (step_q != StepIdle);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_q <= StepIdle;
      copy_q <= 1'b0;
    end else begin
      unique case (step_q)
        StepIdle: begin
          if (accept) begin
            step_q <= StepIssue;
            copy_q <= 1'b0;
          end
        end
        StepIssue: begin
          if (op_ready_i) begin
            step_q <= StepWait;
          end
        end
        StepWait: begin
          if (copy_started_i) begin
            copy_q <= 1'b1;
          end
          // A refused op is sent again until the line is no longer EVICTING.
          if (op_rsp_valid_i) begin
            if (op_rsp_i.resp == BrspError) begin
              step_q <= StepIssue;
            end else if (copy_q || copy_started_i) begin
              step_q <= StepCopy;
            end else begin
              step_q <= StepIdle;
            end
          end
        end
        StepCopy: begin
          if (copy_done_i) begin
            step_q <= StepIdle;
          end
        end
        default: step_q <= StepIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      way_q <= way_i;
      addr_q <= addr_i;
      set_way_q <= set_way_i;
      code_q    <= (clean_i && invalidate_i) ? MaintCleanInvalidate
          : clean_i ? MaintClean : MaintInvalidate;
    end
  end

  // A copy-out that ends in the cycle of the op's answer is caught by copy_done_i in StepCopy at the
  // earliest one cycle later, because the write response follows the two row reads.
  assign done_o = ((step_q == StepWait) && op_rsp_valid_i && (op_rsp_i.resp != BrspError)
                   && !copy_q && !copy_started_i) || ((step_q == StepCopy) && copy_done_i);

  logic [SetW-1:0] set;

  assign set = addr_q[SetLsb+:SetW];
  assign op_valid_o = (step_q == StepIssue);
  assign op_bank_o = set[BankW-1:0];

  always_comb begin
    op_req_o          = '0;
    op_req_o.op       = BopMaint;
    op_req_o.cached   = !set_way_q;
    op_req_o.way      = way_q;
    op_req_o.tag      = addr_q[TagLsb+:TagW];
    op_req_o.bank_set = set[SetW-1:BankW];
    op_req_o.data     = RowW'(code_q);
  end

  logic unused_rsp;
  assign unused_rsp = ^{
    op_rsp_i.poison, op_rsp_i.requester, op_rsp_i.rtag, op_rsp_i.data, addr_q[PaddrW-1], addr_q[SetLsb-1:0]
  };

endmodule
