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
    parameter type pf_trigger_t = logic,
    parameter int unsigned ReadCopies = 4,  // the two super-tag halves, LRU and back pointers
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned SetWidth = set_width(Cfg),
    localparam int unsigned WslotWidth = index_width(Cfg.WriteSlots),
    localparam int unsigned MshrWidth = index_width(Cfg.Mshrs),
    localparam int unsigned WbufWidth = index_width(Cfg.WbufEntries),
    localparam int unsigned FreeWidth = $clog2(Cfg.WbufEntries + 1),
    localparam int unsigned Items = 2 * SuperLines,  // write-backs of one pass
    localparam int unsigned AllocPorts = Items + 1,
    localparam int unsigned BoundWidth = $clog2(Items + 2)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    input  logic                                   req_valid_i,
    output logic                                   req_ready_o,
    input  tp_req_t                                req_i,
    input  logic    [ReadCopies-1:0][SetWidth-1:0] req_set_i,

    input  logic     install_valid_i,
    output logic     install_ready_o,
    input  install_t install_i,

    output logic          install_done_valid_o,
    output install_done_t install_done_o,

    input  logic      maint_valid_i,
    output logic      maint_ready_o,
    input  maint_op_t maint_i,
    input  logic      ecc_pending_i,  // the ECC request queue holds a request

    input  logic      scrub_valid_i,
    output logic      scrub_ready_o,
    input  scrub_op_t scrub_i,

    output logic maint_done_o,

    output logic [     TpPasses-1:0]                    write_valid_o,  // write passes in T1 to T3
    output logic [     TpPasses-1:0][     SetWidth-1:0] write_set_o,
    output logic [     TpStages-1:0]                    busy_valid_o,
    output logic [     TpStages-1:0][LineAddrWidth-1:0] busy_laddr_o,
    output logic                                        grant_valid_o,  // T0 may grant this line
    output logic [LineAddrWidth-1:0]                    grant_laddr_o,  // to an ECC invalidation

    input logic [Cfg.CompEntries-1:0] comp_busy_valid_i,
    input logic [Cfg.CompEntries-1:0][LineAddrWidth-1:0] comp_busy_laddr_i,
    input logic [3:0] comp_in_valid_i,  // write, fill and write path
    input logic [3:0][LineAddrWidth-1:0] comp_in_laddr_i,
    input logic [Cfg.Mshrs-1:0] mshr_valid_i,
    input logic [Cfg.Mshrs-1:0][LineAddrWidth-1:0] mshr_laddr_i,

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

    output logic      [LineAddrWidth-1:0]                wbuf_fwd_laddr_o,
    input  logic                                         wbuf_fwd_hit_i,
    input  logic      [    WbufWidth-1:0]                wbuf_fwd_idx_i,
    input  logic      [    FreeWidth-1:0]                wbuf_free_count_i,
    input  logic      [        Items-1:0][WbufWidth-1:0] wbuf_free_list_i,
    output logic                                         wbuf_waiting_o,
    output logic      [    FreeWidth-1:0]                wbuf_alloc_limit_o,
    output logic      [   AllocPorts-1:0]                wb_alloc_valid_o,
    output wb_alloc_t [   AllocPorts-1:0]                wb_alloc_o,
    output logic                                         fwd_req_valid_o,
    output fwd_req_t                                     fwd_req_o,
    input  logic                                         wbuf_line_busy_i,    // entry or tracker

    output logic        pf_trigger_valid_o,
    output pf_trigger_t pf_trigger_o,
    output logic        pf_credit_return_o,  // a prefetch pass dropped in the cycle before

    output logic                      dcmd_valid_o,
    input  logic                      dcmd_ready_i,
    output dcmd_t                     dcmd_o,
    output logic [DcmdCountWidth-1:0] dcmd_count_o,  // command queue entries
    output logic                      dcmd_pop_o,    // one leaves for the data path

    input  region_mask_t                                  region_alloc_i,
    input  logic         [Partitions-1:0][QuotaWidth-1:0] quota_i,
    output logic         [Partitions-1:0][QuotaWidth-1:0] occupancy_o,

    input  bypass_mode_e                          bypass_mode_i,
    input  size_t                                 bypass_min_size_i,
    input  logic                                  read_issue_valid_i,
    input  logic         [     LineAddrWidth-1:0] read_issue_laddr_i,
    output logic         [SelectorFieldWidth-1:0] bypass_selector_o,
    output logic                                  bypass_follower_aware_o,

    output cf_events_t events_o
);

  import cf_tagpipe_pkg::*;

  localparam int unsigned TagWidth = tag_width(Cfg);
  localparam int unsigned RslotWidth = index_width(Cfg.ReturnSlots);
  localparam int unsigned EntryWidth = index_width(Cfg.CompEntries);
  localparam int unsigned CmdDepth = CommandDepth;

  localparam int unsigned SetLsb = LineIndexWidth;
  localparam int unsigned SetMsb = SetWidth + LineIndexWidth - 1;
  localparam int unsigned TagLsb = SetWidth + LineIndexWidth;

  typedef logic [LineAddrWidth-1:0] laddr_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [RslotWidth-1:0] rslot_t;
  typedef logic [WslotWidth-1:0] wslot_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [QuotaWidth-1:0] quota_t;

  // One command queue entry per pass: its victim reads, then its own command.
  typedef struct packed {
    region_mask_t         mask;
    region_slots_t        slots;
    size_t                size;
    logic [WbufWidth-1:0] wbuf;
    laddr_t               laddr;
  } victim_read_t;

  typedef struct packed {
    logic [Items-1:0]         reads;
    victim_read_t [Items-1:0] read;
    logic                     final_valid;
    dcmd_t                    final_cmd;
  } pass_t;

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
    logic          credit;
    logic          atomic;       // acknowledged by its walk, not at T3
    size_t         size;
    logic          dirty;
    logic          poison;
    logic          ack;
    logic          prefetch;     // install of a prefetch fill
    logic          clean_fill;   // install that may be bypassed
    entry_t        entry;
    way_t          way;
    logic          part_valid;
    part_t         filter_part;
    logic          range_valid;
    laddr_t        range_first;
    laddr_t        range_last;
    region_mask_t  regions;
    region_mask_t  mask;
    region_slots_t slots;
    slot_t         scrub_slot;
  } op_t;

  // T2 results of the tags, registered into T3.
  typedef struct packed {
    logic                  match_found;  // the super-block has a super-tag
    way_t                  match_way;
    logic                  present;      // the line is valid
    line_state_t           line;
    logic                  free_tag;     // a super-tag without valid lines exists
    way_t                  free_way;
    way_t                  super_way;    // weighted cold-group victim
    logic                  super_fail;   // no victim allowed at quota
    logic                  at_quota;
    way_t                  group_way;
    logic [SuperLines-1:0] in_range;     // lines of a range walk inside its range
  } lookup_t;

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

  // T0 ARBITRATION
  logic can_grant;
  logic accept;
  op_t accept_op;
  logic [TpStages-1:0] busy_valid;
  logic [TpStages-1:0][LineAddrWidth-1:0] busy_laddr;
  logic [ReadCopies-1:0] array_read;
  set_t [ReadCopies-1:0] array_read_set;

  cf_tagpipe_arb #(
      .Cfg       (Cfg),
      .op_t      (op_t),
      .tp_req_t  (tp_req_t),
      .install_t (install_t),
      .maint_op_t(maint_op_t),
      .scrub_op_t(scrub_op_t),
      .ReadCopies(ReadCopies)
  ) u_arb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .can_accept_i     (init_done_o && can_grant),
      .busy_valid_i     (busy_valid),
      .busy_laddr_i     (busy_laddr),
      .comp_busy_valid_i(comp_busy_valid_i),
      .comp_busy_laddr_i(comp_busy_laddr_i),
      .comp_in_valid_i  (comp_in_valid_i),
      .comp_in_laddr_i  (comp_in_laddr_i),
      .mshr_valid_i     (mshr_valid_i),
      .mshr_laddr_i     (mshr_laddr_i),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready_o),
      .req_i            (req_i),
      .req_set_i        (req_set_i),
      .install_valid_i  (install_valid_i),
      .install_ready_o  (install_ready_o),
      .install_i        (install_i),
      .maint_valid_i    (maint_valid_i),
      .maint_ready_o    (maint_ready_o),
      .maint_i          (maint_i),
      .ecc_pending_i    (ecc_pending_i),
      .scrub_valid_i    (scrub_valid_i),
      .scrub_ready_o    (scrub_ready_o),
      .scrub_i          (scrub_i),
      .accept_o         (accept),
      .accept_op_o      (accept_op),
      .read_o           (array_read),
      .read_set_o       (array_read_set),
      .grant_valid_o    (grant_valid_o),
      .grant_laddr_o    (grant_laddr_o)
  );

  // PASS FLOW
  logic leave;
  logic interlock;
  stage_ctrl_t stage;
  op_t t2_op;
  logic t3_valid;
  op_t t3_op;
  logic rows_kept;

  cf_tagpipe_flow #(
      .Cfg (Cfg),
      .op_t(op_t)
  ) u_flow (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .can_grant_o (can_grant),
      .grant_i     (accept),
      .grant_op_i  (accept_op),
      .leave_i     (leave),
      .rows_kept_i (rows_kept),
      .interlock_o (interlock),
      .stage_o     (stage),
      .t2_op_o     (t2_op),
      .t3_valid_o  (t3_valid),
      .t3_op_o     (t3_op),
      .busy_valid_o(busy_valid),
      .busy_laddr_o(busy_laddr),
      .write_valid_o(write_valid_o),
      .write_set_o (write_set_o)
  );

  assign busy_valid_o = busy_valid;
  assign busy_laddr_o = busy_laddr;

  // ARRAYS
  logic commit;
  logic tags_write;
  logic lru_write;
  logic bptr_write;
  set_t t3_set;
  tag_row_t t2_tags;
  lru_t t2_lru;
  tag_row_t new_tags;
  lru_t new_lru;

  assign t3_set = t3_op.laddr[SetMsb:SetLsb];

  // The super-tags are kept in two arrays of eight. One array of all sixteen is too wide
  // for register-file macros and would fall back to a bank pair, whose live-bank table lies
  // in front of every macro address pin.
  localparam int unsigned TagHalves = 2;
  localparam int unsigned HalfTags = SuperTags / TagHalves;
  localparam int unsigned LruCopy = TagHalves;
  localparam int unsigned BptrCopy = TagHalves + 1;

  if (ReadCopies != BptrCopy + 1) begin : g_copies_mismatch
    $error("one read copy per array is needed");
  end

  logic [TagHalves-1:0] tags_copy;

  for (genvar half = 0; half < TagHalves; half++) begin : g_tags
    cf_tagpipe_array #(
        .Sets (Cfg.Sets),
        .Width(HalfTags * $bits(stag_t))
    ) u_tags (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .read_i      (array_read[half]),
        .read_set_i  (array_read_set[half]),
        .stage_i     (stage),
        .clear_i     (clearing),
        .clear_set_i (init_set_q),
        .commit_i    (commit),
        .write_i     (tags_write),
        .commit_set_i(t3_set),
        .commit_row_i(new_tags[half*HalfTags+:HalfTags]),
        .row_o       (t2_tags[half*HalfTags+:HalfTags]),
        .copy_o      (tags_copy[half])
    );
  end

  // The back-pointer victims take the cold group from their own copy of the top LRU nodes,
  // which keeps their many loads off the cold group of the lookup and the write-back bound.
  localparam int unsigned ColdNodes = 3;

  logic [ColdNodes-1:0] lru_cold_nodes;
  cold_group_t victim_cold_group;

  assign victim_cold_group = lru_cold_group(lru_t'(lru_cold_nodes));

  cf_tagpipe_array #(
      .Sets     (Cfg.Sets),
      .Width    (LruBits),
      .CopyWidth(ColdNodes)
  ) u_lru (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (array_read[LruCopy]),
      .read_set_i  (array_read_set[LruCopy]),
      .stage_i     (stage),
      .clear_i     (clearing),
      .clear_set_i (init_set_q),
      .commit_i    (commit),
      .write_i     (lru_write),
      .commit_set_i(t3_set),
      .commit_row_i(new_lru),
      .row_o       (t2_lru),
      .copy_o      (lru_cold_nodes)
  );

  // T2 TAG COMPARE AND SET STATE
  quota_t [Partitions-1:0] occupancy;
  quota_t [Partitions-1:0] occupancy_held;
  logic [Partitions-1:0][DeltaWidth-1:0] gained;
  logic [Partitions-1:0][DeltaWidth-1:0] lost;
  lookup_t t2_look;
  line_idx_t t2_line;
  logic [SuperTags-1:0] tag_hit;
  cold_group_t cold_group;
  part_t charge_part;
  logic [SuperTags-1:0][SuperLines-1:0] line_valid;
  logic [SuperTags-1:0][SuperLines-1:0] line_dirty;
  part_t [SuperTags-1:0][SuperLines-1:0] line_part;
  way_t [1:0] super_ways;

  assign t2_line = t2_op.laddr[LineIndexWidth-1:0];

  // The rest of the pass is read from T3.
  logic unused_t2_op;
  assign unused_t2_op = ^{t2_op, tags_copy, cold_group};
  assign mshr_lookup_laddr_o = t2_op.laddr;

  cf_tagpipe_lookup #(
      .Cfg      (Cfg),
      .tag_row_t(tag_row_t),
      .lookup_t (lookup_t)
  ) u_lookup (
      .tags_i(t2_tags),
      .lru_i(t2_lru),
      .tag_i(t2_op.laddr[LineAddrWidth-1:TagLsb]),
      .set_i(t2_op.laddr[SetMsb:SetLsb]),
      .line_i(t2_line),
      .install_i(t2_op.kind == TpInstall),
      .walk_i(t2_op.walk),
      .walk_way_i(t2_op.way),
      .range_valid_i(t2_op.range_valid),
      .range_first_i(t2_op.range_first),
      .range_last_i(t2_op.range_last),
      .part_i(t2_op.part),
      .size_i(t2_op.size),
      .occupancy_i(occupancy_held),
      .gained_i(gained),
      .lost_i(lost),
      .quota_i(quota_i),
      .look_o(t2_look),
      .tag_hit_o(tag_hit),
      .charge_part_o(charge_part),
      .cold_group_o(cold_group),
      .super_ways_o(super_ways)
  );

  always_comb begin
    for (int unsigned way = 0; way < SuperTags; way++) begin
      for (int unsigned line = 0; line < SuperLines; line++) begin
        line_valid[way][line] = t2_tags[way].lines[line].valid;
        line_dirty[way][line] = t2_tags[way].lines[line].dirty;
        line_part[way][line]  = t2_tags[way].lines[line].part;
      end
    end
  end

  // BACK POINTERS
  location_t own;
  location_t [SuperLines-1:0] group;
  victim_t [Regions-1:0] victim;
  bptr_t [Regions-1:0] scrub_owner;
  region_mask_t [1:0] dirty_victims;
  region_mask_t free_regions;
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

  cf_bptr #(
      .Cfg(Cfg)
  ) u_bptr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_i         (array_read[BptrCopy]),
      .read_set_i     (array_read_set[BptrCopy]),
      .stage_i        (stage),
      .clear_i        (clearing),
      .clear_set_i    (init_set_q),
      .commit_i       (commit),
      .write_i        (bptr_write),
      .commit_set_i   (t3_set),
      .line_i         (t2_line),
      .tag_hit_i      (tag_hit),
      .group_way_i    (t2_look.group_way),
      .line_valid_i   (line_valid),
      .line_dirty_i   (line_dirty),
      .line_part_i    (line_part),
      .at_quota_i     (t2_look.at_quota),
      .charge_part_i  (charge_part),
      .cold_group_i   (victim_cold_group),
      .scrub_slot_i   (t2_op.scrub_slot),
      .dirty_victims_o(dirty_victims),
      .free_regions_o (free_regions),
      .own_o          (own),
      .group_o        (group),
      .victim_o       (victim),
      .scrub_owner_o  (scrub_owner),
      .place_i        (place),
      .block_i        (block),
      .size_i         (t3_op.size),
      .region_alloc_i (alloc_regions),
      .restrict_i     (restrict_victims),
      .own_free_i     (own_free),
      .evict_group_i  (evict_group),
      .super_victim_i (super_victim),
      .owner_way_i    (target_way),
      .owner_line_i   (t3_op.laddr[LineIndexWidth-1:0]),
      .placed_o       (placed),
      .alloc_o        (alloc),
      .victim_evict_o (victim_evict),
      .new_row_o      (new_bptr)
  );

  // COMPRESSIBILITY-AWARE BYPASS
  logic [1:0] t2_bypass;
  logic t3_bypass;
  logic t3_low_priority;
  logic bypass_move;
  logic bypass_need_free;
  logic bypass_need_tag;
  logic bypass_need_quota;
  logic bypass_aware;
  logic bypass_decided;
  logic bypass_low_priority;
  logic bypass_leader_normal;
  logic bypass_leader_aware;
  logic [InstallCountWidth-1:0] bypass_install_count;

  // The decision of the T2 pass is also tapped by the testbench.
  logic unused_bypass_taps;
  assign unused_bypass_taps = ^{
    t2_bypass,
    bypass_move,
    bypass_need_free,
    bypass_need_tag,
    bypass_need_quota,
    bypass_aware,
    bypass_decided,
    bypass_low_priority,
    bypass_leader_normal,
    bypass_leader_aware,
    bypass_install_count
  };

  cf_tagpipe_bypass #(
      .Cfg(Cfg)
  ) u_bypass (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mode_i            (bypass_mode_i),
      .min_size_i        (bypass_min_size_i),
      .read_issue_valid_i(read_issue_valid_i),
      .read_issue_laddr_i(read_issue_laddr_i),
      .t2_move_i         (stage.t2_move),
      .t2_set_i          (t2_op.laddr[SetMsb:SetLsb]),
      .t2_install_i      (t2_op.kind == TpInstall),
      .t2_clean_fill_i   (t2_op.clean_fill),
      .t2_size_i         (t2_op.size),
      .t2_present_i      (t2_look.present),
      .t2_match_found_i  (t2_look.match_found),
      .t2_free_tag_i     (t2_look.free_tag),
      .t2_at_quota_i     (t2_look.at_quota),
      .t2_free_regions_i (free_regions),
      .region_alloc_i    (region_alloc_i),
      .move_o            (bypass_move),
      .need_free_o       (bypass_need_free),
      .need_tag_o        (bypass_need_tag),
      .need_quota_o      (bypass_need_quota),
      .aware_o           (bypass_aware),
      .bypass_o          (bypass_decided),
      .low_priority_o    (bypass_low_priority),
      .bypass_of_o       (t2_bypass),
      .leader_normal_o   (bypass_leader_normal),
      .leader_aware_o    (bypass_leader_aware),
      .install_count_o   (bypass_install_count),
      .t3_bypass_o       (t3_bypass),
      .t3_low_priority_o (t3_low_priority),
      .selector_o        (bypass_selector_o),
      .follower_aware_o  (bypass_follower_aware_o)
  );

  // T3 DECISION
  logic [Items-1:0] item_need;
  dcmd_t [Items-1:0] item_cmd;
  logic final_valid;
  logic final_wbuf;
  dcmd_t final_cmd;
  logic committed;
  logic [BoundWidth-1:0] writeback_bound;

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
      .rst_ni              (rst_ni),
      .t2_move_i           (stage.t2_move),
      .t2_op_i             (t2_op),
      .t2_look_i           (t2_look),
      .t2_tags_i           (t2_tags),
      .t2_lru_i            (t2_lru),
      .mshr_lookup_hit_i   (mshr_lookup_hit_i),
      .mshr_lookup_idx_i   (mshr_lookup_idx_i),
      .t2_super_ways_i     (super_ways),
      .t2_dirty_victims_i  (dirty_victims),
      .t3_valid_i          (t3_valid),
      .t3_op_i             (t3_op),
      .leave_i             (leave),
      .committed_i         (committed),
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
      .item_need_o         (item_need),
      .item_cmd_o          (item_cmd),
      .final_valid_o       (final_valid),
      .final_wbuf_o        (final_wbuf),
      .final_cmd_o         (final_cmd),
      .new_tags_o          (new_tags),
      .new_lru_o           (new_lru),
      .bound_o             (writeback_bound),
      .tags_write_o        (tags_write),
      .lru_write_o         (lru_write),
      .rows_kept_o         (rows_kept),
      .region_alloc_i      (region_alloc_i),
      .occupancy_o         (occupancy),
      .occupancy_held_o    (occupancy_held),
      .gained_o            (gained),
      .lost_o              (lost),
      .mshr_free_valid_i   (mshr_free_valid_i),
      .mshr_free_idx_i     (mshr_free_idx_i),
      .mshr_req_valid_o    (mshr_req_valid_o),
      .mshr_req_o          (mshr_req_o),
      .wbuf_fwd_laddr_o    (wbuf_fwd_laddr_o),
      .wbuf_fwd_hit_i      (wbuf_fwd_hit_i),
      .wbuf_fwd_idx_i      (wbuf_fwd_idx_i),
      .fwd_req_valid_o     (fwd_req_valid_o),
      .fwd_req_o           (fwd_req_o),
      .wbuf_line_busy_i    (wbuf_line_busy_i),
      .pf_trigger_valid_o  (pf_trigger_valid_o),
      .pf_trigger_o        (pf_trigger_o),
      .pf_credit_return_o  (pf_credit_return_o),
      .wr_ack_valid_o      (wr_ack_valid_o),
      .wr_ack_wslot_o      (wr_ack_wslot_o),
      .credit_return_o     (credit_return_o),
      .maint_done_o        (maint_done_o),
      .install_done_valid_o(install_done_valid_o),
      .install_done_o      (install_done_o),
      .events_o            (events_o)
  );

  assign occupancy_o = occupancy;
  assign commit = leave && (tags_write || bptr_write || lru_write);

  // T3 LEAVE AND COMMAND QUEUE
  // A bypassed install has no command, so it leaves without queue room.
  logic  cmd_room;
  logic  cmd_push;
  pass_t cmd;

  cf_tagpipe_seq #(
      .Cfg       (Cfg),
      .dcmd_t    (dcmd_t),
      .pass_t    (pass_t),
      .wb_alloc_t(wb_alloc_t)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .t3_load_i       (stage.t2_move),
      .t3_valid_i      (t3_valid),
      .bound_i         (writeback_bound),
      .item_need_i     (item_need),
      .item_cmd_i      (item_cmd),
      .final_valid_i   (final_valid),
      .final_wbuf_i    (final_wbuf),
      .final_cmd_i     (final_cmd),
      .leave_o         (leave),
      .committed_o     (committed),
      .free_count_i    (wbuf_free_count_i),
      .free_list_i     (wbuf_free_list_i),
      .wbuf_waiting_o  (wbuf_waiting_o),
      .alloc_limit_o   (wbuf_alloc_limit_o),
      .wb_alloc_valid_o(wb_alloc_valid_o),
      .wb_alloc_o      (wb_alloc_o),
      .cmd_room_i      (cmd_room || t3_bypass),
      .cmd_push_o      (cmd_push),
      .cmd_o           (cmd)
  );

  cf_tagpipe_cmdq #(
      .Depth (CmdDepth),
      .Reads (Items),
      .pass_t(pass_t),
      .dcmd_t(dcmd_t)
  ) u_cmdq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .room_o      (cmd_room),
      .push_i      (cmd_push),
      .pass_i      (cmd),
      .dcmd_valid_o(dcmd_valid_o),
      .dcmd_ready_i(dcmd_ready_i),
      .dcmd_o      (dcmd_o),
      .count_o     (dcmd_count_o),
      .pop_o       (dcmd_pop_o)
  );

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

  nothing_before_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_o |-> !accept);

  t3_never_after_interlock_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) interlock |=> !t3_valid);

  ownership_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> rows_consistent);

  released_takes_no_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leave && rows_kept |-> wbuf_alloc_limit_o == '0 && !commit);

  // PREFETCH PASSES
  logic prefetch_leave;

  assign prefetch_leave = leave && t3_op.kind == TpPrefetch;

  prefetch_keeps_rows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prefetch_leave |-> rows_kept && !commit && !cmd_push && wbuf_alloc_limit_o == '0 &&
      wb_alloc_valid_o == '0 && !fwd_req_valid_o);

  prefetch_silent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prefetch_leave |-> !credit_return_o && !wr_ack_valid_o && !events_o.read_hit &&
      !events_o.read_miss && !events_o.write_hit && !events_o.write_miss && !events_o.merge);

  prefetch_outcome_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prefetch_leave |-> events_o.pf_issued != events_o.pf_dropped &&
      events_o.pf_issued == mshr_req_valid_o);

  prefetch_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_req_valid_o && mshr_req_o.prefetch |->
      prefetch_leave && mshr_req_o.alloc && mshr_req_o.src == SrcMemory && !mshr_req_o.write);

  prefetch_events_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      events_o.pf_issued || events_o.pf_dropped |-> prefetch_leave);

  prefetch_credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_credit_return_o == $past(
      prefetch_leave && !mshr_req_valid_o
  ));

  // BYPASSED INSTALLS
  logic bypass_moves;

  assign bypass_moves = stage.t2_move && bypass_decided;

  bypass_only_clean_fill_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t3_valid && t3_bypass |-> t3_op.kind == TpInstall && t3_op.clean_fill && !t3_low_priority);

  bypass_leaves_at_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bypass_moves |=> leave && !commit && !cmd_push && wbuf_alloc_limit_o == '0 &&
      wb_alloc_valid_o == '0 && install_done_valid_o && !install_done_o.data_needed &&
      !mshr_req_valid_o && !fwd_req_valid_o && !wr_ack_valid_o && events_o.bypass
      ##1 gained == '0 && lost == '0);

  bypass_releases_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave && t3_bypass |-> !interlock);

  low_priority_writes_no_lru_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave && t3_low_priority |-> !lru_write);

  // One pass leaves per cycle, so one trigger at most.
  trigger_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pf_trigger_valid_o |-> leave && t3_op.kind inside {TpRead, TpWrite} && mshr_req_valid_o &&
      mshr_req_o.alloc && mshr_req_o.src == SrcMemory && !mshr_req_o.prefetch);
`endif

endmodule
