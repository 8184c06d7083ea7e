// Flit FIFO in flops with a registered head.
module scn_noc_fifo
  import scn_pkg::*;
#(
    parameter  int unsigned Depth  = NocBufferFlits,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  flit_t              flit_i,
    input  logic               pop_i,
    output logic               valid_o,
    output flit_t              flit_o,
    output logic               full_o,
    output logic  [CountW-1:0] count_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam logic [PtrW-1:0] LastEntry = PtrW'(Depth - 1);

  flit_t              entries   [Depth];
  logic  [  PtrW-1:0] read_ptr;
  logic  [  PtrW-1:0] write_ptr;
  logic  [CountW-1:0] count;

  assign valid_o = (count != '0);
  assign full_o  = (count == CountW'(Depth));
  assign flit_o  = entries[read_ptr];
  assign count_o = count;

  // POINTERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      if (push_i) begin
        write_ptr <= (write_ptr == LastEntry) ? '0 : write_ptr + 1'b1;
      end
      if (pop_i) begin
        read_ptr <= (read_ptr == LastEntry) ? '0 : read_ptr + 1'b1;
      end
      count <= count + CountW'(push_i) - CountW'(pop_i);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entries[write_ptr] <= flit_i;
    end
  end

endmodule
