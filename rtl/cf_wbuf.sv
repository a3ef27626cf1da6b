// Write-back buffer with line CAM, write trackers, forwarding and watermark drain.
module cf_wbuf
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type wb_alloc_t = logic,
    parameter type fwd_req_t = logic,
    parameter type wbuf_data_t = logic,
    parameter type mshr_data_t = logic,
    parameter type wb_part_t = logic,
    parameter type wb_req_t = logic,
    parameter type wb_rsp_t = logic,
    parameter type err_log_t = logic,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned WbufWidth = index_width(Cfg.WbufEntries),
    localparam int unsigned TrackerWidth = index_width(Cfg.WbufTrackers),
    localparam int unsigned FreeWidth = $clog2(Cfg.WbufEntries + 1),
    localparam int unsigned Writebacks = 2 * SuperLines,  // most write-backs of one pass
    localparam int unsigned AllocPorts = Writebacks + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      [LineAddrWidth-1:0]                fwd_laddr_i,
    output logic                                         fwd_hit_o,
    output logic      [    WbufWidth-1:0]                fwd_idx_o,
    output logic                                         fwd_line_busy_o,  // any entry or tracker
    output logic      [    FreeWidth-1:0]                free_count_o,     // offered to the tagpipe
    output logic      [   Writebacks-1:0][WbufWidth-1:0] free_list_o,      // lowest free entries
    input  logic                                         tp_waiting_i,
    input  logic      [    FreeWidth-1:0]                alloc_limit_i,    // most entries taken now
    input  logic      [   AllocPorts-1:0]                alloc_valid_i,
    input  wb_alloc_t [   AllocPorts-1:0]                alloc_i,
    input  logic                                         fwd_req_valid_i,
    input  fwd_req_t                                     fwd_req_i,

    output logic       fwd_valid_o,
    input  logic       fwd_ready_i,
    output mshr_data_t fwd_o,

    input logic       data_valid_i,
    input wbuf_data_t data_i,

    input  logic                     mshr_lookup_valid_i,
    input  logic [LineAddrWidth-1:0] mshr_lookup_laddr_i,
    output logic                     mshr_lookup_hit_o,

    input  logic                         part_next_valid_i,  // a partial line is held next cycle
    input  logic     [LineAddrWidth-1:0] part_next_laddr_i,
    input  logic                         part_valid_i,
    output logic                         part_ready_o,
    input  wb_part_t                     part_i,

    output logic    wr_valid_o,
    input  logic    wr_ready_i,
    output wb_req_t wr_o,
    input  logic    rsp_valid_i,
    input  wb_rsp_t rsp_i,

    input logic [WbufMarkWidth-1:0] high_mark_i,
    input logic [WbufMarkWidth-1:0] low_mark_i,
    input logic [     AgeWidth-1:0] age_limit_i,
    input logic                     drain_all_i,
    input logic                     read_queue_empty_i,

    output logic [ Cfg.WbufEntries-1:0]                    busy_o,
    output logic [ Cfg.WbufEntries-1:0][LineAddrWidth-1:0] busy_laddr_o,
    output logic [ Cfg.WbufEntries-1:0][    PartWidth-1:0] busy_part_o,
    output logic [Cfg.WbufTrackers-1:0]                    tracker_busy_o,
    output logic [Cfg.WbufTrackers-1:0][LineAddrWidth-1:0] tracker_laddr_o,
    output logic [Cfg.WbufTrackers-1:0][    PartWidth-1:0] tracker_part_o,
    output logic                                           issue_valid_o,
    output logic [       WbufWidth-1:0]                    issue_entry_o,
    output logic [    TrackerWidth-1:0]                    issue_tracker_o,

    output logic       err_valid_o,
    output err_log_t   err_o,
    output cf_events_t events_o
);

  localparam int unsigned Entries = Cfg.WbufEntries;
  localparam int unsigned Trackers = Cfg.WbufTrackers;
  localparam int unsigned MshrWidth = index_width(Cfg.Mshrs);
  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned StoreWidth = LineBits + LineBytes;  // line and its strobes
  localparam int unsigned PartLookup = AllocPorts;  // tracker lookups after the ports
  localparam int unsigned MshrLookup = AllocPorts + 1;
  localparam int unsigned LineLookup = AllocPorts + 2;

  typedef enum logic [1:0] {
    EntryFree,
    EntryAwaiting,  // allocated, victim data not yet arrived
    EntryQueued,
    EntryIssued     // data read out, kept until the master takes it
  } entry_state_e;

  typedef logic [Entries-1:0] entry_mask_t;
  typedef logic [Trackers-1:0] tracker_mask_t;
  typedef logic [LineAddrWidth-1:0] laddr_t;
  typedef logic [WbufWidth-1:0] idx_t;
  typedef logic [TrackerWidth-1:0] tracker_t;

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

  function automatic entry_mask_t lowest(entry_mask_t mask);
    return mask & (~mask + 1'b1);
  endfunction

  // ENTRY STATE
  entry_state_e [Entries-1:0] state_q;
  laddr_t [Entries-1:0] laddr_q;
  part_t [Entries-1:0] part_q;
  entry_mask_t full_q;  // every byte strobed
  entry_mask_t urgent_q;  // an MSHR or a partial line waits on it
  entry_mask_t sent_q;  // taken by the master, data kept for a forward
  entry_mask_t pin_q;  // forward not yet sent
  entry_mask_t pin_read_q;
  logic [Entries-1:0][MshrWidth-1:0] pin_mshr_q;
  entry_mask_t dep_valid_q;  // waits for the B of a tracker of its line
  tracker_t [Entries-1:0] dep_tracker_q;
  logic [Entries-1:0][AgeWidth-1:0] age_q;
  entry_mask_t aged_q;  // past the age bound, registered from the next age
  entry_mask_t [Entries-1:0] older_q;  // older_q[i][j]: entry i was allocated before j
  entry_mask_t dropped_q;  // replaced by a newer write-back of its line
  entry_mask_t drop_wait_q;  // the write that replaced it has no B yet
  entry_mask_t follow_q;  // the successor was issued, so its tracker is followed
  idx_t [Entries-1:0] successor_q;
  tracker_t [Entries-1:0] successor_tracker_q;

  entry_mask_t valid;
  entry_mask_t awaiting;
  entry_mask_t queued;
  entry_mask_t issued;
  entry_mask_t unissued;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      valid[entry]    = state_q[entry] != EntryFree;
      awaiting[entry] = state_q[entry] == EntryAwaiting;
      queued[entry]   = state_q[entry] == EntryQueued;
      issued[entry]   = state_q[entry] == EntryIssued;
    end
  end

  assign unissued = (awaiting | queued) & ~dropped_q;

  // LINE MATCHES
  entry_mask_t fwd_match;
  entry_mask_t mshr_match;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      fwd_match[entry]  = valid[entry] && laddr_q[entry] == fwd_laddr_i;
      mshr_match[entry] = valid[entry] && laddr_q[entry] == mshr_lookup_laddr_i;
    end
  end

  // ISSUE CHOICE
  logic        [CountWidth-1:0] unissued_count;
  logic                         draining_q;
  logic                         tp_waiting_q;
  logic                         part_waiting_q;
  logic                         free_short_q;
  logic                         drain;
  entry_mask_t                  eligible;
  entry_mask_t                  candidates;
  entry_mask_t                  oldest;
  entry_mask_t                  issue_pick;
  entry_mask_t                  fwd_pick;
  logic                         issue_go;
  logic                         fwd_go;
  logic                         issue_inflight_q;
  logic                         fwd_inflight_q;
  idx_t                         read_idx_q;
  logic                         wr_valid_q;
  logic                         fwd_valid_q;
  logic                         tracker_free;

  always_comb begin
    unissued_count = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      unissued_count += CountWidth'(unissued[entry]);
    end
  end

  assign eligible = queued & ~dep_valid_q & ~dropped_q;
  // Fewer free entries than one pass can take also drains, so that T3 seldom waits for an
  // entry whose write has not even started.
  assign drain = draining_q || tp_waiting_q || part_waiting_q || read_queue_empty_i ||
      drain_all_i || free_short_q;

  // Waited-on entries go first, then aged ones, then the oldest when draining.
  always_comb begin
    if ((eligible & urgent_q) != '0) begin
      candidates = eligible & urgent_q;
    end else if ((eligible & aged_q) != '0) begin
      candidates = eligible & aged_q;
    end else if (drain) begin
      candidates = eligible;
    end else begin
      candidates = '0;
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      oldest[entry] = candidates[entry];
      for (int unsigned other = 0; other < Entries; other++) begin
        if (candidates[other] && older_q[other][entry]) begin
          oldest[entry] = 1'b0;
        end
      end
    end
  end

  // The data RAM has one read port. Forwards take it first, because an MSHR waits on them.
  // An entry is issued only with a free tracker, so a downstream response never waits.
  assign fwd_pick = lowest(pin_q & ~pin_read_q);
  assign fwd_go = fwd_pick != '0 && !fwd_inflight_q && (!fwd_valid_q || fwd_ready_i);
  assign issue_go = oldest != '0 && tracker_free && !fwd_go && !issue_inflight_q &&
      (!wr_valid_q || wr_ready_i);
  assign issue_pick = issue_go ? oldest : '0;

  // ALLOCATION REGISTER
  // Each port counts the ports below it in a tree of its own, because a running count
  // through all ports ends too late.
  function automatic logic [FreeWidth-1:0] ports_below(logic [AllocPorts-1:0] ports,
                                                       int unsigned port);
    logic [AllocPorts-1:0][FreeWidth-1:0] sum;
    for (int unsigned index = 0; index < AllocPorts; index++) begin
      sum[index] = FreeWidth'(ports[index] && index < port);
    end
    for (int unsigned step = 1; step < AllocPorts; step = 2 * step) begin
      for (int unsigned index = 0; index + step < AllocPorts; index += 2 * step) begin
        sum[index] = sum[index] + sum[index+step];
      end
    end
    return sum[0];
  endfunction

  // The tagpipe's allocations take effect one cycle after its leave, which keeps its
  // decision off the entry updates. Meanwhile their entries count as taken. No victim data,
  // response or lookup of their lines can arrive in that cycle.
  //
  // The pass takes the lowest offered entries in port order, so an entry is taken when its
  // offered rank is below the number of allocating ports, by the port whose count of lower
  // ports equals its rank. The entry indices on the ports are not read, because their
  // decode ended too late in the cycle. The taken entries are registered from that number
  // and the ranks, which come from registers. The claimed entries, their ranks and the
  // count of lower allocating ports of every port are registered too, and the port of each
  // new entry is matched from them in the next cycle.
  logic [AllocPorts-1:0] alloc_valid_q;
  wb_alloc_t [AllocPorts-1:0] alloc_q;
  logic [FreeWidth-1:0] alloc_count;
  logic [AllocPorts-1:0] alloc_more;  // more than each number of ports allocate
  entry_mask_t alloc_taken;
  entry_mask_t alloc_new_q;
  entry_mask_t claimed_q;
  logic [Entries-1:0][FreeWidth-1:0] claimed_rank_q;
  entry_mask_t claimed;
  logic [Entries-1:0][FreeWidth-1:0] offer_rank;
  logic [AllocPorts-1:0][FreeWidth-1:0] port_rank;
  logic [AllocPorts-1:0][FreeWidth-1:0] port_rank_q;
  entry_mask_t [AllocPorts-1:0] port_new;
  entry_mask_t alloc_new;
  idx_t [AllocPorts-1:0] port_idx;
  entry_mask_t taken;

  always_comb begin
    for (int unsigned port = 0; port < AllocPorts; port++) begin
      port_rank[port] = ports_below(alloc_valid_i, port);
    end
    alloc_count = ports_below(alloc_valid_i, AllocPorts);
    for (int unsigned count = 0; count < AllocPorts; count++) begin
      alloc_more[count] = 32'(alloc_count) > count;
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      alloc_taken[entry] = 1'b0;
      for (int unsigned count = 0; count < AllocPorts; count++) begin
        if (32'(offer_rank[entry]) == count && alloc_more[count]) alloc_taken[entry] = 1'b1;
      end
      alloc_taken[entry] = alloc_taken[entry] && claimed[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= '0;
      alloc_new_q   <= '0;
      claimed_q     <= '0;
    end else begin
      alloc_valid_q <= alloc_valid_i;
      alloc_new_q   <= alloc_taken;
      claimed_q     <= claimed;
    end
  end

  always_ff @(posedge clk_i) begin
    alloc_q        <= alloc_i;
    claimed_rank_q <= offer_rank;
    port_rank_q    <= port_rank;
  end

  assign alloc_new = alloc_new_q;

  // The entries named on the ports, decoded for the checks only.
  entry_mask_t alloc_entries;

  always_comb begin
    alloc_entries = '0;
    for (int unsigned port = 0; port < AllocPorts; port++) begin
      if (alloc_valid_i[port]) alloc_entries[alloc_i[port].idx] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < AllocPorts; port++) begin
      port_idx[port] = '0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        port_new[port][entry] = alloc_valid_q[port] && claimed_q[entry] &&
            claimed_rank_q[entry] == port_rank_q[port];
        if (port_new[port][entry]) port_idx[port] |= idx_t'(entry);
      end
    end
  end

  assign taken = valid | alloc_new;

  // WRITE TRACKERS
  laddr_t issue_laddr;
  part_t issue_part;
  tracker_t tracker_pick;
  tracker_mask_t tracker_freed;
  tracker_mask_t tracker_busy;
  laddr_t [Trackers-1:0] tracker_laddr;
  part_t [Trackers-1:0] tracker_part;
  laddr_t [LineLookup:0] lookup_laddr;
  logic [LineLookup:0] lookup_hit;
  tracker_t [LineLookup:0] lookup_tracker;

  always_comb begin
    issue_laddr = '0;
    issue_part  = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      issue_laddr |= oldest[entry] ? laddr_q[entry] : '0;
      issue_part |= oldest[entry] ? part_q[entry] : '0;
    end
    for (int unsigned port = 0; port < AllocPorts; port++) begin
      lookup_laddr[port] = alloc_q[port].laddr;
    end
    lookup_laddr[PartLookup] = part_i.laddr;
    lookup_laddr[MshrLookup] = mshr_lookup_laddr_i;
    lookup_laddr[LineLookup] = fwd_laddr_i;
  end

  cf_wbuf_tracker #(
      .Cfg    (Cfg),
      .Lookups(LineLookup + 1)
  ) u_tracker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .take_i        (issue_go),
      .take_laddr_i  (issue_laddr),
      .take_part_i   (issue_part),
      .free_any_o    (tracker_free),
      .take_idx_o    (tracker_pick),
      .rsp_valid_i   (rsp_valid_i),
      .rsp_idx_i     (rsp_i.tracker),
      .lookup_laddr_i(lookup_laddr),
      .lookup_hit_o  (lookup_hit),
      .lookup_idx_o  (lookup_tracker),
      .freed_o       (tracker_freed),
      .busy_o        (tracker_busy),
      .laddr_o       (tracker_laddr),
      .part_o        (tracker_part)
  );

  // FORWARDING AND MSHR LOOKUP
  // Only the line's unissued entry forwards, and only while it holds the full line. The
  // pin is registered before its issue can hand the line to the master, so the data of a
  // forwarded entry is never freed before the forward has read it. A miss that finds only
  // an issued entry or a tracker waits for the B.
  entry_mask_t fwd_youngest;
  entry_mask_t data_freed;

  assign fwd_youngest = fwd_match & unissued;
  assign fwd_hit_o = (fwd_youngest & full_q & ~awaiting) != '0;
  assign fwd_idx_o = encode(fwd_youngest);
  assign fwd_line_busy_o = fwd_match != '0 || lookup_hit[LineLookup];

  assign mshr_lookup_hit_o = mshr_lookup_valid_i && (mshr_match != '0 || lookup_hit[MshrLookup]);

  logic        data_valid_q;
  wbuf_data_t  data_q;

  // PARTIAL LINES
  // The walker gives the partial line's address a cycle ahead, so the port meets only
  // registers: the line's compare with the unissued entries and the reserved entry.
  logic        part_hold_q;  // the walker holds a partial line
  logic        part_block_q;
  entry_mask_t part_blocker_q;
  logic        part_resv_valid_q;
  entry_mask_t part_resv_q;
  idx_t        part_resv_idx_q;
  logic        part_take;
  logic        part_release;
  logic        part_reserve;
  logic        part_reserved;
  entry_mask_t part_reserve_entry;
  idx_t        part_reserve_idx;
  entry_mask_t part_kept;  // reserved entry held on

  assign part_ready_o = part_resv_valid_q && !data_valid_q && !part_block_q;
  assign part_take = part_valid_i && part_ready_o;
  assign part_release = part_resv_valid_q && !part_hold_q;
  assign part_reserve = part_hold_q && !part_resv_valid_q;
  assign part_kept = part_resv_valid_q && part_hold_q ? part_resv_q : '0;

  // VICTIM DATA

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= data_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_valid_i) begin
      data_q <= data_i;
    end
  end

  // DATA RAM
  logic                  ram_we;
  idx_t                  ram_waddr;
  logic [StoreWidth-1:0] ram_wdata;
  logic                  ram_re;
  idx_t                  ram_raddr;
  logic [StoreWidth-1:0] ram_rdata;

  assign ram_we = data_valid_q || part_take;
  assign ram_waddr = data_valid_q ? data_q.wbuf : part_resv_idx_q;
  assign ram_wdata = data_valid_q ? {{LineBytes{1'b1}}, data_q.line} : {part_i.strb, part_i.line};
  assign ram_re = fwd_go || issue_go;
  assign ram_raddr = fwd_go ? encode(fwd_pick) : encode(issue_pick);

  cf_ram_1r1w #(
      .Depth(Entries),
      .Width(StoreWidth)
  ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  // OUTPUT STAGES
  wb_req_t    wr_q;
  idx_t       wr_entry_q;
  tracker_t   issue_tracker_q;
  mshr_data_t fwd_q;
  idx_t       fwd_entry_q;
  logic       wr_done;
  logic       fwd_done;

  assign wr_done  = wr_valid_q && wr_ready_i;
  assign fwd_done = fwd_valid_q && fwd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_inflight_q <= 1'b0;
      fwd_inflight_q   <= 1'b0;
      read_idx_q       <= '0;
      issue_tracker_q  <= '0;
      wr_valid_q       <= 1'b0;
      wr_entry_q       <= '0;
      fwd_valid_q      <= 1'b0;
      fwd_entry_q      <= '0;
    end else begin
      issue_inflight_q <= issue_go;
      fwd_inflight_q   <= fwd_go;
      if (ram_re) begin
        read_idx_q <= ram_raddr;
      end
      if (issue_go) begin
        issue_tracker_q <= tracker_pick;
      end
      if (issue_inflight_q) begin
        wr_valid_q <= 1'b1;
        wr_entry_q <= read_idx_q;
      end else if (wr_done) begin
        wr_valid_q <= 1'b0;
      end
      if (fwd_inflight_q) begin
        fwd_valid_q <= 1'b1;
        fwd_entry_q <= read_idx_q;
      end else if (fwd_done) begin
        fwd_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_inflight_q) begin
      wr_q.tracker <= issue_tracker_q;
      wr_q.laddr   <= laddr_q[read_idx_q];
      wr_q.line    <= ram_rdata[LineBits-1:0];
      wr_q.strb    <= ram_rdata[LineBits+:LineBytes];
    end
    if (fwd_inflight_q) begin
      fwd_q.mshr  <= pin_mshr_q[read_idx_q];
      fwd_q.line  <= ram_rdata[LineBits-1:0];
      fwd_q.error <= 1'b0;
    end
  end

  assign wr_valid_o  = wr_valid_q;
  assign wr_o        = wr_q;
  assign fwd_valid_o = fwd_valid_q;
  assign fwd_o       = fwd_q;

  // ALLOCATION BY THE TAGPIPE
  // A new write-back replaces the unissued entry of its line, which is dropped. An entry
  // picked for issue in the same cycle is kept. A new entry waits for the B of its line's
  // busy tracker, or of the tracker that the entry issued now takes.
  idx_t [Entries-1:0] drop_by;  // port entry that replaces each dropped entry
  entry_mask_t [AllocPorts-1:0] port_line;
  entry_mask_t alloc_drop;
  entry_mask_t [Entries-1:0] alloc_younger;  // taken in the same cycle by a later port
  logic [Entries-1:0] alloc_dep;
  tracker_t [Entries-1:0] alloc_dep_tracker;

  always_comb begin
    alloc_drop = '0;
    drop_by    = '0;
    for (int unsigned port = 0; port < AllocPorts; port++) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        port_line[port][entry] = valid[entry] && laddr_q[entry] == alloc_q[port].laddr;
      end
      if (alloc_valid_q[port]) begin
        alloc_drop |= port_line[port] & unissued & ~issue_pick;
        for (int unsigned entry = 0; entry < Entries; entry++) begin
          if (port_line[port][entry] && unissued[entry]) begin
            drop_by[entry] = port_idx[port];
          end
        end
      end
    end

    // Later ports take higher ranks, so the rank alone orders the new entries.
    alloc_dep = '0;
    alloc_dep_tracker = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      for (int unsigned other = 0; other < Entries; other++) begin
        alloc_younger[entry][other] = alloc_new[other] &&
            claimed_rank_q[other] > claimed_rank_q[entry];
      end
    end
    for (int unsigned port = 0; port < AllocPorts; port++) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (port_new[port][entry]) begin
          alloc_dep[entry] = lookup_hit[port] || (port_line[port] & issue_pick) != '0;
          alloc_dep_tracker[entry] = lookup_hit[port] ? lookup_tracker[port] : tracker_pick;
        end
      end
    end
  end

  // ENTRY UPDATES
  // The data of an issued entry leaves when the master has taken it, unless a forward from
  // it is pending.
  entry_mask_t part_new;
  entry_mask_t unpinned;
  entry_mask_t sent_now;
  logic        part_dep;
  tracker_t    part_dep_tracker;

  always_comb begin
    part_new = part_take ? part_resv_q : '0;
    unpinned = '0;
    sent_now = '0;
    if (fwd_done) begin
      unpinned[fwd_entry_q] = 1'b1;
    end
    if (wr_done) begin
      sent_now[wr_entry_q] = 1'b1;
    end
  end

  assign data_freed = (sent_now | sent_q) & issued & ~(pin_q & ~unpinned);

  entry_mask_t part_line;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      part_line[entry] = laddr_q[entry] == part_i.laddr;
    end
  end

  assign part_dep = lookup_hit[PartLookup] || (part_line & issue_pick) != '0;

  // An allocation of the partial line's own line that takes effect in the cycle of the take
  // is the younger write of the two, so the partial line is dropped for it.
  logic part_dropped;
  idx_t part_drop_by;

  always_comb begin
    part_dropped = 1'b0;
    part_drop_by = '0;
    for (int unsigned port = 0; port < AllocPorts; port++) begin
      if (alloc_valid_q[port] && alloc_q[port].laddr == part_i.laddr) begin
        part_dropped = 1'b1;
        part_drop_by = port_idx[port];
      end
    end
  end
  assign part_dep_tracker = lookup_hit[PartLookup] ? lookup_tracker[PartLookup] : tracker_pick;

  // DROPPED ENTRIES
  // They leave without a write once their data has arrived and the write that replaced
  // them has its B. A dropped entry follows its successor into the tracker it takes.
  entry_mask_t cleared;
  entry_mask_t leaving;

  assign cleared = dropped_q & ~drop_wait_q & queued;
  assign leaving = data_freed | cleared;

  // NEXT OFFER
  entry_mask_t open_next;  // free in the next state
  entry_mask_t free_q;
  logic [CountWidth-1:0] free_count;

  // The reserved entry is held while the walker holds its line, so a take never reaches
  // the next offer.
  assign open_next = ~((valid & ~leaving) | alloc_new | part_kept);

  cf_wbuf_offer #(
      .Entries   (Entries),
      .Writebacks(Writebacks)
  ) u_offer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .open_next_i    (open_next),
      .alloc_limit_i  (alloc_limit_i),
      .reserve_i      (part_reserve),
      .free_o         (free_q),
      .rank_o         (offer_rank),
      .count_o        (free_count_o),
      .list_o         (free_list_o),
      .claimed_o      (claimed),
      .reserved_o     (part_reserved),
      .reserve_entry_o(part_reserve_entry),
      .reserve_idx_o  (part_reserve_idx)
  );

  always_comb begin
    free_count = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      free_count += CountWidth'(!taken[entry] && !(part_resv_valid_q && part_resv_q[entry]));
    end
  end

  // PARTIAL-LINE RESERVATION AND BLOCK
  // The block is the next state of the unissued entries compared with the line that the
  // walker holds in the next cycle. A pass leaving T3 now is left out, so that its decision
  // stays off these registers. If it allocates the same line, its entry takes effect in the
  // cycle of the take and drops the partial line instead.
  entry_mask_t part_blocker_next;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      part_blocker_next[entry] = unissued[entry] && !issue_pick[entry] && !alloc_drop[entry] &&
          laddr_q[entry] == part_next_laddr_i;
    end
    for (int unsigned port = 0; port < AllocPorts; port++) begin
      if (alloc_valid_q[port] && alloc_q[port].laddr == part_next_laddr_i) begin
        part_blocker_next |= port_new[port];
      end
    end
    if (part_i.laddr == part_next_laddr_i) begin
      part_blocker_next |= part_new;
    end
    if (!part_next_valid_i) begin
      part_blocker_next = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_hold_q       <= 1'b0;
      part_block_q      <= 1'b0;
      part_blocker_q    <= '0;
      part_resv_valid_q <= 1'b0;
      part_resv_q       <= '0;
      part_resv_idx_q   <= '0;
    end else begin
      part_hold_q    <= part_next_valid_i;
      part_block_q   <= part_blocker_next != '0;
      part_blocker_q <= part_blocker_next;
      if (part_take || part_release) begin
        part_resv_valid_q <= 1'b0;
      end else if (part_reserved) begin
        part_resv_valid_q <= 1'b1;
        part_resv_q       <= part_reserve_entry;
        part_resv_idx_q   <= part_reserve_idx;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q             <= '{default: EntryFree};
      laddr_q             <= '0;
      part_q              <= '0;
      full_q              <= '0;
      urgent_q            <= '0;
      sent_q              <= '0;
      pin_q               <= '0;
      pin_read_q          <= '0;
      pin_mshr_q          <= '0;
      dep_valid_q         <= '0;
      dep_tracker_q       <= '0;
      age_q               <= '0;
      aged_q              <= '0;
      older_q             <= '0;
      dropped_q           <= '0;
      drop_wait_q         <= '0;
      follow_q            <= '0;
      successor_q         <= '0;
      successor_tracker_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        // ages
        if (alloc_new[entry] || part_new[entry]) begin
          age_q[entry]  <= '0;
          aged_q[entry] <= 1'b0;
        end else if (unissued[entry] && age_q[entry] != '1) begin
          age_q[entry]  <= age_q[entry] + 1'b1;
          aged_q[entry] <= age_limit_i != '0 && age_q[entry] + 1'b1 >= age_limit_i;
        end else begin
          aged_q[entry] <= age_limit_i != '0 && age_q[entry] >= age_limit_i;
        end

        // order, a partial line counting as older than an allocation in the same cycle
        if (alloc_new[entry]) begin
          older_q[entry] <= alloc_younger[entry];
        end else if (part_new[entry]) begin
          older_q[entry] <= alloc_new;
        end else if (valid[entry]) begin
          older_q[entry] <= older_q[entry] | alloc_new | part_new;
        end

        // waiting for the B of the line's tracker
        if (alloc_new[entry]) begin
          dep_valid_q[entry]   <= alloc_dep[entry];
          dep_tracker_q[entry] <= alloc_dep_tracker[entry];
        end else if (part_new[entry]) begin
          dep_valid_q[entry]   <= part_dep;
          dep_tracker_q[entry] <= part_dep_tracker;
        end else if (tracker_freed[dep_tracker_q[entry]]) begin
          dep_valid_q[entry] <= 1'b0;
        end

        // urgency
        if (issue_pick[entry] || alloc_new[entry] || part_new[entry] || cleared[entry]) begin
          urgent_q[entry] <= 1'b0;
        end else if ((mshr_lookup_valid_i && mshr_match[entry]) ||
                     (part_valid_i && part_blocker_q[entry])) begin
          urgent_q[entry] <= 1'b1;
        end

        // forwarding pins
        if (fwd_req_valid_i && fwd_req_i.wbuf == idx_t'(entry)) begin
          pin_q[entry]      <= 1'b1;
          pin_read_q[entry] <= 1'b0;
          pin_mshr_q[entry] <= fwd_req_i.mshr;
        end else begin
          if (fwd_go && fwd_pick[entry]) begin
            pin_read_q[entry] <= 1'b1;
          end
          if (unpinned[entry]) begin
            pin_q[entry] <= 1'b0;
          end
        end

        // taken by the master
        if (data_freed[entry]) begin
          sent_q[entry] <= 1'b0;
        end else if (sent_now[entry]) begin
          sent_q[entry] <= 1'b1;
        end

        // dropped entries
        if (alloc_drop[entry]) begin
          dropped_q[entry]   <= 1'b1;
          drop_wait_q[entry] <= 1'b1;
          follow_q[entry]    <= 1'b0;
          successor_q[entry] <= drop_by[entry];
        end else if (part_new[entry]) begin
          dropped_q[entry]   <= part_dropped;
          drop_wait_q[entry] <= part_dropped;
          follow_q[entry]    <= 1'b0;
          successor_q[entry] <= part_drop_by;
        end else begin
          if (cleared[entry]) begin
            dropped_q[entry] <= 1'b0;
          end
          if (follow_q[entry]) begin
            if (tracker_freed[successor_tracker_q[entry]]) begin
              drop_wait_q[entry] <= 1'b0;
            end
          end else if (cleared[successor_q[entry]]) begin
            drop_wait_q[entry] <= 1'b0;
          end else if (issue_pick[successor_q[entry]]) begin
            follow_q[entry] <= 1'b1;
            successor_tracker_q[entry] <= tracker_pick;
          end
        end

        // state
        if (alloc_new[entry]) begin
          state_q[entry] <= EntryAwaiting;
          full_q[entry]  <= 1'b0;
          for (int unsigned port = 0; port < AllocPorts; port++) begin
            if (port_new[port][entry]) begin
              laddr_q[entry] <= alloc_q[port].laddr;
              part_q[entry]  <= alloc_q[port].part;
            end
          end
        end else if (cleared[entry]) begin
          state_q[entry] <= EntryFree;
        end else if (part_new[entry]) begin
          state_q[entry] <= EntryQueued;
          laddr_q[entry] <= part_i.laddr;
          part_q[entry]  <= part_i.part;
          full_q[entry]  <= &part_i.strb;
        end else if (data_valid_q && data_q.wbuf == idx_t'(entry)) begin
          state_q[entry] <= EntryQueued;
          full_q[entry]  <= 1'b1;
        end else if (issue_pick[entry]) begin
          state_q[entry] <= EntryIssued;
        end else if (data_freed[entry]) begin
          state_q[entry] <= EntryFree;
        end
      end
    end
  end

  // DRAIN TRIGGERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draining_q     <= 1'b0;
      tp_waiting_q   <= 1'b0;
      part_waiting_q <= 1'b0;
      free_short_q   <= 1'b0;
    end else begin
      free_short_q <= free_count < CountWidth'(Writebacks);
      draining_q <= 32'(unissued_count) >= 32'(high_mark_i) ||
          (draining_q && 32'(unissued_count) > 32'(low_mark_i));
      tp_waiting_q <= tp_waiting_i;
      part_waiting_q <= part_valid_i && !part_ready_o;
    end
  end

  // ERRORS AND EVENTS
  logic     err_valid_q;
  err_log_t err_q;
  logic     writeback_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q       <= '0;
      writeback_q <= 1'b0;
    end else begin
      err_valid_q <= rsp_valid_i && rsp_i.error;
      if (rsp_valid_i && rsp_i.error) begin
        err_q.kind  <= ErrWriteBack;
        err_q.laddr <= tracker_laddr[rsp_i.tracker];
      end
      writeback_q <= wr_done;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  always_comb begin
    events_o = '0;
    events_o.writeback = writeback_q;
  end

  // BUSY ENTRIES AND TRACKERS
  // An issue is reported a cycle late, when both its entry and its tracker show busy.
  assign busy_o = valid;
  assign busy_laddr_o = laddr_q;
  assign busy_part_o = part_q;
  assign tracker_busy_o = tracker_busy;
  assign tracker_laddr_o = tracker_laddr;
  assign tracker_part_o = tracker_part;
  assign issue_valid_o = issue_inflight_q;
  assign issue_entry_o = read_idx_q;
  assign issue_tracker_o = issue_tracker_q;

  // The uncorrectable flag of victim data was logged by the data path.
  logic unused_data_error;
  assign unused_data_error = data_q.error;

  // ASSERTIONS
`ifndef SYNTHESIS
  forward_line_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_hit_o |-> fwd_line_busy_o);

  for (genvar first = 0; first < Entries; first++) begin : g_line_pairs
    for (genvar second = first + 1; second < Entries; second++) begin : g_other
      one_unissued_per_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        unissued[first] && unissued[second] |-> laddr_q[first] != laddr_q[second]);

      one_issued_per_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        issued[first] && issued[second] |-> laddr_q[first] != laddr_q[second]);
    end
  end

  issue_with_free_tracker :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_go |-> tracker_free);

  issue_without_dependency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_go |-> (issue_pick & dep_valid_q) == '0);

  issue_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid_o |-> issued[issue_entry_o] && tracker_busy[issue_tracker_o] &&
        tracker_laddr[issue_tracker_o] == laddr_q[issue_entry_o]);

  data_for_awaiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid_i |-> awaiting[data_i.wbuf]);

  sent_from_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (sent_now & ~issued) == '0);

  data_kept_while_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (leaving & pin_q & ~unpinned) == '0);

  for (genvar port = 0; port < AllocPorts; port++) begin : g_ports
    new_alloc_on_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i[port] |-> !taken[alloc_i[port].idx]);

    alloc_not_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i[port] |-> !(part_resv_valid_q && part_resv_q[alloc_i[port].idx]));

    alloc_claimed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i[port] |-> claimed[alloc_i[port].idx]);

    // The entry found from the rank is the one the port named.
    alloc_entry_by_rank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_new[port] == (alloc_valid_q[port] ? entry_mask_t'(1) << alloc_q[port].idx : '0));

    for (genvar other = port + 1; other < AllocPorts; other++) begin : g_other
      alloc_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid_i[port] && alloc_valid_i[other] |-> alloc_i[port].idx != alloc_i[other].idx &&
            alloc_i[port].laddr != alloc_i[other].laddr);
    end
  end

  offered_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_q & taken) == '0);

  reservation_never_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    part_resv_valid_q |-> (free_q & part_resv_q) == '0 && (taken & part_resv_q) == '0);

  reservation_one_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) part_resv_valid_q |-> $onehot(
      part_resv_q
  ) && part_resv_q[part_resv_idx_q]);

  entry_mask_t port_union;

  always_comb begin
    port_union = '0;
    for (int unsigned port = 0; port < AllocPorts; port++) begin
      port_union |= port_new[port];
    end
  end

  alloc_taken_by_rank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_taken == alloc_entries);

  alloc_by_rank_union :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_new == port_union);

  partial_apart_from_tagpipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (part_new & alloc_new) == '0);

  partial_announced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) part_valid_i |-> part_hold_q);

  // The entry state goes in as arguments, so the assertion sees its sampled value.
  function automatic logic line_unissued(entry_mask_t open, laddr_t [Entries-1:0] laddrs,
                                         laddr_t laddr);
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (open[entry] && laddrs[entry] == laddr) return 1'b1;
    end
    return 1'b0;
  endfunction

  partial_line_unblocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) part_take |-> !line_unissued(
      unissued & ~issue_pick & ~alloc_drop, laddr_q, part_i.laddr
  ));

  limit_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'($countones(
      alloc_valid_i
  )) <= 32'(alloc_limit_i) && alloc_limit_i <= free_count_o);

  dropped_not_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc_drop & pin_q) == '0);

  dropped_not_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dropped_q & ~(awaiting | queued)) == '0);

  for (genvar entry = 0; entry < Entries; entry++) begin : g_dropped
    dropped_has_successor :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dropped_q[entry] && drop_wait_q[entry] && !follow_q[entry] |->
          valid[successor_q[entry]] && laddr_q[successor_q[entry]] == laddr_q[entry]);

    dropped_follows_tracker :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dropped_q[entry] && drop_wait_q[entry] && follow_q[entry] |->
          tracker_busy[successor_tracker_q[entry]] &&
          tracker_laddr[successor_tracker_q[entry]] == laddr_q[entry]);
  end

  forward_has_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_req_valid_i |-> queued[fwd_req_i.wbuf] && !dropped_q[fwd_req_i.wbuf] &&
        full_q[fwd_req_i.wbuf] && !pin_q[fwd_req_i.wbuf]);

  pinned_data_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_req_valid_i |=> valid[$past(
      fwd_req_i.wbuf
  )] && pin_q[$past(
      fwd_req_i.wbuf
  )]);

  wr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ));

  fwd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_valid_o && !fwd_ready_i |=> fwd_valid_o && $stable(
      fwd_o
  ));

  part_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    part_valid_i && !part_ready_o |=> part_valid_i && $stable(
      part_i
  ));
`endif

endmodule
