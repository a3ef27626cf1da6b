// Back-pointer array, slot match, victim choice and sub-block allocation.
module cf_bptr
  import cf_pkg::*;
  import cf_tagpipe_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    localparam int unsigned SetWidth = set_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // ARRAY ACCESS
    input logic                       read_i,
    input logic        [SetWidth-1:0] read_set_i,
    input stage_ctrl_t                stage_i,
    input logic                       clear_i,
    input logic        [SetWidth-1:0] clear_set_i,
    input logic                       commit_i,
    input logic                       write_i,
    input logic        [SetWidth-1:0] commit_set_i,

    // T2 CONTEXT FROM THE TAGS
    input  line_idx_t                                    line_i,
    input  logic         [SuperTags-1:0]                 tag_hit_i,
    input  way_t                                         group_way_i,
    input  logic         [SuperTags-1:0][SuperLines-1:0] line_valid_i,
    input  logic         [SuperTags-1:0][SuperLines-1:0] line_dirty_i,
    input  part_t        [SuperTags-1:0][SuperLines-1:0] line_part_i,
    input  logic                                         at_quota_i,
    input  part_t                                        charge_part_i,
    input  cold_group_t                                  cold_group_i,
    input  slot_t                                        scrub_slot_i,
    output region_mask_t [          1:0]                 dirty_victims_o,  // without, at quota
    output region_mask_t                                 free_regions_o,   // a slot is free

    // T3 VIEW OF THE SET
    output location_t                  own_o,
    output location_t [SuperLines-1:0] group_o,
    output victim_t   [   Regions-1:0] victim_o,
    output bptr_t     [   Regions-1:0] scrub_owner_o,

    // T3 ALLOCATION
    input  logic                          place_i,
    input  logic                          block_i,
    input  size_t                         size_i,
    input  region_mask_t                  region_alloc_i,
    input  logic                          restrict_i,
    input  logic                          own_free_i,
    input  logic         [SuperLines-1:0] evict_group_i,
    input  logic         [SuperLines-1:0] super_victim_i,
    input  way_t                          owner_way_i,
    input  line_idx_t                     owner_line_i,
    output logic                          placed_o,
    output location_t                     alloc_o,
    output region_mask_t                  victim_evict_o,
    output bptr_row_t                     new_row_o
);

  // ARRAY AND FORWARDING
  bptr_row_t row;
  logic unused_copy;

  cf_tagpipe_array #(
      .Sets (Cfg.Sets),
      .Width($bits(bptr_row_t))
  ) u_array (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read_i),
      .read_set_i  (read_set_i),
      .stage_i     (stage_i),
      .clear_i     (clear_i),
      .clear_set_i (clear_set_i),
      .commit_i    (commit_i),
      .write_i     (write_i),
      .commit_set_i(commit_set_i),
      .commit_row_i(new_row_o),
      .row_o       (row),
      .copy_o      (unused_copy)
  );

  // T2 MATCH
  slot_mask_t own_mask;
  slot_mask_t [SuperLines-1:0] group_mask;
  location_t [SuperLines-1:0] group_place;
  bptr_t [Regions-1:0] scrub_owner;

  always_comb begin
    for (int unsigned slot = 0; slot < SetSlots; slot++) begin
      own_mask[slot] = row[slot].valid && tag_hit_i[row[slot].way] && row[slot].line == line_i;
    end
    for (int unsigned region = 0; region < Regions; region++) begin
      scrub_owner[region] = row[region*RegionSlots+32'(scrub_slot_i)];
      free_regions_o[region] = 1'b0;
      for (int unsigned slot = 0; slot < RegionSlots; slot++) begin
        free_regions_o[region] |= !row[region*RegionSlots+slot].valid;
      end
    end
  end

  // The group's way ends late, behind the weighted victim choice. The slots of every line
  // of every super-tag are matched and located from the row alone, and the way only
  // selects among them.
  slot_mask_t [SuperTags-1:0][SuperLines-1:0] way_mask;
  location_t  [SuperTags-1:0][SuperLines-1:0] way_place;

  always_comb begin
    for (int unsigned way = 0; way < SuperTags; way++) begin
      for (int unsigned line = 0; line < SuperLines; line++) begin
        for (int unsigned slot = 0; slot < SetSlots; slot++) begin
          way_mask[way][line][slot] = row[slot].valid && row[slot].way == way_t'(way) &&
              row[slot].line == line_idx_t'(line);
        end
        way_place[way][line] = location_of(way_mask[way][line]);
      end
    end
  end

  assign group_mask  = way_mask[group_way_i];
  assign group_place = way_place[group_way_i];

  // T2 VICTIM LINE PER REGION
  // Lines of the cold group come first, then the lowest slot. The line being placed is
  // never a victim, and at quota only lines of the charged partition are. The state of
  // each slot's owner is looked up from the row alone. The quota check ends late, so the
  // victim is chosen both with and without it and the check only selects.
  victim_t [Regions-1:0] victim;
  slot_mask_t owner_valid;
  slot_mask_t owner_dirty;
  part_t [SetSlots-1:0] owner_part;

  function automatic logic [RegionSlots-1:0] lowest_set(logic [RegionSlots-1:0] mask);
    logic [RegionSlots-1:0] below;
    below = mask;
    for (int unsigned span = 1; span < RegionSlots; span = span * 2) begin
      below = below | (below << span);
    end
    return mask & ~(below << 1);
  endfunction

  always_comb begin
    for (int unsigned slot = 0; slot < SetSlots; slot++) begin
      owner_valid[slot] = line_valid_i[row[slot].way][row[slot].line];
      owner_dirty[slot] = line_dirty_i[row[slot].way][row[slot].line];
      owner_part[slot]  = line_part_i[row[slot].way][row[slot].line];
    end
  end

  // The cold group comes late through the LRU forward and reaches many bits, so every
  // group's lowest candidate is found ahead and the cold group selects last. Choice 0 is the
  // lowest candidate and choice 1 + g the lowest of group g.
  localparam int unsigned Groups = 1 << ColdGroupWidth;
  localparam int unsigned Choices = Groups + 1;

  typedef struct packed {
    logic      dirty;
    way_t      way;
    line_idx_t line;
  } pick_line_t;

  logic [Regions-1:0][1:0] found;  // a candidate, per quota outcome
  logic [Regions-1:0][1:0][Groups-1:0] group_found;
  pick_line_t [Regions-1:0][1:0][Choices-1:0] pick_line;  // region, quota outcome, choice

  for (genvar region = 0; region < Regions; region++) begin : g_victim
    victim_t [1:0] choice_of;  // without and with the quota check
    logic [1:0] found_of;
    logic [1:0][Groups-1:0] group_found_of;
    pick_line_t [1:0][Choices-1:0] pick_line_of;

    always_comb begin
      for (int unsigned quota = 0; quota < 2; quota++) begin
        logic [RegionSlots-1:0] candidate;
        logic [Choices-1:0][RegionSlots-1:0] among;
        for (int unsigned slot = 0; slot < RegionSlots; slot++) begin
          candidate[slot] = row[region*RegionSlots+slot].valid &&
              !own_mask[region*RegionSlots+slot] &&
              owner_valid[region*RegionSlots+slot] &&
              (quota == 0 || owner_part[region*RegionSlots+slot] == charge_part_i);
        end
        among[0] = candidate;
        for (int unsigned group = 0; group < Groups; group++) begin
          for (int unsigned slot = 0; slot < RegionSlots; slot++) begin
            among[1+group][slot] = candidate[slot] &&
                row[region*RegionSlots+slot].way[WayWidth-1-:ColdGroupWidth] ==
                cold_group_t'(group);
          end
          group_found_of[quota][group] = |among[1+group];
        end
        found_of[quota] = |candidate;
        for (int unsigned choice = 0; choice < Choices; choice++) begin
          logic [RegionSlots-1:0] lowest;
          lowest = lowest_set(among[choice]);
          pick_line_of[quota][choice] = '0;
          for (int unsigned slot = 0; slot < RegionSlots; slot++) begin
            if (lowest[slot]) begin
              pick_line_of[quota][choice].dirty |= owner_dirty[region*RegionSlots+slot];
              pick_line_of[quota][choice].way |= row[region*RegionSlots+slot].way;
              pick_line_of[quota][choice].line |= row[region*RegionSlots+slot].line;
            end
          end
        end
        choice_of[quota] = '0;
        choice_of[quota].valid = found_of[quota];
        if (group_found_of[quota][cold_group_i]) begin
          choice_of[quota].way  = pick_line_of[quota][1+32'(cold_group_i)].way;
          choice_of[quota].line = pick_line_of[quota][1+32'(cold_group_i)].line;
        end else begin
          choice_of[quota].way  = pick_line_of[quota][0].way;
          choice_of[quota].line = pick_line_of[quota][0].line;
        end
      end
    end

    assign found[region] = found_of;
    assign group_found[region] = group_found_of;
    assign pick_line[region] = pick_line_of;
    assign victim[region] = choice_of[at_quota_i];
  end

  // T2 DIRTY VICTIMS
  // Regions whose victim line is dirty, for both outcomes of the quota check and for every
  // cold group, which selects last. A line that is the victim of two regions is counted in
  // both. The bound only needs to cover the write-backs, and the compare of the region pairs
  // behind the victim picks did not fit in T2.
  region_mask_t [Groups-1:0][1:0] group_dirty_victims;

  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned quota = 0; quota < 2; quota++) begin
        for (int unsigned region = 0; region < Regions; region++) begin
          group_dirty_victims[group][quota][region] = found[region][quota] &&
              (group_found[region][quota][group] ? pick_line[region][quota][1+group].dirty :
              pick_line[region][quota][0].dirty);
        end
      end
    end
  end

  assign dirty_victims_o = group_dirty_victims[cold_group_i];

  // T3 REGISTERS
  bptr_row_t t3_row_q;
  slot_mask_t own_mask_q;
  location_t own_q;
  slot_mask_t [SuperLines-1:0] group_mask_q;
  location_t [SuperLines-1:0] group_q;
  victim_t [Regions-1:0] victim_q;
  bptr_t [Regions-1:0] scrub_owner_q;

  always_ff @(posedge clk_i) begin
    if (stage_i.t2_move) begin
      t3_row_q      <= row;
      own_mask_q    <= own_mask;
      own_q         <= location_of(own_mask);
      group_mask_q  <= group_mask;
      victim_q      <= victim;
      scrub_owner_q <= scrub_owner;
      group_q       <= group_place;
    end
  end

  // The slots of each victim line are found at T3, beside the free-map merge that they
  // join only after the victim regions are known.
  slot_mask_t [Regions-1:0] victim_owned;
  victim_t [Regions-1:0] victim_t3;

  always_comb begin
    for (int unsigned region = 0; region < Regions; region++) begin
      for (int unsigned slot = 0; slot < SetSlots; slot++) begin
        victim_owned[region][slot] = t3_row_q[slot].valid &&
            t3_row_q[slot].way == victim_q[region].way &&
            t3_row_q[slot].line == victim_q[region].line;
      end
      victim_t3[region] = victim_q[region];
      victim_t3[region].place = location_of(victim_owned[region]);
    end
  end

  assign own_o = own_q;
  assign group_o = group_q;
  assign victim_o = victim_t3;
  assign scrub_owner_o = scrub_owner_q;

  // T3 ALLOCATION
  // One merge of the free map and one priority pass. Victim regions are the lowest
  // allocatable regions left without a free slot once the line's own slots and a
  // super-block victim have been freed.
  slot_mask_t allowed;
  slot_mask_t free_map;
  slot_mask_t super_mask;
  slot_mask_t group_clear;
  slot_mask_t base;
  slot_mask_t merged;
  slot_mask_t victim_mask;
  slot_mask_t clear;
  slot_mask_t alloc_mask;
  region_mask_t base_regions;
  region_mask_t merged_regions;
  region_mask_t victim_regions;
  region_mask_t victim_valid;
  region_mask_t victim_dup;
  count_t alloc_count;
  count_t base_count;
  count_t missing;
  logic too_big;
  logic victim_fail;

  always_comb begin
    allowed = region_slots_mask(region_alloc_i);
    for (int unsigned slot = 0; slot < SetSlots; slot++) begin
      free_map[slot] = !t3_row_q[slot].valid;
    end

    super_mask  = '0;
    group_clear = '0;
    for (int unsigned line = 0; line < SuperLines; line++) begin
      if (super_victim_i[line]) super_mask |= group_mask_q[line];
      if (evict_group_i[line]) group_clear |= group_mask_q[line];
    end

    base = ((restrict_i ? '0 : free_map) | (own_free_i ? own_mask_q : '0) | super_mask) & allowed;
    for (int unsigned region = 0; region < Regions; region++) begin
      base_regions[region] = |base[region*RegionSlots+:RegionSlots];
      victim_valid[region] = victim_q[region].valid;
    end

    alloc_count = region_count(region_alloc_i);
    base_count = region_count(base_regions);
    too_big = size_i > alloc_count;
    missing = (base_count >= size_i) ? '0 : count_t'(size_i) - base_count;
    victim_regions = lowest_regions(region_alloc_i & ~base_regions, missing);
    victim_fail = |(victim_regions & ~victim_valid);
    placed_o = place_i && !block_i && !too_big && !victim_fail;

    victim_mask = '0;
    for (int unsigned region = 0; region < Regions; region++) begin
      if (victim_regions[region]) victim_mask |= victim_owned[region];
    end
    merged = base | (victim_mask & allowed);

    alloc_o = '0;
    alloc_mask = '0;
    for (int unsigned region = 0; region < Regions; region++) begin
      merged_regions[region] = |merged[region*RegionSlots+:RegionSlots];
    end
    alloc_o.regions = lowest_regions(merged_regions, count_t'(size_i));
    for (int unsigned region = 0; region < Regions; region++) begin
      alloc_o.slots[region] = lowest_slot(merged[region*RegionSlots+:RegionSlots]);
      if (alloc_o.regions[region]) begin
        alloc_mask[region*RegionSlots+32'(alloc_o.slots[region])] = 1'b1;
      end
    end

    // One line can be the victim of two regions.
    victim_dup = '0;
    for (int unsigned region = 1; region < Regions; region++) begin
      for (int unsigned lower = 0; lower < region; lower++) begin
        if (victim_regions[lower] && victim_q[lower].way == victim_q[region].way &&
            victim_q[lower].line == victim_q[region].line) begin
          victim_dup[region] = 1'b1;
        end
      end
    end
    victim_evict_o = placed_o ? (victim_regions & ~victim_dup) : '0;

    // NEW ROW
    clear = group_clear | (own_free_i ? own_mask_q : '0) |
        (placed_o ? (super_mask | victim_mask) : '0);
    for (int unsigned slot = 0; slot < SetSlots; slot++) begin
      new_row_o[slot] = clear[slot] ? '0 : t3_row_q[slot];
      if (placed_o && alloc_mask[slot]) begin
        new_row_o[slot] = '{valid: 1'b1, way: owner_way_i, line: owner_line_i};
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  placed_size_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) placed_o |-> region_count(
      alloc_o.regions
  ) == count_t'(size_i));

  placed_allocatable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      placed_o |-> (alloc_o.regions & ~region_alloc_i) == '0);

  victim_exists_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      place_i && !restrict_i && !too_big |-> !victim_fail);
`endif

endmodule
