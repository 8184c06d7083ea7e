// Extended Hamming check bits of one word: CheckW-1 Hamming bits and overall parity on top.
module scn_secded_encode #(
    parameter int unsigned DataW  = 64,
    parameter int unsigned CheckW = 8
) (
    input  logic [ DataW-1:0] data_i,
    output logic [CheckW-1:0] check_o
);

  localparam int unsigned HammingW = CheckW - 1;

  // Codeword position of data bit index, skipping the powers of two
  function automatic int unsigned data_position(int unsigned index);
    int unsigned position = 0;
    int unsigned placed = 0;
    for (int unsigned candidate = 1; candidate < 2 * (DataW + CheckW); candidate++) begin
      if ((candidate & (candidate - 1)) != 0) begin
        if (placed == index) begin
          position = candidate;
          break;
        end
        placed++;
      end
    end
    return position;
  endfunction

  logic [HammingW-1:0] hamming;

  always_comb begin
    hamming = '0;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      for (int unsigned check = 0; check < HammingW; check++) begin
        if (((data_position(bit_index) >> check) & 1) != 0) begin
          hamming[check] ^= data_i[bit_index];
        end
      end
    end
  end

  assign check_o = {(^data_i) ^ (^hamming), hamming};

endmodule
