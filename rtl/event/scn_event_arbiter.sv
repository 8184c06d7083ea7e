// Rotating priority arbiter: one grant a cycle, priority moves past the last winner.
module scn_event_arbiter #(
    parameter int unsigned Width = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] request_i,
    input  logic             enable_i,
    output logic [Width-1:0] grant_o
);

  // Requests at or above the pointer go first; the mask holds those positions.
  logic [Width-1:0] priority_mask;
  logic [Width-1:0] masked;
  logic [Width-1:0] candidates;

  assign masked     = request_i & priority_mask;
  assign candidates = (masked != '0) ? masked : request_i;
  assign grant_o    = enable_i ? (candidates & (~candidates + 1'b1)) : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      priority_mask <= '1;
    end else if (grant_o != '0) begin
      priority_mask <= ~(grant_o | (grant_o - 1'b1));
    end
  end

endmodule
