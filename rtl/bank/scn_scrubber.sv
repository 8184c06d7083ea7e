// Patrol scrub walk of one bank: asks for an idle slot for each data row in turn.
module scn_scrubber
  import scn_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      enable_i,
    input  logic [ScrubIntervalW-1:0] interval_i,
    input  logic                      resume_i,
    input  logic                      grant_i,
    output logic                      request_o,
    output logic [     HalfAddrW-1:0] half_addr_o,
    output logic                      row_o,
    output logic                      parked_o
);

  localparam int unsigned PositionW = HalfAddrW + 1;

  // WALK
  logic [     PositionW-1:0] position_q;  // {set, way, row}
  logic [ScrubIntervalW-1:0] wait_q;
  logic                      parked_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      position_q <= '0;
      wait_q     <= '0;
      parked_q   <= 1'b0;
    end else if (grant_i) begin
      position_q <= position_q + 1'b1;
      wait_q     <= interval_i;
      parked_q   <= &position_q;
    end else begin
      if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end
      if (resume_i) begin
        parked_q <= 1'b0;
      end
    end
  end

  assign request_o   = enable_i && !parked_q && (wait_q == '0);
  assign half_addr_o = position_q[PositionW-1:1];
  assign row_o       = position_q[0];
  assign parked_o    = parked_q;

endmodule
