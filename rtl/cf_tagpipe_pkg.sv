// Row formats and helpers of the tag pipeline and the back-pointer allocator.
package cf_tagpipe_pkg;

  import cf_pkg::*;

  localparam int unsigned ColdGroupWidth = 2;  // two top LRU levels
  localparam int unsigned FreedWidth = 5;  // up to 16 sub-blocks per super-block
  localparam int unsigned CountWidth = 3;  // 0 to 4 regions
  localparam int unsigned HoldDepth = 2;  // passes that left T1 while T2 was full
  localparam int unsigned MaxPasses = TpPasses;
  localparam int unsigned CommandDepth = DcmdDepth;
  localparam int unsigned DeltaWidth = 6;  // sub-blocks freed by one pass, up to 40

  // ECC invalidation requests that can still arrive once the first one waits: one from each
  // pass, queued command and command in the data path (handshake to decompressor output),
  // one from the pass that T0 grants while the first request is in the queue's request
  // stage, and three more from the one scrub row in flight.
  localparam int unsigned DataRequestStages = 6;
  localparam int unsigned EccStagedGrants = 1;
  localparam int unsigned EccQueueDepth = MaxPasses + CommandDepth + DataRequestStages +
      EccStagedGrants + Regions - 1;

  typedef logic [LineIndexWidth-1:0] line_idx_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [SetSlots-1:0] slot_mask_t;
  typedef logic [ColdGroupWidth-1:0] cold_group_t;
  typedef logic [LruBits-1:0] lru_t;
  typedef logic [CountWidth-1:0] count_t;

  // Row staging of every array from T1 into the holding queue and T2. The holding queue
  // shifts towards entry 0 when T2 takes its oldest pass.
  typedef struct packed {
    logic                 t2_move;     // the T2 pass moves into T3
    logic                 t2_load;     // T2 takes a new pass
    logic                 from_hold;   // that pass is holding entry 0, else the T1 pass
    logic                 hold_shift;
    logic [HoldDepth-1:0] hold_load;   // the T1 pass enters this holding entry
  } stage_ctrl_t;

  // One back pointer per slot. Slot s of a set is slot s % 16 of region s / 16.
  typedef struct packed {
    logic      valid;
    way_t      way;
    line_idx_t line;
  } bptr_t;

  typedef bptr_t [SetSlots-1:0] bptr_row_t;

  typedef struct packed {
    logic  valid;
    logic  dirty;
    size_t size;
    part_t part;
    logic  prefetched;  // installed by a prefetch and not yet hit by a demand
  } line_state_t;

  // Sub-blocks of one line that a pass adds to or frees from a partition.
  typedef struct packed {
    logic  valid;
    part_t part;
    size_t size;
  } size_term_t;

  localparam int unsigned LossTerms = 1 + SuperLines + Regions;  // own line, group, victims

  // Slots held by one line: its regions and the slot in each.
  typedef struct packed {
    region_mask_t  regions;
    region_slots_t slots;
  } location_t;

  typedef struct packed {
    logic      valid;
    way_t      way;
    line_idx_t line;
    location_t place;
  } victim_t;

  // HELPERS
  function automatic location_t location_of(slot_mask_t mask);
    location_t place;
    place.regions = '0;
    place.slots   = '0;
    for (int unsigned region = 0; region < Regions; region++) begin
      for (int slot = RegionSlots - 1; slot >= 0; slot--) begin
        if (mask[region*RegionSlots+slot]) begin
          place.regions[region] = 1'b1;
          place.slots[region]   = slot_t'(slot);
        end
      end
    end
    return place;
  endfunction

  function automatic slot_t lowest_slot(logic [RegionSlots-1:0] bits);
    slot_t slot;
    slot = '0;
    for (int index = RegionSlots - 1; index >= 0; index--) begin
      if (bits[index]) slot = slot_t'(index);
    end
    return slot;
  endfunction

  function automatic count_t region_count(region_mask_t mask);
    count_t count;
    count = '0;
    for (int unsigned region = 0; region < Regions; region++) begin
      count = count + count_t'(mask[region]);
    end
    return count;
  endfunction

  // The lowest `count` regions of mask.
  function automatic region_mask_t lowest_regions(region_mask_t mask, count_t count);
    region_mask_t chosen;
    count_t taken;
    chosen = '0;
    taken  = '0;
    for (int unsigned region = 0; region < Regions; region++) begin
      if (mask[region] && taken < count) begin
        chosen[region] = 1'b1;
        taken = taken + 1'b1;
      end
    end
    return chosen;
  endfunction

  function automatic slot_mask_t region_slots_mask(region_mask_t regions);
    slot_mask_t mask;
    for (int unsigned region = 0; region < Regions; region++) begin
      mask[region*RegionSlots+:RegionSlots] = {RegionSlots{regions[region]}};
    end
    return mask;
  endfunction

  // Kinds whose pass can change a partition's occupancy.
  function automatic logic changes_occupancy(tp_kind_e kind);
    return kind == TpInstall || kind == TpInvalidate || kind == TpCleanInvalidate ||
        kind == TpEvictRegions || kind == TpEccInvalidate;
  endfunction

  // TREE PSEUDO-LRU
  // Nodes 0 to 14 in heap order over super-tags 0 to 15. A node bit of 0 marks its left
  // subtree as the colder side.
  function automatic cold_group_t lru_cold_group(lru_t lru);
    return {lru[0], lru[1+32'(lru[0])]};
  endfunction

  function automatic lru_t lru_touch(lru_t lru, way_t way);
    lru_t next;
    int unsigned node;
    next = lru;
    node = 0;
    for (int level = 0; level < WayWidth; level++) begin
      next[node] = !way[WayWidth-1-level];
      node = 2 * node + 1 + 32'(way[WayWidth-1-level]);
    end
    return next;
  endfunction

endpackage
