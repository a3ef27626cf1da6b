// Maintenance walker, scrubber and region power sequencer.
module cf_maint
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type maint_req_t = logic,
    parameter type maint_op_t = logic,
    parameter type scrub_op_t = logic,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned SliceIdWidth = slice_width_min1(Cfg),
    localparam int unsigned SetWidth = set_width(Cfg),
    localparam int unsigned WbufWidth = index_width(Cfg.WbufEntries),
    localparam int unsigned TrackerWidth = index_width(Cfg.WbufTrackers)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceIdWidth-1:0] slice_id_i,
    input logic init_done_i,
    input cf_ctrl_t ctrl_i,

    output logic       req_valid_o,
    input  logic       req_ready_i,
    output maint_req_t req_o,

    output logic      op_valid_o,
    input  logic      op_ready_i,
    output maint_op_t op_o,

    output logic      scrub_valid_o,
    input  logic      scrub_ready_i,
    output scrub_op_t scrub_o,
    input  logic      scrub_done_i,

    input logic                               tp_done_i,
    input logic [TpPasses-1:0]                tp_write_valid_i,  // write passes in T1 to T3
    input logic [TpPasses-1:0][SetWidth-1:0]  tp_write_set_i,
    output logic                              hold_valid_o,  // ingress holds writes through an
    output logic [SetWidth-1:0]               hold_base_o,   // MSHR entry to the sets from this

    input  logic      ecc_inv_valid_i,
    output logic      ecc_inv_ready_o,
    input  maint_op_t ecc_inv_i,

    input  logic [       Cfg.Mshrs-1:0]                    mshr_busy_i,
    input  logic [       Cfg.Mshrs-1:0]                    mshr_dirty_copy_i,
    input  logic [       Cfg.Mshrs-1:0][     SetWidth-1:0] mshr_set_i,
    input  logic [ Cfg.CompEntries-1:0]                    comp_busy_i,
    input  logic [ Cfg.CompEntries-1:0]                    comp_dirty_copy_i,
    input  logic [ Cfg.CompEntries-1:0][     SetWidth-1:0] comp_set_i,
    input  logic [ Cfg.WbufEntries-1:0]                    wbuf_busy_i,
    input  logic [ Cfg.WbufEntries-1:0][LineAddrWidth-1:0] wbuf_busy_laddr_i,
    input  logic [ Cfg.WbufEntries-1:0][    PartWidth-1:0] wbuf_busy_part_i,
    input  logic [Cfg.WbufTrackers-1:0]                    wbuf_tracker_busy_i,
    input  logic [Cfg.WbufTrackers-1:0][LineAddrWidth-1:0] wbuf_tracker_laddr_i,
    input  logic [Cfg.WbufTrackers-1:0][    PartWidth-1:0] wbuf_tracker_part_i,
    input  logic                                           wbuf_issue_valid_i,
    input  logic [       WbufWidth-1:0]                    wbuf_issue_entry_i,
    input  logic [    TrackerWidth-1:0]                    wbuf_issue_tracker_i,
    output logic                                           wbuf_drain_o,
    input  logic                  [DcmdCountWidth-1:0]     dcmd_count_i,
    input  logic                                           dcmd_pop_i,

    output region_mask_t region_alloc_o,
    output region_mask_t region_off_o,
    output region_mask_t pd_req_o,
    input  region_mask_t pd_ack_i,

    output logic         maint_busy_o,
    output logic         maint_done_o,
    output logic         power_busy_o,
    output logic         power_done_o,
    output region_mask_t regions_off_o
);

  `include "cf_typedef.svh"
  `CF_TYPEDEF_INDEX(Cfg)

  localparam int unsigned WalkWidth = SetWidth + WayWidth;
  localparam int unsigned LowWidth = Cfg.SliceLsb - LineOffsetWidth;  // line bits below the select
  localparam int unsigned HighWidth = LineAddrWidth - LowWidth;  // bits above the select
  localparam int unsigned PendingWidth = 16;

  typedef enum logic [2:0] {
    WalkIdle,
    WalkMshrDrain,  // MSHRs present at the start install
    WalkCompDrain,  // then the compressor entries present then
    WalkIssue,
    WalkPasses,     // wait for the last pass to leave T3
    WalkWbuf        // wait for the write-backs in scope
  } walk_state_e;

  typedef enum logic [2:0] {
    PowerIdle,
    PowerEvict,    // eviction walk under way
    PowerSettle,   // data commands queued before the walk ended leave the queue
    PowerDrain,    // the last of them passes its check and scrub write
    PowerRequest,  // switch off requested
    PowerWake      // switch on requested
  } power_state_e;

  typedef enum logic [1:0] {
    JobMaint,
    JobEvict
  } job_e;

  // SYSTEM ADDRESS TO LINE ADDRESS
  // First line of this slice at or above an address, and last at or below.
  logic [HighWidth-1:0] start_high;
  logic [HighWidth-1:0] end_high;
  logic [LowWidth-1:0] start_low;
  logic [LowWidth-1:0] end_low;
  logic [SliceIdWidth-1:0] start_slice;
  logic [SliceIdWidth-1:0] end_slice;
  logic [HighWidth:0] first_high;
  logic [HighWidth:0] last_high;
  logic [LowWidth-1:0] first_low;
  logic [LowWidth-1:0] last_low;
  logic [HighWidth+LowWidth:0] first_line;
  logic [HighWidth+LowWidth:0] last_line;
  logic [HighWidth+LowWidth:0] range_span;
  logic range_empty;
  logic range_large;

  if (Cfg.SliceWidth > 0) begin : g_sliced
    assign start_slice = ctrl_i.maint_start[Cfg.SliceLsb+:Cfg.SliceWidth];
    assign end_slice = ctrl_i.maint_end[Cfg.SliceLsb+:Cfg.SliceWidth];
    assign start_high = ctrl_i.maint_start[Cfg.AddrWidth-1:Cfg.SliceLsb+Cfg.SliceWidth];
    assign end_high = ctrl_i.maint_end[Cfg.AddrWidth-1:Cfg.SliceLsb+Cfg.SliceWidth];
  end else begin : g_single
    assign start_slice = '0;
    assign end_slice = '0;
    assign start_high = ctrl_i.maint_start[Cfg.AddrWidth-1:Cfg.SliceLsb];
    assign end_high = ctrl_i.maint_end[Cfg.AddrWidth-1:Cfg.SliceLsb];
  end

  assign start_low = ctrl_i.maint_start[Cfg.SliceLsb-1:LineOffsetWidth];
  assign end_low   = ctrl_i.maint_end[Cfg.SliceLsb-1:LineOffsetWidth];

  always_comb begin
    first_high = {1'b0, start_high};
    first_low  = start_low;
    if (start_slice > slice_id_i) begin
      first_high = first_high + 1'b1;
      first_low  = '0;
    end else if (start_slice < slice_id_i) begin
      first_low = '0;
    end

    last_high = {1'b0, end_high};
    last_low  = end_low;
    if (end_slice < slice_id_i) begin
      last_high = last_high - 1'b1;
      last_low  = '1;
    end else if (end_slice > slice_id_i) begin
      last_low = '1;
    end
  end

  assign first_line = {first_high, first_low};
  assign last_line = ctrl_i.maint_scope == ScopeAddress ? first_line : {last_high, last_low};
  assign range_empty = last_line[HighWidth+LowWidth] || first_line > last_line ||
      (ctrl_i.maint_scope == ScopeAddress && start_slice != slice_id_i);

  // A range of more lines than a whole-slice walk has passes walks the sets instead.
  assign range_span = last_line - first_line;
  assign range_large = !range_empty && range_span > (HighWidth + LowWidth + 1)'({WalkWidth{1'b1}});

  // MAINTENANCE AND EVICTION WALKER
  walk_state_e walk_state_q;
  job_e job_q;
  maint_op_e op_q;
  maint_scope_e scope_q;
  part_t part_q;
  region_mask_t evict_regions_q;
  laddr_t line_q;
  laddr_t first_q;
  laddr_t last_q;
  logic empty_q;
  logic range_walk_q;
  logic [WalkWidth-1:0] walk_q;
  logic [Cfg.Mshrs-1:0] mshr_wait_q;
  logic [Cfg.CompEntries-1:0] comp_wait_q;
  logic [Cfg.WbufEntries-1:0] wbuf_wait_q;
  logic [Cfg.WbufTrackers-1:0] tracker_wait_q;
  logic [PendingWidth-1:0] pending_q;
  logic maint_start;
  logic evict_start;
  logic by_address;
  logic by_line;
  logic walk_issue;
  logic walk_last;
  logic req_fire;
  logic op_fire;
  logic walk_op_fire;
  logic inv_fire;
  logic walk_done;
  logic [Cfg.WbufEntries-1:0] wbuf_scope;
  logic [Cfg.WbufTrackers-1:0] tracker_scope;
  logic [Cfg.WbufEntries-1:0] issued_entry;
  logic [Cfg.WbufTrackers-1:0] issued_tracker;
  tp_kind_e walk_kind;

  // The eviction walk of the power sequencer, started below.
  logic evict_request;
  logic power_idle;
  region_mask_t evict_regions;

  // A command written during a power sequence is held by the registers until the sequence
  // has ended.
  assign maint_start = ctrl_i.maint_go && walk_state_q == WalkIdle && init_done_i && power_idle;
  assign evict_start = evict_request && walk_state_q == WalkIdle && !maint_start && init_done_i;
  assign by_address  = scope_q == ScopeAddress || scope_q == ScopeRange;
  assign by_line     = job_q == JobMaint && by_address && !range_walk_q;

  always_comb begin
    case (op_q)
      MaintClean: walk_kind = TpClean;
      MaintInvalidate: walk_kind = TpInvalidate;
      default: walk_kind = TpCleanInvalidate;
    endcase
    if (job_q == JobEvict) walk_kind = TpEvictRegions;
  end

  assign walk_issue = walk_state_q == WalkIssue;
  assign walk_last  = by_line ? line_q == last_q : &walk_q;

  // INVALIDATE HOLD
  // An invalidate walk drops dirty lines unwritten, so no line may be installed after its
  // pass from a dirty copy read before it. Ingress holds the writes that go through an MSHR
  // entry to the sets of the next passes (walk_hold_span), and a pass is offered only once its set
  // had, in the cycle before, no such write in the pipeline and no MSHR or compressor entry
  // built from a dirty copy. Ingress registers the window, so its offer register can still
  // hold a write of a set for two cycles after the set entered the window. The window opens
  // when the drains end, and every set enters it at least two cycles before its check, so
  // such a write is in T1 by then. From the check on no write of the set is granted, and the check
  // stays true. The lead of the window gives the entries of a set time to install before
  // its pass comes.
  logic walk_scope;
  logic comp_drained;
  logic hold_valid_q;
  logic [1:0] hold_age_q;  // the window was valid one and two cycles before
  set_t [1:0] check_sets_q;  // the set of the next pass and the one after
  logic pass_clear_q;
  logic [1:0] set_clear;

  assign walk_scope = ctrl_i.maint_scope == ScopePartition || ctrl_i.maint_scope == ScopeAll ||
      (ctrl_i.maint_scope == ScopeRange && range_large);
  assign comp_drained = walk_state_q == WalkCompDrain && (comp_wait_q & comp_busy_i) == '0;

  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      logic busy;
      busy = 1'b0;
      for (int unsigned pass = 0; pass < TpPasses; pass++) begin
        busy |= tp_write_valid_i[pass] && tp_write_set_i[pass] == check_sets_q[side];
      end
      for (int unsigned entry = 0; entry < Cfg.Mshrs; entry++) begin
        busy |= mshr_dirty_copy_i[entry] && mshr_set_i[entry] == check_sets_q[side];
      end
      for (int unsigned entry = 0; entry < Cfg.CompEntries; entry++) begin
        busy |= comp_dirty_copy_i[entry] && comp_set_i[entry] == check_sets_q[side];
      end
      set_clear[side] = !busy;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q   <= 1'b0;
      hold_age_q     <= '0;
      check_sets_q   <= '0;
      pass_clear_q   <= 1'b0;
    end else begin
      hold_age_q     <= {hold_age_q[0], hold_valid_q};
      pass_clear_q   <= hold_age_q[1] && set_clear[walk_op_fire];
      if (walk_state_q == WalkIdle) begin
        check_sets_q <= {set_t'(1), set_t'(0)};
      end else if (walk_op_fire) begin
        check_sets_q <= {check_sets_q[1] + 1'b1, check_sets_q[1]};
      end
      if (comp_drained && job_q == JobMaint && op_q == MaintInvalidate) begin
        hold_valid_q <= 1'b1;
      end else if (walk_op_fire && walk_last) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  assign hold_valid_o = hold_valid_q;
  assign hold_base_o  = check_sets_q[0];

  // by-line operations go through the ingress hold
  assign req_valid_o = walk_issue && by_line;
  assign req_o.op = op_q;
  assign req_o.laddr = line_q;
  assign req_fire = req_valid_o && req_ready_i;

  // Walk passes share the channel with the invalidations asked for by the data path.
  // An offer that is not taken stays selected until it is, to keep the payload stable.
  logic walk_op_valid;
  logic pick_inv;
  logic lock_q;
  logic lock_inv_q;

  assign walk_op_valid = walk_issue && !by_line && (!hold_valid_q || pass_clear_q);
  assign pick_inv = lock_q ? lock_inv_q : ecc_inv_valid_i;

  // A walk takes the sets in turn for each super-tag index. The pipeline holds a pass while
  // its set is in T1, so a set-major order would need two cycles a pass.
  always_comb begin
    op_o = '0;
    op_o.kind = walk_kind;
    op_o.set = walk_q[SetWidth-1:0];
    op_o.way = walk_q[WalkWidth-1:SetWidth];
    op_o.part_valid = job_q == JobMaint && scope_q == ScopePartition;
    op_o.part = part_q;
    op_o.range_valid = job_q == JobMaint && range_walk_q;
    op_o.range_first = first_q;
    op_o.range_last = last_q;
    op_o.regions = evict_regions_q;
    if (pick_inv) op_o = ecc_inv_i;
  end

  assign op_valid_o = pick_inv ? ecc_inv_valid_i : walk_op_valid;
  assign ecc_inv_ready_o = pick_inv && op_ready_i;
  assign walk_op_fire = !pick_inv && walk_op_valid && op_ready_i;
  assign inv_fire = ecc_inv_valid_i && ecc_inv_ready_o;
  assign op_fire = walk_op_fire || inv_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      lock_inv_q <= 1'b0;
    end else begin
      lock_q <= op_valid_o && !op_ready_i;
      lock_inv_q <= pick_inv;
    end
  end

  // Passes in flight, counted from issue to their exit from T3. The exit is registered
  // first because it is decided late in T3, and a late count only delays the completion.
  logic tp_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tp_done_q <= 1'b0;
      pending_q <= '0;
    end else begin
      tp_done_q <= tp_done_i;
      pending_q <= pending_q + PendingWidth'(req_fire || op_fire) - PendingWidth'(tp_done_q);
    end
  end

  // Write-back entries and trackers within the operation's scope.
  logic scope_every;
  logic scope_part;

  assign scope_every = job_q == JobEvict || scope_q == ScopeAll;
  assign scope_part  = scope_q == ScopePartition;

  always_comb begin
    for (int unsigned entry = 0; entry < Cfg.WbufEntries; entry++) begin
      if (scope_every) begin
        wbuf_scope[entry] = 1'b1;
      end else if (scope_part) begin
        wbuf_scope[entry] = wbuf_busy_part_i[entry] == part_q;
      end else begin
        wbuf_scope[entry] = !empty_q && wbuf_busy_laddr_i[entry] >= first_q &&
            wbuf_busy_laddr_i[entry] <= last_q;
      end
    end
    for (int unsigned tracker = 0; tracker < Cfg.WbufTrackers; tracker++) begin
      if (scope_every) begin
        tracker_scope[tracker] = 1'b1;
      end else if (scope_part) begin
        tracker_scope[tracker] = wbuf_tracker_part_i[tracker] == part_q;
      end else begin
        tracker_scope[tracker] = !empty_q && wbuf_tracker_laddr_i[tracker] >= first_q &&
            wbuf_tracker_laddr_i[tracker] <= last_q;
      end
    end
  end

  // An entry that is issued hands its mark to the tracker that it takes. The buffer reports
  // the issue once both show busy.
  always_comb begin
    issued_entry   = '0;
    issued_tracker = '0;
    if (wbuf_issue_valid_i) begin
      issued_entry[wbuf_issue_entry_i]     = 1'b1;
      issued_tracker[wbuf_issue_tracker_i] = 1'b1;
    end
  end

  assign walk_done = walk_state_q == WalkWbuf && (wbuf_wait_q & wbuf_busy_i) == '0 &&
      (tracker_wait_q & wbuf_tracker_busy_i) == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q <= WalkIdle;
      job_q <= JobMaint;
      op_q <= MaintClean;
      scope_q <= ScopeAddress;
      part_q <= '0;
      evict_regions_q <= '0;
      line_q <= '0;
      first_q <= '0;
      last_q <= '0;
      empty_q <= 1'b0;
      range_walk_q <= 1'b0;
      walk_q <= '0;
      mshr_wait_q <= '0;
      comp_wait_q <= '0;
      wbuf_wait_q <= '0;
      tracker_wait_q <= '0;
    end else begin
      case (walk_state_q)
        WalkIdle: begin
          if (maint_start) begin
            job_q <= JobMaint;
            op_q <= ctrl_i.maint_op;
            scope_q <= ctrl_i.maint_scope;
            part_q <= ctrl_i.maint_part;
            line_q <= laddr_t'(first_line);
            first_q <= laddr_t'(first_line);
            last_q <= laddr_t'(last_line);
            empty_q <= range_empty;
            range_walk_q <= ctrl_i.maint_scope == ScopeRange && range_large;
            walk_q <= '0;
            mshr_wait_q <= mshr_busy_i;
            if (!walk_scope) begin
              walk_state_q <= range_empty ? WalkPasses : WalkIssue;
            end else begin
              walk_state_q <= WalkMshrDrain;
            end
          end else if (evict_start) begin
            job_q <= JobEvict;
            scope_q <= ScopeAll;
            range_walk_q <= 1'b0;
            evict_regions_q <= evict_regions;
            walk_q <= '0;
            mshr_wait_q <= mshr_busy_i;
            walk_state_q <= WalkMshrDrain;
          end
        end
        WalkMshrDrain: begin
          mshr_wait_q <= mshr_wait_q & mshr_busy_i;
          if ((mshr_wait_q & mshr_busy_i) == '0) begin
            comp_wait_q  <= comp_busy_i;
            walk_state_q <= WalkCompDrain;
          end
        end
        WalkCompDrain: begin
          comp_wait_q <= comp_wait_q & comp_busy_i;
          if (comp_drained) begin
            walk_state_q <= WalkIssue;
          end
        end
        WalkIssue: begin
          if (req_fire) begin
            line_q <= line_q + 1'b1;
            if (walk_last) walk_state_q <= WalkPasses;
          end
          if (walk_op_fire) begin
            walk_q <= walk_q + 1'b1;
            if (walk_last) walk_state_q <= WalkPasses;
          end
        end
        WalkPasses: begin
          if (pending_q == '0) begin
            wbuf_wait_q <= wbuf_busy_i & wbuf_scope & ~issued_entry;
            tracker_wait_q <= (wbuf_tracker_busy_i & tracker_scope) |
                ((wbuf_busy_i & wbuf_scope & issued_entry) != '0 ? issued_tracker : '0);
            walk_state_q <= WalkWbuf;
          end
        end
        WalkWbuf: begin
          wbuf_wait_q <= wbuf_wait_q & wbuf_busy_i & ~issued_entry;
          tracker_wait_q <= (tracker_wait_q & wbuf_tracker_busy_i) |
              ((wbuf_wait_q & issued_entry) != '0 ? issued_tracker : '0);
          if (walk_done) walk_state_q <= WalkIdle;
        end
        default: walk_state_q <= WalkIdle;
      endcase
    end
  end

  assign wbuf_drain_o = walk_state_q == WalkWbuf ||
      (walk_state_q != WalkIdle && (scope_q == ScopeAll || job_q == JobEvict));
  assign maint_busy_o = walk_state_q != WalkIdle && job_q == JobMaint;
  assign maint_done_o = walk_done && job_q == JobMaint;

  // REGION POWER SEQUENCER
  // One sequence first powers up the regions released, then evicts and powers down the
  // regions newly requested off, and reports done once at its end. Both masks are taken
  // when the sequence starts, so a request written meanwhile waits for the next sequence.
  power_state_e power_state_q;
  region_mask_t off_q;  // powered down and acknowledged
  region_mask_t alloc_q;
  region_mask_t pd_req_q;
  region_mask_t up_q;
  region_mask_t down_q;
  region_mask_t target;
  region_mask_t going_down;
  region_mask_t going_up;
  region_mask_t ack;

  // The entries of the data command queue at the end of the walk hold every command queued
  // before its last pass left T3. They are counted out as they leave for cf_data. The last
  // of them writes a corrected scrub codeword three cycles after it leaves, and the request
  // rises the cycle after that. A wait for an idle queue instead would never end under a
  // steady stream of hits.
  logic [DcmdCountWidth-1:0] settle_count_q;

  // Region 0 always stays on, whatever its acknowledge does.
  assign target = ctrl_i.power_down & ~region_mask_t'(1);
  assign ack = pd_ack_i & ~region_mask_t'(1);
  assign going_down = target & ~off_q;
  assign going_up = ~target & off_q;
  assign evict_request = power_state_q == PowerEvict;
  assign power_idle = power_state_q == PowerIdle;
  assign evict_regions = down_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_state_q <= PowerIdle;
      off_q <= '0;
      alloc_q <= '1;
      pd_req_q <= '0;
      up_q <= '0;
      down_q <= '0;
      settle_count_q <= '0;
      power_done_o <= 1'b0;
    end else begin
      power_done_o <= 1'b0;
      case (power_state_q)
        PowerIdle: begin
          if (init_done_i && going_up != '0) begin
            up_q <= going_up;
            down_q <= going_down;
            pd_req_q <= pd_req_q & ~going_up;
            power_state_q <= PowerWake;
          end else if (init_done_i && going_down != '0) begin
            down_q <= going_down;
            alloc_q <= alloc_q & ~going_down;
            power_state_q <= PowerEvict;
          end
        end
        PowerWake: begin
          if ((ack & up_q) == '0) begin
            off_q   <= off_q & ~up_q;
            alloc_q <= alloc_q | up_q;
            if (down_q != '0) begin
              alloc_q <= (alloc_q | up_q) & ~down_q;
              power_state_q <= PowerEvict;
            end else begin
              power_done_o  <= 1'b1;
              power_state_q <= PowerIdle;
            end
          end
        end
        PowerEvict: begin
          if (walk_done && job_q == JobEvict) begin
            settle_count_q <= dcmd_count_i - DcmdCountWidth'(dcmd_pop_i);
            power_state_q  <= PowerSettle;
          end
        end
        PowerSettle: begin
          if (settle_count_q == '0) begin
            power_state_q <= PowerDrain;
          end else begin
            settle_count_q <= settle_count_q - DcmdCountWidth'(dcmd_pop_i);
          end
        end
        PowerDrain: begin
          power_state_q <= PowerRequest;
        end
        PowerRequest: begin
          pd_req_q <= pd_req_q | (down_q & ~ack);
          if ((pd_req_q & ack & down_q) == down_q) begin
            off_q <= off_q | down_q;
            power_done_o <= 1'b1;
            power_state_q <= PowerIdle;
          end
        end
        default: power_state_q <= PowerIdle;
      endcase
    end
  end

  // A reset of the slice alone lowers the requests while the switches may still be off, so
  // a region is neither allocated nor clocked until its acknowledge has fallen. For the same
  // reason a request is raised only once the acknowledge of the region is low.
  assign region_alloc_o = alloc_q & ~ack;
  assign region_off_o = off_q | ack;
  assign pd_req_o = pd_req_q;
  assign power_busy_o = !power_idle || target != off_q;
  assign regions_off_o = pd_req_q & ack;

  // SCRUBBER
  logic [ScrubIntervalWidth-1:0] scrub_timer_q;
  logic scrub_pending_q;
  logic [SetWidth+SlotWidth-1:0] scrub_row_q;
  logic scrub_busy_q;  // a pass is between its grant and the check of its row
  logic scrub_fire;

  assign scrub_fire = scrub_valid_o && scrub_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_timer_q <= '0;
      scrub_pending_q <= 1'b0;
      scrub_row_q <= '0;
      scrub_busy_q <= 1'b0;
    end else begin
      scrub_busy_q <= (scrub_busy_q && !scrub_done_i) || scrub_fire;
      if (scrub_fire) begin
        scrub_pending_q <= 1'b0;
        scrub_row_q <= scrub_row_q + 1'b1;
      end
      if (!ctrl_i.scrub_enable || ctrl_i.scrub_interval == '0 || !init_done_i) begin
        scrub_timer_q <= '0;
      end else if (scrub_timer_q >= ctrl_i.scrub_interval - 1'b1) begin
        scrub_timer_q   <= '0;
        scrub_pending_q <= 1'b1;
      end else begin
        scrub_timer_q <= scrub_timer_q + 1'b1;
      end
    end
  end

  // One scrub row at a time, because the ECC request queue has room for the failing owners
  // of a single row.
  assign scrub_valid_o = scrub_pending_q && !scrub_busy_q;
  assign scrub_o.set   = scrub_row_q[SetWidth+SlotWidth-1:SlotWidth];
  assign scrub_o.slot  = scrub_row_q[SlotWidth-1:0];

  // Register fields used by other units.
  logic unused_ctrl;
  assign unused_ctrl = ^{
    ctrl_i.wbuf_high,
    ctrl_i.wbuf_low,
    ctrl_i.wbuf_age,
    ctrl_i.quota,
    ctrl_i.pf_enable,
    ctrl_i.pf_part_mask,
    ctrl_i.pf_max_degree,
    ctrl_i.pf_low,
    ctrl_i.pf_high,
    ctrl_i.bypass_mode,
    ctrl_i.bypass_min_size
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  req_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ));

  op_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_valid_o && !op_ready_i |=> op_valid_o && $stable(
      op_o
  ));

  scrub_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_valid_o && !scrub_ready_i |=> scrub_valid_o && $stable(
      scrub_o
  ));

  scrub_done_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_done_i |-> scrub_busy_q);

  hold_in_walk_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_valid_q |-> walk_state_q != WalkIdle && job_q == JobMaint && op_q == MaintInvalidate &&
      !by_line);

  hold_follows_walk_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_valid_q |-> check_sets_q[0] == walk_q[SetWidth-1:0] &&
      check_sets_q[1] == check_sets_q[0] + 1'b1);

  // The first pass is checked in the third cycle of the window at the earliest.
  hold_settled_at_offer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_valid_q && walk_op_valid |-> hold_age_q == 2'b11 && $past(hold_age_q[1]));

  pending_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tp_done_q |-> pending_q != '0);

  region_zero_on_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_q[0] && !off_q[0] && !pd_req_q[0]);

  off_not_allocatable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (off_q & alloc_q) == '0);

  request_after_ack_low_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pd_req_q & ~$past(
      pd_req_q
  ) & $past(
      ack
  )) == '0);
`endif

endmodule
