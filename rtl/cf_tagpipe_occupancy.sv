// Sub-blocks held per partition, updated in the cycle after each pass leaves T3.
module cf_tagpipe_occupancy
  import cf_pkg::*;
  import cf_tagpipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                       leave_i,
    input size_term_t                 gain_i,   // the installed line
    input size_term_t [LossTerms-1:0] losses_i,

    output logic [Partitions-1:0][QuotaWidth-1:0] occupancy_o,
    output logic [Partitions-1:0][QuotaWidth-1:0] occupancy_held_o,  // before the terms
    output logic [Partitions-1:0][DeltaWidth-1:0] gained_o,
    output logic [Partitions-1:0][DeltaWidth-1:0] lost_o
);

  typedef logic [DeltaWidth-1:0] delta_t;
  typedef logic [QuotaWidth-1:0] quota_t;

  // The sub-blocks that a leaving pass gains and frees in each partition are registered and
  // added to the occupancy in the next cycle. T2 takes the register and these terms apart
  // and adds them inside its quota check, so the check stays exact.

  // Sum of the terms of one partition as a balanced tree, because a loop of conditional
  // additions would chain them.
  function automatic delta_t partition_sum(size_term_t [LossTerms-1:0] terms, part_t part);
    delta_t [2*LossTerms-1:0] node;
    for (int unsigned term = 0; term < LossTerms; term++) begin
      node[LossTerms+term] = (terms[term].valid && terms[term].part == part) ?
          delta_t'(terms[term].size) : '0;
    end
    for (int unsigned index = LossTerms - 1; index > 0; index--) begin
      node[index] = node[2*index] + node[2*index+1];
    end
    return node[1];
  endfunction

  delta_t [Partitions-1:0] gained;
  delta_t [Partitions-1:0] lost;
  delta_t [Partitions-1:0] gained_q;
  delta_t [Partitions-1:0] lost_q;
  quota_t [Partitions-1:0] occupancy_q;
  quota_t [Partitions-1:0] occupancy;

  always_comb begin
    for (int unsigned part = 0; part < Partitions; part++) begin
      gained[part] = (gain_i.valid && gain_i.part == part_t'(part)) ? delta_t'(gain_i.size) : '0;
      lost[part]   = partition_sum(losses_i, part_t'(part));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gained_q    <= '0;
      lost_q      <= '0;
      occupancy_q <= '0;
    end else begin
      gained_q    <= leave_i ? gained : '0;
      lost_q      <= leave_i ? lost : '0;
      occupancy_q <= occupancy;
    end
  end

  always_comb begin
    for (int unsigned part = 0; part < Partitions; part++) begin
      occupancy[part] = occupancy_q[part] + quota_t'(gained_q[part]) - quota_t'(lost_q[part]);
    end
  end

  assign occupancy_o = occupancy;
  assign occupancy_held_o = occupancy_q;
  assign gained_o = gained_q;
  assign lost_o = lost_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  occupancy_no_wrap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      occupancy_q[0] + quota_t'(gained_q[0]) >= quota_t'(lost_q[0]) &&
      occupancy_q[1] + quota_t'(gained_q[1]) >= quota_t'(lost_q[1]) &&
      occupancy_q[2] + quota_t'(gained_q[2]) >= quota_t'(lost_q[2]) &&
      occupancy_q[3] + quota_t'(gained_q[3]) >= quota_t'(lost_q[3]));
`endif

endmodule
