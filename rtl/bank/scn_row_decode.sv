// SECDED check and correction of the four words of one data row.
module scn_row_decode
  import scn_pkg::*;
(
    input  logic [   RowCodeW-1:0] code_i,
    output logic [       RowW-1:0] data_o,
    output logic [WordsPerRow-1:0] corrected_o,
    output logic [WordsPerRow-1:0] uncorrectable_o
);

  for (genvar word = 0; word < WordsPerRow; word++) begin : g_word
    scn_secded_decode #(
        .DataW (WordW),
        .CheckW(EccWordW)
    ) u_decode (
        .data_i         (code_i[word*WordW+:WordW]),
        .check_i        (code_i[RowW+word*EccWordW+:EccWordW]),
        .data_o         (data_o[word*WordW+:WordW]),
        .corrected_o    (corrected_o[word]),
        .uncorrectable_o(uncorrectable_o[word])
    );
  end

endmodule
