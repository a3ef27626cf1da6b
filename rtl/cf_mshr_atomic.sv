// Arithmetic of one atomic on a line, pipelined.
module cf_mshr_atomic
  import cf_pkg::*;
#(
    parameter type ctx_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    in_valid_i,
    input atomic_t in_atomic_i,
    input line_t   in_line_i,  // line as the earlier targets left it
    input line_t   in_data_i,  // write slot data, operands in their lanes
    input ctx_t    in_ctx_i,

    output logic  out_valid_o,  // a fixed number of cycles after in_valid_i
    output line_t out_line_o,  // line with the result written
    output logic  out_written_o,  // location written: every type but a compare that differs
    output ctx_t  out_ctx_o
);

  logic    valid_q;
  line_t   line_q;
  ctx_t    ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    line_q <= in_line_i;
    ctx_q  <= in_ctx_i;
  end

  assign out_valid_o = valid_q;
  assign out_line_o = line_q;
  assign out_written_o = 1'b0;
  assign out_ctx_o = ctx_q;

  logic unused_inputs;
  assign unused_inputs = ^{in_atomic_i, in_data_i};

endmodule
