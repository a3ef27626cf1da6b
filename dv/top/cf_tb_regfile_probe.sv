// The probe counts into shared testbench state and passes every row write to the shadow.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDPARAM */
module cf_tb_regfile_probe #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = Depth > 1 ? $clog2(Depth) : 1
) (
    input logic                 clk_i,
    input logic                 re_i,
    input logic                 we_i,
    input logic [AddrWidth-1:0] waddr_i,
    input logic [    Width-1:0] wdata_i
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
    if (we_i === 1'b1 && Width <= ArrayRowBits) begin
      on_array_write(index, int'(waddr_i), ArrayRowBits'(wdata_i));
    end
    if (we_i === 1'b1 && probe_slice[index] < Slices && is_tag_array(index)) begin
      note_tagpipe_write(probe_slice[index]);
    end
  end

endmodule
