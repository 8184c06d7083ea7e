// Extended Hamming check bits of one word: CheckW-1 Hamming bits and overall parity on top.
module scn_secded_encode #(
    parameter int unsigned DataW  = 64,
    parameter int unsigned CheckW = 8
) (
    input  logic [ DataW-1:0] data_i,
    output logic [CheckW-1:0] check_o
);

  localparam int unsigned HammingW = CheckW - 1;

  // Codeword position of a data bit, counting past the power-of-two check positions
  function automatic int unsigned data_position(int unsigned index);
    int unsigned position = index + 1;
    for (int unsigned power = 0; power < CheckW; power++) begin
      if ((1 << power) <= position) begin
        position++;
      end
    end
    return position;
  endfunction

  // Data bits covered by each Hamming bit
  function automatic logic [DataW-1:0] coverage(int unsigned hamming_bit);
    logic [DataW-1:0] mask = '0;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      mask[bit_index] = ((data_position(bit_index) >> hamming_bit) & 1) != 0;
    end
    return mask;
  endfunction

  logic [HammingW-1:0] hamming;

  for (genvar check = 0; check < HammingW; check++) begin : g_check
    localparam logic [DataW-1:0] Coverage = coverage(check);
    assign hamming[check] = ^(data_i & Coverage);
  end

  assign check_o = {(^data_i) ^ (^hamming), hamming};

endmodule
