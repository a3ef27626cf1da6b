// Ownership of the sub-block slots across one T3 decision, from a free consistent set.
module cf_formal_ownership
  import cf_pkg::*;
  import cf_tagpipe_pkg::*;
  import cf_formal_ownership_pkg::*;
#(
    parameter int unsigned Check = 0,  // the one property asserted, 0 for all
    parameter bit [2:0] Census = 3'b111,  // census rules assumed at T2 (see ASSUMPTIONS)
    parameter bit OneLine = 1'b0,  // per-line rules of one free line only (see ONE LINE)
    parameter bit [15:0] Kinds = '1,  // pass kinds allowed, one bit per tp_kind_e value
    parameter int unsigned Role = 0,  // picked line: 0 any, 1 the placed line, 2 any other
    parameter bit AssumeNoMove = 1'b0  // take no_move_a, which its own job proves, as given
) (
    input logic clk_i,

    // free set state and request
    input logic         [Partitions-1:0][QuotaWidth-1:0] quota_i,
    input logic         [Partitions-1:0][QuotaWidth-1:0] occupancy_i,
    input lru_t                                          lru_i,
    input region_mask_t                                  regions_off_i,
    input region_mask_t                                  region_alloc_i,
    input logic                                          leave_i,
    input logic                                          committed_i,
    input logic                                          mshr_lookup_hit_i,
    input logic                                          mshr_free_valid_i,
    input logic                                          wbuf_fwd_hit_i,
    input logic                                          wbuf_line_busy_i,
    input mshr_idx_t                                     mshr_lookup_idx_i,
    input mshr_idx_t                                     mshr_free_idx_i,
    input wbuf_idx_t                                     wbuf_fwd_idx_i,
    input tag_row_t                                      tags_t2,
    input op_t                                           op_t2,
    input set_line_t                                     line_pick_i,

    // bypass control and the reads that steer the selector
    input bypass_mode_e                            bypass_mode_i,
    input size_t                                   bypass_min_size_i,
    input logic                                    read_issue_valid_i,
    input logic         [line_addr_width(Cfg)-1:0] read_issue_laddr_i
);

  localparam int unsigned LineAddrWidth = line_addr_width(Cfg);
  localparam int unsigned SetWidth = set_width(Cfg);
  localparam int unsigned SetLsb = LineIndexWidth;
  localparam int unsigned SetMsb = SetWidth + LineIndexWidth - 1;
  localparam int unsigned TagLsb = SetWidth + LineIndexWidth;

  // T3 COPY OF THE PASS
  // The solver picks the inputs anew every cycle, so T3 keeps the pass and the tag row
  // that T2 saw, as the pipeline does.
  tag_row_t tags;
  op_t op;
  region_mask_t regions_off;
  set_line_t line_pick;

  // STEPS
  // Step 0 is T2 on a free state, step 1 is T3 of the same pass.
  logic t3_q = 1'b0;

  always_ff @(posedge clk_i) begin
    t3_q <= 1'b1;
    if (!t3_q) begin
      tags <= tags_t2;
      op <= op_t2;
      regions_off <= regions_off_i;
      line_pick <= line_pick_i;
    end
  end

  stage_ctrl_t stage;

  always_comb begin
    stage = '0;
    stage.t2_move = !t3_q;
  end

  // T2 LOOKUP
  lookup_t look;
  logic [SuperTags-1:0] tag_hit;
  part_t charge_part;
  cold_group_t cold_group;
  logic [SuperTags-1:0][SuperLines-1:0] line_valid;
  logic [SuperTags-1:0][SuperLines-1:0] line_dirty;
  part_t [SuperTags-1:0][SuperLines-1:0] line_part;
  way_t [1:0] super_ways;
  logic [Partitions-1:0][DeltaWidth-1:0] gained;
  logic [Partitions-1:0][DeltaWidth-1:0] lost;

  cf_tagpipe_lookup #(
      .Cfg      (Cfg),
      .tag_row_t(tag_row_t),
      .lookup_t (lookup_t)
  ) u_lookup (
      .tags_i(tags_t2),
      .lru_i(lru_i),
      .tag_i(op_t2.laddr[LineAddrWidth-1:TagLsb]),
      .set_i(op_t2.laddr[SetMsb:SetLsb]),
      .line_i(op_t2.laddr[LineIndexWidth-1:0]),
      .install_i(op_t2.kind == TpInstall),
      .walk_i(op_t2.walk),
      .walk_way_i(op_t2.way),
      .range_valid_i(op_t2.range_valid),
      .range_first_i(op_t2.range_first),
      .range_last_i(op_t2.range_last),
      .part_i(op_t2.part),
      .size_i(op_t2.size),
      .occupancy_i(occupancy_i),
      .gained_i(gained),
      .lost_i(lost),
      .quota_i(quota_i),
      .look_o(look),
      .tag_hit_o(tag_hit),
      .charge_part_o(charge_part),
      .cold_group_o(cold_group),
      .super_ways_o(super_ways)
  );

  always_comb begin
    for (int unsigned way = 0; way < SuperTags; way++) begin
      for (int unsigned line = 0; line < SuperLines; line++) begin
        line_valid[way][line] = tags_t2[way].lines[line].valid;
        line_dirty[way][line] = tags_t2[way].lines[line].dirty;
        line_part[way][line]  = tags_t2[way].lines[line].part;
      end
    end
  end

  // BACK POINTERS AND T3 DECISION
  location_t own;
  location_t [SuperLines-1:0] group;
  victim_t [Regions-1:0] victim;
  bptr_t [Regions-1:0] scrub_owner;
  region_mask_t [1:0] dirty_victims;
  region_mask_t t2_free_regions;
  logic place;
  logic block;
  logic restrict_victims;
  logic own_free;
  logic placed;
  logic [SuperLines-1:0] evict_group;
  logic [SuperLines-1:0] super_victim;
  way_t target_way;
  region_mask_t alloc_regions;
  location_t alloc;
  region_mask_t victim_evict;
  bptr_row_t new_bptr;
  logic bptr_write;
  tag_row_t new_tags;
  logic tags_write;
  logic lru_write;

  cf_bptr #(
      .Cfg(Cfg)
  ) u_bptr (
      .clk_i          (clk_i),
      .rst_ni         (1'b1),
      .read_i         (1'b0),
      .read_set_i     ('0),
      .stage_i        (stage),
      .clear_i        (1'b0),
      .clear_set_i    ('0),
      .commit_i       (1'b0),
      .write_i        (1'b0),
      .commit_set_i   ('0),
      .line_i         (op_t2.laddr[LineIndexWidth-1:0]),
      .tag_hit_i      (tag_hit),
      .group_way_i    (look.group_way),
      .line_valid_i   (line_valid),
      .line_dirty_i   (line_dirty),
      .line_part_i    (line_part),
      .at_quota_i     (look.at_quota),
      .charge_part_i  (charge_part),
      .cold_group_i   (cold_group),
      .scrub_slot_i   (op_t2.scrub_slot),
      .dirty_victims_o(dirty_victims),
      .free_regions_o (t2_free_regions),
      .own_o          (own),
      .group_o        (group),
      .victim_o       (victim),
      .scrub_owner_o  (scrub_owner),
      .place_i        (place),
      .block_i        (block),
      .size_i         (op.size),
      .region_alloc_i (alloc_regions),
      .restrict_i     (restrict_victims),
      .own_free_i     (own_free),
      .evict_group_i  (evict_group),
      .super_victim_i (super_victim),
      .owner_way_i    (target_way),
      .owner_line_i   (op.laddr[LineIndexWidth-1:0]),
      .placed_o       (placed),
      .alloc_o        (alloc),
      .victim_evict_o (victim_evict),
      .new_row_o      (new_bptr)
  );

  // BYPASS DECISION
  // The install count and the selector start from any value, and installs carry a free
  // clean-fill bit, so the jobs cover passes that T2 marks bypassed or low priority.
  logic [1:0] t2_bypass;
  logic t3_bypass;
  logic t3_low_priority;

  cf_tagpipe_bypass #(
      .Cfg(Cfg)
  ) u_bypass (
      .clk_i             (clk_i),
      .rst_ni            (1'b1),
      .mode_i            (bypass_mode_i),
      .min_size_i        (bypass_min_size_i),
      .read_issue_valid_i(read_issue_valid_i),
      .read_issue_laddr_i(read_issue_laddr_i),
      .t2_move_i         (stage.t2_move),
      .t2_set_i          (op_t2.laddr[SetMsb:SetLsb]),
      .t2_install_i      (op_t2.kind == TpInstall),
      .t2_clean_fill_i   (op_t2.clean_fill),
      .t2_size_i         (op_t2.size),
      .t2_present_i      (look.present),
      .t2_match_found_i  (look.match_found),
      .t2_free_tag_i     (look.free_tag),
      .t2_at_quota_i     (look.at_quota),
      .t2_free_regions_i (t2_free_regions),
      .region_alloc_i    (region_alloc_i),
      .move_o            (),
      .need_free_o       (),
      .need_tag_o        (),
      .need_quota_o      (),
      .aware_o           (),
      .bypass_o          (),
      .low_priority_o    (),
      .bypass_of_o       (t2_bypass),
      .leader_normal_o   (),
      .leader_aware_o    (),
      .install_count_o   (),
      .t3_bypass_o       (t3_bypass),
      .t3_low_priority_o (t3_low_priority),
      .selector_o        (),
      .follower_aware_o  ()
  );

  cf_tagpipe_decide #(
      .Cfg           (Cfg),
      .op_t          (op_t),
      .lookup_t      (lookup_t),
      .tag_row_t     (tag_row_t),
      .stag_t        (stag_t),
      .install_done_t(install_done_t),
      .dcmd_t        (dcmd_t),
      .mshr_req_t    (mshr_req_t),
      .fwd_req_t     (fwd_req_t),
      .pf_trigger_t  (pf_trigger_t)
  ) u_decide (
      .clk_i               (clk_i),
      .rst_ni              (1'b1),
      .t2_move_i           (stage.t2_move),
      .t2_op_i             (op_t2),
      .t2_look_i           (look),
      .t2_tags_i           (tags_t2),
      .t2_lru_i            (lru_i),
      .mshr_lookup_hit_i   (mshr_lookup_hit_i),
      .mshr_lookup_idx_i   (mshr_lookup_idx_i),
      .t2_super_ways_i     (super_ways),
      .t2_dirty_victims_i  (dirty_victims),
      .t3_valid_i          (t3_q),
      .t3_op_i             (op),
      .leave_i             (leave_i),
      .committed_i         (committed_i),
      .t3_bypass_i         (t3_bypass),
      .t3_low_priority_i   (t3_low_priority),
      .own_i               (own),
      .group_i             (group),
      .victim_i            (victim),
      .scrub_owner_i       (scrub_owner),
      .placed_i            (placed),
      .alloc_i             (alloc),
      .victim_evict_i      (victim_evict),
      .place_o             (place),
      .block_o             (block),
      .alloc_regions_o     (alloc_regions),
      .restrict_o          (restrict_victims),
      .own_free_o          (own_free),
      .evict_group_o       (evict_group),
      .super_victim_o      (super_victim),
      .target_way_o        (target_way),
      .bptr_write_o        (bptr_write),
      .item_need_o         (),
      .item_cmd_o          (),
      .final_valid_o       (),
      .final_wbuf_o        (),
      .final_cmd_o         (),
      .new_tags_o          (new_tags),
      .new_lru_o           (),
      .bound_o             (),
      .tags_write_o        (tags_write),
      .lru_write_o         (lru_write),
      .rows_kept_o         (),
      .region_alloc_i      (region_alloc_i),
      .occupancy_o         (),
      .occupancy_held_o    (),
      .gained_o            (gained),
      .lost_o              (lost),
      .mshr_free_valid_i   (mshr_free_valid_i),
      .mshr_free_idx_i     (mshr_free_idx_i),
      .mshr_req_valid_o    (),
      .mshr_req_o          (),
      .wbuf_fwd_laddr_o    (),
      .wbuf_fwd_hit_i      (wbuf_fwd_hit_i),
      .wbuf_fwd_idx_i      (wbuf_fwd_idx_i),
      .fwd_req_valid_o     (),
      .fwd_req_o           (),
      .wbuf_line_busy_i    (wbuf_line_busy_i),
      .pf_trigger_valid_o  (),
      .pf_trigger_o        (),
      .pf_credit_return_o  (),
      .wr_ack_valid_o      (),
      .wr_ack_wslot_o      (),
      .credit_return_o     (),
      .maint_done_o        (),
      .install_done_valid_o(),
      .install_done_o      (),
      .events_o            ()
  );

  // ROW CHECKS
  // Per line of a row: the regions it owns a slot in, and whether it owns two slots of one
  // region. Counting through region masks keeps the adders small.
  localparam int unsigned SetLines = SuperTags * SuperLines;

  typedef struct packed {
    region_mask_t [SetLines-1:0] regions;
    logic [SetLines-1:0] doubled;
    logic stale;  // a slot points to a line that is not valid
  } census_t;

  function automatic census_t census(bptr_row_t row, tag_row_t tag_row);
    census_t result;
    logic [RegionSlots-1:0] mask;
    result = '0;
    for (int unsigned slot = 0; slot < SetSlots; slot++) begin
      if (row[slot].valid && !tag_row[row[slot].way].lines[row[slot].line].valid) begin
        result.stale = 1'b1;
      end
    end
    for (int unsigned line = 0; line < SetLines; line++) begin
      for (int unsigned region = 0; region < Regions; region++) begin
        for (int unsigned slot = 0; slot < RegionSlots; slot++) begin
          mask[slot] = row[region*RegionSlots+slot].valid &&
              {row[region*RegionSlots+slot].way, row[region*RegionSlots+slot].line} == 6'(line);
        end
        result.regions[line][region] = |mask;
        if ((mask & (mask - 1'b1)) != '0) result.doubled[line] = 1'b1;
      end
    end
    return result;
  endfunction

  // Every slot is free, owned by a valid line or stale, so owned plus free slots make 64
  // exactly when no slot is stale. The flag spares the solver two 64-input counts.
  function automatic logic slots_add_up(census_t rows);
    return !rows.stale;
  endfunction

  function automatic logic sizes_match(census_t rows, tag_row_t tag_row);
    logic ok;
    ok = 1'b1;
    for (int unsigned line = 0; line < SetLines; line++) begin
      if (tag_row[line/SuperLines].lines[line%SuperLines].valid &&
          (rows.doubled[line] || 32'(region_count(
              rows.regions[line]
          )) != 32'(tag_row[line/SuperLines].lines[line%SuperLines].size))) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // ONE LINE
  // The per-line rules (sizes, distinct regions, zero lines) of a single line, picked
  // freely at T2 and held into T3. A proof that holds for every pick holds for every line,
  // and it assumes the rules at T2 for the picked line alone, which is weaker than assuming
  // them for the whole set.
  typedef struct packed {
    region_mask_t regions;
    logic doubled;
  } line_census_t;

  function automatic line_census_t line_census(bptr_row_t row, set_line_t line);
    line_census_t result;
    logic [RegionSlots-1:0] mask;
    result = '0;
    for (int unsigned region = 0; region < Regions; region++) begin
      for (int unsigned slot = 0; slot < RegionSlots; slot++) begin
        mask[slot] = row[region*RegionSlots+slot].valid &&
            {row[region*RegionSlots+slot].way, row[region*RegionSlots+slot].line} == line;
      end
      result.regions[region] = |mask;
      if ((mask & (mask - 1'b1)) != '0) result.doubled = 1'b1;
    end
    return result;
  endfunction

  function automatic logic line_size_ok(line_census_t owned, line_state_t state);
    return !state.valid || (!owned.doubled && region_count(owned.regions) == count_t'(state.size));
  endfunction

  function automatic logic regions_distinct(census_t rows);
    return rows.doubled == '0;
  endfunction

  function automatic logic zero_lines_empty(census_t rows, tag_row_t tag_row);
    logic ok;
    ok = 1'b1;
    for (int unsigned line = 0; line < SetLines; line++) begin
      if (tag_row[line/SuperLines].lines[line%SuperLines].valid &&
          tag_row[line/SuperLines].lines[line%SuperLines].size == '0 &&
          rows.regions[line] != '0) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic tag_valid(stag_t stag);
    logic valid;
    valid = 1'b0;
    for (int unsigned line = 0; line < SuperLines; line++) valid |= stag.lines[line].valid;
    return valid;
  endfunction

  // No two super-tags of the set with a valid line hold the same tag.
  function automatic logic tags_unique(tag_row_t tag_row);
    logic ok;
    ok = 1'b1;
    for (int unsigned first = 0; first < SuperTags; first++) begin
      for (int unsigned second = first + 1; second < SuperTags; second++) begin
        if (tag_valid(
                tag_row[first]
            ) && tag_valid(
                tag_row[second]
            ) && tag_row[first].tag == tag_row[second].tag) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  function automatic logic sizes_legal(tag_row_t tag_row);
    logic ok;
    ok = 1'b1;
    for (int unsigned way = 0; way < SuperTags; way++) begin
      for (int unsigned line = 0; line < SuperLines; line++) begin
        if (tag_row[way].lines[line].valid && tag_row[way].lines[line].size > size_t'(RawSize)) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  function automatic logic none_in(bptr_row_t row, region_mask_t regions);
    logic ok;
    ok = 1'b1;
    for (int unsigned slot = 0; slot < SetSlots; slot++) begin
      if (row[slot].valid && regions[slot/RegionSlots]) ok = 1'b0;
    end
    return ok;
  endfunction

  // ASSUMPTIONS
  // The set read at T2 is consistent and holds nothing in a region that is off. The
  // allocatable regions exclude those that are off and those requested off. A job may leave
  // out census rules (bit 0 no stale slot, bit 1 sizes, bit 2 distinct regions) that its
  // property does not need, which only widens the states checked.
  bptr_row_t row_t3_q;
  census_t census_t3;
  line_census_t pick_census_t2;
  line_state_t pick_state_t2;

  assign census_t3 = census(u_bptr.row, tags_t2);
  assign pick_census_t2 = line_census(u_bptr.row, line_pick_i);
  assign pick_state_t2 = tags_t2[line_pick_i[LineIndexWidth+:WayWidth]]
      .lines[line_pick_i[LineIndexWidth-1:0]];

  always_ff @(posedge clk_i) begin
    if (!t3_q) row_t3_q <= u_bptr.row;
  end

  always_comb begin
    if (!t3_q) begin
      if (Census[0]) assume (slots_add_up(census_t3));
      if (Census[1] && !OneLine) assume (sizes_match(census_t3, tags_t2));
      if (Census[1] && OneLine) assume (line_size_ok(pick_census_t2, pick_state_t2));
      if (Census[2] && !OneLine) assume (regions_distinct(census_t3));
      if (Census[2] && OneLine) assume (!pick_census_t2.doubled);
    end
    if (!t3_q) begin
      assume (tags_unique(tags_t2));
      assume (sizes_legal(tags_t2));
      assume (none_in(u_bptr.row, regions_off_i));
    end
    assume ((alloc_regions & (t3_q ? regions_off : regions_off_i)) == '0);
    assume (region_alloc_i[0]);
    assume (op_t2.kind inside {TpRead, TpWrite, TpInstall, TpClean, TpInvalidate,
                               TpCleanInvalidate, TpEvictRegions, TpScrub, TpEccInvalidate,
                               TpPrefetch});
    assume (op_t2.size <= size_t'(RawSize));
    assume (!op_t2.walk || op_t2.kind inside {TpClean, TpInvalidate, TpCleanInvalidate,
                                              TpEvictRegions});
    assume (op_t2.walk || op_t2.kind != TpEvictRegions);
    assume (Kinds[op_t2.kind]);
    if (t3_q && Role == 1) assume (line_pick == {target_way, op.laddr[LineIndexWidth-1:0]});
    if (t3_q && Role == 2) assume (line_pick != {target_way, op.laddr[LineIndexWidth-1:0]});
  end

  // NEW ROWS
  // A pass writes only the arrays whose enable it raises, so the rows after it are those.
  bptr_row_t bptr_after;
  tag_row_t tags_after;
  logic written;
  logic moved_only_evicted;
  logic placed_in_allowed;

  assign written = t3_q && leave_i;
  assign bptr_after = bptr_write ? new_bptr : row_t3_q;
  assign tags_after = tags_write ? new_tags : tags;

  census_t census_after;

  assign census_after = census(bptr_after, tags_after);

  // A slot of another line keeps its owner or is freed with that whole line.
  always_comb begin
    moved_only_evicted = 1'b1;
    placed_in_allowed  = 1'b1;
    for (int unsigned slot = 0; slot < SetSlots; slot++) begin
      if (bptr_after[slot] != row_t3_q[slot]) begin
        if (bptr_after[slot].valid) begin
          if (bptr_after[slot].way != target_way ||
              bptr_after[slot].line != op.laddr[LineIndexWidth-1:0] || !placed) begin
            moved_only_evicted = 1'b0;
          end
          if (!alloc_regions[slot/RegionSlots]) placed_in_allowed = 1'b0;
        end
        if (row_t3_q[slot].valid &&
            !(op.kind == TpInstall && row_t3_q[slot].way == target_way &&
              row_t3_q[slot].line == op.laddr[LineIndexWidth-1:0]) &&
            tags_after[row_t3_q[slot].way].lines[row_t3_q[slot].line].valid) begin
          moved_only_evicted = 1'b0;
        end
      end
    end
  end

  // Free regions that can take the line once its own old slots are given back.
  region_mask_t free_regions;
  logic enough_free;

  always_comb begin
    for (int unsigned region = 0; region < Regions; region++) begin
      free_regions[region] = 1'b0;
      for (int unsigned slot = 0; slot < RegionSlots; slot++) begin
        if (!row_t3_q[region*RegionSlots+slot].valid) free_regions[region] = 1'b1;
      end
      if (own_free && own.regions[region]) free_regions[region] = 1'b1;
    end
    enough_free = 32'(region_count(free_regions & alloc_regions)) >= 32'(op.size);
  end

  line_census_t pick_census_after;
  line_state_t pick_state_after;
  logic sizes_after;
  logic distinct_after;
  logic zero_after;

  assign pick_census_after = line_census(bptr_after, line_pick);
  assign pick_state_after = tags_after[line_pick[LineIndexWidth+:WayWidth]]
      .lines[line_pick[LineIndexWidth-1:0]];

  always_comb begin
    if (OneLine) begin
      sizes_after = line_size_ok(pick_census_after, pick_state_after);
      distinct_after = !pick_census_after.doubled;
      zero_after = !pick_state_after.valid || pick_state_after.size != '0 ||
          pick_census_after.regions == '0;
    end else begin
      sizes_after = sizes_match(census_after, tags_after);
      distinct_after = regions_distinct(census_after);
      zero_after = zero_lines_empty(census_after, tags_after);
    end
  end

  // LEMMA
  // ownership_move proves no_move_a from a wider set of states than any job here starts
  // from, so a job may take it as given. It proves nothing alone once it does.
  always_comb begin
    if (AssumeNoMove && written) assume (moved_only_evicted);
  end

  // PROPERTIES
  // Each job asserts one of them, so that every solver run carries a single goal.
  always_comb begin
    if (written) begin
      if (Check inside {0, 1}) slots_add_up_a : assert (slots_add_up(census_after));
      if (Check inside {0, 2}) line_size_a : assert (sizes_after);
      if (Check inside {0, 3}) distinct_regions_a : assert (distinct_after);
      if (Check inside {0, 4}) zero_line_empty_a : assert (zero_after);
      if (Check inside {0, 5}) tags_unique_a : assert (tags_unique(tags_after));
      if (Check inside {0, 6})
        powered_regions_a : assert (none_in(bptr_after, regions_off) && placed_in_allowed);
      if (Check inside {0, 7}) no_move_a : assert (moved_only_evicted);
    end
    if (Check inside {0, 8} && t3_q && place && !block && !restrict_victims && enough_free) begin
      free_slots_found_a : assert (placed && victim_evict == '0);
    end
    if (Check inside {0, 9} && t3_q && op.kind == TpInstall && t3_bypass) begin
      bypass_silent_a : assert (!tags_write && !bptr_write && !lru_write);
    end
  end

endmodule
