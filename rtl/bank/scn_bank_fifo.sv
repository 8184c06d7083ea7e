// Bank output FIFO of responses, flow-through when empty.
module scn_bank_fifo
  import scn_pkg::*;
#(
    parameter int unsigned Depth = BankFifoDepth
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      push_i,
    input  bank_rsp_t data_i,
    output logic      valid_o,
    output bank_rsp_t data_o,
    input  logic      pop_i,
    output logic      full_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [PtrW-1:0] LastEntry = PtrW'(Depth - 1);

  bank_rsp_t              entries   [Depth];
  logic      [  PtrW-1:0] read_ptr;
  logic      [  PtrW-1:0] write_ptr;
  logic      [CountW-1:0] count;
  logic                   empty;
  logic                   store;
  logic                   take;

  assign empty   = (count == '0);
  assign full_o  = (count == CountW'(Depth));
  assign valid_o = !empty || push_i;
  assign data_o  = empty ? data_i : entries[read_ptr];

  // An empty FIFO hands the pushed entry straight through when it is popped in the same cycle.
  assign store   = push_i && !(empty && pop_i);
  assign take    = pop_i && !empty;

  // POINTERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      if (store) begin
        write_ptr <= (write_ptr == LastEntry) ? '0 : write_ptr + 1'b1;
      end
      if (take) begin
        read_ptr <= (read_ptr == LastEntry) ? '0 : read_ptr + 1'b1;
      end
      count <= count + CountW'(store) - CountW'(take);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (store) begin
      entries[write_ptr] <= data_i;
    end
  end

endmodule
