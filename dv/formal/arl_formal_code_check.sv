// SECDED code word check of the formal harnesses: ok when the check bits match the data bits
module arl_formal_code_check #(
    parameter  int unsigned DataWidth = 8,
    localparam int unsigned CodeWidth = arl_pkg::ecc_code_width(DataWidth)
) (
    input  logic [CodeWidth-1:0] code,
    output logic                 ok
);

  logic [CodeWidth-1:0] expected;

  arl_secded_enc #(
      .DataWidth(DataWidth)
  ) u_encoder (
      .data(code[DataWidth-1:0]),
      .code(expected)
  );

  assign ok = code == expected;

endmodule
