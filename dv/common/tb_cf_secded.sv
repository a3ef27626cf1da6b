// Testbench of the SECDED encoder and decoder against a column-wise reference.
module tb_cf_secded;

  localparam int unsigned DataWidth = 128;
  localparam int unsigned CheckWidth = 9;
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;
  localparam int unsigned CleanWords = 2000;
  localparam int unsigned SingleWords = 40;
  localparam int unsigned DoubleFlips = 20000;
  localparam int unsigned TripleFlips = 20000;

  typedef logic [CheckWidth-1:0] column_t;

  logic        [ DataWidth-1:0] data;
  logic        [ CodeWidth-1:0] code;
  logic        [ CodeWidth-1:0] received;
  logic        [ CodeWidth-1:0] corrected;
  logic        [ DataWidth-1:0] decoded;
  logic        [CheckWidth-1:0] syndrome;
  logic                         single_error;
  logic                         double_error;

  column_t                      columns      [CodeWidth];
  int unsigned                  errors;
  int unsigned                  seed;

  cf_secded_enc u_enc (
      .data_i(data),
      .code_o(code)
  );

  cf_secded_dec u_dec (
      .code_i        (received),
      .code_o        (corrected),
      .data_o        (decoded),
      .syndrome_o    (syndrome),
      .single_error_o(single_error),
      .double_error_o(double_error)
  );

  // REFERENCE CODE
  // Columns are listed from the code rule: weight-3 values in ascending order, then weight-5
  // values in ascending order, 128 in all, followed by the unit columns of the check bits.
  function automatic int unsigned weight_of(int unsigned value);
    int unsigned count = 0;
    while (value != 0) begin
      count += value & 1;
      value >>= 1;
    end
    return count;
  endfunction

  function automatic void build_columns();
    int unsigned next = 0;
    for (int unsigned value = 0; value < (1 << CheckWidth) && next < DataWidth; value++) begin
      if (weight_of(value) == 3) begin
        columns[next++] = column_t'(value);
      end
    end
    for (int unsigned value = 0; value < (1 << CheckWidth) && next < DataWidth; value++) begin
      if (weight_of(value) == 5) begin
        columns[next++] = column_t'(value);
      end
    end
    for (int unsigned row = 0; row < CheckWidth; row++) begin
      columns[DataWidth+row] = column_t'(1 << row);
    end
  endfunction

  function automatic column_t reference_check(logic [DataWidth-1:0] word);
    column_t check = '0;
    for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
      if (word[bit_index]) begin
        check ^= columns[bit_index];
      end
    end
    return check;
  endfunction

  function automatic logic [DataWidth-1:0] random_word();
    logic [DataWidth-1:0] word;
    for (int unsigned part = 0; part < DataWidth / 32; part++) begin
      word[part*32+:32] = $urandom;
    end
    return word;
  endfunction

  // CHECKS
  task automatic expect_result(string what, logic [DataWidth-1:0] original,
                               logic [CodeWidth-1:0] flips);
    column_t                 expected_syndrome = '0;
    int                      match = -1;
    logic    [CodeWidth-1:0] expected_code;

    for (int unsigned bit_index = 0; bit_index < CodeWidth; bit_index++) begin
      if (flips[bit_index]) begin
        expected_syndrome ^= columns[bit_index];
      end
    end
    for (int unsigned bit_index = 0; bit_index < CodeWidth; bit_index++) begin
      if (expected_syndrome != '0 && columns[bit_index] == expected_syndrome) begin
        match = bit_index;
      end
    end

    data = original;
    #1;
    if (code !== {reference_check(original), original}) begin
      report(what, $sformatf("codeword %h, expected check %h", code, reference_check(original)));
      return;
    end

    received = code ^ flips;
    #1;
    expected_code = received;
    if (match >= 0) begin
      expected_code[match] = !expected_code[match];
    end

    if (syndrome !== expected_syndrome) begin
      report(what, $sformatf("syndrome %h, expected %h", syndrome, expected_syndrome));
    end else if (single_error !== (match >= 0)) begin
      report(what, $sformatf("single_error %b, expected %b", single_error, match >= 0));
    end else if (double_error !== (expected_syndrome != '0 && match < 0)) begin
      report(what, $sformatf("double_error %b", double_error));
    end else if (corrected !== expected_code || decoded !== expected_code[DataWidth-1:0]) begin
      report(what, $sformatf("corrected %h, expected %h", corrected, expected_code));
    end
  endtask

  task automatic report(string what, string detail);
    errors++;
    $error("%s: %s", what, detail);
  endtask

  function automatic logic [CodeWidth-1:0] random_flips(int unsigned count);
    logic [CodeWidth-1:0] flips = '0;
    while ($countones(
        flips
    ) < count) begin
      flips[$urandom_range(CodeWidth-1)] = 1'b1;
    end
    return flips;
  endfunction

  // SEQUENCE
  initial begin
    errors = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    build_columns();
    received = '0;

    expect_result("zero word", '0, '0);
    expect_result("ones word", '1, '0);
    for (int unsigned word = 0; word < CleanWords; word++) begin
      expect_result("clean", random_word(), '0);
    end

    for (int unsigned word = 0; word < SingleWords; word++) begin
      automatic logic [DataWidth-1:0] original = random_word();
      for (int unsigned bit_index = 0; bit_index < CodeWidth; bit_index++) begin
        expect_result($sformatf("single flip of bit %0d", bit_index), original,
                      CodeWidth'(1) << bit_index);
      end
    end

    for (int unsigned trial = 0; trial < DoubleFlips; trial++) begin
      expect_result("double flip", random_word(), random_flips(2));
    end

    // Three flips give odd syndromes, some of which match no column.
    for (int unsigned trial = 0; trial < TripleFlips; trial++) begin
      expect_result("triple flip", random_word(), random_flips(3));
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
