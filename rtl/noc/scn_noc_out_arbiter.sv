// Output side of the link: route per packet, credits per class, one flit a cycle onto the link.
module scn_noc_out_arbiter
  import scn_pkg::*;
#(
    parameter int unsigned MaxCredits = 31,  // the network returns at most this many per class
    localparam int unsigned CreditW = $clog2(MaxCredits + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic  [     TileW-1:0] tile_id_i,
    input  logic                   open_i,
    input  logic  [NumClasses-1:0] src_valid_i,
    input  flit_t                  src_flit_i  [NumClasses],
    output logic  [NumClasses-1:0] src_ready_o,
    input  logic  [NumClasses-1:0] loop_space_i,
    output logic  [NumClasses-1:0] loop_push_o,
    input  logic  [NumClasses-1:0] credit_i,
    output logic                   link_valid_o,
    output flit_t                  link_flit_o,
    output logic  [   CreditW-1:0] credits_o   [NumClasses]
);

  logic  [NumClasses-1:0] packet_open_q;  // head taken, tail not yet
  logic  [NumClasses-1:0] packet_loop_q;  // route of the open packet
  logic  [   CreditW-1:0] credit_q                                      [NumClasses];
  logic                   last_q;  // class of the last flit on the link
  logic                   link_valid_q;
  logic                   link_head_q;
  logic                   link_tail_q;
  logic                   link_poison_q;
  logic  [     FlitW-1:0] link_data_q;

  logic  [NumClasses-1:0] to_loop;
  logic  [NumClasses-1:0] link_want;
  logic  [NumClasses-1:0] grant;
  logic                   hold;

  // The link class comes from the grant, not from the flit's own class field.
  /* verilator lint_off UNUSEDSIGNAL */
  flit_t                  sent;
  /* verilator lint_on UNUSEDSIGNAL */

  // ROUTE
  // The head's dest_tile picks loopback or link for the whole packet.
  for (genvar c = 0; c < NumClasses; c++) begin : g_route
    // Only dest_tile of the header routes a packet.
    /* verilator lint_off UNUSEDSIGNAL */
    noc_header_t header;
    /* verilator lint_on UNUSEDSIGNAL */

    assign header = noc_header_t'(src_flit_i[c].data);
    assign to_loop[c] = src_flit_i[c].head ? (header.dest_tile == tile_id_i) : packet_loop_q[c];
    assign loop_push_o[c] = open_i && src_valid_i[c] && to_loop[c] && loop_space_i[c];
    assign link_want[c] = open_i && src_valid_i[c] && !to_loop[c] && (credit_q[c] != '0);
  end

  // LINK GRANT
  // The class that sent last keeps the link while its packet is open and it can send, so classes
  // switch between packets. A class that stalls inside a packet lets the other one through, because
  // one class must never wait for the other.
  assign hold = packet_open_q[last_q] && !packet_loop_q[last_q] && link_want[last_q];

  always_comb begin
    grant = '0;
    if (hold) begin
      grant[last_q] = 1'b1;
    end else if (link_want[!last_q]) begin
      grant[!last_q] = 1'b1;
    end else if (link_want[last_q]) begin
      grant[last_q] = 1'b1;
    end
  end

  assign src_ready_o = grant | loop_push_o;
  assign sent        = grant[1] ? src_flit_i[1] : src_flit_i[0];

  // PACKET AND CREDIT STATE
  for (genvar c = 0; c < NumClasses; c++) begin : g_state
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        packet_open_q[c] <= 1'b0;
        packet_loop_q[c] <= 1'b0;
        credit_q[c]      <= '0;
      end else begin
        if (src_valid_i[c] && src_ready_o[c]) begin
          packet_open_q[c] <= !src_flit_i[c].tail;
          packet_loop_q[c] <= to_loop[c];
        end
        credit_q[c] <= credit_q[c] + CreditW'(credit_i[c]) - CreditW'(grant[c]);
      end
    end

    assign credits_o[c] = credit_q[c];
  end

  // LINK REGISTER
  // The flags are reset so the link leaves reset with known control outputs; the data is not.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      link_valid_q  <= 1'b0;
      last_q        <= 1'b0;
      link_head_q   <= 1'b0;
      link_tail_q   <= 1'b0;
      link_poison_q <= 1'b0;
    end else begin
      link_valid_q <= |grant;
      if (|grant) begin
        last_q        <= grant[1];
        link_head_q   <= sent.head;
        link_tail_q   <= sent.tail;
        link_poison_q <= sent.poison;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (|grant) begin
      link_data_q <= sent.data;
    end
  end

  assign link_valid_o       = link_valid_q;
  assign link_flit_o.cls    = last_q ? ClassReply : ClassRequest;
  assign link_flit_o.head   = link_head_q;
  assign link_flit_o.tail   = link_tail_q;
  assign link_flit_o.poison = link_poison_q;
  assign link_flit_o.data   = link_data_q;

endmodule
