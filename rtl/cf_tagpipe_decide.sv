// T3 decision: hit or miss, placement, write-back items, new rows and tracker requests.
module cf_tagpipe_decide
  import cf_pkg::*;
  import cf_tagpipe_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type op_t = logic,
    parameter type lookup_t = logic,
    parameter type tag_row_t = logic,
    parameter type stag_t = logic,
    parameter type install_done_t = logic,
    parameter type dcmd_t = logic,
    parameter type mshr_req_t = logic,
    parameter type fwd_req_t = logic,
    parameter type pf_trigger_t = logic,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned MshrWidth = index_width(Cfg.Mshrs),
    localparam int unsigned WbufWidth = index_width(Cfg.WbufEntries),
    localparam int unsigned WslotWidth = index_width(Cfg.WriteSlots),
    localparam int unsigned Items = 2 * SuperLines,
    localparam int unsigned BoundWidth = $clog2(Items + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    // T2 TO T3
    input logic                         t2_move_i,
    input op_t                          t2_op_i,
    input lookup_t                      t2_look_i,
    input tag_row_t                     t2_tags_i,
    input lru_t                         t2_lru_i,
    input logic                         mshr_lookup_hit_i,
    input logic         [MshrWidth-1:0] mshr_lookup_idx_i,
    input way_t         [          1:0] t2_super_ways_i,    // without, at quota
    input region_mask_t [          1:0] t2_dirty_victims_i, // regions whose victim line counts

    input logic t3_valid_i,
    input op_t t3_op_i,
    input logic leave_i,
    input logic committed_i,  // the pass stays in T3 past its first cycle
    input logic t3_bypass_i,
    input logic t3_low_priority_i,

    // BACK POINTERS
    input  location_t                     own_i,
    input  location_t    [SuperLines-1:0] group_i,
    input  victim_t      [   Regions-1:0] victim_i,
    input  bptr_t        [   Regions-1:0] scrub_owner_i,
    input  logic                          placed_i,
    input  location_t                     alloc_i,
    input  region_mask_t                  victim_evict_i,
    output logic                          place_o,
    output logic                          block_o,
    output region_mask_t                  alloc_regions_o,
    output logic                          restrict_o,
    output logic                          own_free_o,
    output logic         [SuperLines-1:0] evict_group_o,
    output logic         [SuperLines-1:0] super_victim_o,
    output way_t                          target_way_o,
    output logic                          bptr_write_o,

    // DATA COMMANDS
    output logic  [Items-1:0] item_need_o,
    output dcmd_t [Items-1:0] item_cmd_o,
    output logic              final_valid_o,
    output logic              final_wbuf_o,
    output dcmd_t             final_cmd_o,

    // NEW ROWS
    output tag_row_t                  new_tags_o,
    output lru_t                      new_lru_o,
    output logic     [BoundWidth-1:0] bound_o,       // write-backs at most, registered at T2
    output logic                      tags_write_o,
    output logic                      lru_write_o,
    output logic                      rows_kept_o,   // registered facts, no row written

    input  region_mask_t                                  region_alloc_i,
    output logic         [Partitions-1:0][QuotaWidth-1:0] occupancy_o,
    output logic         [Partitions-1:0][QuotaWidth-1:0] occupancy_held_o,  // before the terms
    output logic         [Partitions-1:0][DeltaWidth-1:0] gained_o,
    output logic         [Partitions-1:0][DeltaWidth-1:0] lost_o,

    // TRACKERS
    input  logic                          mshr_free_valid_i,
    input  logic      [    MshrWidth-1:0] mshr_free_idx_i,
    output logic                          mshr_req_valid_o,
    output mshr_req_t                     mshr_req_o,
    output logic      [LineAddrWidth-1:0] wbuf_fwd_laddr_o,
    input  logic                          wbuf_fwd_hit_i,
    input  logic      [    WbufWidth-1:0] wbuf_fwd_idx_i,
    output logic                          fwd_req_valid_o,
    output fwd_req_t                      fwd_req_o,
    input  logic                          wbuf_line_busy_i,

    // PREFETCH
    output logic        pf_trigger_valid_o,
    output pf_trigger_t pf_trigger_o,
    output logic        pf_credit_return_o,

    output logic                           wr_ack_valid_o,
    output logic          [WslotWidth-1:0] wr_ack_wslot_o,
    output logic                           credit_return_o,
    output logic                           maint_done_o,
    output logic                           install_done_valid_o,
    output install_done_t                  install_done_o,
    output cf_events_t                     events_o
);

  localparam int unsigned SetWidth = set_width(Cfg);
  localparam int unsigned TagWidth = tag_width(Cfg);
  localparam int unsigned SetLsb = LineIndexWidth;
  localparam int unsigned SetMsb = SetWidth + LineIndexWidth - 1;
  localparam int unsigned TagLsb = SetWidth + LineIndexWidth;

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [MshrWidth-1:0] mshr_idx_t;

  // T3 REGISTERS
  lookup_t t3_look_q;
  lookup_t look;
  tag_row_t t3_tags_q;
  stag_t t3_group_tag_q;  // super-tag of the group way
  lru_t t3_lru_q;
  logic t3_mshr_hit_q;
  mshr_idx_t t3_mshr_idx_q;

  always_ff @(posedge clk_i) begin
    if (t2_move_i) begin
      t3_look_q      <= t2_look_i;
      t3_tags_q      <= t2_tags_i;
      t3_group_tag_q <= t2_tags_i[t2_look_i.group_way];
      t3_lru_q       <= t2_lru_i;
      t3_mshr_hit_q  <= mshr_lookup_hit_i;
      t3_mshr_idx_q  <= mshr_lookup_idx_i;
    end
  end

  assign look = t3_look_q;

  // HELD INPUTS
  // A pass that waits in T3 keeps the allocatable regions and the free MSHR of its first
  // cycle, so that its write-back count stays the one registered then.
  logic committed_q;
  region_mask_t alloc_regions_q;
  mshr_idx_t free_idx_q;
  region_mask_t alloc_regions;
  mshr_idx_t free_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= 1'b0;
    end else begin
      committed_q <= (committed_q || committed_i) && !leave_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!committed_q) begin
      alloc_regions_q <= region_alloc_i;
      free_idx_q      <= mshr_free_idx_i;
    end
  end

  assign alloc_regions = committed_q ? alloc_regions_q : region_alloc_i;
  assign free_idx = committed_q ? free_idx_q : mshr_free_idx_i;
  assign alloc_regions_o = alloc_regions;

  // KINDS
  op_t op;
  set_t set3;
  tag_t tag3;
  line_idx_t line3;
  logic unused_fields;
  logic is_read;
  logic is_write;
  logic is_install;
  logic fills;  // an install that is not bypassed
  logic is_prefetch;
  logic is_scrub;
  logic line_maint;
  logic evict_kind;
  logic writeback_kind;

  assign op = t3_op_i;
  assign unused_fields = ^{
    op.way, op.range_first, op.range_last, op.range_valid, op.has_line, op.clean_fill
  };
  assign set3 = op.laddr[SetMsb:SetLsb];
  assign tag3 = op.laddr[LineAddrWidth-1:TagLsb];
  assign line3 = op.laddr[LineIndexWidth-1:0];

  assign is_read = op.kind == TpRead;
  assign is_write = op.kind == TpWrite;
  assign is_install = op.kind == TpInstall;
  assign fills = is_install && !t3_bypass_i;
  assign is_prefetch = op.kind == TpPrefetch;
  assign is_scrub = op.kind == TpScrub;
  assign line_maint = op.kind == TpClean || op.kind == TpInvalidate ||
      op.kind == TpCleanInvalidate || op.kind == TpEvictRegions || op.kind == TpEccInvalidate;
  assign evict_kind = op.kind == TpInvalidate || op.kind == TpCleanInvalidate ||
      op.kind == TpEvictRegions || op.kind == TpEccInvalidate;
  assign writeback_kind = op.kind == TpClean || op.kind == TpCleanInvalidate ||
      op.kind == TpEvictRegions;

  // PLACEMENT
  logic  mshr_join;
  logic  demand_alloc;
  logic  mshr_alloc;
  logic  read_hit;
  logic  first_hit;
  logic  prefetch_drop;
  logic  lru_install;
  logic  in_place;
  logic  super_needed;
  logic  installed;
  logic  not_installed;
  logic  from_comp_wb;
  stag_t group_tag;
  part_t new_part;
  logic  new_dirty;

  // The group's super-tag is selected at T2, because the select on the registered way
  // would start the long T3 path from the allocator into the command queue.
  assign group_tag = t3_group_tag_q;
  assign mshr_join = (is_read || is_write) && t3_mshr_hit_q;
  assign demand_alloc = (is_read && !t3_mshr_hit_q && !look.present) ||
      (is_write && !t3_mshr_hit_q);
  assign read_hit = is_read && !t3_mshr_hit_q && look.present;

  // A prefetch pass keeps its credit like a miss. When it is dropped, the credit goes back
  // from a register, because the write-back buffer lookup must not reach the ingress pick.
  assign mshr_alloc = demand_alloc || is_prefetch;
  assign prefetch_drop = is_prefetch && (look.present || t3_mshr_hit_q || wbuf_line_busy_i);

  // The first demand hit on a prefetched line clears its bit, so that pass writes its tag row.
  assign first_hit = (is_read || is_write) && !t3_mshr_hit_q && look.present &&
      look.line.prefetched;

  assign in_place = fills && look.present && look.line.size == op.size &&
      (own_i.regions & ~alloc_regions) == '0;
  assign super_needed = fills && !look.match_found && !look.free_tag;
  assign target_way_o = look.match_found ? look.match_way :
      (look.free_tag ? look.free_way : look.super_way);
  assign place_o = t3_valid_i && fills && !in_place;
  assign block_o = super_needed && look.super_fail;
  assign restrict_o = look.at_quota;
  assign own_free_o = t3_valid_i && fills && look.present && !in_place;
  assign installed = fills && (in_place || placed_i);
  assign not_installed = fills && !installed;
  assign new_part = look.present ? look.line.part : op.part;
  assign new_dirty = op.dirty || look.line.dirty;
  assign lru_install = installed && !t3_low_priority_i && (!op.prefetch || !look.match_found);
  assign from_comp_wb = not_installed && new_dirty;

  always_comb begin
    for (int unsigned line = 0; line < SuperLines; line++) begin
      super_victim_o[line] = super_needed && group_tag.lines[line].valid;
    end
  end

  // MAINTENANCE LINES
  logic ecc_match;
  logic [SuperLines-1:0] line_sel;
  logic [SuperLines-1:0] clean_group;
  logic [SuperLines-1:0] group_gone;

  always_comb begin
    ecc_match = look.present && !look.line.dirty && (op.mask & ~own_i.regions) == '0;
    for (int unsigned region = 0; region < Regions; region++) begin
      if (op.mask[region] && own_i.slots[region] != op.slots[region]) ecc_match = 1'b0;
    end

    line_sel = '0;
    for (int unsigned line = 0; line < SuperLines; line++) begin
      if (op.walk) begin
        line_sel[line] = group_tag.lines[line].valid && look.in_range[line] &&
            (!op.part_valid || group_tag.lines[line].part == op.filter_part) &&
            (op.kind != TpEvictRegions || |(group_i[line].regions & op.regions));
      end else if (op.kind == TpEccInvalidate) begin
        line_sel[line] = ecc_match && line_idx_t'(line) == line3;
      end else begin
        line_sel[line] = look.present && line_idx_t'(line) == line3;
      end
    end
    if (!t3_valid_i || !line_maint) begin
      line_sel = '0;
    end

    evict_group_o = evict_kind ? line_sel : '0;
    clean_group   = op.kind == TpClean ? line_sel : '0;
    group_gone    = evict_group_o | (placed_i ? super_victim_o : '0);
  end

  line_state_t [Regions-1:0] victim_state;

  always_comb begin
    for (int unsigned region = 0; region < Regions; region++) begin
      victim_state[region] = t3_tags_q[victim_i[region].way].lines[victim_i[region].line];
    end
  end

  // SCRUB OWNERS
  region_mask_t scrub_mask;
  line_state_t [Regions-1:0] scrub_state;

  always_comb begin
    for (int unsigned region = 0; region < Regions; region++) begin
      scrub_mask[region]  = scrub_owner_i[region].valid;
      scrub_state[region] = t3_tags_q[scrub_owner_i[region].way].lines[scrub_owner_i[region].line];
    end
  end

  // WRITE-BACK ITEMS
  // Group lines (a super-block victim or the lines a maintenance pass acts on) come first,
  // then the victim line of each region. The data path reads them in this order before the
  // pass's own command.
  always_comb begin
    item_cmd_o = '0;
    for (int unsigned line = 0; line < SuperLines; line++) begin
      item_need_o[line] = group_tag.lines[line].dirty &&
          ((line_sel[line] && writeback_kind) || (placed_i && super_victim_o[line]));
      item_cmd_o[line].laddr = {group_tag.tag, set3, line_idx_t'(line)};
      item_cmd_o[line].part = group_tag.lines[line].part;
      item_cmd_o[line].size = group_tag.lines[line].size;
      item_cmd_o[line].mask = group_i[line].regions;
      item_cmd_o[line].slots = group_i[line].slots;
    end
    for (int unsigned region = 0; region < Regions; region++) begin
      item_need_o[SuperLines+region] = victim_evict_i[region] && victim_state[region].dirty;
      item_cmd_o[SuperLines+region].laddr = {
        t3_tags_q[victim_i[region].way].tag, set3, victim_i[region].line
      };
      item_cmd_o[SuperLines+region].part = victim_state[region].part;
      item_cmd_o[SuperLines+region].size = victim_state[region].size;
      item_cmd_o[SuperLines+region].mask = victim_i[region].place.regions;
      item_cmd_o[SuperLines+region].slots = victim_i[region].place.slots;
    end
    for (int unsigned item = 0; item < Items; item++) begin
      item_cmd_o[item].kind  = DcRead;
      item_cmd_o[item].set   = set3;
      item_cmd_o[item].sink  = SinkWbuf;
      item_cmd_o[item].dirty = 1'b1;
    end
    if (!t3_valid_i) begin
      item_need_o = '0;
    end
  end

  // WRITE-BACK BOUND
  // A bypassed install takes its bound of zero from the T3 register, because a mask at the
  // end of T2 would lengthen the bound's path, the longest of T2.
  logic [BoundWidth-1:0] bound_kept;

  assign bound_o = t3_bypass_i ? '0 : bound_kept;

  cf_tagpipe_bound #(
      .op_t     (op_t),
      .lookup_t (lookup_t),
      .tag_row_t(tag_row_t)
  ) u_bound (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .t2_move_i         (t2_move_i),
      .t2_op_i           (t2_op_i),
      .t2_look_i         (t2_look_i),
      .t2_tags_i         (t2_tags_i),
      .t2_super_ways_i   (t2_super_ways_i),
      .t2_dirty_victims_i(t2_dirty_victims_i),
      .bound_o           (bound_kept)
  );

  // FINAL COMMAND
  always_comb begin
    final_valid_o = 1'b0;
    final_wbuf_o = 1'b0;
    final_cmd_o = '0;
    final_cmd_o.set = set3;
    final_cmd_o.laddr = op.laddr;
    final_cmd_o.part = new_part;
    final_cmd_o.sink = SinkNone;
    if ((is_read || is_write) && !t3_mshr_hit_q && look.present) begin
      final_valid_o = 1'b1;
      final_cmd_o.kind = DcRead;
      final_cmd_o.mask = own_i.regions;
      final_cmd_o.slots = own_i.slots;
      final_cmd_o.size = look.line.size;
      final_cmd_o.dirty = look.line.dirty;
      final_cmd_o.sink = is_read ? SinkReturn : SinkMshr;
      final_cmd_o.rslot = op.rslot;
      final_cmd_o.mshr = free_idx;
    end else if (installed && op.size != '0) begin
      final_valid_o = 1'b1;
      final_cmd_o.kind = DcWrite;
      final_cmd_o.mask = in_place ? own_i.regions : alloc_i.regions;
      final_cmd_o.slots = in_place ? own_i.slots : alloc_i.slots;
      final_cmd_o.size = op.size;
      final_cmd_o.entry = op.entry;
      final_cmd_o.poison = op.poison;
      final_cmd_o.dirty = new_dirty;
    end else if (from_comp_wb) begin
      final_valid_o = 1'b1;
      final_wbuf_o = 1'b1;
      final_cmd_o.kind = DcWbFromComp;
      final_cmd_o.size = op.size;
      final_cmd_o.entry = op.entry;
      final_cmd_o.dirty = 1'b1;
    end else if (is_scrub) begin
      // A row with no owned slot still gets its command, which tells cf_maint the pass is over.
      final_valid_o = 1'b1;
      final_cmd_o.kind = DcScrub;
      final_cmd_o.mask = scrub_mask;
      final_cmd_o.slots = {Regions{op.scrub_slot}};
      for (int unsigned region = 0; region < Regions; region++) begin
        final_cmd_o.owner[region].clean = scrub_mask[region] && scrub_state[region].valid &&
            !scrub_state[region].dirty;
        final_cmd_o.owner[region].tag = t3_tags_q[scrub_owner_i[region].way].tag;
        final_cmd_o.owner[region].line = scrub_owner_i[region].line;
      end
    end
    if (!t3_valid_i) begin
      final_valid_o = 1'b0;
    end
  end

  // NEW ROWS
  always_comb begin
    new_tags_o = t3_tags_q;
    for (int unsigned line = 0; line < SuperLines; line++) begin
      if (group_gone[line]) begin
        new_tags_o[look.group_way].lines[line] = '0;
      end else if (clean_group[line]) begin
        new_tags_o[look.group_way].lines[line].dirty = 1'b0;
      end
    end
    for (int unsigned region = 0; region < Regions; region++) begin
      if (victim_evict_i[region]) begin
        new_tags_o[victim_i[region].way].lines[victim_i[region].line] = '0;
      end
    end
    if (installed) begin
      if (!look.match_found) begin
        new_tags_o[target_way_o].tag = tag3;
      end
      new_tags_o[target_way_o].lines[line3] = '{
          valid: 1'b1,
          dirty: new_dirty,
          size: op.size,
          part: new_part,
          prefetched: op.prefetch
      };
    end else if (not_installed && look.present) begin
      new_tags_o[look.match_way].lines[line3] = '0;
    end
    if (first_hit) begin
      new_tags_o[look.match_way].lines[line3].prefetched = 1'b0;
    end
  end

  always_comb begin
    new_lru_o = t3_lru_q;
    if (lru_install) begin
      new_lru_o = lru_touch(t3_lru_q, target_way_o);
    end else if (read_hit) begin
      new_lru_o = lru_touch(t3_lru_q, look.match_way);
    end
  end

  assign tags_write_o = fills || |line_sel || first_hit;
  assign bptr_write_o = own_free_o || placed_i || |evict_group_o;
  assign lru_write_o = lru_install || read_hit;
  assign rows_kept_o  = (is_read && !read_hit) || (is_write && !first_hit) || is_prefetch ||
      (is_install && t3_bypass_i);

  // OCCUPANCY
  size_term_t gain;
  size_term_t [LossTerms-1:0] losses;

  always_comb begin
    gain = '{valid: fills && !in_place && installed, part: new_part, size: op.size};
    losses[0] = '{
        valid: fills && !in_place && look.present,
        part: look.line.part,
        size: look.line.size
    };
    for (int unsigned line = 0; line < SuperLines; line++) begin
      losses[1+line] = '{
          valid: group_gone[line],
          part: group_tag.lines[line].part,
          size: group_tag.lines[line].size
      };
    end
    for (int unsigned region = 0; region < Regions; region++) begin
      losses[1+SuperLines+region] = '{
          valid: victim_evict_i[region],
          part: victim_state[region].part,
          size: victim_state[region].size
      };
    end
  end

  cf_tagpipe_occupancy u_occupancy (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .leave_i         (leave_i),
      .gain_i          (gain),
      .losses_i        (losses),
      .occupancy_o     (occupancy_o),
      .occupancy_held_o(occupancy_held_o),
      .gained_o        (gained_o),
      .lost_o          (lost_o)
  );

  // TRACKER AND MSHR REQUESTS
  assign wbuf_fwd_laddr_o = op.laddr;

  always_comb begin
    mshr_req_o = '0;
    mshr_req_o.alloc = mshr_alloc;
    mshr_req_o.idx = mshr_join ? t3_mshr_idx_q : free_idx;
    mshr_req_o.laddr = op.laddr;
    mshr_req_o.part = new_part;
    mshr_req_o.src = SrcMemory;
    if (is_write && look.present) begin
      mshr_req_o.src = SrcCache;
    end else if (wbuf_fwd_hit_i) begin
      mshr_req_o.src = SrcWbuf;
    end
    mshr_req_o.wbuf = wbuf_fwd_idx_i;
    mshr_req_o.dirty = look.line.dirty;
    mshr_req_o.write = is_write;
    mshr_req_o.rslot = op.rslot;
    mshr_req_o.wslot = op.wslot;
    mshr_req_o.prefetch = is_prefetch;
    mshr_req_o.atomic = op.atomic;
  end

  assign mshr_req_valid_o = leave_i && (mshr_join || mshr_alloc) && !prefetch_drop;
  assign fwd_req_valid_o  = leave_i && demand_alloc && mshr_req_o.src == SrcWbuf;

  always_comb begin
    fwd_req_o = '0;
    fwd_req_o.wbuf = wbuf_fwd_idx_i;
    fwd_req_o.mshr = free_idx;
  end

  // PREFETCH TRIGGER AND CREDIT
  // The group way of a read or write is its matched way, so the registered group row gives
  // the valid lines of the super-tag.
  always_comb begin
    pf_trigger_o = '0;
    pf_trigger_o.laddr = op.laddr;
    pf_trigger_o.part = new_part;
    for (int unsigned line = 0; line < SuperLines; line++) begin
      pf_trigger_o.valid_lines[line] = look.match_found && group_tag.lines[line].valid;
    end
  end

  assign pf_trigger_valid_o = leave_i && demand_alloc && mshr_req_o.src == SrcMemory;

  logic pf_credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_credit_q <= 1'b0;
    end else begin
      pf_credit_q <= leave_i && prefetch_drop;
    end
  end

  assign pf_credit_return_o = pf_credit_q;

  // ACKNOWLEDGES
  assign wr_ack_valid_o = leave_i && ((is_write && !op.atomic) || (is_install && op.ack));
  assign wr_ack_wslot_o = op.wslot;
  assign credit_return_o = leave_i && op.credit && !mshr_alloc;
  assign maint_done_o = leave_i && op.maint;
  assign install_done_valid_o = leave_i && is_install;

  always_comb begin
    install_done_o = '0;
    install_done_o.entry = op.entry;
    install_done_o.data_needed = final_valid_o &&
        (final_cmd_o.kind == DcWrite || final_cmd_o.kind == DcWbFromComp);
  end

  // EVENTS
  logic [SuperLines-1:0] group_prefetched;
  region_mask_t victim_prefetched;

  always_comb begin
    for (int unsigned line = 0; line < SuperLines; line++) begin
      group_prefetched[line] = group_tag.lines[line].prefetched;
    end
    for (int unsigned region = 0; region < Regions; region++) begin
      victim_prefetched[region] = victim_state[region].prefetched;
    end
  end

  always_comb begin
    events_o = '0;
    if (leave_i) begin
      events_o.read_hit = read_hit;
      events_o.read_miss = is_read && !t3_mshr_hit_q && !look.present;
      events_o.write_hit = (is_write && !t3_mshr_hit_q && look.present) ||
          (is_install && op.ack && look.present);
      events_o.write_miss = (is_write && !t3_mshr_hit_q && !look.present) ||
          (is_install && op.ack && !look.present);
      events_o.merge = mshr_join;
      events_o.eviction = |victim_evict_i || (placed_i && |super_victim_o);
      events_o.eviction_lines = EvictionLinesWidth'($countones(victim_evict_i)) +
          EvictionLinesWidth'($countones(placed_i ? super_victim_o : '0));
      events_o.pf_issued = is_prefetch && !prefetch_drop;
      events_o.pf_dropped = prefetch_drop;
      events_o.pf_useful = first_hit || (is_install && op.ack && look.line.prefetched);
      events_o.pf_useless = EvictionLinesWidth'($countones(group_gone & group_prefetched)) +
          EvictionLinesWidth'($countones(victim_evict_i & victim_prefetched)) +
          EvictionLinesWidth'(is_install && t3_bypass_i && op.prefetch);
      events_o.bypass = is_install && t3_bypass_i;
      events_o.low_priority = installed && t3_low_priority_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  mshr_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_req_valid_o && mshr_req_o.alloc |-> mshr_free_valid_i || committed_q);

  allocation_allowed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t3_valid_i && placed_i && !committed_q |-> (alloc_i.regions & ~region_alloc_i) == '0);

  victim_not_own_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t3_valid_i && look.present |-> !(
      (victim_evict_i[0] && victim_i[0].way == look.match_way && victim_i[0].line == line3) ||
      (victim_evict_i[1] && victim_i[1].way == look.match_way && victim_i[1].line == line3) ||
      (victim_evict_i[2] && victim_i[2].way == look.match_way && victim_i[2].line == line3) ||
      (victim_evict_i[3] && victim_i[3].way == look.match_way && victim_i[3].line == line3)));

  for (genvar item = 0; item < Items; item++) begin : g_items
    way_t item_way;
    if (item < SuperLines) begin : g_group
      assign item_way = look.group_way;
    end else begin : g_region
      assign item_way = victim_i[item-SuperLines].way;
    end

    victim_read_dirty_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        item_need_o[item] |-> t3_tags_q[item_way].lines[item_cmd_o[item].laddr[LineIndexWidth-1:0]].dirty);
  end

  // The registered bound is the one that the T3 registers give, a victim line of two
  // regions counted twice, and it covers the distinct lines written back.
  logic [BoundWidth-1:0] bound_t3;

  always_comb begin
    bound_t3 = '0;
    for (int unsigned line = 0; line < SuperLines; line++) begin
      if (group_tag.lines[line].dirty && (writeback_kind || super_needed)) begin
        bound_t3 = bound_t3 + 1'b1;
      end
    end
    for (int unsigned region = 0; region < Regions; region++) begin
      if (fills && victim_i[region].valid && victim_state[region].dirty) begin
        bound_t3 = bound_t3 + 1'b1;
      end
    end
    if (fills && (op.dirty || look.line.dirty)) begin
      bound_t3 = bound_t3 + 1'b1;
    end
  end

  bound_registered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t3_valid_i |-> bound_o == bound_t3);

  lru_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave_i && lru_write_o |-> !$isunknown(
      new_lru_o
  ));

  bypass_writes_nothing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t3_valid_i && is_install && t3_bypass_i |->
      !tags_write_o && !bptr_write_o && !lru_write_o && !final_valid_o && item_need_o == '0 &&
      !gain.valid && !losses[0].valid && group_gone == '0 && victim_evict_i == '0 &&
      bound_o == '0);

  low_priority_keeps_lru_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t3_valid_i && t3_low_priority_i |-> is_install && !t3_bypass_i && !lru_write_o);

  rows_kept_writes_nothing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leave_i && rows_kept_o |-> !tags_write_o && !bptr_write_o && !lru_write_o);
`endif

endmodule
