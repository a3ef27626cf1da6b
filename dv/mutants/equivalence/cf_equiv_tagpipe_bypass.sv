// Original and mutated bypass decision side by side on the same inputs.
module cf_equiv_tagpipe_bypass
  import cf_pkg::*;
#(
    localparam cf_cfg_t Cfg = CfDefaultCfg,
    localparam int unsigned SetWidth = set_width(Cfg),
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input bypass_mode_e                     mode_i,
    input size_t                            min_size_i,
    input logic                             read_issue_valid_i,
    input logic         [LineAddrWidth-1:0] read_issue_laddr_i,
    input logic                             t2_move_i,
    input logic         [     SetWidth-1:0] t2_set_i,
    input logic                             t2_install_i,
    input logic                             t2_clean_fill_i,
    input size_t                            t2_size_i,
    input logic                             t2_present_i,
    input logic                             t2_match_found_i,
    input logic                             t2_free_tag_i,
    input logic                             t2_at_quota_i,
    input region_mask_t                     t2_free_regions_i,
    input region_mask_t                     region_alloc_i,
    input logic                             leave_i
);

  // OUTPUTS OF BOTH COPIES
  typedef struct packed {
    logic                          move;
    logic                          need_free;
    logic                          need_tag;
    logic                          need_quota;
    logic                          aware;
    logic                          bypass;
    logic                          low_priority;
    logic [1:0]                    bypass_of;
    logic                          leader_normal;
    logic                          leader_aware;
    logic [InstallCountWidth-1:0]  install_count;
    logic                          t3_bypass;
    logic [SelectorFieldWidth-1:0] selector;
    logic                          follower_aware;
  } outputs_t;

  outputs_t original, mutant;
  logic original_low_priority;
  logic mutant_low_priority;

  cf_tagpipe_bypass #(
      .Cfg(Cfg)
  ) u_original (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mode_i            (mode_i),
      .min_size_i        (min_size_i),
      .read_issue_valid_i(read_issue_valid_i),
      .read_issue_laddr_i(read_issue_laddr_i),
      .t2_move_i         (t2_move_i),
      .t2_set_i          (t2_set_i),
      .t2_install_i      (t2_install_i),
      .t2_clean_fill_i   (t2_clean_fill_i),
      .t2_size_i         (t2_size_i),
      .t2_present_i      (t2_present_i),
      .t2_match_found_i  (t2_match_found_i),
      .t2_free_tag_i     (t2_free_tag_i),
      .t2_at_quota_i     (t2_at_quota_i),
      .t2_free_regions_i (t2_free_regions_i),
      .region_alloc_i    (region_alloc_i),
      .move_o            (original.move),
      .need_free_o       (original.need_free),
      .need_tag_o        (original.need_tag),
      .need_quota_o      (original.need_quota),
      .aware_o           (original.aware),
      .bypass_o          (original.bypass),
      .low_priority_o    (original.low_priority),
      .bypass_of_o       (original.bypass_of),
      .leader_normal_o   (original.leader_normal),
      .leader_aware_o    (original.leader_aware),
      .install_count_o   (original.install_count),
      .t3_bypass_o       (original.t3_bypass),
      .t3_low_priority_o (original_low_priority),
      .selector_o        (original.selector),
      .follower_aware_o  (original.follower_aware)
  );

  cf_tagpipe_bypass_mutant #(
      .Cfg(Cfg)
  ) u_mutant (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mode_i            (mode_i),
      .min_size_i        (min_size_i),
      .read_issue_valid_i(read_issue_valid_i),
      .read_issue_laddr_i(read_issue_laddr_i),
      .t2_move_i         (t2_move_i),
      .t2_set_i          (t2_set_i),
      .t2_install_i      (t2_install_i),
      .t2_clean_fill_i   (t2_clean_fill_i),
      .t2_size_i         (t2_size_i),
      .t2_present_i      (t2_present_i),
      .t2_match_found_i  (t2_match_found_i),
      .t2_free_tag_i     (t2_free_tag_i),
      .t2_at_quota_i     (t2_at_quota_i),
      .t2_free_regions_i (t2_free_regions_i),
      .region_alloc_i    (region_alloc_i),
      .move_o            (mutant.move),
      .need_free_o       (mutant.need_free),
      .need_tag_o        (mutant.need_tag),
      .need_quota_o      (mutant.need_quota),
      .aware_o           (mutant.aware),
      .bypass_o          (mutant.bypass),
      .low_priority_o    (mutant.low_priority),
      .bypass_of_o       (mutant.bypass_of),
      .leader_normal_o   (mutant.leader_normal),
      .leader_aware_o    (mutant.leader_aware),
      .install_count_o   (mutant.install_count),
      .t3_bypass_o       (mutant.t3_bypass),
      .t3_low_priority_o (mutant_low_priority),
      .selector_o        (mutant.selector),
      .follower_aware_o  (mutant.follower_aware)
  );

  // T3 VALID
  // The stage register is rebuilt as cf_tagpipe_flow holds it. The decision and the counter
  // read the low-priority bit only through T3 (the LRU write is committed at the leave, the
  // event is counted at the leave), so it is compared only while T3 holds a pass.
  logic t3_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_valid_q <= 1'b0;
    end else begin
      t3_valid_q <= t2_move_i || (t3_valid_q && !leave_i);
    end
  end

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // CHECK
  always_comb begin
    outputs_equal_a : assert (original == mutant);
    low_priority_equal_a : assert (!t3_valid_q || original_low_priority == mutant_low_priority);
  end

endmodule
