// Testbench of cf_bptr passes, one at a time, against a reference allocator.
module tb_cf_bptr;
  import cf_pkg::*;
  import cf_tagpipe_pkg::*;

  localparam cf_cfg_t Cfg = CfTestCfg;
  localparam int unsigned SetWidth = set_width(Cfg);
  localparam int unsigned RandomPasses = 6000;
  localparam int unsigned RandomSets = 3;
  localparam int unsigned DirectedSet = 8;  // and the three sets above
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned WatchdogCycles = 200000;

  typedef logic [SuperTags-1:0][SuperLines-1:0] line_mask_t;
  typedef part_t [SuperTags-1:0][SuperLines-1:0] part_map_t;

  // Context of one pass at T2 and T3. The group is the super-tag of the line, which the allocator
  // takes as the owner of the slots that it frees. A refused install and a maintenance walk name
  // another super-tag.
  typedef struct {
    int unsigned set;
    way_t way;
    line_idx_t line;
    logic hit;
    way_t group_way;
    cold_group_t cold_group;
    slot_t scrub_slot;
    line_mask_t line_valid;
    line_mask_t line_dirty;
    part_map_t line_part;
    part_t part;  // partition charged for the line
    logic place;
    size_t size;
    region_mask_t region_alloc;
    logic at_quota;
    logic super_block;  // the lines of the group super-tag are the super-block victim
    logic refused;  // a super-block victim is needed and none may be taken (block_i)
    logic [SuperLines-1:0] super_victim;
    logic [SuperLines-1:0] evict;  // group lines that a maintenance pass removes
    logic keep;  // rewrite in place, which commits the row without allocating
  } pass_t;

  // Outcome of one pass as the reference sees it.
  typedef struct {
    location_t    own;
    location_t    group[SuperLines];
    victim_t      victim[Regions];
    bptr_t        scrub_owner[Regions];
    logic         placed;
    location_t    alloc;
    region_mask_t victim_evict;
    bptr_row_t    new_row;
    logic         written;               // the row changes, so the pass writes it
    region_mask_t dirty_victims[2];      // without and at quota
  } result_t;

  logic clk;
  logic rst_n;
  int unsigned errors;
  int unsigned seed;
  int unsigned passes;
  int unsigned victim_passes;  // placements that evicted at least one victim
  int unsigned multi_victim_passes;  // placements that evicted three or more
  int unsigned quota_victim_passes;  // placements at quota that evicted a line
  int unsigned unplaced_passes;  // placements that the reference refuses
  int unsigned held_passes;  // passes taken out of a holding entry
  int unsigned block_passes;  // placements that took a super-block victim
  int unsigned refused_passes;  // placements refused with block_i
  int unsigned dropped_passes;  // present lines not placed, whose old slots are cleared
  int unsigned evict_passes;  // maintenance passes that removed group lines
  int unsigned rewrite_passes;  // lines rewritten in place
  int unsigned dirty_victim_passes;  // passes with two or more dirty victim lines
  int unsigned shared_dirty_passes;  // a dirty line is the victim of two regions
  int dirty_seed;  // dirty bits have their own generator, so the passes drawn stay the same

  bptr_row_t rows[int unsigned];
  line_mask_t zero_lines[int unsigned];
  part_map_t parts[int unsigned];

  // DUT PORTS
  logic read;
  logic [SetWidth-1:0] read_set;
  stage_ctrl_t stage;
  logic clear;
  logic [SetWidth-1:0] clear_set;
  logic commit;
  logic write;
  logic [SetWidth-1:0] commit_set;
  line_idx_t line;
  logic [SuperTags-1:0] tag_hit;
  way_t group_way;
  line_mask_t line_valid;
  line_mask_t line_dirty;
  part_map_t line_part;
  logic at_quota;
  part_t charge_part;
  cold_group_t cold_group;
  slot_t scrub_slot;
  location_t own;
  location_t [SuperLines-1:0] group;
  victim_t [Regions-1:0] victim;
  bptr_t [Regions-1:0] scrub_owner;
  region_mask_t [1:0] dirty_victims;
  region_mask_t [1:0] dirty_victims_t3;  // taken as the pass moves into T3
  logic place;
  logic block;
  size_t size;
  region_mask_t region_alloc;
  logic restrict_alloc;
  logic own_free;
  logic [SuperLines-1:0] evict_group;
  logic [SuperLines-1:0] super_victim;
  way_t owner_way;
  line_idx_t owner_line;
  logic placed;
  location_t alloc;
  region_mask_t victim_evict;
  bptr_row_t new_row;

  cf_bptr #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .read_i         (read),
      .read_set_i     (read_set),
      .stage_i        (stage),
      .clear_i        (clear),
      .clear_set_i    (clear_set),
      .commit_i       (commit),
      .write_i        (write),
      .commit_set_i   (commit_set),
      .line_i         (line),
      .tag_hit_i      (tag_hit),
      .group_way_i    (group_way),
      .line_valid_i   (line_valid),
      .line_dirty_i   (line_dirty),
      .line_part_i    (line_part),
      .at_quota_i     (at_quota),
      .charge_part_i  (charge_part),
      .cold_group_i   (cold_group),
      .scrub_slot_i   (scrub_slot),
      .dirty_victims_o(dirty_victims),
      .own_o          (own),
      .group_o        (group),
      .victim_o       (victim),
      .scrub_owner_o  (scrub_owner),
      .place_i        (place),
      .block_i        (block),
      .size_i         (size),
      .region_alloc_i (region_alloc),
      .restrict_i     (restrict_alloc),
      .own_free_i     (own_free),
      .evict_group_i  (evict_group),
      .super_victim_i (super_victim),
      .owner_way_i    (owner_way),
      .owner_line_i   (owner_line),
      .placed_o       (placed),
      .alloc_o        (alloc),
      .victim_evict_o (victim_evict),
      .new_row_o      (new_row)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    if (stage.t2_move) begin
      dirty_victims_t3 <= dirty_victims;
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // REFERENCE ALLOCATOR
  function automatic int unsigned slot_index(int unsigned region, int unsigned slot);
    return region * RegionSlots + slot;
  endfunction

  function automatic location_t location_in(bptr_row_t row, way_t way, line_idx_t line_index);
    location_t place_found;
    place_found = '0;
    for (int unsigned region = 0; region < Regions; region++) begin
      for (int unsigned slot = 0; slot < RegionSlots; slot++) begin
        bptr_t entry;
        entry = row[slot_index(region, slot)];
        if (entry.valid && entry.way == way && entry.line == line_index) begin
          place_found.regions[region] = 1'b1;
          place_found.slots[region]   = slot_t'(slot);
        end
      end
    end
    return place_found;
  endfunction

  function automatic int unsigned count_regions(region_mask_t mask);
    int unsigned count;
    count = 0;
    for (int unsigned region = 0; region < Regions; region++) begin
      count += int'(mask[region]);
    end
    return count;
  endfunction

  // The victim of a region is the lowest slot owned by a cold-group line, or else the lowest
  // slot, among valid lines other than the line being placed. At quota only lines of the
  // charged partition qualify.
  function automatic logic may_evict(pass_t pass, bptr_t entry);
    if (!entry.valid || (entry.way == pass.way && entry.line == pass.line)) begin
      return 1'b0;
    end
    if (!pass.line_valid[entry.way][entry.line]) begin
      return 1'b0;
    end
    return !pass.at_quota || pass.line_part[entry.way][entry.line] == pass.part;
  endfunction

  function automatic victim_t region_victim(bptr_row_t row, pass_t pass, int unsigned region);
    victim_t chosen;
    int found_cold;
    int found_any;
    found_cold = -1;
    found_any  = -1;
    for (int slot = RegionSlots - 1; slot >= 0; slot--) begin
      bptr_t entry;
      entry = row[slot_index(region, slot)];
      if (may_evict(pass, entry)) begin
        found_any = slot;
        if (entry.way / 4 == pass.cold_group) begin
          found_cold = slot;
        end
      end
    end
    chosen = '0;
    if (found_cold >= 0 || found_any >= 0) begin
      bptr_t entry;
      entry = row[slot_index(region, found_cold>=0?found_cold : found_any)];
      chosen.valid = 1'b1;
      chosen.way = entry.way;
      chosen.line = entry.line;
      chosen.place = location_in(row, entry.way, entry.line);
    end
    return chosen;
  endfunction

  // Regions whose victim line is dirty, for one outcome of the quota check. A line that is the
  // victim of two regions counts in both.
  function automatic region_mask_t dirty_victim_regions(bptr_row_t row, pass_t pass, logic quota);
    region_mask_t regions;
    pass.at_quota = quota;
    regions = '0;
    for (int unsigned region = 0; region < Regions; region++) begin
      victim_t chosen;
      chosen = region_victim(row, pass, region);
      regions[region] = chosen.valid && pass.line_dirty[chosen.way][chosen.line];
    end
    return regions;
  endfunction

  function automatic logic shared_dirty_victim(bptr_row_t row, pass_t pass);
    line_mask_t seen;
    seen = '0;
    for (int unsigned region = 0; region < Regions; region++) begin
      victim_t chosen;
      chosen = region_victim(row, pass, region);
      if (chosen.valid && pass.line_dirty[chosen.way][chosen.line]) begin
        if (seen[chosen.way][chosen.line]) begin
          return 1'b1;
        end
        seen[chosen.way][chosen.line] = 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bptr_row_t drop_line(bptr_row_t row, way_t way, line_idx_t line_index);
    for (int unsigned slot = 0; slot < SetSlots; slot++) begin
      if (row[slot].valid && row[slot].way == way && row[slot].line == line_index) begin
        row[slot] = '0;
      end
    end
    return row;
  endfunction

  function automatic result_t reference(bptr_row_t row, pass_t pass);
    result_t result;
    bptr_row_t free_row;
    logic [SetSlots-1:0] usable;
    region_mask_t with_free;
    region_mask_t evict_regions;
    int unsigned missing;

    // T2 VIEW
    result.own = pass.hit ? location_in(row, pass.way, pass.line) : '0;
    for (int unsigned member = 0; member < SuperLines; member++) begin
      result.group[member] = location_in(row, pass.group_way, line_idx_t'(member));
    end
    for (int unsigned region = 0; region < Regions; region++) begin
      result.victim[region] = region_victim(row, pass, region);
      result.scrub_owner[region] = row[slot_index(region, pass.scrub_slot)];
    end
    for (int unsigned quota = 0; quota < 2; quota++) begin
      result.dirty_victims[quota] = dirty_victim_regions(row, pass, quota);
    end

    // MAINTENANCE
    result.placed = 1'b0;
    result.alloc = '0;
    result.victim_evict = '0;
    result.new_row = row;
    result.written = 1'b0;
    if (!pass.place) begin
      for (int unsigned member = 0; member < SuperLines; member++) begin
        if (pass.evict[member]) begin
          result.new_row = drop_line(result.new_row, pass.group_way, line_idx_t'(member));
          result.written = 1'b1;
        end
      end
      return result;
    end

    // OWN SLOTS
    // A present line that is not placed loses its old copy in the same pass.
    free_row = pass.hit ? drop_line(row, pass.way, pass.line) : row;
    result.new_row = free_row;
    result.written = pass.hit;
    if (pass.refused) begin
      return result;
    end
    if (pass.super_block) begin
      for (int unsigned member = 0; member < SuperLines; member++) begin
        if (pass.super_victim[member]) begin
          free_row = drop_line(free_row, pass.group_way, line_idx_t'(member));
        end
      end
    end
    if (count_regions(pass.region_alloc) < pass.size) begin
      return result;
    end

    // At quota only the line's own slots and those of its victims may be taken.
    for (int unsigned slot = 0; slot < SetSlots; slot++) begin
      usable[slot] = !pass.at_quota || (row[slot].valid && !free_row[slot].valid);
    end

    // VICTIMS FOR REGIONS WITHOUT A FREE SLOT
    with_free = '0;
    for (int unsigned region = 0; region < Regions; region++) begin
      for (int unsigned slot = 0; slot < RegionSlots; slot++) begin
        if (pass.region_alloc[region] && !free_row[slot_index(
                region, slot
            )].valid && usable[slot_index(
                region, slot
            )]) begin
          with_free[region] = 1'b1;
        end
      end
    end
    missing = count_regions(with_free) >= pass.size ? 0 : pass.size - count_regions(with_free);
    evict_regions = '0;
    for (int unsigned region = 0; region < Regions && missing != 0; region++) begin
      if (pass.region_alloc[region] && !with_free[region]) begin
        if (!result.victim[region].valid) begin
          return result;
        end
        evict_regions[region] = 1'b1;
        missing--;
      end
    end
    for (int unsigned region = 0; region < Regions; region++) begin
      if (evict_regions[region]) begin
        for (int unsigned slot = 0; slot < SetSlots; slot++) begin
          if (row[slot].valid && row[slot].way == result.victim[region].way &&
              row[slot].line == result.victim[region].line) begin
            usable[slot] = 1'b1;
          end
        end
        free_row = drop_line(free_row, result.victim[region].way, result.victim[region].line);
      end
    end

    // LOWEST FREE SLOT IN EACH OF THE LOWEST REGIONS
    result.new_row = free_row;
    for (int unsigned region = 0, taken = 0; region < Regions && taken < pass.size; region++) begin
      if (pass.region_alloc[region]) begin
        for (int unsigned slot = 0; slot < RegionSlots; slot++) begin
          if (!result.alloc.regions[region] && !free_row[slot_index(
                  region, slot
              )].valid && usable[slot_index(
                  region, slot
              )]) begin
            result.alloc.regions[region] = 1'b1;
            result.alloc.slots[region] = slot_t'(slot);
            result.new_row[slot_index(region, slot)] = '{valid: 1'b1, way: pass.way,
                                                         line: pass.line};
            taken++;
          end
        end
      end
    end
    result.placed = 1'b1;
    result.victim_evict = evict_regions;
    result.written = 1'b1;
    return result;
  endfunction

  // CHECKS
  // Slot fields of regions that a location does not hold are left open.
  function automatic location_t held(location_t place_seen);
    for (int unsigned region = 0; region < Regions; region++) begin
      if (!place_seen.regions[region]) begin
        place_seen.slots[region] = '0;
      end
    end
    return place_seen;
  endfunction

  task automatic check(string what, logic [511:0] seen, logic [511:0] expected);
    if (seen !== expected) begin
      errors++;
      if (errors <= MaxErrors) begin
        $error("pass %0d: %s is %0h, expected %0h", passes, what, seen, expected);
      end
    end
  endtask

  // A line that is the victim of two regions may be named by either or both of them.
  function automatic line_mask_t evicted_lines(region_mask_t regions,
                                               victim_t [Regions-1:0] chosen);
    line_mask_t lines;
    lines = '0;
    for (int unsigned region = 0; region < Regions; region++) begin
      if (regions[region]) begin
        lines[chosen[region].way][chosen[region].line] = 1'b1;
      end
    end
    return lines;
  endfunction

  task automatic describe(pass_t pass, bptr_row_t row);
    string text;
    $display("  set %0d line %0d.%0d hit %b size %0d regions %b cold group %0d place %b quota %b",
             pass.set, pass.way, pass.line, pass.hit, pass.size, pass.region_alloc,
             pass.cold_group, pass.place, pass.at_quota);
    for (int unsigned region = 0; region < Regions; region++) begin
      text = "";
      for (int unsigned slot = 0; slot < RegionSlots; slot++) begin
        bptr_t entry;
        entry = row[slot_index(region, slot)];
        text  = {text, entry.valid ? $sformatf(" %2d.%0d", entry.way, entry.line) : "   --"};
      end
      $display("  region %0d:%s", region, text);
    end
  endtask

  task automatic compare(pass_t pass, bptr_row_t row, result_t expected);
    int unsigned errors_before;
    errors_before = errors;
    if (pass.hit) begin
      check("own_o", 512'(held(own)), 512'(expected.own));
    end
    for (int unsigned member = 0; member < SuperLines; member++) begin
      check($sformatf("group_o[%0d]", member), 512'(held(group[member])),
            512'(expected.group[member]));
    end
    for (int unsigned region = 0; region < Regions; region++) begin
      check($sformatf("victim_o[%0d].valid", region), 512'(victim[region].valid),
            512'(expected.victim[region].valid));
      if (expected.victim[region].valid) begin
        check($sformatf("victim_o[%0d] line", region), 512'({victim[region].way, victim[region].line
              }), 512'({expected.victim[region].way, expected.victim[region].line}));
        check($sformatf("victim_o[%0d] place", region), 512'(held(victim[region].place)),
              512'(expected.victim[region].place));
      end
    end
    for (int unsigned region = 0; region < Regions; region++) begin
      check($sformatf("scrub_owner_o[%0d].valid", region), 512'(scrub_owner[region].valid),
            512'(expected.scrub_owner[region].valid));
      if (expected.scrub_owner[region].valid) begin
        check($sformatf("scrub_owner_o[%0d] line", region), 512'({
              scrub_owner[region].way, scrub_owner[region].line}), 512'({
              expected.scrub_owner[region].way, expected.scrub_owner[region].line}));
      end
    end
    for (int unsigned quota = 0; quota < 2; quota++) begin
      check($sformatf("dirty_victims_o[%0d]", quota), 512'(dirty_victims_t3[quota]),
            512'(expected.dirty_victims[quota]));
    end
    if ($countones(expected.dirty_victims[pass.at_quota]) >= 2) begin
      dirty_victim_passes++;
    end
    if (shared_dirty_victim(row, pass)) begin
      shared_dirty_passes++;
    end
    check("placed_o", 512'(placed), 512'(expected.placed));
    if (expected.placed) begin
      check("alloc_o", 512'(held(alloc)), 512'(expected.alloc));
      check("lines named by victim_evict_o", 512'(evicted_lines(victim_evict, victim)),
            512'(evicted_lines(expected.victim_evict, victim)));
    end else begin
      check("victim_evict_o", 512'(victim_evict), '0);
    end
    if (expected.written) begin
      for (int unsigned slot = 0; slot < SetSlots; slot++) begin
        check($sformatf("new_row_o[%0d]", slot), 512'(new_row[slot]), 512'(expected.new_row[slot]));
      end
    end
    if (errors != errors_before && errors_before < MaxErrors) begin
      describe(pass, row);
    end
  endtask

  // MODEL STATE
  function automatic bptr_row_t row_of(int unsigned set);
    return rows.exists(set) ? rows[set] : '0;
  endfunction

  function automatic line_mask_t zero_lines_of(int unsigned set);
    return zero_lines.exists(set) ? zero_lines[set] : '0;
  endfunction

  function automatic part_map_t parts_of(int unsigned set);
    return parts.exists(set) ? parts[set] : '0;
  endfunction

  // A line is valid in the tags when it owns a slot or is a zero line.
  function automatic line_mask_t valid_lines(int unsigned set);
    bptr_row_t  row;
    line_mask_t lines;
    row   = row_of(set);
    lines = zero_lines_of(set);
    for (int unsigned slot = 0; slot < SetSlots; slot++) begin
      if (row[slot].valid) begin
        lines[row[slot].way][row[slot].line] = 1'b1;
      end
    end
    return lines;
  endfunction

  // The own line of a pass takes its tag state from the pass, so the other lines are filled in
  // from the model.
  function automatic pass_t with_line_state(pass_t pass);
    pass.line_valid = valid_lines(pass.set);
    pass.line_valid[pass.way][pass.line] = pass.hit;
    pass.line_dirty = line_mask_t'({$random(dirty_seed), $random(dirty_seed)}) & pass.line_valid;
    pass.line_part = parts_of(pass.set);
    if (pass.hit) begin
      pass.part = pass.line_part[pass.way][pass.line];
    end
    return pass;
  endfunction

  task automatic apply(pass_t pass, result_t expected);
    line_mask_t lines;
    part_map_t  owners;
    if (pass.place && !expected.placed) begin
      unplaced_passes++;
    end
    if (pass.refused) begin
      refused_passes++;
    end
    if (pass.place && !expected.placed && pass.hit) begin
      lines = zero_lines_of(pass.set);
      lines[pass.way][pass.line] = 1'b0;
      zero_lines[pass.set] = lines;
      rows[pass.set] = expected.new_row;
      dropped_passes++;
    end
    if (!pass.place && pass.evict != '0) begin
      lines = zero_lines_of(pass.set);
      lines[pass.group_way] = lines[pass.group_way] & ~pass.evict;
      zero_lines[pass.set] = lines;
      rows[pass.set] = expected.new_row;
      evict_passes++;
    end
    if (pass.keep) begin
      rewrite_passes++;
    end
    if (pass.place && expected.placed) begin
      lines  = zero_lines_of(pass.set);
      owners = parts_of(pass.set);
      if (pass.super_block) begin
        lines[pass.group_way] = lines[pass.group_way] & ~pass.super_victim;
        block_passes++;
      end
      lines[pass.way][pass.line] = pass.size == 0;
      owners[pass.way][pass.line] = pass.part;
      zero_lines[pass.set] = lines;
      parts[pass.set] = owners;
      rows[pass.set] = expected.new_row;
      if (pass.at_quota && expected.victim_evict != '0) begin
        quota_victim_passes++;
      end
      if (expected.victim_evict != '0) begin
        victim_passes++;
      end
      if (count_regions(expected.victim_evict) >= 3) begin
        multi_victim_passes++;
      end
    end
    passes++;
  endtask

  // PASS PORTS
  task automatic drive_t2(pass_t pass);
    line = pass.line;
    tag_hit = pass.hit ? SuperTags'(1) << pass.way : '0;
    group_way = pass.group_way;
    line_valid = pass.line_valid;
    line_dirty = pass.line_dirty;
    line_part = pass.line_part;
    at_quota = pass.at_quota;
    charge_part = pass.part;
    cold_group = pass.cold_group;
    scrub_slot = pass.scrub_slot;
  endtask

  // A pass commits when its row changes or its line is rewritten in place, since a commit tells
  // the array that the pass wrote its set.
  task automatic drive_t3(pass_t pass, bptr_row_t row, result_t expected);
    place = pass.place;
    size = pass.size;
    region_alloc = pass.region_alloc;
    block = pass.refused;
    own_free = pass.place && pass.hit;
    restrict_alloc = pass.at_quota;
    super_victim = pass.super_victim;
    evict_group = pass.evict;
    owner_way = pass.way;
    owner_line = pass.line;
    #1;
    compare(pass, row, expected);
    commit = expected.written || pass.keep;
    write = expected.written;
    commit_set = SetWidth'(pass.set);
  endtask

  function automatic stage_ctrl_t stage_of(logic move, logic load, logic held, logic shift,
                                           logic [HoldDepth-1:0] hold);
    stage_ctrl_t control;
    control.t2_move = move;
    control.t2_load = load;
    control.from_hold = held;
    control.hold_shift = shift;
    control.hold_load = hold;
    return control;
  endfunction

  // LOCKSTEP PASS
  // The pass is read at T0, loaded into T2 after T1 and moved into T3 one cycle later. The next
  // pass starts after its commit.
  task automatic run_pass(pass_t pass);
    bptr_row_t row;
    result_t   expected;
    row = row_of(pass.set);
    expected = reference(row, pass);

    @(negedge clk);
    read = 1'b1;
    read_set = SetWidth'(pass.set);
    stage = '0;
    drive_t2(pass);
    @(negedge clk);
    read  = 1'b0;
    stage = stage_of(1'b0, 1'b1, 1'b0, 1'b0, '0);
    @(negedge clk);
    stage = stage_of(1'b1, 1'b0, 1'b0, 1'b0, '0);

    // T3
    @(negedge clk);
    stage = '0;
    drive_t3(pass, row, expected);
    @(negedge clk);
    {commit, write, place, block, own_free, restrict_alloc, super_victim, evict_group} = '0;
    apply(pass, expected);
  endtask

  // HELD PASS
  // The second pass leaves T1 while the first stays in T2, so it parks in holding entry 0. With
  // linger 0 it enters T2 as the first moves on and stays there until the first has left T3,
  // as the interlock keeps it for a pass of the same set. Otherwise it stays in the holding
  // entry for linger cycles after the first has left T3. Both orders must see the rows that the
  // first pass wrote.
  task automatic run_held_pair(pass_t first, int unsigned second_set, int unsigned linger);
    bptr_row_t first_row;
    bptr_row_t second_row;
    result_t   first_expected;
    result_t   second_expected;
    pass_t     second;
    first_row = row_of(first.set);
    first_expected = reference(first_row, first);
    apply(first, first_expected);
    second = random_pass_in(second_set);
    second_row = row_of(second.set);
    second_expected = reference(second_row, second);
    apply(second, second_expected);
    held_passes++;

    @(negedge clk);
    read = 1'b1;
    read_set = SetWidth'(first.set);
    stage = '0;
    drive_t2(first);
    @(negedge clk);
    read_set = SetWidth'(second.set);
    stage = stage_of(1'b0, 1'b1, 1'b0, 1'b0, '0);
    @(negedge clk);
    read  = 1'b0;
    stage = stage_of(1'b0, 1'b0, 1'b0, 1'b0, 2'b01);
    @(negedge clk);
    stage = stage_of(1'b1, linger == 0, linger == 0, linger == 0, '0);

    // FIRST AT T3
    @(negedge clk);
    stage = '0;
    if (linger == 0) begin
      drive_t2(second);
    end
    drive_t3(first, first_row, first_expected);
    @(negedge clk);
    {commit, write, place, block, own_free, restrict_alloc, super_victim, evict_group} = '0;
    if (linger != 0) begin
      repeat (linger - 1) @(negedge clk);
      stage = stage_of(1'b0, 1'b1, 1'b1, 1'b1, '0);
      drive_t2(second);
      @(negedge clk);
    end
    stage = stage_of(1'b1, 1'b0, 1'b0, 1'b0, '0);

    // SECOND AT T3
    @(negedge clk);
    stage = '0;
    drive_t3(second, second_row, second_expected);
    @(negedge clk);
    {commit, write, place, block, own_free, restrict_alloc, super_victim, evict_group} = '0;
  endtask

  // Three passes fill T2 and both holding entries. The queue shifts as each held pass enters
  // T2, and every pass stays one cycle in T2 behind the pass ahead of it, as for a set match.
  task automatic run_held_triple(int unsigned first_set, int unsigned second_set,
                                 int unsigned third_set);
    pass_t       pass    [3];
    bptr_row_t   row     [3];
    result_t     expected[3];
    int unsigned sets    [3];
    sets = '{first_set, second_set, third_set};
    for (int index = 0; index < 3; index++) begin
      pass[index] = random_pass_in(sets[index]);
      row[index] = row_of(sets[index]);
      expected[index] = reference(row[index], pass[index]);
      apply(pass[index], expected[index]);
    end
    held_passes += 2;

    @(negedge clk);
    read = 1'b1;
    read_set = SetWidth'(sets[0]);
    stage = '0;
    drive_t2(pass[0]);
    @(negedge clk);
    read_set = SetWidth'(sets[1]);
    stage = stage_of(1'b0, 1'b1, 1'b0, 1'b0, '0);
    @(negedge clk);
    read_set = SetWidth'(sets[2]);
    stage = stage_of(1'b0, 1'b0, 1'b0, 1'b0, 2'b01);
    @(negedge clk);
    read  = 1'b0;
    stage = stage_of(1'b0, 1'b0, 1'b0, 1'b0, 2'b10);
    @(negedge clk);
    stage = stage_of(1'b1, 1'b1, 1'b1, 1'b1, '0);

    // FIRST AT T3
    @(negedge clk);
    stage = '0;
    drive_t2(pass[1]);
    drive_t3(pass[0], row[0], expected[0]);
    @(negedge clk);
    {commit, write, place, block, own_free, restrict_alloc, super_victim, evict_group} = '0;
    stage = stage_of(1'b1, 1'b1, 1'b1, 1'b1, '0);

    // SECOND AT T3
    @(negedge clk);
    stage = '0;
    drive_t2(pass[2]);
    drive_t3(pass[1], row[1], expected[1]);
    @(negedge clk);
    {commit, write, place, block, own_free, restrict_alloc, super_victim, evict_group} = '0;
    stage = stage_of(1'b1, 1'b0, 1'b0, 1'b0, '0);

    // THIRD AT T3
    @(negedge clk);
    stage = '0;
    drive_t3(pass[2], row[2], expected[2]);
    @(negedge clk);
    {commit, write, place, block, own_free, restrict_alloc, super_victim, evict_group} = '0;
  endtask

  function automatic pass_t place_pass(int unsigned set, way_t way, line_idx_t line_index,
                                       size_t line_size);
    pass_t pass;
    line_mask_t lines;
    lines = valid_lines(set);
    pass.set = set;
    pass.way = way;
    pass.line = line_index;
    pass.hit = lines[way][line_index] || line_size == 0;
    pass.group_way = way;
    pass.cold_group = cold_group_t'(way / 4 + 1);
    pass.scrub_slot = '0;
    pass.part = '0;
    pass.place = 1'b1;
    pass.size = line_size;
    pass.region_alloc = '1;
    pass.at_quota = 1'b0;
    pass.super_block = 1'b0;
    pass.refused = 1'b0;
    pass.super_victim = '0;
    pass.evict = '0;
    pass.keep = 1'b0;
    return with_line_state(pass);
  endfunction

  // The new line takes the super-tag of the victim, so every valid line of it goes.
  function automatic pass_t super_block_pass(int unsigned set, way_t way, line_idx_t line_index,
                                             size_t line_size);
    pass_t pass;
    line_mask_t lines;
    lines = valid_lines(set);
    pass = place_pass(set, way, line_index, line_size);
    pass.hit = 1'b0;
    pass.super_block = 1'b1;
    pass.super_victim = lines[way];
    pass.cold_group = cold_group_t'(way / 4);
    return with_line_state(pass);
  endfunction

  // At quota the cold group has no super-tag that the partition may take. The group inputs
  // then name whatever super-tag the lookup held, and the line is not placed.
  function automatic pass_t refused_pass(int unsigned set, way_t way, line_idx_t line_index,
                                         size_t line_size, way_t group_way);
    pass_t pass;
    line_mask_t lines;
    lines = valid_lines(set);
    pass = place_pass(set, way, line_index, line_size);
    pass.hit = 1'b0;
    pass.at_quota = 1'b1;
    pass.refused = 1'b1;
    pass.group_way = group_way;
    pass.super_victim = lines[group_way];
    pass.cold_group = cold_group_t'(group_way / 4);
    return with_line_state(pass);
  endfunction

  // A maintenance pass on the lines of one super-tag, as a walk or an address operation.
  function automatic pass_t evict_pass(int unsigned set, way_t group_way,
                                       logic [SuperLines-1:0] evict);
    pass_t pass;
    pass = place_pass(set, group_way, '0, 0);
    pass.hit = valid_lines(set) [group_way] != '0;
    pass.place = 1'b0;
    pass.evict = evict & valid_lines(set) [group_way];
    return with_line_state(pass);
  endfunction

  // DIRECTED
  // The set is filled with 64 lines of one sub-block. Two lines of region 0 become zero lines,
  // so every free slot lies in region 0, and a line of region 0 then grows from one to four.
  task automatic grow_one_to_four(int unsigned set, cold_group_t cold);
    pass_t pass;
    for (int unsigned index = 0; index < SetSlots; index++) begin
      run_pass(place_pass(set, way_t'(index / SuperLines), line_idx_t'(index % SuperLines), 1));
    end
    run_pass(place_pass(set, 0, 1, 0));
    run_pass(place_pass(set, 0, 2, 0));
    pass = place_pass(set, 0, 0, RawSize);
    pass.cold_group = cold;
    run_pass(pass);
    if (location_in(rows[set], 0, 0).regions != '1) begin
      errors++;
      $error("grown line holds regions %b", location_in(rows[set], 0, 0).regions);
    end
  endtask

  function automatic void expect_location(string what, location_t seen, location_t expected);
    if (held(seen) !== held(expected)) begin
      errors++;
      $error("%s: line holds %b/%h, expected %b/%h", what, seen.regions, held(seen).slots,
             expected.regions, held(expected).slots);
    end
  endfunction

  task automatic fill_set(int unsigned set, size_t line_size, int unsigned lines);
    for (int unsigned index = 0; index < lines; index++) begin
      run_pass(place_pass(
               set, way_t'(index / SuperLines), line_idx_t'(index % SuperLines), line_size));
    end
  endtask

  // Every super-tag of the set is in use, so a new super-block takes a victim. The victim's
  // lines sit in one region, so a line of three sub-blocks also needs per-region victims.
  task automatic super_block_victims(int unsigned set);
    pass_t pass;
    fill_set(set, 1, SetSlots);
    pass = super_block_pass(set, 5, 2, 3);
    run_pass(pass);
    for (int unsigned member = 0; member < SuperLines; member++) begin
      if (member != 2 && location_in(rows[set], 5, line_idx_t'(member)).regions != '0) begin
        errors++;
        $error("line 5.%0d of the victim super-block still owns slots", member);
      end
    end
    run_pass(super_block_pass(set, 9, 0, 0));
    run_pass(super_block_pass(set, 12, 3, RawSize));
  endtask

  // A line of unchanged size keeps its slots while its regions take allocations, and moves
  // out of a region that no longer does.
  task automatic rewrite_in_place(int unsigned set);
    pass_t pass;
    location_t before_rewrite;
    fill_set(set, 2, 12);
    run_pass(place_pass(set, 0, 0, 0));
    before_rewrite = location_in(rows[set], 1, 1);
    pass = place_pass(set, 1, 1, 2);
    pass.place = 1'b0;
    pass.keep = 1'b1;
    run_pass(pass);
    expect_location("rewrite in place", location_in(rows[set], 1, 1), before_rewrite);
    pass = place_pass(set, 1, 1, 2);
    pass.region_alloc = ~before_rewrite.regions | region_mask_t'(1);
    run_pass(pass);
    if ((location_in(rows[set], 1, 1).regions & ~pass.region_alloc) != '0) begin
      errors++;
      $error("rewrite kept a slot in a region that takes no allocations");
    end
  endtask

  // Lines of partition 1 at quota take their own slots and victims only, never a free slot.
  task automatic placements_at_quota(int unsigned set);
    pass_t pass;
    for (int unsigned index = 0; index < 40; index++) begin
      pass = place_pass(set, way_t'(index / SuperLines), line_idx_t'(index % SuperLines), 1);
      pass.part = part_t'(index % 2);
      run_pass(pass);
    end
    pass = place_pass(set, 12, 0, 2);
    pass.part = 1;
    pass.at_quota = 1'b1;
    run_pass(pass);
    pass = place_pass(set, 1, 1, 3);
    pass.at_quota = 1'b1;
    run_pass(pass);
  endtask

  // With regions switched off a line uses the lowest allocatable regions, and one that needs
  // more regions than are left is not placed.
  task automatic regions_powered_down(int unsigned set);
    pass_t pass;
    fill_set(set, 1, 24);
    for (int unsigned mask = 1; mask < 16; mask += 2) begin
      pass = place_pass(set, way_t'(8 + mask / 4), line_idx_t'(mask % 4), size_t'(1 + mask % 4));
      pass.region_alloc = region_mask_t'(mask);
      run_pass(pass);
    end
  endtask

  // The set is full and the cold group holds no super-tag that the partition may take, so the
  // install is refused and the set is left as it was.
  task automatic refused_super_block(int unsigned set);
    bptr_row_t before_refusal;
    fill_set(set, 1, SetSlots);
    before_refusal = rows[set];
    run_pass(refused_pass(set, 7, 1, 2, 4));
    run_pass(refused_pass(set, 7, 1, 0, 13));
    if (rows[set] != before_refusal) begin
      errors++;
      $error("a refused install changed the row");
    end
  endtask

  // Maintenance removes lines of its group super-tag, and the freed slots are taken again.
  task automatic maintenance_evictions(int unsigned set);
    fill_set(set, 2, 16);
    run_pass(evict_pass(set, 1, 4'b0101));
    for (int unsigned member = 0; member < SuperLines; member++) begin
      if (member % 2 == 0 && location_in(rows[set], 1, line_idx_t'(member)).regions != '0) begin
        errors++;
        $error("evicted line 1.%0d still owns slots", member);
      end
    end
    run_pass(evict_pass(set, 3, '1));
    run_pass(place_pass(set, 6, 0, RawSize));
  endtask

  // A present line that needs more regions than are allocatable is not placed, and its old
  // slots are cleared in the same pass.
  task automatic line_not_placed(int unsigned set);
    pass_t pass;
    fill_set(set, 1, 8);
    run_pass(place_pass(set, 4, 0, 2));
    pass = place_pass(set, 4, 0, RawSize);
    pass.region_alloc = 4'b0111;
    run_pass(pass);
    if (location_in(rows[set], 4, 0).regions != '0) begin
      errors++;
      $error("a line that was not placed still owns slots");
    end
  endtask

  // RANDOM
  // A rewrite in place and a super-block victim each come up in one pass in ten. Partitions
  // are drawn from two values so that a partition at quota often finds victims of its own.
  function automatic pass_t random_pass_in(int unsigned set);
    pass_t pass;
    bptr_row_t row;
    line_mask_t lines;
    region_mask_t own_regions;
    pass.set = set;
    row = row_of(set);
    lines = valid_lines(set);
    pass.way = way_t'($urandom_range(SuperTags - 1));
    pass.line = line_idx_t'($urandom_range(SuperLines - 1));
    pass.hit = $urandom_range(7) != 0 || lines[pass.way][pass.line];
    pass.group_way = pass.way;
    pass.cold_group = cold_group_t'($urandom_range(3));
    pass.scrub_slot = slot_t'($urandom_range(RegionSlots - 1));
    pass.at_quota = $urandom_range(4) == 0;
    pass.part = part_t'($urandom_range(1));
    pass.place = $urandom_range(9) != 0;
    pass.size = size_t'($urandom_range(RawSize));
    pass.super_block = 1'b0;
    pass.refused = 1'b0;
    pass.super_victim = '0;
    pass.evict = '0;
    pass.keep = 1'b0;
    pass.region_alloc = $urandom_range(5) != 0 ? '1 : region_mask_t'({$urandom_range(7), 1'b1});

    // The tag pipeline rewrites a line of unchanged size in place while its regions take
    // allocations, and gives the allocator only the other cases.
    own_regions = location_in(row, pass.way, pass.line).regions;
    if ($urandom_range(9) == 0 && pass.hit && lines[pass.way][pass.line]) begin
      pass.size = size_t'(count_regions(own_regions));
    end else if (count_regions(own_regions) == pass.size) begin
      pass.size = size_t'((pass.size + 1 + $urandom_range(RawSize - 1)) % (RawSize + 1));
    end
    if (pass.hit && lines[pass.way][pass.line] && count_regions(
            own_regions
        ) == pass.size && (own_regions & ~pass.region_alloc) == '0) begin
      pass.keep  = pass.place;
      pass.place = 1'b0;
    end
    if (!pass.place && !pass.keep) begin
      pass.at_quota = 1'b0;
    end
    if ($urandom_range(9) == 0 && lines[pass.way] != '0 && pass.place && !pass.at_quota) begin
      pass.hit = 1'b0;
      pass.super_block = 1'b1;
      pass.super_victim = lines[pass.way];
    end else if ($urandom_range(19) == 0 && pass.place) begin
      pass.hit = 1'b0;
      pass.at_quota = 1'b1;
      pass.refused = 1'b1;
      pass.group_way = way_t'($urandom_range(SuperTags - 1));
      pass.super_victim = lines[pass.group_way];
    end
    pass = with_line_state(pass);

    // An owner whose tag is invalid must never be chosen as a victim.
    if ($urandom_range(15) == 0) begin
      bptr_t entry;
      entry = row[$urandom_range(SetSlots-1)];
      if (entry.valid && !(entry.way == pass.way && entry.line == pass.line)) begin
        pass.line_valid[entry.way][entry.line] = 1'b0;
      end
    end

    // Maintenance removes valid lines of its group, from an address or from a walk.
    if ($urandom_range(4) == 0 && !pass.place && !pass.keep) begin
      if ($urandom_range(1) == 0) begin
        pass.group_way = way_t'($urandom_range(SuperTags - 1));
      end
      pass.evict = SuperLines'($urandom_range((1 << SuperLines) - 1)) &
          pass.line_valid[pass.group_way];
    end
    return pass;
  endfunction

  task automatic random_step();
    int unsigned set;
    set = $urandom_range(RandomSets - 1);
    if ($urandom_range(15) == 0) begin
      run_held_pair(random_pass_in(set), $urandom_range(1) ? set : (set + 1) % RandomSets,
                    $urandom_range(3));
    end else if ($urandom_range(15) == 0) begin
      run_held_triple(set, $urandom_range(1) ? set : (set + 1) % RandomSets, $urandom_range(1
                      ) ? set : (set + 2) % RandomSets);
    end else begin
      run_pass(random_pass_in(set));
    end
  endtask

  // SEQUENCE
  initial begin
    errors = 0;
    passes = 0;
    victim_passes = 0;
    multi_victim_passes = 0;
    quota_victim_passes = 0;
    unplaced_passes = 0;
    held_passes = 0;
    refused_passes = 0;
    dropped_passes = 0;
    evict_passes = 0;
    dirty_victim_passes = 0;
    shared_dirty_passes = 0;
    dirty_seed = 1;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
      dirty_seed = int'(seed);
    end
    {read, clear, commit, write, place, block, restrict_alloc, own_free, at_quota} = '0;
    {stage, read_set, clear_set, commit_set, line, tag_hit, group_way, cold_group} = '0;
    {line_valid, line_dirty, line_part, charge_part} = '0;
    {scrub_slot, size, region_alloc, evict_group, super_victim, owner_way, owner_line} = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // every set starts cleared, as after the reset walk
    for (int unsigned set = 0; set < Cfg.Sets; set++) begin
      clear = 1'b1;
      clear_set = SetWidth'(set);
      @(negedge clk);
    end
    clear = 1'b0;

    for (int unsigned cold = 0; cold < 4; cold++) begin
      grow_one_to_four(DirectedSet + cold, cold_group_t'(cold));
    end
    super_block_victims(RandomSets);
    rewrite_in_place(RandomSets + 1);
    placements_at_quota(RandomSets + 2);
    regions_powered_down(RandomSets + 3);
    refused_super_block(DirectedSet + 4);
    maintenance_evictions(DirectedSet + 5);
    line_not_placed(DirectedSet + 6);
    for (int unsigned index = 0; index < RandomPasses && errors < MaxErrors; index++) begin
      random_step();
    end

    $display("%0d passes, %0d with victims, %0d with three or more, %0d at quota, %0d not placed",
             passes, victim_passes, multi_victim_passes, quota_victim_passes, unplaced_passes);
    $display("%0d passes held, %0d super-block victims, %0d rewrites in place", held_passes,
             block_passes, rewrite_passes);
    $display("%0d refused with block_i, %0d present lines not placed, %0d maintenance evictions",
             refused_passes, dropped_passes, evict_passes);
    $display("%0d passes with two or more dirty victim lines, %0d with a dirty line shared",
             dirty_victim_passes, shared_dirty_passes);
    if (multi_victim_passes == 0 || quota_victim_passes == 0 || unplaced_passes == 0 ||
        held_passes == 0 || block_passes == 0 || rewrite_passes == 0 || refused_passes == 0 ||
        dropped_passes == 0 || evict_passes == 0 || dirty_victim_passes == 0 ||
        shared_dirty_passes == 0) begin
      errors++;
      $error("a kind of placement never happened");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
