// The probe hands every decision of the bypass unit to the monitor of its slice.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
module cf_tb_bypass_probe #(
    parameter int unsigned CountWidth = 5,
    parameter int unsigned SelectorWidth = 6
) (
    input logic                     move_i,
    input logic                     bypass_i,
    input logic                     low_priority_i,
    input logic                     need_free_i,
    input logic                     need_tag_i,
    input logic                     need_quota_i,
    input logic                     aware_i,
    input logic [   CountWidth-1:0] install_count_i,
    input logic [SelectorWidth-1:0] selector_i,
    input logic                     follower_aware_i,
    input logic                     leader_normal_i,
    input logic                     leader_aware_i
);
  import cf_tb_pkg::*;

  int unsigned slice;

  initial begin
    slice = slice_of_path($sformatf("%m"));
    if (slice < Slices) begin
      bypass_probes[slice]++;
    end
  end

  // The unit may have no clock of its own, so the probe samples on the testbench clock.
  always @(posedge tb_cf_top.clk) begin
    if (slice < Slices && tb_cf_top.rst_n === 1'b1) begin
      bypass_selector_now[slice] = int'(selector_i);
      bypass_follower_now[slice] = follower_aware_i === 1'b1;
      if (move_i === 1'b1) begin
        bypass_move_t move;
        move.cycle = cycle;
        move.bypass = bypass_i === 1'b1;
        move.low_priority = low_priority_i === 1'b1;
        move.need_free = need_free_i === 1'b1;
        move.need_tag = need_tag_i === 1'b1;
        move.need_quota = need_quota_i === 1'b1;
        move.aware = aware_i === 1'b1;
        move.count = int'(install_count_i);
        move.leader_normal = leader_normal_i === 1'b1;
        move.leader_aware = leader_aware_i === 1'b1;
        bypass_moves[slice].push_back(move);
      end else if (move_i !== 1'b0) begin
        fail($sformatf("slice %0d bypass unit move is %b", slice, move_i));
      end
    end
  end

endmodule
