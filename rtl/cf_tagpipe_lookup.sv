// Super-tag compare, quota check and super-block victim of the set at T2.
module cf_tagpipe_lookup
  import cf_pkg::*;
  import cf_tagpipe_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type tag_row_t = logic,
    parameter type lookup_t = logic,
    localparam int unsigned TagWidth = tag_width(Cfg),
    localparam int unsigned SetWidth = set_width(Cfg),
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg)
) (
    input tag_row_t                                      tags_i,
    input lru_t                                          lru_i,
    input logic      [     TagWidth-1:0]                 tag_i,
    input logic      [     SetWidth-1:0]                 set_i,
    input line_idx_t                                     line_i,
    input logic                                          install_i,
    input logic                                          walk_i,
    input way_t                                          walk_way_i,
    input logic                                          range_valid_i,
    input logic      [LineAddrWidth-1:0]                 range_first_i,
    input logic      [LineAddrWidth-1:0]                 range_last_i,
    input part_t                                         part_i,
    input size_t                                         size_i,
    input logic      [   Partitions-1:0][QuotaWidth-1:0] occupancy_i,    // before the terms
    input logic      [   Partitions-1:0][DeltaWidth-1:0] gained_i,
    input logic      [   Partitions-1:0][DeltaWidth-1:0] lost_i,
    input logic      [   Partitions-1:0][QuotaWidth-1:0] quota_i,

    output lookup_t                     look_o,
    output logic        [SuperTags-1:0] tag_hit_o,
    output part_t                       charge_part_o,
    output cold_group_t                 cold_group_o,
    output way_t        [          1:0] super_ways_o    // without, at quota
);

  // TAG COMPARE
  logic [SuperTags-1:0] tag_valid;

  assign cold_group_o = lru_cold_group(lru_i);

  always_comb begin
    for (int unsigned way = 0; way < SuperTags; way++) begin
      tag_valid[way] = 1'b0;
      for (int unsigned line = 0; line < SuperLines; line++) begin
        tag_valid[way] |= tags_i[way].lines[line].valid;
      end
      tag_hit_o[way] = tag_valid[way] && tags_i[way].tag == tag_i;
    end
  end

  // QUOTA CHECK
  // Every partition is checked against every size of a present line while the tags are
  // compared, and the compare only selects. The sum is split at bit 7 to keep the terms of
  // the last leave off a long carry chain: the registered occupancy less the quota comes
  // from registers alone, and only its low bits meet the terms and the install's size. That
  // short sum can carry one into the high part or borrow one from it, so the high part is
  // compared with -1, 0 and 1 ahead and the short sum selects.
  localparam int unsigned LowWidth = 7;
  localparam int unsigned MarginWidth = QuotaWidth + 2;
  localparam int unsigned HighWidth = MarginWidth - LowWidth;
  localparam int unsigned NearWidth = LowWidth + 2;
  localparam int unsigned Sizes = 1 << SizeWidth;

  logic [Partitions-1:0][MarginWidth-1:0] margin;  // registered occupancy less the quota
  logic [Partitions-1:0][HighWidth-1:0] high;
  logic [Partitions-1:0][NearWidth-1:0] near;  // low bits with the terms and the size
  logic [Partitions-1:0][Sizes-1:0] over;  // over[p][s]: above the quota of p plus s

  always_comb begin
    for (int unsigned part = 0; part < Partitions; part++) begin
      logic negative;
      logic carry;
      logic borrow;
      margin[part] = MarginWidth'(occupancy_i[part]) - MarginWidth'(quota_i[part]);
      high[part] = margin[part][MarginWidth-1:LowWidth];
      near[part] = NearWidth'(margin[part][LowWidth-1:0]) + NearWidth'(gained_i[part]) -
          NearWidth'(lost_i[part]) + NearWidth'(size_i);
      negative = near[part][NearWidth-1];
      for (int unsigned size = 0; size < Sizes; size++) begin
        carry  = !negative && near[part] >= NearWidth'(size + (1 << LowWidth) + 1);
        borrow = negative || near[part] <= NearWidth'(size);
        if (carry) begin
          over[part][size] = !high[part][HighWidth-1] || &high[part];
        end else if (borrow) begin
          over[part][size] = !high[part][HighWidth-1] && high[part] != '0;
        end else begin
          over[part][size] = !high[part][HighWidth-1];
        end
      end
    end
  end

  // SET STATE
  // The weighted victim is the member of the cold group that frees the most sub-blocks,
  // the lowest index on a tie. At quota only super-blocks wholly of the install's own
  // partition may be chosen. The freed sub-blocks of every super-tag and the choice within
  // every group are made from the tag row alone, and the cold group, which comes through
  // the late LRU forward, only selects among the finished choices.
  localparam int unsigned Groups = 1 << ColdGroupWidth;

  logic [SuperTags-1:0][FreedWidth-1:0] freed;
  logic [SuperTags-1:0] mixed;  // holds a valid line of another partition
  logic [Groups-1:0][SuperLines-1:0] eligible;  // at quota
  logic [Groups-1:0][SuperLines-1:0][SuperLines-1:0] beats;  // m is chosen over k
  logic [Groups-1:0][SuperLines-1:0] wins;
  logic [Groups-1:0][SuperLines-1:0] wins_at_quota;
  line_idx_t [Groups-1:0] group_member;
  line_idx_t [Groups-1:0] group_member_at_quota;
  logic [Groups-1:0] group_found_at_quota;
  part_t charge_part;  // partition the install is charged to
  logic new_at_quota;  // the same check for a line without a super-tag

  always_comb begin
    look_o = '0;
    for (int way = SuperTags - 1; way >= 0; way--) begin
      if (tag_hit_o[way]) begin
        look_o.match_found = 1'b1;
        look_o.match_way   = way_t'(way);
      end
      if (!tag_valid[way]) begin
        look_o.free_tag = 1'b1;
        look_o.free_way = way_t'(way);
      end
    end
    // The line is selected by the one-hot tag match rather than by the encoded way, which
    // ends later. The charged partition and the quota check behind it feed the victim choice
    // and the write-back bound, the longest paths of T2.
    look_o.line = '0;
    for (int unsigned way = 0; way < SuperTags; way++) begin
      if (tag_hit_o[way]) begin
        look_o.line = look_o.line | tags_i[way].lines[line_i];
      end
    end
    look_o.present = look_o.line.valid;
    if (!look_o.present) begin
      look_o.line = '0;
    end

    charge_part = look_o.present ? look_o.line.part : part_i;
    look_o.at_quota = install_i && over[charge_part][look_o.line.size];

    // The super-block victim only serves an install whose line has no super-tag, which is
    // charged to its own partition. Its choice therefore need not wait for the tag compare.
    new_at_quota = install_i && over[part_i][0];

    // Freed sub-blocks per super-tag
    for (int unsigned way = 0; way < SuperTags; way++) begin
      freed[way] = '0;
      mixed[way] = 1'b0;
      for (int unsigned line = 0; line < SuperLines; line++) begin
        if (tags_i[way].lines[line].valid) begin
          freed[way] += FreedWidth'(tags_i[way].lines[line].size);
          if (tags_i[way].lines[line].part != part_i) mixed[way] = 1'b1;
        end
      end
    end

    // Choice within each group, with and without the quota, which ends late and only selects
    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned member = 0; member < SuperLines; member++) begin
        for (int unsigned other = 0; other < SuperLines; other++) begin
          beats[group][member][other] = member < other ?
              freed[group*SuperLines+member] >= freed[group*SuperLines+other] :
              freed[group*SuperLines+member] > freed[group*SuperLines+other];
        end
        eligible[group][member] = !mixed[group*SuperLines+member];
      end
      for (int unsigned member = 0; member < SuperLines; member++) begin
        wins[group][member] = 1'b1;
        wins_at_quota[group][member] = eligible[group][member];
        for (int unsigned other = 0; other < SuperLines; other++) begin
          if (other != member && !beats[group][member][other]) begin
            wins[group][member] = 1'b0;
            if (eligible[group][other]) wins_at_quota[group][member] = 1'b0;
          end
        end
      end
      group_member[group] = '0;
      group_member_at_quota[group] = '0;
      for (int unsigned member = 0; member < SuperLines; member++) begin
        if (wins[group][member]) group_member[group] |= line_idx_t'(member);
        if (wins_at_quota[group][member]) group_member_at_quota[group] |= line_idx_t'(member);
      end
      group_found_at_quota[group] = |eligible[group];
    end

    // Without an eligible member the way is never used, because the pass is blocked.
    look_o.super_way = {
      cold_group_o, new_at_quota ? group_member_at_quota[cold_group_o] : group_member[cold_group_o]
    };
    look_o.super_fail = new_at_quota && !group_found_at_quota[cold_group_o];
    super_ways_o[0] = {cold_group_o, group_member[cold_group_o]};
    super_ways_o[1] = {cold_group_o, group_member_at_quota[cold_group_o]};

    if (walk_i) begin
      look_o.group_way = walk_way_i;
    end else if (install_i && !look_o.match_found) begin
      look_o.group_way = look_o.free_tag ? look_o.free_way : look_o.super_way;
    end else begin
      look_o.group_way = look_o.match_way;
    end

    // A range walk acts only on the lines of its super-tag inside the range.
    for (int unsigned line = 0; line < SuperLines; line++) begin
      logic [LineAddrWidth-1:0] laddr;
      laddr = {tags_i[walk_way_i].tag, set_i, line_idx_t'(line)};
      look_o.in_range[line] = !range_valid_i || (laddr >= range_first_i && laddr <= range_last_i);
    end

    charge_part_o = charge_part;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [Partitions-1:0][Sizes-1:0] over_direct;

  always_comb begin
    for (int unsigned part = 0; part < Partitions; part++) begin
      for (int unsigned size = 0; size < Sizes; size++) begin
        over_direct[part][size] = 32'(occupancy_i[part]) + 32'(gained_i[part]) + 32'(size_i) >
            32'(quota_i[part]) + 32'(lost_i[part]) + size;
      end
    end
    if (!$isunknown({occupancy_i, gained_i, lost_i, size_i, quota_i})) begin
      quota_split_exact_a : assert final (over == over_direct);
    end
    if (!$isunknown(tag_hit_o)) begin
      tag_hit_unique_a : assert final ($onehot0(tag_hit_o));
    end
  end
`endif

endmodule
