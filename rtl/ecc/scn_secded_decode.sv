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
  for (genvar bit_index = 0; bit_index < DataW; bit_index++) begin : g_correct
    localparam logic [HammingW-1:0] Position = HammingW'(data_position(bit_index));
    assign data_o[bit_index] = data_i[bit_index] ^ (parity_error && (syndrome == Position));
  end

  assign corrected_o = parity_error;
  assign uncorrectable_o = !parity_error && (syndrome != '0);

endmodule
