// SECDED encoder for one 128-bit sub-block.
module cf_secded_enc
  import cf_secded_pkg::*;
(
    input  logic [DataWidth-1:0] data_i,
    output logic [CodeWidth-1:0] code_o
);

  logic [CheckWidth-1:0] check;

  always_comb begin
    for (int unsigned row = 0; row < CheckWidth; row++) begin
      check[row] = ^(data_i & DataRows[row]);
    end
  end

  assign code_o = {check, data_i};

endmodule
