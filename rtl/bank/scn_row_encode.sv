// SECDED check bits of the four words of one data row, with poisoned words kept uncorrectable.
module scn_row_encode
  import scn_pkg::*;
(
    input  logic [       RowW-1:0] data_i,
    input  logic [WordsPerRow-1:0] poison_i,
    output logic [   RowCodeW-1:0] code_o
);

  // Two flipped Hamming bits give a nonzero syndrome with even overall parity, which decodes as uncorrectable.
  localparam logic [EccWordW-1:0] PoisonMask = EccWordW'(2'b11);

  assign code_o[RowW-1:0] = data_i;

  for (genvar word = 0; word < WordsPerRow; word++) begin : g_word
    logic [EccWordW-1:0] check;

    scn_secded_encode #(
        .DataW (WordW),
        .CheckW(EccWordW)
    ) u_encode (
        .data_i (data_i[word*WordW+:WordW]),
        .check_o(check)
    );

    assign code_o[RowW+word*EccWordW+:EccWordW] = poison_i[word] ? (check ^ PoisonMask) : check;
  end

endmodule
