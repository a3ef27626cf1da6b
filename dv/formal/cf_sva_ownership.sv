// Slot ownership of the rows that a pass writes at T3, checked in simulation.
module cf_sva_ownership
  import cf_pkg::*;
  import cf_tagpipe_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    localparam int unsigned StagBits = tag_width(Cfg) + SuperLines * $bits(line_state_t)
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       leave_i,
    input logic                                       bptr_write_i,
    input logic                                       tags_write_i,
    input logic                                       install_i,
    input logic                                       bypass_i,
    input logic                                       lru_write_i,
    input logic                                       placed_i,
    input way_t                                       target_way_i,
    input line_idx_t                                  line_i,
    input region_mask_t                               alloc_regions_i,
    input bptr_row_t                                  old_bptr_i,
    input bptr_row_t                                  new_bptr_i,
    input logic         [SuperTags-1:0][StagBits-1:0] old_tags_i,
    input logic         [SuperTags-1:0][StagBits-1:0] new_tags_i
);

  typedef struct packed {
    logic [tag_width(Cfg)-1:0] tag;
    line_state_t [SuperLines-1:0] lines;
  } stag_t;

  typedef stag_t [SuperTags-1:0] tag_row_t;

  bptr_row_t bptr_after;
  tag_row_t  tags_after;

  assign bptr_after = bptr_write_i ? new_bptr_i : old_bptr_i;
  assign tags_after = tags_write_i ? tag_row_t'(new_tags_i) : tag_row_t'(old_tags_i);

  // ROW CHECKS
  function automatic logic slots_add_up(bptr_row_t row, tag_row_t tags);
    int unsigned owned;
    int unsigned free;
    owned = 0;
    free  = 0;
    for (int unsigned slot = 0; slot < SetSlots; slot++) begin
      if (!row[slot].valid) free++;
      else if (tags[row[slot].way].lines[row[slot].line].valid) owned++;
    end
    return owned + free == SetSlots;
  endfunction

  function automatic logic lines_match(bptr_row_t row, tag_row_t tags);
    int unsigned  count;
    region_mask_t regions;
    for (int unsigned way = 0; way < SuperTags; way++) begin
      for (int unsigned line = 0; line < SuperLines; line++) begin
        count   = 0;
        regions = '0;
        for (int unsigned slot = 0; slot < SetSlots; slot++) begin
          if (row[slot].valid && row[slot].way == way_t'(way) &&
              row[slot].line == line_idx_t'(line)) begin
            if (regions[slot/RegionSlots]) return 1'b0;
            regions[slot/RegionSlots] = 1'b1;
            count++;
          end
        end
        if (tags[way].lines[line].valid && count != 32'(tags[way].lines[line].size)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic tags_unique(tag_row_t tags);
    logic [SuperTags-1:0] used;
    for (int unsigned way = 0; way < SuperTags; way++) begin
      used[way] = 1'b0;
      for (int unsigned line = 0; line < SuperLines; line++)
      used[way] |= tags[way].lines[line].valid;
    end
    for (int unsigned first = 0; first < SuperTags; first++) begin
      for (int unsigned second = first + 1; second < SuperTags; second++) begin
        if (used[first] && used[second] && tags[first].tag == tags[second].tag) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A slot that changes owner takes the placed line in an allocatable region, and a slot
  // of any other line is only freed together with that whole line.
  function automatic logic moves_allowed(bptr_row_t old_row, bptr_row_t row, tag_row_t tags,
                                         logic install, logic placed, way_t way, line_idx_t line,
                                         region_mask_t allowed);
    for (int unsigned slot = 0; slot < SetSlots; slot++) begin
      if (row[slot] != old_row[slot]) begin
        if (row[slot].valid && (!placed || row[slot].way != way || row[slot].line != line ||
                                !allowed[slot/RegionSlots])) begin
          return 1'b0;
        end
        if (old_row[slot].valid && !(install && old_row[slot].way == way &&
                                     old_row[slot].line == line) &&
            tags[old_row[slot].way].lines[old_row[slot].line].valid) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // PROPERTIES
  // Line sizes, zero lines and distinct regions are checked together by lines_match.
  slots_add_up_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave_i |-> slots_add_up(
      bptr_after, tags_after
  ));

  line_size_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave_i |-> lines_match(
      bptr_after, tags_after
  ));

  tags_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave_i |-> tags_unique(tags_after));

  bypass_silent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leave_i && install_i && bypass_i |-> !tags_write_i && !bptr_write_i && !lru_write_i);

  no_move_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave_i |-> moves_allowed(
      old_bptr_i, bptr_after, tags_after, install_i, placed_i, target_way_i, line_i, alloc_regions_i
  ));

endmodule
