// Tag pipeline: lookup, decision and state update for every operation.
module cf_tagpipe
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type tp_req_t = logic,
    parameter type install_t = logic,
    parameter type install_done_t = logic,
    parameter type maint_op_t = logic,
    parameter type scrub_op_t = logic,
    parameter type dcmd_t = logic,
    parameter type mshr_req_t = logic,
    parameter type wb_alloc_t = logic,
    parameter type fwd_req_t = logic,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned WslotWidth = index_width(Cfg.WriteSlots),
    localparam int unsigned MshrWidth = index_width(Cfg.Mshrs),
    localparam int unsigned WbufWidth = index_width(Cfg.WbufEntries)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    input  logic    req_valid_i,
    output logic    req_ready_o,
    input  tp_req_t req_i,

    input  logic     install_valid_i,
    output logic     install_ready_o,
    input  install_t install_i,

    output logic          install_done_valid_o,
    output install_done_t install_done_o,

    input  logic      maint_valid_i,
    output logic      maint_ready_o,
    input  maint_op_t maint_i,

    input  logic      scrub_valid_i,
    output logic      scrub_ready_o,
    input  scrub_op_t scrub_i,

    output logic maint_done_o,

    output logic [TpStages-1:0]                    busy_valid_o,
    output logic [TpStages-1:0][LineAddrWidth-1:0] busy_laddr_o,

    output logic                  wr_ack_valid_o,
    output logic [WslotWidth-1:0] wr_ack_wslot_o,
    output logic                  credit_return_o,

    output logic      [LineAddrWidth-1:0] mshr_lookup_laddr_o,
    input  logic                          mshr_lookup_hit_i,
    input  logic      [    MshrWidth-1:0] mshr_lookup_idx_i,
    input  logic                          mshr_free_valid_i,
    input  logic      [    MshrWidth-1:0] mshr_free_idx_i,
    output logic                          mshr_req_valid_o,
    output mshr_req_t                     mshr_req_o,

    output logic      [LineAddrWidth-1:0] wbuf_fwd_laddr_o,
    input  logic                          wbuf_fwd_hit_i,
    input  logic      [    WbufWidth-1:0] wbuf_fwd_idx_i,
    output logic      [LineAddrWidth-1:0] wbuf_alloc_laddr_o,
    input  logic                          wbuf_alloc_ok_i,
    input  logic                          wbuf_alloc_wait_i,
    input  logic                          wbuf_alloc_overwrite_i,
    input  logic      [    WbufWidth-1:0] wbuf_alloc_idx_i,
    output logic                          wbuf_waiting_o,
    output logic                          wb_alloc_valid_o,
    output wb_alloc_t                     wb_alloc_o,
    output logic                          fwd_req_valid_o,
    output fwd_req_t                      fwd_req_o,

    output logic  dcmd_valid_o,
    input  logic  dcmd_ready_i,
    output dcmd_t dcmd_o,

    input  region_mask_t                                  region_alloc_i,
    input  logic         [Partitions-1:0][QuotaWidth-1:0] quota_i,
    output logic         [Partitions-1:0][QuotaWidth-1:0] occupancy_o,

    output cf_events_t events_o
);

  import cf_tagpipe_pkg::*;

  localparam int unsigned SetWidth = set_width(Cfg);
  localparam int unsigned TagWidth = tag_width(Cfg);
  localparam int unsigned RslotWidth = index_width(Cfg.ReturnSlots);
  localparam int unsigned EntryWidth = index_width(Cfg.CompEntries);
  localparam int unsigned Items = 2 * SuperLines;  // write-backs of one pass
  localparam int unsigned ItemWidth = $clog2(Items);
  localparam int unsigned DeltaWidth = 6;  // sub-blocks freed by one pass, up to 40

  localparam int unsigned SetLsb = LineIndexWidth;
  localparam int unsigned SetMsb = SetWidth + LineIndexWidth - 1;
  localparam int unsigned TagLsb = SetWidth + LineIndexWidth;

  typedef logic [LineAddrWidth-1:0] laddr_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [RslotWidth-1:0] rslot_t;
  typedef logic [WslotWidth-1:0] wslot_t;
  typedef logic [MshrWidth-1:0] mshr_idx_t;
  typedef logic [WbufWidth-1:0] wbuf_idx_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [ItemWidth-1:0] item_t;
  typedef logic [DeltaWidth-1:0] delta_t;
  typedef logic [QuotaWidth-1:0] quota_t;

  typedef struct packed {
    tag_t tag;
    line_state_t [SuperLines-1:0] lines;
  } stag_t;

  typedef stag_t [SuperTags-1:0] tag_row_t;

  // One pass through the pipeline.
  typedef struct packed {
    tp_kind_e      kind;
    logic          walk;         // acts on super-tag `way` of the set
    logic          maint;        // reports maint_done
    logic          has_line;     // laddr names one line
    laddr_t        laddr;
    part_t         part;
    rslot_t        rslot;
    wslot_t        wslot;
    logic          full;
    logic          credit;
    size_t         size;
    logic          dirty;
    logic          poison;
    logic          ack;
    entry_t        entry;
    way_t          way;
    logic          part_valid;
    part_t         filter_part;
    region_mask_t  regions;
    region_mask_t  mask;
    region_slots_t slots;
    slot_t         scrub_slot;
  } op_t;

  // T2 results of the tags, registered into T3.
  typedef struct packed {
    logic        match_found;  // the super-block has a super-tag
    way_t        match_way;
    logic        present;      // the line is valid
    line_state_t line;
    logic        free_tag;     // a super-tag without valid lines exists
    way_t        free_way;
    way_t        super_way;    // weighted cold-group victim
    logic        super_fail;   // no victim allowed at quota
    logic        at_quota;
    way_t        group_way;
  } lookup_t;

  // A write-back of one line by the pass.
  typedef struct packed {
    laddr_t        laddr;
    part_t         part;
    size_t         size;
    region_mask_t  regions;
    region_slots_t slots;
  } item_info_t;

  // Kinds whose pass can change a partition's occupancy.
  function automatic logic changes_occupancy(tp_kind_e kind);
    return kind == TpInstall || kind == TpInvalidate || kind == TpCleanInvalidate ||
        kind == TpEvictRegions || kind == TpEccInvalidate;
  endfunction

  // INITIALIZATION WALK
  typedef enum logic {
    InitWalk,
    InitDone
  } init_state_e;

  init_state_e init_state_q;
  set_t init_set_q;
  logic clearing;

  assign clearing = init_state_q == InitWalk;
  assign init_done_o = init_state_q == InitDone;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_state_q <= InitWalk;
      init_set_q   <= '0;
    end else if (clearing) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == set_t'(Cfg.Sets - 1)) begin
        init_state_q <= InitDone;
      end
    end
  end

  // PIPELINE STATE
  logic t1_valid_q;
  logic t2_valid_q;
  logic t3_valid_q;
  op_t t1_op_q;
  op_t t2_op_q;
  op_t t3_op_q;
  lookup_t t3_look_q;
  tag_row_t t3_tags_q;
  lru_t t3_lru_q;
  logic retire_valid_q;
  laddr_t retire_laddr_q;
  logic advance;
  logic leave;

  assign advance = !t3_valid_q || leave;

  // T0 ARBITRATION
  logic accept;
  op_t  accept_op;
  set_t t1_set;
  logic t1_changes_occupancy;

  assign t1_set = t1_op_q.laddr[SetMsb:SetLsb];
  assign t1_changes_occupancy = t1_valid_q && changes_occupancy(t1_op_q.kind);

  cf_tagpipe_arb #(
      .Cfg       (Cfg),
      .op_t      (op_t),
      .tp_req_t  (tp_req_t),
      .install_t (install_t),
      .maint_op_t(maint_op_t),
      .scrub_op_t(scrub_op_t)
  ) u_arb (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .can_accept_i          (init_done_o && advance),
      .t1_valid_i            (t1_valid_q),
      .t1_set_i              (t1_set),
      .t1_changes_occupancy_i(t1_changes_occupancy),
      .busy_valid_i          (busy_valid_o),
      .busy_laddr_i          (busy_laddr_o),
      .req_valid_i           (req_valid_i),
      .req_ready_o           (req_ready_o),
      .req_i                 (req_i),
      .install_valid_i       (install_valid_i),
      .install_ready_o       (install_ready_o),
      .install_i             (install_i),
      .maint_valid_i         (maint_valid_i),
      .maint_ready_o         (maint_ready_o),
      .maint_i               (maint_i),
      .scrub_valid_i         (scrub_valid_i),
      .scrub_ready_o         (scrub_ready_o),
      .scrub_i               (scrub_i),
      .accept_o              (accept),
      .accept_op_o           (accept_op)
  );

  // STAGE REGISTERS
  quota_t [Partitions-1:0] occupancy_q;
  lookup_t t2_look;
  tag_row_t t2_tags;
  lru_t t2_lru;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q     <= 1'b0;
      t2_valid_q     <= 1'b0;
      t3_valid_q     <= 1'b0;
      retire_valid_q <= 1'b0;
    end else begin
      retire_valid_q <= leave && t3_op_q.has_line;
      if (advance) begin
        t1_valid_q <= accept;
        t2_valid_q <= t1_valid_q;
        t3_valid_q <= t2_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (leave) begin
      retire_laddr_q <= t3_op_q.laddr;
    end
    if (advance) begin
      t1_op_q   <= accept_op;
      t2_op_q   <= t1_op_q;
      t3_op_q   <= t2_op_q;
      t3_look_q <= t2_look;
      t3_tags_q <= t2_tags;
      t3_lru_q  <= t2_lru;
    end
  end

  // ARRAYS
  logic commit;
  logic tags_write;
  logic lru_write;
  logic bptr_write;
  set_t array_read_set;
  set_t t3_set;
  tag_row_t new_tags;
  lru_t new_lru;

  assign array_read_set = accept_op.laddr[SetMsb:SetLsb];
  assign t3_set = t3_op_q.laddr[SetMsb:SetLsb];

  cf_tagpipe_array #(
      .Sets (Cfg.Sets),
      .Width($bits(tag_row_t))
  ) u_tags (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (accept),
      .read_set_i  (array_read_set),
      .advance_i   (advance),
      .clear_i     (clearing),
      .clear_set_i (init_set_q),
      .commit_i    (commit),
      .write_i     (tags_write),
      .commit_set_i(t3_set),
      .commit_row_i(new_tags),
      .row_o       (t2_tags)
  );

  cf_tagpipe_array #(
      .Sets (Cfg.Sets),
      .Width(LruBits)
  ) u_lru (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (accept),
      .read_set_i  (array_read_set),
      .advance_i   (advance),
      .clear_i     (clearing),
      .clear_set_i (init_set_q),
      .commit_i    (commit),
      .write_i     (lru_write),
      .commit_set_i(t3_set),
      .commit_row_i(new_lru),
      .row_o       (t2_lru)
  );

  // T2 TAG COMPARE AND SET STATE
  line_idx_t t2_line;
  logic [SuperTags-1:0] tag_hit;
  cold_group_t cold_group;
  logic [SuperTags-1:0][SuperLines-1:0] victim_ok;

  assign t2_line = t2_op_q.laddr[LineIndexWidth-1:0];
  assign mshr_lookup_laddr_o = t2_op_q.laddr;

  cf_tagpipe_lookup #(
      .Cfg      (Cfg),
      .tag_row_t(tag_row_t),
      .lookup_t (lookup_t)
  ) u_lookup (
      .tags_i      (t2_tags),
      .lru_i       (t2_lru),
      .tag_i       (t2_op_q.laddr[LineAddrWidth-1:TagLsb]),
      .line_i      (t2_line),
      .install_i   (t2_op_q.kind == TpInstall),
      .walk_i      (t2_op_q.walk),
      .walk_way_i  (t2_op_q.way),
      .part_i      (t2_op_q.part),
      .size_i      (t2_op_q.size),
      .occupancy_i (occupancy_q),
      .quota_i     (quota_i),
      .look_o      (t2_look),
      .tag_hit_o   (tag_hit),
      .victim_ok_o (victim_ok),
      .cold_group_o(cold_group)
  );

  // MSHR lookup at T2, registered with the pass.
  logic t3_mshr_hit_q;
  mshr_idx_t t3_mshr_idx_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      t3_mshr_hit_q <= mshr_lookup_hit_i;
      t3_mshr_idx_q <= mshr_lookup_idx_i;
    end
  end

  // BACK POINTERS
  lookup_t look;
  line_idx_t line3;
  location_t own;
  location_t [SuperLines-1:0] group;
  victim_t [Regions-1:0] victim;
  region_mask_t scrub_mask;
  logic place;
  logic block;
  logic own_free;
  logic placed;
  logic [SuperLines-1:0] evict_group;
  logic [SuperLines-1:0] super_victim;
  way_t target_way;
  region_mask_t alloc_regions;
  location_t alloc;
  region_mask_t victim_evict;
  bptr_row_t new_bptr;

  cf_bptr #(
      .Cfg(Cfg)
  ) u_bptr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_i        (accept),
      .read_set_i    (array_read_set),
      .advance_i     (advance),
      .clear_i       (clearing),
      .clear_set_i   (init_set_q),
      .commit_i      (commit),
      .write_i       (bptr_write),
      .commit_set_i  (t3_set),
      .line_i        (t2_line),
      .tag_hit_i     (tag_hit),
      .group_way_i   (t2_look.group_way),
      .victim_ok_i   (victim_ok),
      .cold_group_i  (cold_group),
      .scrub_slot_i  (t2_op_q.scrub_slot),
      .own_o         (own),
      .group_o       (group),
      .victim_o      (victim),
      .scrub_mask_o  (scrub_mask),
      .place_i       (place),
      .block_i       (block),
      .size_i        (t3_op_q.size),
      .region_alloc_i(alloc_regions),
      .restrict_i    (look.at_quota),
      .own_free_i    (own_free),
      .evict_group_i (evict_group),
      .super_victim_i(super_victim),
      .owner_way_i   (target_way),
      .owner_line_i  (line3),
      .placed_o      (placed),
      .alloc_o       (alloc),
      .victim_evict_o(victim_evict),
      .new_row_o     (new_bptr)
  );

  // T3 DECISION
  // Inputs that can change while T3 holds (allocatable regions, the free MSHR) are
  // latched once the pass has shown a command or taken a write-back entry.
  logic committed_q;
  region_mask_t alloc_regions_q;
  mshr_idx_t free_idx_q;
  mshr_idx_t free_idx;
  op_t op;
  logic unused_walk_way;
  set_t set3;
  tag_t tag3;
  logic is_read;
  logic is_write;
  logic is_install;
  logic is_scrub;
  logic line_maint;
  logic evict_kind;
  logic writeback_kind;
  logic mshr_join;
  logic mshr_alloc;
  logic in_place;
  logic super_needed;
  logic installed;
  logic not_installed;
  logic ecc_match;
  logic from_comp_wb;
  logic [SuperLines-1:0] line_sel;
  logic [SuperLines-1:0] clean_group;
  logic [SuperLines-1:0] group_gone;
  stag_t group_tag;
  part_t new_part;
  logic new_dirty;

  assign alloc_regions = committed_q ? alloc_regions_q : region_alloc_i;
  assign free_idx = committed_q ? free_idx_q : mshr_free_idx_i;
  assign op = t3_op_q;
  assign unused_walk_way = ^op.way;  // consumed at T2
  assign set3 = t3_set;
  assign tag3 = t3_op_q.laddr[LineAddrWidth-1:TagLsb];
  assign line3 = t3_op_q.laddr[LineIndexWidth-1:0];

  assign look = t3_look_q;

  assign is_read = op.kind == TpRead;
  assign is_write = op.kind == TpWrite;
  assign is_install = op.kind == TpInstall;
  assign is_scrub = op.kind == TpScrub;
  assign line_maint = op.kind == TpClean || op.kind == TpInvalidate ||
      op.kind == TpCleanInvalidate || op.kind == TpEvictRegions || op.kind == TpEccInvalidate;
  assign evict_kind = op.kind == TpInvalidate || op.kind == TpCleanInvalidate ||
      op.kind == TpEvictRegions || op.kind == TpEccInvalidate;
  assign writeback_kind = op.kind == TpClean || op.kind == TpCleanInvalidate ||
      op.kind == TpEvictRegions;
  assign group_tag = t3_tags_q[look.group_way];

  assign mshr_join = (is_read || is_write) && t3_mshr_hit_q;
  assign mshr_alloc = (is_read && !t3_mshr_hit_q && !look.present) || (is_write && !t3_mshr_hit_q);

  // install placement
  assign in_place = is_install && look.present && look.line.size == op.size &&
      (own.regions & ~alloc_regions) == '0;
  assign super_needed = is_install && !look.match_found && !look.free_tag;
  assign target_way = look.match_found ? look.match_way :
      (look.free_tag ? look.free_way : look.super_way);
  assign place = t3_valid_q && is_install && !in_place;
  assign block = super_needed && look.super_fail;
  assign own_free = t3_valid_q && is_install && look.present && !in_place;
  assign installed = is_install && (in_place || placed);
  assign not_installed = is_install && !installed;
  assign new_part = look.present ? look.line.part : op.part;
  assign new_dirty = op.dirty || look.line.dirty;
  assign from_comp_wb = not_installed && new_dirty;

  always_comb begin
    for (int unsigned line = 0; line < SuperLines; line++) begin
      super_victim[line] = super_needed && group_tag.lines[line].valid;
    end
  end

  // maintenance lines
  always_comb begin
    ecc_match = look.present && !look.line.dirty && own.regions == op.mask;
    for (int unsigned region = 0; region < Regions; region++) begin
      if (op.mask[region] && own.slots[region] != op.slots[region]) ecc_match = 1'b0;
    end

    line_sel = '0;
    for (int unsigned line = 0; line < SuperLines; line++) begin
      if (op.walk) begin
        line_sel[line] = group_tag.lines[line].valid &&
            (!op.part_valid || group_tag.lines[line].part == op.filter_part) &&
            (op.kind != TpEvictRegions || |(group[line].regions & op.regions));
      end else if (op.kind == TpEccInvalidate) begin
        line_sel[line] = ecc_match && line_idx_t'(line) == line3;
      end else begin
        line_sel[line] = look.present && line_idx_t'(line) == line3;
      end
    end
    if (!t3_valid_q || !line_maint) begin
      line_sel = '0;
    end

    evict_group = evict_kind ? line_sel : '0;
    clean_group = op.kind == TpClean ? line_sel : '0;
    group_gone  = evict_group | (placed ? super_victim : '0);
  end

  line_state_t [Regions-1:0] victim_state;

  always_comb begin
    for (int unsigned region = 0; region < Regions; region++) begin
      victim_state[region] = t3_tags_q[victim[region].way].lines[victim[region].line];
    end
  end

  // WRITE-BACK ITEMS
  // Group lines (a super-block victim or the lines a maintenance pass acts on) come first,
  // then the victim line of each region. Every read of old data is issued before the
  // pass's own command.
  logic [Items-1:0] item_need;
  item_info_t [Items-1:0] item_info;

  always_comb begin
    for (int unsigned line = 0; line < SuperLines; line++) begin
      item_need[line] = group_tag.lines[line].dirty &&
          ((line_sel[line] && writeback_kind) || (placed && super_victim[line]));
      item_info[line].laddr = {group_tag.tag, set3, line_idx_t'(line)};
      item_info[line].part = group_tag.lines[line].part;
      item_info[line].size = group_tag.lines[line].size;
      item_info[line].regions = group[line].regions;
      item_info[line].slots = group[line].slots;
    end
    for (int unsigned region = 0; region < Regions; region++) begin
      item_need[SuperLines+region] = victim_evict[region] && victim_state[region].dirty;
      item_info[SuperLines+region].laddr = {
        t3_tags_q[victim[region].way].tag, set3, victim[region].line
      };
      item_info[SuperLines+region].part = victim_state[region].part;
      item_info[SuperLines+region].size = victim_state[region].size;
      item_info[SuperLines+region].regions = victim[region].place.regions;
      item_info[SuperLines+region].slots = victim[region].place.slots;
    end
  end

  // FINAL COMMAND
  logic  final_valid;
  logic  final_wbuf;
  dcmd_t final_cmd;

  always_comb begin
    final_valid = 1'b0;
    final_wbuf = 1'b0;
    final_cmd = '0;
    final_cmd.set = set3;
    final_cmd.laddr = op.laddr;
    final_cmd.part = new_part;
    final_cmd.sink = SinkNone;
    if ((is_read || is_write) && !t3_mshr_hit_q && look.present) begin
      final_valid = 1'b1;
      final_cmd.kind = DcRead;
      final_cmd.mask = own.regions;
      final_cmd.slots = own.slots;
      final_cmd.size = look.line.size;
      final_cmd.dirty = look.line.dirty;
      final_cmd.sink = is_read ? SinkReturn : SinkMshr;
      final_cmd.rslot = op.rslot;
      final_cmd.mshr = free_idx;
    end else if (installed && op.size != '0) begin
      final_valid = 1'b1;
      final_cmd.kind = DcWrite;
      final_cmd.mask = in_place ? own.regions : alloc.regions;
      final_cmd.slots = in_place ? own.slots : alloc.slots;
      final_cmd.size = op.size;
      final_cmd.entry = op.entry;
      final_cmd.poison = op.poison;
      final_cmd.dirty = new_dirty;
    end else if (from_comp_wb) begin
      final_valid = 1'b1;
      final_wbuf = 1'b1;
      final_cmd.kind = DcWbFromComp;
      final_cmd.size = op.size;
      final_cmd.entry = op.entry;
      final_cmd.dirty = 1'b1;
    end else if (is_scrub && scrub_mask != '0) begin
      final_valid = 1'b1;
      final_cmd.kind = DcScrub;
      final_cmd.mask = scrub_mask;
      final_cmd.slots = {Regions{op.scrub_slot}};
    end
    if (!t3_valid_q) begin
      final_valid = 1'b0;
    end
  end

  // T3 SEQUENCE
  // One command per cycle: the write-back reads first, each once its buffer entry is
  // taken, then the pass's own command. The pass leaves with its last command.
  logic [Items-1:0] issued_q;
  logic allocated_q;
  wbuf_idx_t wbuf_idx_q;
  logic [Items-1:0] pending;
  logic have_item;
  item_t current;
  logic last_item;
  logic need_entry;
  logic entry_now;
  logic entry_ready;
  wbuf_idx_t entry_idx;
  logic cmd_fire;

  always_comb begin
    pending   = t3_valid_q ? (item_need & ~issued_q) : '0;
    have_item = |pending;
    current   = '0;
    for (int item = Items - 1; item >= 0; item--) begin
      if (pending[item]) current = item_t'(item);
    end
    last_item = have_item && (pending & ~(Items'(1) << current)) == '0;
  end

  assign need_entry = have_item || (final_valid && final_wbuf);
  assign entry_now = wbuf_alloc_ok_i && !wbuf_alloc_wait_i;
  assign entry_ready = allocated_q || entry_now;
  assign entry_idx = allocated_q ? wbuf_idx_q : wbuf_alloc_idx_i;
  assign wbuf_alloc_laddr_o = have_item ? item_info[current].laddr : op.laddr;
  assign wbuf_waiting_o = need_entry && !entry_ready;
  assign wb_alloc_valid_o = need_entry && !allocated_q && entry_now;

  always_comb begin
    wb_alloc_o = '0;
    wb_alloc_o.idx = wbuf_alloc_idx_i;
    wb_alloc_o.overwrite = wbuf_alloc_overwrite_i;
    wb_alloc_o.laddr = wbuf_alloc_laddr_o;
    wb_alloc_o.part = have_item ? item_info[current].part : new_part;
  end

  always_comb begin
    dcmd_o = final_cmd;
    if (have_item) begin
      dcmd_o = '0;
      dcmd_o.kind = DcRead;
      dcmd_o.set = set3;
      dcmd_o.mask = item_info[current].regions;
      dcmd_o.slots = item_info[current].slots;
      dcmd_o.size = item_info[current].size;
      dcmd_o.sink = SinkWbuf;
      dcmd_o.wbuf = entry_idx;
      dcmd_o.dirty = 1'b1;
      dcmd_o.laddr = item_info[current].laddr;
      dcmd_o.part = item_info[current].part;
    end else if (final_wbuf) begin
      dcmd_o.wbuf = entry_idx;
    end
  end

  assign dcmd_valid_o = have_item ? entry_ready : (final_valid && (!final_wbuf || entry_ready));
  assign cmd_fire = dcmd_valid_o && dcmd_ready_i;
  assign leave = t3_valid_q && ((!have_item && (!final_valid || cmd_fire)) ||
      (last_item && !final_valid && cmd_fire));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= 1'b0;
      issued_q    <= '0;
      allocated_q <= 1'b0;
    end else if (advance) begin
      committed_q <= 1'b0;
      issued_q    <= '0;
      allocated_q <= 1'b0;
    end else begin
      committed_q <= committed_q || dcmd_valid_o || wb_alloc_valid_o;
      if (cmd_fire && have_item) begin
        issued_q[current] <= 1'b1;
      end
      if (cmd_fire) begin
        allocated_q <= 1'b0;
      end else if (wb_alloc_valid_o) begin
        allocated_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!committed_q) begin
      alloc_regions_q <= region_alloc_i;
      free_idx_q <= mshr_free_idx_i;
    end
    if (wb_alloc_valid_o) begin
      wbuf_idx_q <= wbuf_alloc_idx_i;
    end
  end

  // NEW ROWS
  always_comb begin
    new_tags = t3_tags_q;
    for (int unsigned line = 0; line < SuperLines; line++) begin
      if (group_gone[line]) begin
        new_tags[look.group_way].lines[line] = '0;
      end else if (clean_group[line]) begin
        new_tags[look.group_way].lines[line].dirty = 1'b0;
      end
    end
    for (int unsigned region = 0; region < Regions; region++) begin
      if (victim_evict[region]) begin
        new_tags[victim[region].way].lines[victim[region].line] = '0;
      end
    end
    if (installed) begin
      if (!look.match_found) begin
        new_tags[target_way].tag = tag3;
      end
      new_tags[target_way].lines[line3] = '{
          valid: 1'b1,
          dirty: new_dirty,
          size: op.size,
          part: new_part
      };
    end else if (not_installed && look.present) begin
      new_tags[look.match_way].lines[line3] = '0;
    end
  end

  always_comb begin
    new_lru = t3_lru_q;
    if (installed) begin
      new_lru = lru_touch(t3_lru_q, target_way);
    end else if (is_read && !t3_mshr_hit_q && look.present) begin
      new_lru = lru_touch(t3_lru_q, look.match_way);
    end
  end

  assign tags_write = is_install || |line_sel;
  assign bptr_write = own_free || placed || |evict_group;
  assign lru_write = installed || (is_read && !t3_mshr_hit_q && look.present);
  assign commit = leave && (tags_write || bptr_write || lru_write);

  // OCCUPANCY
  delta_t [Partitions-1:0] gained;
  delta_t [Partitions-1:0] lost;

  always_comb begin
    gained = '0;
    lost   = '0;
    if (is_install && !in_place) begin
      if (installed) gained[new_part] += delta_t'(op.size);
      if (look.present) lost[look.line.part] += delta_t'(look.line.size);
    end
    for (int unsigned line = 0; line < SuperLines; line++) begin
      if (group_gone[line]) begin
        lost[group_tag.lines[line].part] += delta_t'(group_tag.lines[line].size);
      end
    end
    for (int unsigned region = 0; region < Regions; region++) begin
      if (victim_evict[region]) begin
        lost[victim_state[region].part] += delta_t'(victim_state[region].size);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else if (leave) begin
      for (int unsigned part = 0; part < Partitions; part++) begin
        occupancy_q[part] <= occupancy_q[part] + quota_t'(gained[part]) - quota_t'(lost[part]);
      end
    end
  end

  assign occupancy_o = occupancy_q;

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
    mshr_req_o.wbuf  = wbuf_fwd_idx_i;
    mshr_req_o.dirty = look.line.dirty;
    mshr_req_o.write = is_write;
    mshr_req_o.rslot = op.rslot;
    mshr_req_o.wslot = op.wslot;
    mshr_req_o.full  = op.full;
  end

  assign mshr_req_valid_o = leave && (mshr_join || mshr_alloc);
  assign fwd_req_valid_o  = leave && mshr_alloc && mshr_req_o.src == SrcWbuf;

  always_comb begin
    fwd_req_o = '0;
    fwd_req_o.wbuf = wbuf_fwd_idx_i;
    fwd_req_o.mshr = free_idx;
  end

  // ACKNOWLEDGES
  assign wr_ack_valid_o = leave && (is_write || (is_install && op.ack));
  assign wr_ack_wslot_o = op.wslot;
  assign credit_return_o = leave && op.credit && !mshr_alloc;
  assign maint_done_o = leave && op.maint;
  assign install_done_valid_o = leave && is_install;

  always_comb begin
    install_done_o = '0;
    install_done_o.entry = op.entry;
    install_done_o.data_needed = final_valid &&
        (final_cmd.kind == DcWrite || final_cmd.kind == DcWbFromComp);
  end

  // EVENTS
  always_comb begin
    events_o = '0;
    if (leave) begin
      events_o.read_hit = is_read && !t3_mshr_hit_q && look.present;
      events_o.read_miss = is_read && !t3_mshr_hit_q && !look.present;
      events_o.write_hit = (is_write && !t3_mshr_hit_q && look.present) ||
          (is_install && op.ack && look.present);
      events_o.write_miss = (is_write && !t3_mshr_hit_q && !look.present) ||
          (is_install && op.ack && !look.present);
      events_o.merge = mshr_join;
      events_o.eviction = |victim_evict || (placed && |super_victim);
    end
  end

  // BUSY LINES
  always_comb begin
    busy_valid_o    = '0;
    busy_laddr_o    = '0;
    busy_valid_o[1] = retire_valid_q;
    busy_laddr_o[1] = retire_laddr_q;
    busy_valid_o[2] = t1_valid_q && t1_op_q.has_line;
    busy_laddr_o[2] = t1_op_q.laddr;
    busy_valid_o[3] = t2_valid_q && t2_op_q.has_line;
    busy_laddr_o[3] = t2_op_q.laddr;
    busy_valid_o[4] = t3_valid_q && op.has_line;
    busy_laddr_o[4] = t3_op_q.laddr;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic rows_consistent;

  // Every valid line owns exactly its size in slots of distinct regions, and every owned
  // slot points to a valid line.
  always_comb begin
    rows_consistent = 1'b1;
    for (int unsigned way = 0; way < SuperTags; way++) begin
      for (int unsigned line = 0; line < SuperLines; line++) begin
        int unsigned  count;
        region_mask_t seen;
        count = 0;
        seen  = '0;
        for (int unsigned slot = 0; slot < SetSlots; slot++) begin
          if (new_bptr[slot].valid && new_bptr[slot].way == way_t'(way) &&
              new_bptr[slot].line == line_idx_t'(line)) begin
            count++;
            if (seen[slot/RegionSlots]) rows_consistent = 1'b0;
            seen[slot/RegionSlots] = 1'b1;
          end
        end
        if (new_tags[way].lines[line].valid) begin
          if (count != 32'(new_tags[way].lines[line].size)) rows_consistent = 1'b0;
        end else if (count != 0) begin
          rows_consistent = 1'b0;
        end
      end
    end
  end

  // Ingress withdraws an offer when a hold starts on its line, so the request port has
  // no stability property.

  install_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_valid_i && !install_ready_o |=> install_valid_i && $stable(
      install_i
  ));

  maint_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_valid_i && !maint_ready_o |=> maint_valid_i && $stable(
      maint_i
  ));

  scrub_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scrub_valid_i && !scrub_ready_o |=> scrub_valid_i && $stable(
      scrub_i
  ));

  dcmd_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dcmd_valid_o && !dcmd_ready_i |=> dcmd_valid_o && $stable(
      dcmd_o
  ));

  wb_alloc_with_command_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_alloc_valid_o |-> dcmd_valid_o);

  nothing_before_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_o |-> !accept);

  one_op_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(t1_valid_q && t2_valid_q && t1_op_q.has_line && t2_op_q.has_line &&
        t1_op_q.laddr == t2_op_q.laddr) &&
      !(t1_valid_q && t3_valid_q && t1_op_q.has_line && t3_op_q.has_line &&
        t1_op_q.laddr == t3_op_q.laddr) &&
      !(t2_valid_q && t3_valid_q && t2_op_q.has_line && t3_op_q.has_line &&
        t2_op_q.laddr == t3_op_q.laddr));

  same_set_bubble_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t2_valid_q && t3_valid_q |-> t2_op_q.laddr[SetMsb:SetLsb] != t3_set);

  mshr_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_req_valid_o && mshr_req_o.alloc |-> mshr_free_valid_i || committed_q);

  full_write_joins_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leave && is_write && op.full |-> t3_mshr_hit_q);

  allocation_allowed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t3_valid_q && placed && !committed_q |-> (alloc.regions & ~region_alloc_i) == '0);

  victim_not_own_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t3_valid_q && look.present |-> !(|(victim_evict & {Regions{1'b1}}) &&
      ((victim_evict[0] && victim[0].way == look.match_way && victim[0].line == line3) ||
       (victim_evict[1] && victim[1].way == look.match_way && victim[1].line == line3) ||
       (victim_evict[2] && victim[2].way == look.match_way && victim[2].line == line3) ||
       (victim_evict[3] && victim[3].way == look.match_way && victim[3].line == line3))));

  lru_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> !$isunknown(new_lru));

  ownership_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> rows_consistent);

  occupancy_no_wrap_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leave |-> occupancy_q[0] + quota_t'(gained[0]) >= quota_t'(lost[0]) &&
      occupancy_q[1] + quota_t'(gained[1]) >= quota_t'(lost[1]) &&
      occupancy_q[2] + quota_t'(gained[2]) >= quota_t'(lost[2]) &&
      occupancy_q[3] + quota_t'(gained[3]) >= quota_t'(lost[3]));
`endif

endmodule
