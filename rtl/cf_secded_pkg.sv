// Check matrix of the (137,128) Hsiao SECDED code on every data sub-block.
package cf_secded_pkg;

  localparam int unsigned DataWidth = 128;
  localparam int unsigned CheckWidth = 9;
  localparam int unsigned CodeWidth = DataWidth + CheckWidth;

  typedef logic [CheckWidth-1:0] column_t;
  typedef column_t [DataWidth-1:0] column_list_t;
  typedef logic [DataWidth-1:0] row_t;
  typedef row_t [CheckWidth-1:0] row_list_t;

  // Data bit i takes the i-th odd column of weight three or more: every weight-3 column in
  // ascending order, then the lowest 44 weight-5 columns. Check bit j is the unit column j.
  function automatic column_list_t data_columns();
    column_list_t columns;
    int unsigned  count;
    count = 0;
    for (int unsigned weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned value = 0; value < 2 ** CheckWidth; value++) begin
        if (count < DataWidth && $countones(value[CheckWidth-1:0]) == weight) begin
          columns[count] = value[CheckWidth-1:0];
          count++;
        end
      end
    end
    return columns;
  endfunction

  localparam column_list_t DataColumns = data_columns();

  function automatic row_list_t data_rows();
    row_list_t rows;
    column_list_t columns;
    columns = data_columns();
    for (int unsigned row = 0; row < CheckWidth; row++) begin
      for (int unsigned bit_index = 0; bit_index < DataWidth; bit_index++) begin
        rows[row][bit_index] = columns[bit_index][row];
      end
    end
    return rows;
  endfunction

  // Built from a local copy because Verilator evaluates the function again at every reference
  // to DataColumns inside a constant function, which takes minutes.
  localparam row_list_t DataRows = data_rows();

endpackage
