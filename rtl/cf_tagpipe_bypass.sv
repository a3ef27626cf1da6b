// Compressibility-aware bypass: candidate and victim need at T2, set dueling and the decision.
module cf_tagpipe_bypass
  import cf_pkg::*;
  import cf_tagpipe_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    localparam int unsigned SetWidth = set_width(Cfg),
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned SelectorWidth = selector_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input bypass_mode_e mode_i,
    input size_t        min_size_i, // 1 to 4 sub-blocks

    // READS HANDED TO THE DOWNSTREAM QUEUE
    input logic                     read_issue_valid_i,
    input logic [LineAddrWidth-1:0] read_issue_laddr_i,

    // T2 PASS
    input logic                        t2_move_i,
    input logic         [SetWidth-1:0] t2_set_i,
    input logic                        t2_install_i,
    input logic                        t2_clean_fill_i,
    input size_t                       t2_size_i,
    input logic                        t2_present_i,
    input logic                        t2_match_found_i,
    input logic                        t2_free_tag_i,
    input logic                        t2_at_quota_i,
    input region_mask_t                t2_free_regions_i,  // regions with a free slot in the row
    input region_mask_t                region_alloc_i,

    // DECISION OF THE T2 PASS
    output logic                         move_o,
    output logic                         need_free_o,
    output logic                         need_tag_o,
    output logic                         need_quota_o,
    output logic                         aware_o,
    output logic                         bypass_o,
    output logic                         low_priority_o,
    output logic [                  1:0] bypass_of_o,      // without, at quota
    output logic                         leader_normal_o,
    output logic                         leader_aware_o,
    output logic [InstallCountWidth-1:0] install_count_o,

    // REGISTERED INTO T3
    output logic t3_bypass_o,
    output logic t3_low_priority_o,

    output logic [SelectorFieldWidth-1:0] selector_o,
    output logic                          follower_aware_o
);

  localparam int unsigned LeaderWidth = $clog2(Cfg.LeaderSets);
  localparam int unsigned OffsetWidth = SetWidth - LeaderWidth;
  localparam int unsigned SetLsb = LineIndexWidth;

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [SelectorWidth-1:0] selector_t;
  typedef logic [InstallCountWidth-1:0] install_count_t;

  localparam selector_t Midpoint = selector_t'(1) << (SelectorWidth - 1);
  localparam selector_t SelectorMax = '1;
  localparam install_count_t LastCount = install_count_t'(InstallPeriod - 1);

  if (2 * LeaderWidth > SetWidth || Cfg.LeaderSets != 2 ** LeaderWidth) begin : g_leaders_bad
    $error("leader sets must be a power of two with 2 log2(LeaderSets) <= log2(Sets)");
  end

  // LEADER SETS
  // The top bits of the set are its constituency. The offset below them names a normal
  // leader when it equals the constituency and an aware leader when it equals its complement.
  function automatic logic [1:0] leader_of(set_t set);  // {aware, normal}
    offset_t home;
    offset_t offset;
    home   = offset_t'(set >> OffsetWidth);
    offset = offset_t'(set);
    return {offset == ~home, offset == home};
  endfunction

  logic [1:0] t2_leader;
  logic [1:0] read_leader;
  logic unused_read_bits;

  assign unused_read_bits = ^{
    read_issue_laddr_i[LineAddrWidth-1:SetLsb+SetWidth], read_issue_laddr_i[SetLsb-1:0]
  };

  assign t2_leader = leader_of(t2_set_i);
  assign read_leader = leader_of(read_issue_laddr_i[SetLsb+:SetWidth]);
  assign leader_normal_o = t2_leader[0];
  assign leader_aware_o = t2_leader[1];

  // SELECTOR
  selector_t selector_q;
  logic follower_aware;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      selector_q <= Midpoint;
    end else begin
      case (mode_i)
        BypassDueling: begin
          if (read_issue_valid_i && read_leader[0] && selector_q != SelectorMax) begin
            selector_q <= selector_q + 1'b1;
          end else if (read_issue_valid_i && read_leader[1] && selector_q != '0) begin
            selector_q <= selector_q - 1'b1;
          end
        end
        BypassAware: ;
        default: selector_q <= Midpoint;
      endcase
    end
  end

  assign follower_aware = mode_i == BypassAware ||
      (mode_i == BypassDueling && selector_q > Midpoint);
  assign selector_o = SelectorFieldWidth'(selector_q);
  assign follower_aware_o = follower_aware;

  // POLICY OF THE T2 SET
  logic aware;

  always_comb begin
    case (mode_i)
      BypassAware: aware = 1'b1;
      BypassDueling: aware = t2_leader[1] || (!t2_leader[0] && follower_aware);
      default: aware = 1'b0;
    endcase
  end

  // CANDIDATE AND VICTIM NEED
  // The free regions and the super-tag result give the need without the quota. The quota
  // check ends last in T2, so both outcomes are formed and it only selects.
  install_count_t count_q;
  logic candidate;
  logic fits;
  logic need_free;
  logic need_tag;
  logic need;
  logic last;
  logic [1:0] low_of;

  // A line larger than the allocatable regions can be placed by neither policy.
  assign fits = 32'(t2_size_i) <= 32'(region_count(region_alloc_i));
  assign candidate = t2_install_i && t2_clean_fill_i && t2_size_i >= min_size_i && fits &&
      !t2_present_i;
  assign need_free = 32'(region_count(t2_free_regions_i & region_alloc_i)) < 32'(t2_size_i);
  assign need_tag = !t2_match_found_i && !t2_free_tag_i;
  assign last = count_q == LastCount;

  always_comb begin
    bypass_of_o[0] = candidate && aware && (need_free || need_tag) && !last;
    bypass_of_o[1] = candidate && aware && !last;
    low_of[0] = candidate && aware && !bypass_of_o[0];
    low_of[1] = candidate && aware && last;
  end

  assign need = t2_at_quota_i || need_free || need_tag;

  // INSTALL COUNT
  logic advance;

  assign advance = t2_move_i && candidate && aware && need;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (mode_i != BypassDueling && mode_i != BypassAware) begin
      count_q <= '0;
    end else if (advance) begin
      count_q <= count_q + 1'b1;
    end
  end

  // DECISION INTO T3
  logic t3_bypass_q;
  logic t3_low_priority_q;

  assign bypass_o = t2_at_quota_i ? bypass_of_o[1] : bypass_of_o[0];
  assign low_priority_o = t2_at_quota_i ? low_of[1] : low_of[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_bypass_q       <= 1'b0;
      t3_low_priority_q <= 1'b0;
    end else if (t2_move_i) begin
      t3_bypass_q       <= bypass_o;
      t3_low_priority_q <= low_priority_o;
    end
  end

  assign t3_bypass_o = t3_bypass_q;
  assign t3_low_priority_o = t3_low_priority_q;

  assign move_o = t2_move_i && candidate;
  assign need_free_o = candidate && need_free;
  assign need_tag_o = candidate && need_tag;
  assign need_quota_o = candidate && t2_at_quota_i;
  assign aware_o = aware;
  assign install_count_o = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic mode_off;

  assign mode_off = mode_i != BypassDueling && mode_i != BypassAware;

  leaders_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      t2_set_i
  ) |-> !(t2_leader[0] && t2_leader[1]));

  selector_midpoint_off_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_off |=> selector_q == Midpoint);

  selector_held_aware_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_i == BypassAware |=> $stable(
      selector_q
  ));

  selector_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) selector_q != $past(
      selector_q
  ) |-> $past(
      mode_off
  ) || ($past(
      read_issue_valid_i
  ) && (selector_q == $past(
      selector_q
  ) + 1'b1 || selector_q == $past(
      selector_q
  ) - 1'b1)));

  selector_saturates_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !mode_off && (selector_q == SelectorMax || selector_q == '0) && !read_issue_valid_i
      |=> $stable(
      selector_q
  ));

  selector_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(selector_q));

  count_on_move_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q != $past(
      count_q
  ) |-> $past(
      advance
  ) || $past(
      mode_off
  ));

  count_clear_off_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode_off |=> count_q == '0);

  decision_candidate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bypass_o || low_priority_o |-> candidate && aware && !(bypass_o && low_priority_o));

  bypass_needs_victim_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bypass_o |-> need && !last);

  every_period_installed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      candidate && aware && need && last |-> !bypass_o && low_priority_o);

  off_decides_nothing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mode_off |-> !bypass_o && !low_priority_o && !aware);
`endif

endmodule
