// Miss status holding registers with ordered target lists.
module cf_mshr
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type mshr_req_t = logic,
    parameter type fill_req_t = logic,
    parameter type fill_beat_t = logic,
    parameter type comp_in_t = logic,
    parameter type fill_ret_t = logic,
    parameter type wdata_t = logic,
    parameter type mshr_data_t = logic,
    parameter type wb_part_t = logic,
    parameter type err_log_t = logic,
    parameter type atomic_done_t = logic,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned SetWidth = set_width(Cfg),
    localparam int unsigned MshrWidth = index_width(Cfg.Mshrs),
    localparam int unsigned WslotWidth = index_width(Cfg.WriteSlots)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic [Cfg.Mshrs-1:0]                    lines_valid_o,
    output logic [Cfg.Mshrs-1:0][LineAddrWidth-1:0] lines_laddr_o,
    output logic [Cfg.Mshrs-1:0]                    lines_closing_o,
    output logic [Cfg.Mshrs-1:0]                    lines_full_o,

    input  logic      [LineAddrWidth-1:0] tp_lookup_laddr_i,
    output logic                          tp_lookup_hit_o,
    output logic      [    MshrWidth-1:0] tp_lookup_idx_o,
    output logic                          free_valid_o,
    output logic      [    MshrWidth-1:0] free_idx_o,
    input  logic                          req_valid_i,
    input  mshr_req_t                     req_i,

    input logic [TpStages-1:0]                    tp_busy_valid_i,
    input logic [TpStages-1:0][LineAddrWidth-1:0] tp_busy_laddr_i,

    output logic [1:0] credit_return_o,

    output logic       rd_req_valid_o,
    input  logic       rd_req_ready_i,
    output fill_req_t  rd_req_o,
    input  logic       rd_beat_valid_i,
    output logic       rd_beat_ready_o,
    input  fill_beat_t rd_beat_i,

    output logic                     read_issue_valid_o,
    output logic [LineAddrWidth-1:0] read_issue_laddr_o,

    output logic                     wbuf_lookup_valid_o,
    output logic [LineAddrWidth-1:0] wbuf_lookup_laddr_o,
    input  logic                     wbuf_lookup_hit_i,

    input  logic       fwd_valid_i,
    output logic       fwd_ready_o,
    input  mshr_data_t fwd_i,

    input logic       cache_valid_i,
    input mshr_data_t cache_i,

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

    output logic         atomic_done_valid_o,  // B, and R through the return slot, may go
    output atomic_done_t atomic_done_o,

    output logic                         wb_part_next_valid_o,
    output logic     [LineAddrWidth-1:0] wb_part_next_laddr_o,
    output logic                         wb_part_valid_o,
    input  logic                         wb_part_ready_i,
    output wb_part_t                     wb_part_o,

    output logic [Cfg.Mshrs-1:0] busy_o,
    output logic [Cfg.Mshrs-1:0]               dirty_copy_o,  // line read from a dirty cached copy
    output logic [Cfg.Mshrs-1:0][SetWidth-1:0] dirty_copy_set_o,

    output logic       err_valid_o,
    output err_log_t   err_o,
    output cf_events_t events_o
);

  localparam int unsigned Entries = Cfg.Mshrs;
  localparam int unsigned Targets = Cfg.MshrTargets;
  localparam int unsigned CountWidth = $clog2(Targets + 1);
  localparam int unsigned TargetDepth = Entries * Targets;
  localparam int unsigned TargetAddrWidth = index_width(TargetDepth);
  localparam int unsigned RslotWidth = index_width(Cfg.ReturnSlots);

  typedef logic [Entries-1:0] entry_mask_t;
  typedef logic [LineAddrWidth-1:0] laddr_t;
  typedef logic [MshrWidth-1:0] idx_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [TargetAddrWidth-1:0] target_addr_t;

  typedef struct packed {
    logic write;  // also set for an atomic, which reads its write slot
    logic atomic;
    logic [RslotWidth-1:0] rslot;
    logic [WslotWidth-1:0] wslot;
  } target_t;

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

  // ENTRY STATE
  entry_mask_t valid_q;
  laddr_t [Entries-1:0] laddr_q;
  part_t [Entries-1:0] part_q;
  mshr_src_e [Entries-1:0] src_q;
  entry_mask_t dirty_q;  // cached source line was dirty
  entry_mask_t need_read_q;  // memory read not yet sent
  entry_mask_t first_beat_q;  // lower half has arrived
  entry_mask_t complete_q;  // whole line in the line buffer, waiting for its walk
  entry_mask_t closing_q;
  entry_mask_t error_q;  // reads of this line answer with an error
  entry_mask_t poison_q;  // install with uncorrectable check bits
  count_t [Entries-1:0] count_q;
  count_t [Entries-1:0] write_end_q;  // position after the last write target, 0 if none
  entry_mask_t plain_write_q;  // a write target that is not an atomic
  entry_mask_t prefetch_q;  // prefetch entry that no demand has joined
  entry_mask_t silent_q;  // failed fill of a prefetch entry, log held back
  entry_mask_t refetch_q;  // cached copy was bad, line read from memory instead

  // TAGPIPE BUSY COMPARE
  function automatic logic line_in_tagpipe(laddr_t laddr, logic [TpStages-1:0] busy_valid,
                                           logic [TpStages-1:0][LineAddrWidth-1:0] busy_laddr);
    logic busy;
    busy = 1'b0;
    for (int unsigned stage = 0; stage < TpStages; stage++) begin
      busy |= busy_valid[stage] && busy_laddr[stage] == laddr;
    end
    return busy;
  endfunction

  // Every entry is compared with the pipeline and the result registered. A line is clear
  // for its walk once it was closing and free of the pipeline in the previous cycle: ingress
  // sees the closing bit in that cycle, so no pass on the line can start after the check.
  // The fast path takes the plain compare of the previous cycle.
  entry_mask_t in_tagpipe;
  entry_mask_t in_tagpipe_q;
  entry_mask_t line_clear_q;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      in_tagpipe[entry] = line_in_tagpipe(laddr_q[entry], tp_busy_valid_i, tp_busy_laddr_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_clear_q <= '0;
      in_tagpipe_q <= '0;
    end else begin
      line_clear_q <= closing_q & ~in_tagpipe;
      in_tagpipe_q <= in_tagpipe;
    end
  end

  // LOOKUPS
  entry_mask_t tp_match;
  entry_mask_t list_full;
  entry_mask_t free_mask;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      tp_match[entry]  = valid_q[entry] && laddr_q[entry] == tp_lookup_laddr_i;
      list_full[entry] = count_q[entry] == count_t'(Targets);
    end
  end

  // Ingress compares its requests with these registered lines itself, from a copy of the
  // line registers. Each line bit reaches some forty compares there, and sharing the
  // registers with the MSHR's own lookups put the ingress offer 100 ps past the clock.
  (* keep *) laddr_t [Entries-1:0] lines_laddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines_laddr_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (req_valid_i && req_i.alloc && req_i.idx == idx_t'(entry)) begin
          lines_laddr_q[entry] <= req_i.laddr;
        end
      end
    end
  end

  assign lines_valid_o = valid_q;
  assign lines_laddr_o = lines_laddr_q;
  assign lines_closing_o = closing_q;
  assign lines_full_o = list_full;
  assign tp_lookup_hit_o = tp_match != '0;
  assign tp_lookup_idx_o = encode(tp_match);

  assign free_mask = ~valid_q & (valid_q + 1'b1);
  assign free_valid_o = valid_q != '1;
  assign free_idx_o = encode(free_mask);

  // TARGET LIST
  // Targets are written one cycle after T3 to keep the T3 request off the RAM decode. A
  // list is read only once its line has left the pipeline, which is at least a cycle later.
  // A prefetch allocation brings no target, so its list starts empty.
  logic         req_target;
  logic         req_prefetch;
  logic         req_write;  // plain or atomic
  logic         req_plain_write;
  target_t      new_target;
  logic         target_we_q;
  target_addr_t target_waddr_q;
  target_t      target_wdata_q;
  logic         target_re;
  target_addr_t target_raddr;
  target_t      target_rdata;

  assign req_prefetch = req_i.alloc && req_i.prefetch;
  assign req_target = req_valid_i && !req_prefetch;
  assign req_write = req_i.write || req_i.atomic;
  assign req_plain_write = req_i.write && !req_i.atomic;

  assign new_target.write = req_write;
  assign new_target.atomic = req_i.atomic;
  assign new_target.rslot = req_i.rslot;
  assign new_target.wslot = req_i.wslot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_we_q <= 1'b0;
    end else begin
      target_we_q <= req_target;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      target_waddr_q <= target_addr(req_i.idx, req_i.alloc ? '0 : count_q[req_i.idx]);
      target_wdata_q <= new_target;
    end
  end

  cf_ram_1r1w #(
      .Depth(TargetDepth),
      .Width($bits(target_t))
  ) u_targets (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (target_re),
      .raddr_i(target_raddr),
      .rdata_o(target_rdata),
      .we_i   (target_we_q),
      .waddr_i(target_waddr_q),
      .wdata_i(target_wdata_q)
  );

  // MEMORY READS
  // An entry is picked into a register, looked up in the write-back buffer from the next
  // register, then offered downstream from a request register. The round-robin leaves out
  // the entries held in any of the three. An entry that needs a read cannot close or be
  // freed, so a pick that waits is still good. A line in an MSHR never gains a write-back
  // entry, so a lookup that missed stays true while the request waits.
  // The lookup answer comes late in the cycle, so the lookup register empties whenever the
  // request register can take it, and the answer only decides whether the request becomes
  // valid. A hit therefore waits with a busy request register before it is dropped, which
  // keeps the answer off the pick and the round-robin.
  entry_mask_t read_grant;
  logic        pick_valid_q;
  idx_t        pick_idx_q;
  entry_mask_t pick_mask_q;
  laddr_t      pick_laddr;
  logic        lookup_valid_q;
  idx_t        lookup_idx_q;
  entry_mask_t lookup_mask_q;
  entry_mask_t request_mask_q;
  laddr_t      lookup_laddr_q;
  logic        request_valid_q;
  idx_t        request_idx_q;
  laddr_t      request_laddr_q;
  entry_mask_t read_taken;
  entry_mask_t read_wanted;
  entry_mask_t request_taken;
  logic        pick_load;
  logic        lookup_exit;
  logic        lookup_drop;
  logic        lookup_load;
  logic        read_sent;

  assign request_taken = request_valid_q ? request_mask_q : '0;
  assign read_taken = pick_mask_q | lookup_mask_q | request_taken;
  assign read_wanted = need_read_q & ~read_taken;

  always_comb begin
    pick_laddr = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      pick_laddr |= pick_mask_q[entry] ? laddr_q[entry] : '0;
    end
  end

  assign read_sent   = request_valid_q && rd_req_ready_i;
  assign lookup_exit = lookup_valid_q && (!request_valid_q || read_sent);
  assign lookup_drop = lookup_exit && wbuf_lookup_hit_i;
  assign lookup_load = (!lookup_valid_q || lookup_exit) && pick_valid_q;
  assign pick_load   = !pick_valid_q || lookup_load;

  cf_rr_arbiter #(
      .N(Entries)
  ) u_read_arbiter (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (read_wanted),
      .gnt_o   (read_grant),
      .accept_i(pick_load && read_wanted != '0)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q    <= 1'b0;
      pick_idx_q      <= '0;
      pick_mask_q     <= '0;
      lookup_valid_q  <= 1'b0;
      lookup_idx_q    <= '0;
      lookup_mask_q   <= '0;
      request_mask_q  <= '0;
      lookup_laddr_q  <= '0;
      request_valid_q <= 1'b0;
      request_idx_q   <= '0;
      request_laddr_q <= '0;
    end else begin
      if (pick_load) begin
        pick_valid_q <= read_wanted != '0;
        pick_idx_q   <= encode(read_grant);
        pick_mask_q  <= read_grant;
      end
      if (lookup_load) begin
        lookup_valid_q <= 1'b1;
        lookup_idx_q   <= pick_idx_q;
        lookup_mask_q  <= pick_mask_q;
        lookup_laddr_q <= pick_laddr;
      end else if (lookup_exit) begin
        lookup_valid_q <= 1'b0;
        lookup_mask_q  <= '0;
      end
      if (lookup_exit) begin
        request_valid_q <= !lookup_drop;
        request_idx_q   <= lookup_idx_q;
        request_mask_q  <= lookup_mask_q;
        request_laddr_q <= lookup_laddr_q;
      end else if (read_sent) begin
        request_valid_q <= 1'b0;
        request_mask_q  <= '0;
      end
    end
  end

  assign wbuf_lookup_valid_o = lookup_valid_q;
  assign wbuf_lookup_laddr_o = lookup_laddr_q;
  assign rd_req_valid_o = request_valid_q;
  assign rd_req_o.mshr = request_idx_q;
  assign rd_req_o.laddr = request_laddr_q;

  // READ ISSUE REPORT
  // Registered to keep the read queue's ready off the policy selector. A prefetch entry that
  // no demand has joined by the handshake is left out, and a join in that same cycle comes
  // too late to count.
  logic   read_issue_valid_q;
  laddr_t read_issue_laddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_issue_valid_q <= 1'b0;
      read_issue_laddr_q <= '0;
    end else begin
      read_issue_valid_q <= read_sent && (request_mask_q & prefetch_q) == '0;
      if (read_sent) begin
        read_issue_laddr_q <= request_laddr_q;
      end
    end
  end

  assign read_issue_valid_o = read_issue_valid_q;
  assign read_issue_laddr_o = read_issue_laddr_q;

  // LINE BUFFERS
  logic  hold_valid;  // old line from the cache, written one cycle late
  idx_t  hold_idx;
  logic  hold_error;
  logic  fwd_take;
  logic  beat_take;
  logic  beat_upper;
  logic  beat_fast;
  logic  buffer_re;
  idx_t  buffer_raddr;
  line_t buffer_line;

  cf_mshr_lines #(
      .Entries    (Entries),
      .mshr_data_t(mshr_data_t)
  ) u_lines (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cache_valid_i(cache_valid_i),
      .cache_i      (cache_i),
      .hold_valid_o (hold_valid),
      .hold_idx_o   (hold_idx),
      .hold_error_o (hold_error),
      .fwd_valid_i  (fwd_valid_i),
      .fwd_ready_o  (fwd_ready_o),
      .fwd_i        (fwd_i),
      .beat_write_i (beat_take && !beat_fast),
      .beat_upper_i (beat_upper),
      .beat_idx_i   (rd_beat_i.mshr),
      .beat_data_i  (rd_beat_i.data),
      .read_i       (buffer_re),
      .read_idx_i   (buffer_raddr),
      .read_line_o  (buffer_line)
  );

  assign fwd_take = fwd_valid_i && fwd_ready_o;

  // A clean line whose old copy is bad is fetched again from memory.
  logic hold_refetch;

  assign hold_refetch = hold_valid && hold_error && !dirty_q[hold_idx];

  // WALKER
  logic        beat_error;
  idx_t        beat_idx;
  entry_mask_t walk_chosen;
  logic        walk_busy;
  idx_t        walk_idx;
  logic        walk_done;
  logic        walk_handed;
  logic        walker_comp_valid;
  logic        walker_comp_ready;
  comp_in_t    walker_comp;
  logic        atomic_valid;
  atomic_t     atomic_fields;
  line_t       atomic_line;
  line_t       atomic_data;
  logic        atomic_handover;
  logic        atomic_ready;
  logic        atomic_result_valid;
  line_t       atomic_result_line;
  logic        atomic_done_valid;
  logic        atomic_done_error;
  logic [WslotWidth-1:0] atomic_done_wslot;

  assign beat_idx = rd_beat_i.mshr;

  cf_mshr_walker #(
      .Cfg        (Cfg),
      .fill_beat_t(fill_beat_t),
      .comp_in_t  (comp_in_t),
      .fill_ret_t (fill_ret_t),
      .wdata_t    (wdata_t),
      .wb_part_t  (wb_part_t)
  ) u_walker (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .entry_laddr_i        (laddr_q),
      .entry_part_i         (part_q),
      .entry_src_i          (src_q),
      .entry_dirty_i        (dirty_q),
      .entry_first_beat_i   (first_beat_q),
      .entry_error_i        (error_q),
      .entry_poison_i       (poison_q),
      .entry_count_i        (count_q),
      .entry_write_end_i    (write_end_q),
      .entry_plain_write_i  (plain_write_q),
      .entry_prefetch_i     (prefetch_q),
      .entry_refetch_i      (refetch_q),
      .walk_ready_i         (complete_q & line_clear_q),
      .entry_busy_i         (in_tagpipe_q),
      .req_valid_i          (req_target),
      .req_write_i          (req_write),
      .req_idx_i            (req_i.idx),
      .tp_busy_valid_i      (tp_busy_valid_i),
      .tp_busy_laddr_i      (tp_busy_laddr_i),
      .rd_beat_valid_i      (rd_beat_valid_i),
      .rd_beat_ready_o      (rd_beat_ready_o),
      .rd_beat_i            (rd_beat_i),
      .beat_take_o          (beat_take),
      .beat_upper_o         (beat_upper),
      .beat_fast_o          (beat_fast),
      .beat_error_o         (beat_error),
      .walk_chosen_o        (walk_chosen),
      .walk_busy_o          (walk_busy),
      .walk_idx_o           (walk_idx),
      .walk_done_o          (walk_done),
      .walk_handed_o        (walk_handed),
      .hold_valid_i         (hold_valid),
      .fwd_valid_i          (fwd_valid_i),
      .target_read_o        (target_re),
      .target_addr_o        (target_raddr),
      .target_write_i       (target_rdata.write),
      .target_rslot_i       (target_rdata.rslot),
      .target_wslot_i       (target_rdata.wslot),
      .target_atomic_i      (target_rdata.atomic),
      .buffer_read_o        (buffer_re),
      .buffer_idx_o         (buffer_raddr),
      .buffer_line_i        (buffer_line),
      .comp_valid_o         (walker_comp_valid),
      .comp_ready_i         (walker_comp_ready),
      .comp_o               (walker_comp),
      .fill_ret_valid_o     (fill_ret_valid_o),
      .fill_ret_ready_i     (fill_ret_ready_i),
      .fill_ret_o           (fill_ret_o),
      .wdb_rd_valid_o       (wdb_rd_valid_o),
      .wdb_rd_ready_i       (wdb_rd_ready_i),
      .wdb_rd_wslot_o       (wdb_rd_wslot_o),
      .wdb_rd_data_valid_i  (wdb_rd_data_valid_i),
      .wdb_rd_data_i        (wdb_rd_data_i),
      .wslot_release_valid_o(wslot_release_valid_o),
      .wslot_release_o      (wslot_release_o),
      .atomic_valid_o       (atomic_valid),
      .atomic_o             (atomic_fields),
      .atomic_line_o        (atomic_line),
      .atomic_data_o        (atomic_data),
      .atomic_handover_o    (atomic_handover),
      .atomic_ready_i       (atomic_ready),
      .atomic_result_valid_i(atomic_result_valid),
      .atomic_result_line_i (atomic_result_line),
      .atomic_done_valid_o  (atomic_done_valid),
      .atomic_done_wslot_o  (atomic_done_wslot),
      .atomic_done_error_o  (atomic_done_error),
      .wb_part_next_valid_o (wb_part_next_valid_o),
      .wb_part_next_laddr_o (wb_part_next_laddr_o),
      .wb_part_valid_o      (wb_part_valid_o),
      .wb_part_ready_i      (wb_part_ready_i),
      .wb_part_o            (wb_part_o)
  );

  // ATOMIC ARITHMETIC AND HAND-OFF REGISTER
  logic     handoff_valid;
  idx_t     handoff_idx;
  laddr_t   handoff_laddr;
  logic     handoff_take;
  logic     handover_busy;
  idx_t     handover_idx;

  cf_mshr_handoff #(
      .Cfg      (Cfg),
      .comp_in_t(comp_in_t)
  ) u_handoff (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .atomic_valid_i      (atomic_valid),
      .atomic_i            (atomic_fields),
      .atomic_line_i       (atomic_line),
      .atomic_data_i       (atomic_data),
      .atomic_handover_i   (atomic_handover),
      .atomic_idx_i        (walk_idx),
      .atomic_ready_o      (atomic_ready),
      .result_valid_o      (atomic_result_valid),
      .result_line_o       (atomic_result_line),
      .walker_comp_valid_i (walker_comp_valid),
      .walker_comp_ready_o (walker_comp_ready),
      .walker_comp_i       (walker_comp),
      .comp_valid_o        (comp_valid_o),
      .comp_ready_i        (comp_ready_i),
      .comp_o              (comp_o),
      .handoff_valid_o     (handoff_valid),
      .handoff_idx_o       (handoff_idx),
      .handoff_laddr_o     (handoff_laddr),
      .handoff_take_o      (handoff_take),
      .handover_busy_o     (handover_busy),
      .handover_idx_o      (handover_idx)
  );

  // Completions
  assign atomic_done_valid_o = atomic_done_valid;
  assign atomic_done_o.wslot = atomic_done_wslot;
  assign atomic_done_o.error = atomic_done_error;

  // ENTRY UPDATES
  logic        walk_free;
  entry_mask_t freed;
  entry_mask_t allocated;

  assign walk_free = walk_done && !walk_handed;

  always_comb begin
    freed = '0;
    allocated = '0;
    if (walk_free) begin
      freed[walk_idx] = 1'b1;
    end
    if (handoff_take) begin
      freed[handoff_idx] = 1'b1;
    end
    if (req_valid_i && req_i.alloc) begin
      allocated[req_i.idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      laddr_q      <= '0;
      part_q       <= '0;
      src_q        <= '{default: SrcMemory};
      dirty_q      <= '0;
      need_read_q  <= '0;
      first_beat_q <= '0;
      complete_q   <= '0;
      closing_q    <= '0;
      error_q      <= '0;
      poison_q     <= '0;
      count_q      <= '0;
      write_end_q  <= '0;
      plain_write_q <= '0;
      prefetch_q   <= '0;
      silent_q     <= '0;
      refetch_q    <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (allocated[entry]) begin
          valid_q[entry]      <= 1'b1;
          laddr_q[entry]      <= req_i.laddr;
          part_q[entry]       <= req_i.part;
          src_q[entry]        <= req_i.src;
          dirty_q[entry]      <= req_i.dirty;
          need_read_q[entry]  <= req_i.src == SrcMemory;
          first_beat_q[entry] <= 1'b0;
          complete_q[entry]   <= 1'b0;
          closing_q[entry]    <= 1'b0;
          error_q[entry]      <= 1'b0;
          poison_q[entry]     <= 1'b0;
          count_q[entry]      <= req_prefetch ? '0 : count_t'(1);
          write_end_q[entry]  <= req_write && !req_prefetch ? count_t'(1) : '0;
          plain_write_q[entry] <= req_plain_write && !req_prefetch;
          prefetch_q[entry]   <= req_prefetch;
          silent_q[entry]     <= 1'b0;
          refetch_q[entry]    <= 1'b0;
        end else begin
          if (freed[entry]) begin
            valid_q[entry]   <= 1'b0;
            closing_q[entry] <= 1'b0;
            silent_q[entry]  <= 1'b0;
          end

          // joins
          if (req_valid_i && req_i.idx == idx_t'(entry)) begin
            count_q[entry] <= count_q[entry] + 1'b1;
            prefetch_q[entry] <= 1'b0;
            if (req_write) begin
              write_end_q[entry] <= count_q[entry] + 1'b1;
            end
            if (req_plain_write) begin
              plain_write_q[entry] <= 1'b1;
            end
          end

          // memory
          if (read_sent && request_idx_q == idx_t'(entry)) begin
            need_read_q[entry] <= 1'b0;
          end
          if (beat_take && beat_idx == idx_t'(entry)) begin
            error_q[entry] <= beat_error;
            if (beat_upper && beat_error && prefetch_q[entry]) begin
              silent_q[entry] <= 1'b1;
            end
            if (!beat_upper) begin
              first_beat_q[entry] <= 1'b1;
              closing_q[entry]    <= 1'b1;
            end else if (!beat_fast) begin
              complete_q[entry] <= 1'b1;
            end
          end

          // write-back buffer
          if (fwd_take && fwd_i.mshr == idx_t'(entry)) begin
            complete_q[entry] <= 1'b1;
            closing_q[entry]  <= 1'b1;
            error_q[entry]    <= fwd_i.error;
            poison_q[entry]   <= fwd_i.error;
          end

          // cache
          if (hold_valid && hold_idx == idx_t'(entry)) begin
            if (hold_refetch) begin
              src_q[entry]       <= SrcMemory;
              need_read_q[entry] <= 1'b1;
              refetch_q[entry]   <= 1'b1;
            end else begin
              complete_q[entry] <= 1'b1;
              closing_q[entry]  <= 1'b1;
              error_q[entry]    <= hold_error;
              poison_q[entry]   <= hold_error;
            end
          end

          if (walk_chosen[entry]) begin
            complete_q[entry] <= 1'b0;
          end
        end
      end
    end
  end

  // A count: the walker and the hand-off register can each free an entry in a cycle.
  assign credit_return_o = 2'(walk_free) + 2'(handoff_take);
  assign busy_o = valid_q;

  // The walk's set check reads a copy of the set bits, so that it adds no load to the line
  // registers, whose compares with the request queue set the ingress offer.
  (* keep *) logic [Entries-1:0][SetWidth-1:0] copy_set_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (allocated[entry]) begin
        copy_set_q[entry] <= req_i.laddr[LineIndexWidth+:SetWidth];
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      dirty_copy_o[entry] = valid_q[entry] && src_q[entry] == SrcCache && dirty_q[entry];
    end
  end

  assign dirty_copy_set_o = copy_set_q;

  // ERRORS AND EVENTS
  // A failed fill of a prefetch entry is logged only when its walk is chosen, because a
  // demand that was already in the pipeline can still join it after the last beat. The
  // target count is final by then. A late log that meets a beat error in the same cycle is
  // dropped, because the register block keeps only one error of a cycle and both raise the
  // same interrupt. The choice is taken from a register, a cycle after it is made, because
  // the walker's choice is late and drives the start of the walk. The entry cannot be joined
  // or freed in between.
  entry_mask_t chosen_q;
  logic        beat_log;
  logic        late_log;
  logic        prefetch_failed;
  laddr_t      chosen_laddr;
  logic        err_valid_q;
  err_log_t    err_q;
  logic        fill_q;
  logic        forward_q;
  logic        prefetch_join;
  logic        pf_late_q;
  logic        pf_failed_q;
  logic        atomic_performed_q;
  logic        atomic_error_q;

  assign beat_log = beat_take && beat_upper && beat_error && !prefetch_q[beat_idx];
  assign late_log = (chosen_q & silent_q & ~prefetch_q) != '0;
  assign prefetch_failed = (chosen_q & silent_q & prefetch_q) != '0;

  always_comb begin
    chosen_laddr = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      chosen_laddr |= chosen_q[entry] ? laddr_q[entry] : '0;
    end
  end

  assign prefetch_join = req_valid_i && !req_i.alloc && prefetch_q[req_i.idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chosen_q    <= '0;
      err_valid_q <= 1'b0;
      err_q       <= '0;
      fill_q      <= 1'b0;
      forward_q   <= 1'b0;
      pf_late_q   <= 1'b0;
      pf_failed_q <= 1'b0;
      atomic_performed_q <= 1'b0;
      atomic_error_q <= 1'b0;
    end else begin
      chosen_q    <= walk_chosen;
      err_valid_q <= beat_log || late_log;
      if (beat_log || late_log) begin
        err_q.kind  <= ErrFill;
        err_q.laddr <= beat_log ? laddr_q[beat_idx] : chosen_laddr;
      end
      fill_q      <= beat_take && beat_upper;
      forward_q   <= fwd_take;
      pf_late_q   <= prefetch_join;
      pf_failed_q <= prefetch_failed;
      atomic_performed_q <= atomic_done_valid && !atomic_done_error;
      atomic_error_q <= atomic_done_valid && atomic_done_error;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  always_comb begin
    events_o = '0;
    events_o.fill = fill_q;
    events_o.forward = forward_q;
    events_o.pf_late = pf_late_q;
    events_o.pf_failed = pf_failed_q;
    events_o.atomic_performed = atomic_performed_q;
    events_o.atomic_error = atomic_error_q;
  end

  // The line source of a forward is known to the buffer, and beats are counted per entry.
  logic unused_inputs;
  assign unused_inputs = ^{rd_beat_i.last, req_i.wbuf};

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar entry = 0; entry < Entries; entry++) begin : g_lines_copy
    lines_copy_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[entry] |-> lines_laddr_q[entry] == laddr_q[entry]);
  end

  for (genvar first = 0; first < Entries; first++) begin : g_line_pairs
    for (genvar second = first + 1; second < Entries; second++) begin : g_other
      one_entry_per_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_q[first] && valid_q[second] |-> laddr_q[first] != laddr_q[second]);
    end
  end

  alloc_on_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && req_i.alloc |-> !valid_q[req_i.idx]);

  alloc_unique_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && req_i.alloc |-> (valid_q & tp_match) == '0 || tp_lookup_laddr_i != req_i.laddr);

  // The match that T3 acts on was registered at T2, so it must still hold at T3.
  logic alloc_line_open;

  always_comb begin
    alloc_line_open = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      alloc_line_open |= valid_q[entry] && laddr_q[entry] == req_i.laddr;
    end
  end

  alloc_line_not_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && req_i.alloc |-> !alloc_line_open);

  join_open_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !req_i.alloc |-> valid_q[req_i.idx] && !(walk_busy && walk_idx == req_i.idx) &&
        laddr_q[req_i.idx] == req_i.laddr);

  list_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !req_i.alloc |-> count_q[req_i.idx] < count_t'(Targets));

  refetch_from_cache :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    hold_valid && hold_refetch |-> src_q[hold_idx] == SrcCache && !refetch_q[hold_idx]);

  read_issue_follows_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_issue_valid_o |-> $past(
      read_sent
  ) && read_issue_laddr_o == $past(
      request_laddr_q
  ));

  prefetch_from_memory :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && req_prefetch |-> req_i.src == SrcMemory);

  for (genvar entry = 0; entry < Entries; entry++) begin : g_prefetch_entries
    prefetch_has_no_target :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[entry] |-> prefetch_q[entry] == (count_q[entry] == '0));

    prefetch_never_writes :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[entry] && prefetch_q[entry] |-> write_end_q[entry] == '0 &&
          src_q[entry] == SrcMemory);

    silent_only_after_failed_fill :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      silent_q[entry] |-> valid_q[entry] && error_q[entry]);

    chosen_entry_kept_for_log :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      chosen_q[entry] |-> valid_q[entry] && !(req_valid_i && !req_i.alloc && req_i.idx == idx_t'(entry)));
  end

  late_only_on_prefetch_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni) events_o.pf_late |-> $past(
      prefetch_join
  ));

  prefetch_handoff_without_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    comp_valid_o && comp_o.prefetch |-> walk_busy && prefetch_q[walk_idx] &&
        count_q[walk_idx] == '0 && !comp_o.dirty);

  nothing_returned_for_prefetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_ret_valid_o || wdb_rd_valid_o || wb_part_valid_o |-> !prefetch_q[walk_idx]);

  failed_prefetch_hands_off_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walker_comp_valid || wb_part_valid_o |-> !(prefetch_q[walk_idx] && error_q[walk_idx]));

  credits_within_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_done |-> valid_q[walk_idx]);

  // Atomics
  logic [Cfg.WriteSlots-1:0] atomic_open_q;  // atomic target not yet completed, by write slot
  entry_mask_t               has_atomic_q;
  count_t [Entries-1:0]      atomics_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_open_q  <= '0;
      has_atomic_q   <= '0;
      atomics_left_q <= '0;
    end else begin
      if (atomic_done_valid) begin
        atomic_open_q[atomic_done_wslot] <= 1'b0;
        atomics_left_q[walk_idx] <= atomics_left_q[walk_idx] - 1'b1;
      end
      if (req_target && req_i.atomic) begin
        atomic_open_q[req_i.wslot] <= 1'b1;
        has_atomic_q[req_i.idx] <= 1'b1;
        atomics_left_q[req_i.idx] <= (req_i.alloc ? '0 : atomics_left_q[req_i.idx]) + 1'b1;
      end else if (req_valid_i && req_i.alloc) begin
        has_atomic_q[req_i.idx] <= 1'b0;
        atomics_left_q[req_i.idx] <= '0;
      end
    end
  end

  atomic_target_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_target && req_i.atomic |-> !atomic_open_q[req_i.wslot]);

  atomic_completes_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_done_valid |-> atomic_open_q[atomic_done_wslot] && walk_busy &&
        atomics_left_q[walk_idx] != '0);

  atomic_all_completed_at_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_done |-> atomics_left_q[walk_idx] == count_t'(atomic_done_valid));

  atomic_never_fast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_take && beat_fast |-> !has_atomic_q[beat_idx] && !(req_target && req_i.atomic &&
        req_i.idx == beat_idx));

  atomic_never_clean_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walker_comp_valid && walker_comp.clean_fill |-> !has_atomic_q[walk_idx]);

  handover_of_valid_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_handover |-> valid_q[walk_idx] && closing_q[walk_idx] && has_atomic_q[walk_idx]);

  handoff_entry_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    handoff_valid |-> valid_q[handoff_idx] && closing_q[handoff_idx] &&
        !complete_q[handoff_idx] && laddr_q[handoff_idx] == handoff_laddr);

  handover_entry_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    handover_busy |-> valid_q[handover_idx] && closing_q[handover_idx] &&
        !complete_q[handover_idx]);

  freed_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(walk_free && handoff_take && walk_idx == handoff_idx) && (freed & ~valid_q) == '0);

  no_join_during_handoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !req_i.alloc |-> !(handoff_valid && handoff_idx == req_i.idx) &&
        !(handover_busy && handover_idx == req_i.idx));

  beat_for_open_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_beat_valid_i |-> valid_q[beat_idx] && !need_read_q[beat_idx] &&
        src_q[beat_idx] == SrcMemory && rd_beat_i.last == beat_upper);

  cache_for_cache_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cache_valid_i |-> valid_q[cache_i.mshr] && src_q[cache_i.mshr] == SrcCache &&
        !complete_q[cache_i.mshr]);

  forward_for_buffer_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_valid_i |-> valid_q[fwd_i.mshr] && src_q[fwd_i.mshr] == SrcWbuf &&
        !complete_q[fwd_i.mshr]);

  read_stages_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pick_mask_q & lookup_mask_q) == '0 && (pick_mask_q & request_taken) == '0 &&
        (lookup_mask_q & request_taken) == '0);

  pick_mask_one_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_mask_q == (pick_valid_q ? Entries'(1) << pick_idx_q : '0));

  pick_still_needs_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_valid_q |-> valid_q[pick_idx_q] && need_read_q[pick_idx_q] &&
        src_q[pick_idx_q] == SrcMemory);

  lookup_still_needs_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_valid_q |-> valid_q[lookup_idx_q] && need_read_q[lookup_idx_q] &&
        laddr_q[lookup_idx_q] == lookup_laddr_q);

  request_still_needs_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    request_valid_q |-> valid_q[request_idx_q] && need_read_q[request_idx_q] &&
        laddr_q[request_idx_q] == request_laddr_q &&
        request_mask_q == Entries'(1) << request_idx_q);

  rd_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));

  fill_ret_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_ret_valid_o && !fill_ret_ready_i |=> fill_ret_valid_o && $stable(
      fill_ret_o
  ));

  comp_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    comp_valid_o && !comp_ready_i |=> comp_valid_o && $stable(
      comp_o
  ));

  wb_part_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_part_valid_o && !wb_part_ready_i |=> wb_part_valid_o && $stable(
      wb_part_o
  ));

  wdb_rd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wdb_rd_valid_o && !wdb_rd_ready_i |=> wdb_rd_valid_o && $stable(
      wdb_rd_wslot_o
  ));

  fwd_in_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_valid_i && !fwd_ready_o |=> fwd_valid_i && $stable(
      fwd_i
  ));

  rd_beat_in_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_beat_valid_i && !rd_beat_ready_o |=> rd_beat_valid_i && $stable(
      rd_beat_i
  ));
`endif

endmodule
