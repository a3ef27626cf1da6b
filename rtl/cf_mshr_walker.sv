// Fill beats, target list walks, write merges and hand-offs of the MSHR entries.
module cf_mshr_walker
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type fill_beat_t = logic,
    parameter type comp_in_t = logic,
    parameter type fill_ret_t = logic,
    parameter type wdata_t = logic,
    parameter type wb_part_t = logic,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned MshrWidth = index_width(Cfg.Mshrs),
    localparam int unsigned WslotWidth = index_width(Cfg.WriteSlots),
    localparam int unsigned RslotWidth = index_width(Cfg.ReturnSlots),
    localparam int unsigned CountWidth = $clog2(Cfg.MshrTargets + 1),
    localparam int unsigned TargetAddrWidth = index_width(Cfg.Mshrs * Cfg.MshrTargets)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Cfg.Mshrs-1:0][LineAddrWidth-1:0] entry_laddr_i,
    input part_t [Cfg.Mshrs-1:0] entry_part_i,
    input mshr_src_e [Cfg.Mshrs-1:0] entry_src_i,
    input logic [Cfg.Mshrs-1:0] entry_dirty_i,
    input logic [Cfg.Mshrs-1:0] entry_first_beat_i,
    input logic [Cfg.Mshrs-1:0] entry_error_i,
    input logic [Cfg.Mshrs-1:0] entry_poison_i,
    input logic [Cfg.Mshrs-1:0][CountWidth-1:0] entry_count_i,
    input logic [Cfg.Mshrs-1:0][CountWidth-1:0] entry_write_end_i,
    input logic [Cfg.Mshrs-1:0] entry_plain_write_i,  // a write target that is not an atomic
    input logic [Cfg.Mshrs-1:0] entry_prefetch_i,  // no demand joined, no target
    input logic [Cfg.Mshrs-1:0] entry_refetch_i,  // cached copy was bad, line read again
    input logic [Cfg.Mshrs-1:0] walk_ready_i,  // line complete and clear of the tagpipe
    input logic [Cfg.Mshrs-1:0] entry_busy_i,  // line was in the tagpipe in the previous cycle

    input logic                 req_valid_i,
    input logic                 req_write_i,
    input logic [MshrWidth-1:0] req_idx_i,

    input logic [TpStages-1:0]                    tp_busy_valid_i,
    input logic [TpStages-1:0][LineAddrWidth-1:0] tp_busy_laddr_i,

    input  logic       rd_beat_valid_i,
    output logic       rd_beat_ready_o,
    input  fill_beat_t rd_beat_i,

    output logic                 beat_take_o,
    output logic                 beat_upper_o,
    output logic                 beat_fast_o,
    output logic                 beat_error_o,
    output logic [Cfg.Mshrs-1:0] walk_chosen_o,
    output logic                 walk_busy_o,
    output logic [MshrWidth-1:0] walk_idx_o,
    output logic                 walk_done_o,
    output logic                 walk_handed_o,  // walk ended, entry left to the atomic hand-off

    input logic hold_valid_i,
    input logic fwd_valid_i,

    output logic                       target_read_o,
    output logic [TargetAddrWidth-1:0] target_addr_o,
    input  logic                       target_write_i,
    input  logic [     RslotWidth-1:0] target_rslot_i,
    input  logic [     WslotWidth-1:0] target_wslot_i,
    input  logic                       target_atomic_i,

    output logic                  buffer_read_o,
    output logic  [MshrWidth-1:0] buffer_idx_o,
    input  line_t                 buffer_line_i,

    output logic     comp_valid_o,
    input  logic     comp_ready_i,
    output comp_in_t comp_o,

    output logic      fill_ret_valid_o,
    input  logic      fill_ret_ready_i,
    output fill_ret_t fill_ret_o,

    output logic                    wdb_rd_valid_o,
    input  logic                    wdb_rd_ready_i,
    output logic   [WslotWidth-1:0] wdb_rd_wslot_o,
    input  logic                    wdb_rd_data_valid_i,
    input  wdata_t                  wdb_rd_data_i,

    output logic                  wslot_release_valid_o,
    output logic [WslotWidth-1:0] wslot_release_o,

    output logic    atomic_valid_o,
    output atomic_t atomic_o,
    output line_t   atomic_line_o,
    output line_t   atomic_data_o,
    output logic    atomic_handover_o,  // result goes to the hand-off register, walk ends
    input  logic    atomic_ready_i,  // no handed-over result waits in the arithmetic
    input  logic    atomic_result_valid_i,
    input  line_t   atomic_result_line_i,

    output logic                  atomic_done_valid_o,
    output logic [WslotWidth-1:0] atomic_done_wslot_o,
    output logic                  atomic_done_error_o,

    output logic                         wb_part_next_valid_o,  // a partial line is held next cycle
    output logic     [LineAddrWidth-1:0] wb_part_next_laddr_o,
    output logic                         wb_part_valid_o,
    input  logic                         wb_part_ready_i,
    output wb_part_t                     wb_part_o
);

  localparam int unsigned Entries = Cfg.Mshrs;
  localparam int unsigned Targets = Cfg.MshrTargets;

  typedef logic [Entries-1:0] entry_mask_t;
  typedef logic [LineAddrWidth-1:0] laddr_t;
  typedef logic [MshrWidth-1:0] idx_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [TargetAddrWidth-1:0] target_addr_t;

  typedef enum logic {
    WalkIdle,
    WalkRun
  } walk_state_e;

  typedef struct packed {
    idx_t   idx;
    laddr_t laddr;
    part_t  part;
    count_t count;
    count_t write_end;
    logic   error;
    logic   poison;
    logic   dirty;
    logic   prefetch;
    logic   clean;  // clean fill from memory
    logic   plain;
  } start_t;

  function automatic idx_t encode(entry_mask_t mask);
    idx_t index;
    index = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (mask[entry]) begin
        index |= idx_t'(entry);
      end
    end
    return index;
  endfunction

  function automatic target_addr_t target_addr(idx_t entry, count_t position);
    return target_addr_t'(entry) * target_addr_t'(Targets) + target_addr_t'(position);
  endfunction

  // FILL BEATS
  // The fast path judges the tagpipe a cycle or more after the first beat, once the closing
  // hold is visible to ingress, so no target can join after the choice. From then on a busy
  // stage other than T1 holds a pass that was in a busy stage in the previous cycle, so the
  // registered compare of the entry covers it. A pass granted in the cycle of the first beat
  // reaches T1 in the cycle after it, which can be the last beat, so T1 alone is compared
  // live, with the line of the first beat.
  idx_t   beat_idx;
  logic   beat_take;
  logic   beat_upper;
  logic   beat_fast;
  logic   low_valid_q;  // lower half of the latest first beat
  idx_t   low_idx_q;
  laddr_t low_laddr_q;
  logic   low_clean_q;  // memory source, no write target and no error so far
  beat_t  low_q;
  logic   low_line_busy;
  logic   fast_ok;
  logic   fast_try;
  logic   walker_free;
  logic   walk_start;
  logic   start_fast;
  logic   normal_start;
  logic   fast_load;
  logic   beat_error;

  assign beat_idx = rd_beat_i.mshr;
  assign beat_upper = entry_first_beat_i[beat_idx];
  assign beat_error = rd_beat_i.error || entry_error_i[beat_idx];
  assign low_line_busy = entry_busy_i[low_idx_q] ||
      tp_busy_valid_i[0] && tp_busy_laddr_i[0] == low_laddr_q;
  assign fast_ok = low_valid_q && low_idx_q == beat_idx && low_clean_q && !rd_beat_i.error &&
      !low_line_busy;
  assign beat_fast = fast_ok;
  assign rd_beat_ready_o = fast_ok ? walker_free && !normal_start : !hold_valid_i && !fwd_valid_i;
  assign beat_take = rd_beat_valid_i && rd_beat_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
      low_idx_q   <= '0;
      low_clean_q <= 1'b0;
    end else if (beat_take && !beat_upper) begin
      low_valid_q <= 1'b1;
      low_idx_q <= beat_idx;
      low_clean_q <= entry_src_i[beat_idx] == SrcMemory && entry_write_end_i[beat_idx] == '0 && !beat_error &&
          !(req_valid_i && req_write_i && req_idx_i == beat_idx);
    end else begin
      if (beat_take && low_idx_q == beat_idx) begin
        low_valid_q <= 1'b0;
      end
      if (req_valid_i && req_write_i && req_idx_i == low_idx_q) begin
        low_clean_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take && !beat_upper) begin
      low_q       <= rd_beat_i.data;
      low_laddr_q <= entry_laddr_i[beat_idx];
    end
  end

  // WALKER
  walk_state_e                  walk_state_q;
  idx_t                         walk_idx_q;
  logic                         walk_first_q;  // line buffer data arrives this cycle
  count_t                       exec_ptr_q;
  line_t                        line_q;
  strb_t                        strb_q;
  logic                         pending_q;  // write data merges this cycle
  logic        [WslotWidth-1:0] pending_wslot_q;
  logic                         handed_q;
  logic                         prefer_normal_q;

  idx_t                         walk_start_idx;
  count_t                       walk_count_q;  // entry state is final once its walk starts
  laddr_t                       walk_laddr_q;
  part_t                        walk_part_q;
  count_t                       walk_write_end_q;
  logic                         walk_error_q;
  logic                         walk_poison_q;
  logic                         walk_dirty_q;
  logic                         walk_prefetch_q;
  logic                         walk_clean_q;  // clean fill from memory
  logic                         walk_plain_q;
  logic                         walk_fill_error;
  logic                         run;
  logic                         targets_left;
  logic                         target_write;
  logic                         target_read;
  logic                         line_settling;
  logic                         advance;
  count_t                       exec_ptr_next;
  logic                         writes_done;
  logic                         need_handoff;
  logic                         handoff_valid;
  logic                         handoff_take;
  logic                         walk_done;

  // ATOMIC TARGETS
  // An atomic reads its write slot like a write. In the cycle its data arrives (or later, while
  // the return port is busy or a handed-over line waits for cf_comp) it writes the old line to
  // its return slot, completes and enters the arithmetic. The next target's write slot is read
  // while the arithmetic runs, and its data arrives with the result, which the merge or the
  // next atomic takes straight from the arithmetic. Reads and the hand-off wait until the
  // result is back in the line register. The result of the last target goes to the hand-off
  // register instead, while the next walk starts.
  logic                  atomic_issue;
  logic                  at_data_q;  // write slot data arrives this cycle
  logic                  at_hold_q;  // data kept, return port was busy
  logic                  at_last_q;
  logic [RslotWidth-1:0] at_rslot_q;
  logic [WslotWidth-1:0] at_wslot_q;
  atomic_t               at_fields_q;
  beat_t                 at_half_q;  // the outbound window lies in this half
  logic [1:0]            at_fly_q;  // result on its way back to the line register
  logic                  at_go;
  logic                  at_free;  // arithmetic free, or not needed
  atomic_t               at_fields;
  logic                  at_needs_return;
  logic                  at_return_valid;
  logic                  at_complete;
  logic                  at_feed;
  logic                  at_handover;
  logic                  line_busy;  // line register still waits for a result
  line_t                 line_now;  // line as the targets so far left it
  logic                  read_return_valid;
  beat_t                 at_half;

  assign at_go = at_data_q || at_hold_q;
  assign at_fields = at_data_q ? wdb_rd_data_i.atomic : at_fields_q;
  assign at_needs_return = at_fields.kind != AtomicStore;
  assign at_free = walk_error_q || atomic_ready_i;
  assign at_return_valid = at_go && at_needs_return && at_free;
  assign at_complete = at_go && (!at_needs_return || fill_ret_ready_i) && at_free;
  assign at_feed = at_complete && !walk_error_q;
  assign at_handover = at_feed && at_last_q;
  assign line_busy = at_go || at_fly_q != '0;
  assign line_now = atomic_result_valid_i ? atomic_result_line_i : line_q;
  assign at_half = wdb_rd_data_i.line[wdb_rd_data_i.atomic.offset[LineOffsetWidth-1]*BeatBits+:BeatBits];

  assign run = walk_state_q == WalkRun;
  assign walk_fill_error = walk_error_q && !walk_poison_q;

  assign targets_left = exec_ptr_q != walk_count_q;
  assign target_write = run && targets_left && target_write_i && !at_go;
  assign target_read = run && targets_left && !target_write_i && !line_busy;
  assign line_settling = walk_first_q || pending_q || line_busy;

  // Writes issue back to back, and a read waits one cycle for the merge before it.
  assign wdb_rd_valid_o = target_write;
  assign wdb_rd_wslot_o = target_wslot_i;
  assign read_return_valid = target_read && !line_settling;
  assign fill_ret_valid_o = read_return_valid || at_return_valid;
  assign fill_ret_o.rslot = at_go ? at_rslot_q : target_rslot_i;
  assign fill_ret_o.line = line_now;
  assign fill_ret_o.error = walk_error_q;

  assign atomic_issue = wdb_rd_valid_o && wdb_rd_ready_i && target_atomic_i;
  assign advance = (wdb_rd_valid_o && wdb_rd_ready_i) || (read_return_valid && fill_ret_ready_i);
  assign exec_ptr_next = exec_ptr_q + count_t'(advance);

  assign atomic_valid_o = at_feed;
  assign atomic_o = at_fields;
  assign atomic_line_o = line_now;
  assign atomic_data_o = at_data_q ? wdb_rd_data_i.line : {at_half_q, at_half_q};
  assign atomic_handover_o = at_handover;

  assign atomic_done_valid_o = at_complete;
  assign atomic_done_wslot_o = at_wslot_q;
  assign atomic_done_error_o = walk_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_data_q  <= 1'b0;
      at_hold_q  <= 1'b0;
      at_last_q  <= 1'b0;
      at_rslot_q <= '0;
      at_wslot_q <= '0;
      at_fly_q   <= '0;
    end else begin
      at_data_q <= atomic_issue;
      at_hold_q <= at_go && !at_complete;
      at_fly_q  <= {at_fly_q[0], at_feed && !at_handover};
      if (atomic_issue) begin
        at_last_q  <= exec_ptr_next == walk_count_q;
        at_rslot_q <= target_rslot_i;
        at_wslot_q <= target_wslot_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (at_data_q) begin
      at_fields_q <= wdb_rd_data_i.atomic;
      at_half_q   <= at_half;
    end
  end

  // The line is final once the last write has merged, so the hand-off runs beside the reads
  // that follow it. A failed fill whose write targets are all atomics sends no partial line.
  assign writes_done = exec_ptr_q >= walk_write_end_q;
  assign need_handoff = !walk_fill_error || walk_plain_q;
  assign handoff_valid = run && !handed_q && need_handoff && writes_done && !line_settling;
  assign comp_valid_o = handoff_valid && !walk_fill_error;
  assign wb_part_valid_o = handoff_valid && walk_fill_error;
  assign handoff_take = (comp_valid_o && comp_ready_i) || (wb_part_valid_o && wb_part_ready_i);

  assign comp_o.laddr = walk_laddr_q;
  assign comp_o.part = walk_part_q;
  assign comp_o.line = line_q;
  assign comp_o.dirty = walk_write_end_q != '0 || walk_dirty_q || walk_poison_q;
  assign comp_o.poison = walk_poison_q;
  assign comp_o.ack = 1'b0;
  assign comp_o.wslot = '0;
  assign comp_o.prefetch = walk_prefetch_q;
  assign comp_o.clean_fill = walk_clean_q;
  assign comp_o.dirty_copy = walk_dirty_q;

  assign wb_part_o.laddr = walk_laddr_q;
  assign wb_part_o.part = walk_part_q;
  assign wb_part_o.line = line_q;
  assign wb_part_o.strb = strb_q;

  assign walk_done = run && exec_ptr_next == walk_count_q && !atomic_issue && (at_handover ||
      (!line_busy && (handed_q || !need_handoff || handoff_take)));

  // A fast fill waits for an idle walker instead of a walk that ends in the same cycle, so
  // the ready signals of the compressor and the return port stay off the beat ready.
  assign walker_free = !run;

  // NEXT WALK
  // The choice is registered before it addresses the target list and line buffers.
  entry_mask_t walk_grant;
  logic        next_valid_q;
  idx_t        next_idx_q;
  logic        next_load;

  cf_rr_arbiter #(
      .N(Entries)
  ) u_walk_arbiter (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (walk_ready_i),
      .gnt_o   (walk_grant),
      .accept_i(next_load)
  );

  assign next_load = !next_valid_q && walk_grant != '0;

  // A fast fill starts on a beat that passes the check, unless a chosen entry has waited for
  // a fast fill before. Every other start is the chosen entry's.
  assign fast_try = rd_beat_valid_i && fast_ok;
  assign walk_start = !run && (next_valid_q || fast_try);
  assign start_fast = fast_try && !(next_valid_q && prefer_normal_q);
  assign normal_start = walk_start && !start_fast;
  assign fast_load = walk_start && start_fast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      next_idx_q   <= '0;
    end else if (next_load) begin
      next_valid_q <= 1'b1;
      next_idx_q   <= encode(walk_grant);
    end else if (normal_start) begin
      next_valid_q <= 1'b0;
    end
  end

  // PARTIAL-LINE ANNOUNCEMENT
  // The write-back buffer compares the partial line a cycle ahead, so it gets the next value
  // of the line register. Only a normal start begins a partial line, because the fast path
  // takes clean lines alone. A chosen entry is announced whether or not it starts now, which
  // keeps the start decision off the buffer's registers and at worst holds a reservation
  // for a cycle.
  logic start_partial;
  logic keep_partial;

  assign start_partial = !run && next_valid_q && entry_error_i[next_idx_q] &&
      !entry_poison_i[next_idx_q] && entry_plain_write_i[next_idx_q];
  assign keep_partial = run && !walk_done && walk_fill_error && walk_plain_q && !handed_q &&
      !handoff_take;
  assign wb_part_next_valid_o = start_partial || keep_partial;
  assign wb_part_next_laddr_o = run ? walk_laddr_q : entry_laddr_i[next_idx_q];

  // START CANDIDATES
  // The start choice ends late, behind the fast-path check, so the state of the chosen entry
  // and of the fast fill is gathered from registers first and the choice only selects.
  idx_t   [1:0] candidate_idx;
  start_t [1:0] candidate;
  start_t       start_state;

  assign candidate_idx = {low_idx_q, next_idx_q};

  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      idx_t entry;
      entry = candidate_idx[side];
      candidate[side].idx = entry;
      candidate[side].laddr = entry_laddr_i[entry];
      candidate[side].part = entry_part_i[entry];
      candidate[side].count = entry_count_i[entry];
      candidate[side].write_end = entry_write_end_i[entry];
      candidate[side].error = entry_error_i[entry];
      candidate[side].poison = entry_poison_i[entry];
      candidate[side].dirty = entry_src_i[entry] == SrcCache && entry_dirty_i[entry];
      candidate[side].prefetch = entry_prefetch_i[entry];
      candidate[side].clean = entry_src_i[entry] == SrcMemory && !entry_refetch_i[entry] &&
          entry_write_end_i[entry] == '0 && !entry_error_i[entry] && !entry_poison_i[entry];
      candidate[side].plain = entry_plain_write_i[entry];
    end
  end

  assign start_state = candidate[start_fast];
  assign walk_start_idx = start_state.idx;

  assign buffer_read_o = normal_start;
  assign buffer_idx_o  = next_idx_q;

  always_comb begin
    target_read_o = 1'b0;
    target_addr_o = target_addr(walk_idx_q, exec_ptr_next);
    if (walk_start) begin
      target_read_o = 1'b1;
      target_addr_o = target_addr(start_state.idx, '0);
    end else if (run && exec_ptr_next != walk_count_q) begin
      target_read_o = 1'b1;
    end
  end

  // Merge of one write's strobed bytes
  strb_t merge_strb;
  line_t merged_line;

  assign merge_strb = wdb_rd_data_i.strb;

  // A full write over a poisoned line leaves no bad byte, so it is installed clean and the
  // reads behind it answer OKAY, as after a full write hit.
  logic full_merge;

  assign full_merge = walk_poison_q && merge_strb == '1 && !at_data_q;

  always_comb begin
    merged_line = line_now;
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      if (merge_strb[byte_index]) begin
        merged_line[byte_index*8+:8] = wdb_rd_data_i.line[byte_index*8+:8];
      end
    end
  end

  assign wslot_release_valid_o = pending_q;
  assign wslot_release_o = pending_wslot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q     <= WalkIdle;
      walk_idx_q       <= '0;
      walk_laddr_q     <= '0;
      walk_part_q      <= '0;
      walk_first_q     <= 1'b0;
      walk_count_q     <= '0;
      walk_write_end_q <= '0;
      walk_error_q     <= 1'b0;
      walk_poison_q    <= 1'b0;
      walk_dirty_q     <= 1'b0;
      walk_prefetch_q  <= 1'b0;
      walk_clean_q     <= 1'b0;
      walk_plain_q     <= 1'b0;
      exec_ptr_q       <= '0;
      pending_q        <= 1'b0;
      pending_wslot_q  <= '0;
      handed_q         <= 1'b0;
      prefer_normal_q  <= 1'b0;
    end else begin
      pending_q       <= wdb_rd_valid_o && wdb_rd_ready_i;
      pending_wslot_q <= target_wslot_i;
      if (walk_start) begin
        walk_state_q <= WalkRun;
        walk_idx_q <= start_state.idx;
        walk_laddr_q <= start_state.laddr;
        walk_part_q <= start_state.part;
        walk_count_q <= start_state.count;
        walk_write_end_q <= start_state.write_end;
        walk_error_q <= start_state.error;
        walk_poison_q <= start_state.poison;
        walk_dirty_q <= start_state.dirty;
        walk_prefetch_q <= start_state.prefetch;
        walk_clean_q <= start_state.clean;
        walk_plain_q <= start_state.plain;
        walk_first_q <= !start_fast;
        exec_ptr_q <= '0;
        handed_q <= 1'b0;
      end else if (walk_done) begin
        walk_state_q <= WalkIdle;
        walk_first_q <= 1'b0;
      end else if (run) begin
        walk_first_q <= 1'b0;
        exec_ptr_q   <= exec_ptr_next;
        if (handoff_take) begin
          handed_q <= 1'b1;
        end
        if (pending_q && full_merge) begin
          walk_error_q  <= 1'b0;
          walk_poison_q <= 1'b0;
        end
      end
      if (normal_start) begin
        prefer_normal_q <= 1'b0;
      end else if (fast_load && next_valid_q) begin
        prefer_normal_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fast_load) begin
      line_q <= {rd_beat_i.data, low_q};
      strb_q <= '0;
    end else if (walk_first_q) begin
      line_q <= buffer_line_i;
      strb_q <= '0;
    end else if (pending_q && !at_data_q) begin
      line_q <= merged_line;
      strb_q <= strb_q | merge_strb;
    end else if (atomic_result_valid_i) begin
      line_q <= atomic_result_line_i;
    end
  end

  // TO THE ENTRY TABLE
  assign beat_take_o   = beat_take;
  assign beat_upper_o  = beat_upper;
  assign beat_fast_o   = beat_fast;
  assign beat_error_o  = beat_error;
  assign walk_chosen_o = next_load ? walk_grant : '0;
  assign walk_busy_o   = run;
  assign walk_idx_o    = walk_idx_q;
  assign walk_done_o   = walk_done;
  assign walk_handed_o = at_handover;

  // The beat count is checked against the entry in cf_mshr.
  logic unused_last;
  assign unused_last = rd_beat_i.last;

  // ASSERTIONS
`ifndef SYNTHESIS
  write_data_follows_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wdb_rd_data_valid_i == pending_q);

  // A walk takes the entry state of its start, so no target may join a prefetch entry then.
  no_join_at_walk_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_start && entry_prefetch_i[walk_start_idx] |->
        !(req_valid_i && req_idx_i == walk_start_idx));

  fast_start_takes_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fast_load == (beat_take && fast_ok));

  // The split busy check must agree with a live compare of every stage.
  logic live_busy;

  always_comb begin
    live_busy = 1'b0;
    for (int unsigned stage = 0; stage < TpStages; stage++) begin
      live_busy |= tp_busy_valid_i[stage] && tp_busy_laddr_i[stage] == low_laddr_q;
    end
  end

  fast_check_covers_tagpipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fast_load |-> !live_busy);

  clean_fill_plain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    comp_valid_o && comp_o.clean_fill |-> !comp_o.dirty && !comp_o.poison);

  // Atomic targets
  atomic_data_in_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) at_go || at_fly_q != '0 |-> run);

  atomic_result_when_waited :
  assert property (@(posedge clk_i) disable iff (!rst_ni) atomic_result_valid_i == at_fly_q[1]);

  atomic_return_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_ret_valid_o && fill_ret_ready_i && at_go |-> at_complete && at_needs_return);

  atomic_completes_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) at_complete |=> !at_go);

  atomic_store_has_no_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    at_go && at_fields.kind == AtomicStore |-> !fill_ret_valid_o && at_complete == at_free);

  atomic_issue_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_issue |=> !wdb_rd_valid_o && !read_return_valid);

  atomic_walk_ends_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_done && !at_handover |-> !at_go && at_fly_q == '0);

  handover_ends_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    at_handover |-> walk_done && !handed_q && !comp_valid_o && !wb_part_valid_o);

  // A read or hand-off sees the line register only once every result is back in it.
  line_final_for_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_return_valid || handoff_valid |-> !atomic_result_valid_i && at_fly_q == '0);

  // A write slot read that overlaps the arithmetic brings its data with the result.
  chained_data_with_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wdb_rd_valid_o && wdb_rd_ready_i && at_fly_q[0] |=> pending_q && atomic_result_valid_i);

  prefetch_walk_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run && walk_prefetch_q |-> walk_count_q == '0 && walk_write_end_q == '0 && !walk_dirty_q);
`endif

endmodule
