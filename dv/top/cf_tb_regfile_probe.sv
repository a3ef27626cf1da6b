// The probe counts into shared testbench state.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDPARAM */
module cf_tb_regfile_probe #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32
) (
    input logic clk_i,
    input logic re_i
);
  import cf_tb_pkg::*;

  int unsigned index;

  initial begin
    index = register_probe($sformatf("%m"), Width, Depth, 1'b1);
  end

  always @(posedge clk_i) begin
    if (re_i === 1'b1) begin
      probe_reads[index]++;
    end
  end

endmodule
