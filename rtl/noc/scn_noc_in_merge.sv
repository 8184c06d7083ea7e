// Merge of the link input and the loopback of one class, switched only between packets.
module scn_noc_in_merge
  import scn_pkg::*;
#(
    parameter noc_class_e Class = ClassRequest
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  link_valid_i,
    input  flit_t link_flit_i,
    output logic  link_pop_o,
    input  logic  loop_valid_i,
    input  flit_t loop_flit_i,
    output logic  loop_pop_o,
    output logic  valid_o,
    output flit_t flit_o,
    input  logic  ready_i,
    output logic  from_loop_o
);

  logic  locked_q;  // source held: inside a packet, or a head offered and not yet taken
  logic  from_loop_q;
  logic  prefer_loop_q;
  logic  from_loop;
  logic  take;
  flit_t flit;

  // SOURCE
  // Between packets the source alternates when both have a packet waiting. Once a head is offered
  // the choice holds until the packet's tail is taken, so the offered flit never changes.
  always_comb begin
    if (locked_q) begin
      from_loop = from_loop_q;
    end else if (link_valid_i && loop_valid_i) begin
      from_loop = prefer_loop_q;
    end else begin
      from_loop = loop_valid_i;
    end
  end

  always_comb begin
    flit     = from_loop ? loop_flit_i : link_flit_i;
    flit.cls = Class;
  end

  assign valid_o    = from_loop ? loop_valid_i : link_valid_i;
  assign flit_o     = flit;
  assign take       = valid_o && ready_i;
  assign link_pop_o = take && !from_loop;
  assign loop_pop_o = take && from_loop;

  // PACKET STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      locked_q      <= 1'b0;
      from_loop_q   <= 1'b0;
      prefer_loop_q <= 1'b0;
    end else begin
      if (valid_o) begin
        locked_q    <= !(take && flit.tail);
        from_loop_q <= from_loop;
      end
      if (take && flit.tail) begin
        prefer_loop_q <= !from_loop;
      end
    end
  end

  assign from_loop_o = from_loop;

endmodule
