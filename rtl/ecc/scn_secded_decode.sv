// Extended Hamming check and single-bit correction of one word.
module scn_secded_decode #(
    parameter int unsigned DataW  = 64,
    parameter int unsigned CheckW = 8
) (
    input  logic [ DataW-1:0] data_i,
    input  logic [CheckW-1:0] check_i,
    output logic [ DataW-1:0] data_o,
    output logic              corrected_o,
    output logic              uncorrectable_o
);

  localparam int unsigned HammingW = CheckW - 1;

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

  logic [CheckW-1:0] expected;
  logic [HammingW-1:0] syndrome;
  logic parity_error;

  scn_secded_encode #(
      .DataW (DataW),
      .CheckW(CheckW)
  ) u_encode (
      .data_i (data_i),
      .check_o(expected)
  );

  assign syndrome = expected[HammingW-1:0] ^ check_i[HammingW-1:0];
  assign parity_error = expected[CheckW-1] ^ check_i[CheckW-1] ^ (^syndrome);

  // CORRECTION
  always_comb begin
    data_o = data_i;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      if (parity_error && (syndrome == HammingW'(data_position(bit_index)))) begin
        data_o[bit_index] = ~data_i[bit_index];
      end
    end
  end

  assign corrected_o = parity_error;
  assign uncorrectable_o = !parity_error && (syndrome != '0);

endmodule
