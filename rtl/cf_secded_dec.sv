// SECDED decoder and corrector for one 137-bit codeword, purely combinational.
module cf_secded_dec
  import cf_secded_pkg::*;
(
    input  logic [ CodeWidth-1:0] code_i,
    output logic [ CodeWidth-1:0] code_o,          // corrected codeword
    output logic [ DataWidth-1:0] data_o,
    output logic [CheckWidth-1:0] syndrome_o,
    output logic                  single_error_o,  // corrected, data_o is good
    output logic                  double_error_o   // uncorrectable
);

  logic [ DataWidth-1:0] data;
  logic [CheckWidth-1:0] check;
  logic [ CodeWidth-1:0] flip;

  assign data  = code_i[DataWidth-1:0];
  assign check = code_i[CodeWidth-1:DataWidth];

  // SYNDROME
  always_comb begin
    for (int unsigned row = 0; row < CheckWidth; row++) begin
      syndrome_o[row] = check[row] ^ (^(data & DataRows[row]));
    end
  end

  // CORRECTION
  // Every column has odd weight, so an even-weight syndrome matches none.
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      flip[bit_index] = syndrome_o == DataColumns[bit_index];
    end
    for (int unsigned row = 0; row < CheckWidth; row++) begin
      flip[DataWidth+row] = syndrome_o == CheckWidth'(1 << row);
    end
  end

  assign code_o         = code_i ^ flip;
  assign data_o         = code_o[DataWidth-1:0];
  assign single_error_o = |flip;
  assign double_error_o = |syndrome_o && !single_error_o;

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(code_i)) begin
      assert ($onehot0(flip));
      assert (!(single_error_o && double_error_o));
    end
  end
`endif

endmodule
