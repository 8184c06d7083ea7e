// Round-robin return of one requester's rows from the bank output FIFO heads.
module scn_xbar_return
  import scn_pkg::*;
#(
    parameter requester_e Requester = ReqCore
) (
    input logic clk_i,
    input logic rst_ni,

    // BANK FIFO HEADS
    input  logic                     rsp_valid_i[NumBanks],
    input  bank_rsp_t                rsp_i      [NumBanks],
    output logic      [NumBanks-1:0] pop_o,

    // REQUESTER
    output logic      valid_o,
    output bank_rsp_t rsp_o,
    input  logic      ready_i
);

  logic [NumBanks-1:0] request;
  logic [NumBanks-1:0] priority_q;  // banks after the last one served
  logic [NumBanks-1:0] held_q;  // row offered and not taken
  logic [NumBanks-1:0] held;
  logic [NumBanks-1:0] masked;
  logic [NumBanks-1:0] pick_from;
  logic [NumBanks-1:0] chosen;

  for (genvar b = 0; b < NumBanks; b++) begin : g_request
    assign request[b] = rsp_valid_i[b] && rsp_i[b].requester == Requester;
  end

  // ROUND ROBIN
  // An offered row stays chosen until taken, so the payload holds under backpressure.
  assign held = request & held_q;
  assign masked = request & priority_q;
  assign pick_from = (held != '0) ? held : (masked != '0) ? masked : request;
  assign chosen = pick_from & (~pick_from + NumBanks'(1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      priority_q <= '1;
      held_q <= '0;
    end else begin
      if (valid_o && ready_i) begin
        priority_q <= ~(chosen | (chosen - NumBanks'(1)));
      end
      held_q <= ready_i ? '0 : chosen;
    end
  end

  // ROW MUX
  always_comb begin
    rsp_o = '0;
    for (int b = 0; b < NumBanks; b++) begin
      rsp_o = rsp_o | (chosen[b] ? rsp_i[b] : '0);
    end
  end

  assign valid_o = request != '0;
  assign pop_o   = ready_i ? chosen : '0;

endmodule
