// Round-robin choice among requesters, held while a grant waits and moved past the winner once taken.
module scn_miss_arbiter #(
    parameter  int unsigned Width  = 8,
    localparam int unsigned IndexW = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [ Width-1:0] request_i,
    input  logic              take_i,     // the grant is used this cycle
    output logic              valid_o,
    output logic [IndexW-1:0] index_o
);

  logic [IndexW-1:0] next_q;
  logic [IndexW-1:0] search_index;
  logic              held_q;
  logic [IndexW-1:0] held_index_q;

  // First request at or after the pointer, else the first one at all
  always_comb begin
    search_index = '0;
    for (int i = Width - 1; i >= 0; i--) begin
      if (request_i[i]) begin
        search_index = IndexW'(i);
      end
    end
    for (int i = Width - 1; i >= 0; i--) begin
      if (request_i[i] && (IndexW'(i) >= next_q)) begin
        search_index = IndexW'(i);
      end
    end
  end

  // A grant not taken stays with its requester, so the granted request is held as a handshake needs.
  assign index_o = (held_q && request_i[held_index_q]) ? held_index_q : search_index;
  assign valid_o = |request_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_q <= '0;
      held_q <= 1'b0;
    end else begin
      held_q <= valid_o && !take_i;
      if (take_i && valid_o) begin
        next_q <= (index_o == IndexW'(Width - 1)) ? '0 : index_o + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    held_index_q <= index_o;
  end

endmodule
