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
    input logic                                          writeback_i,    // a kind that cleans lines
    input logic                                          dirty_i,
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
  // partition may be chosen. Every pair of members is compared on its freed sub-blocks
  // alone, so the quota check, which ends late, meets only the final choice.
  logic [SuperLines-1:0][FreedWidth-1:0] freed;
  logic [SuperLines-1:0] mixed;  // holds a valid line of another partition
  logic [SuperLines-1:0] eligible;
  logic [SuperLines-1:0][SuperLines-1:0] beats;  // beats[m][k]: m is chosen over k
  logic [SuperLines-1:0] wins;
  logic super_found;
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

    for (int unsigned member = 0; member < SuperLines; member++) begin
      line_state_t [SuperLines-1:0] lines;
      lines = tags_i[{cold_group_o, line_idx_t'(member)}].lines;
      freed[member] = '0;
      mixed[member] = 1'b0;
      for (int unsigned line = 0; line < SuperLines; line++) begin
        if (lines[line].valid) begin
          freed[member] += FreedWidth'(lines[line].size);
          if (lines[line].part != part_i) mixed[member] = 1'b1;
        end
      end
    end
    for (int unsigned member = 0; member < SuperLines; member++) begin
      for (int unsigned other = 0; other < SuperLines; other++) begin
        beats[member][other] = member < other ? freed[member] >= freed[other] :
            freed[member] > freed[other];
      end
    end

    eligible = new_at_quota ? ~mixed : '1;
    for (int unsigned member = 0; member < SuperLines; member++) begin
      wins[member] = eligible[member];
      for (int unsigned other = 0; other < SuperLines; other++) begin
        if (other != member && eligible[other] && !beats[member][other]) wins[member] = 1'b0;
      end
    end
    // Without an eligible member the way is never used, because the pass is blocked.
    super_found = |eligible;
    look_o.super_way = {cold_group_o, line_idx_t'(0)};
    for (int unsigned member = 0; member < SuperLines; member++) begin
      if (wins[member]) look_o.super_way[LineIndexWidth-1:0] |= line_idx_t'(member);
    end
    look_o.super_fail = !super_found;

    if (walk_i) begin
      look_o.group_way = walk_way_i;
    end else if (install_i && !look_o.match_found) begin
      look_o.group_way = look_o.free_tag ? look_o.free_way : look_o.super_way;
    end else begin
      look_o.group_way = look_o.match_way;
    end

    // Only a pass that may write a line back, or copy an install that finds no place, has
    // to wait for the write-back buffer at T3.
    look_o.may_writeback = 1'b0;
    for (int unsigned way = 0; way < SuperTags; way++) begin
      for (int unsigned line = 0; line < SuperLines; line++) begin
        if (tags_i[way].lines[line].dirty) look_o.may_writeback = install_i || writeback_i;
      end
    end
    if (install_i && dirty_i) begin
      look_o.may_writeback = 1'b1;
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
