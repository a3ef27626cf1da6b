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
    input logic      [   Partitions-1:0][QuotaWidth-1:0] occupancy_i,
    input logic      [   Partitions-1:0][QuotaWidth-1:0] quota_i,

    output lookup_t                     look_o,
    output logic        [SuperTags-1:0] tag_hit_o,
    output part_t                       charge_part_o,
    output cold_group_t                 cold_group_o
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

  // SET STATE
  // The weighted victim is the member of the cold group that frees the most sub-blocks,
  // the lowest index on a tie. At quota only super-blocks wholly of the install's own
  // partition may be chosen. The freed sub-blocks of every super-tag and the choice within
  // every group are made from the tag row alone, and the cold group, which comes through
  // the late LRU forward, only selects among the finished choices.
  localparam int unsigned Groups = 1 << ColdGroupWidth;

  logic [SuperTags-1:0][FreedWidth-1:0] freed;
  logic [SuperTags-1:0] mixed;  // holds a valid line of another partition
  logic [Groups-1:0][SuperLines-1:0] eligible;
  logic [Groups-1:0][SuperLines-1:0][SuperLines-1:0] beats;  // m is chosen over k
  logic [Groups-1:0][SuperLines-1:0] wins;
  line_idx_t [Groups-1:0] group_member;
  logic [Groups-1:0] group_found;
  part_t charge_part;  // partition the install is charged to
  logic [QuotaWidth:0] charge;
  logic [QuotaWidth:0] limit;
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
    look_o.line = tags_i[look_o.match_way].lines[line_i];
    look_o.present = look_o.match_found && look_o.line.valid;
    if (!look_o.present) begin
      look_o.line = '0;
    end

    charge_part = look_o.present ? look_o.line.part : part_i;
    charge = (QuotaWidth + 1)'(occupancy_i[charge_part]) + (QuotaWidth + 1)'(size_i);
    limit = (QuotaWidth + 1)'(quota_i[charge_part]) + (QuotaWidth + 1)'(look_o.line.size);
    look_o.at_quota = install_i && charge > limit;

    // The super-block victim only serves an install whose line has no super-tag, which is
    // charged to its own partition. Its choice therefore need not wait for the tag compare.
    new_at_quota = install_i && (QuotaWidth + 1)'(occupancy_i[part_i]) + (QuotaWidth + 1)'(size_i) >
        (QuotaWidth + 1)'(quota_i[part_i]);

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

    // Choice within each group
    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned member = 0; member < SuperLines; member++) begin
        for (int unsigned other = 0; other < SuperLines; other++) begin
          beats[group][member][other] = member < other ?
              freed[group*SuperLines+member] >= freed[group*SuperLines+other] :
              freed[group*SuperLines+member] > freed[group*SuperLines+other];
        end
        eligible[group][member] = !new_at_quota || !mixed[group*SuperLines+member];
      end
      for (int unsigned member = 0; member < SuperLines; member++) begin
        wins[group][member] = eligible[group][member];
        for (int unsigned other = 0; other < SuperLines; other++) begin
          if (other != member && eligible[group][other] && !beats[group][member][other]) begin
            wins[group][member] = 1'b0;
          end
        end
      end
      group_member[group] = '0;
      for (int unsigned member = 0; member < SuperLines; member++) begin
        if (wins[group][member]) group_member[group] |= line_idx_t'(member);
      end
      group_found[group] = |eligible[group];
    end

    // Without an eligible member the way is never used, because the pass is blocked.
    look_o.super_way  = {cold_group_o, group_member[cold_group_o]};
    look_o.super_fail = !group_found[cold_group_o];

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

endmodule
