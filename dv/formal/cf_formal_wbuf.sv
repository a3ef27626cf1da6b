// Write-back buffer entries and write trackers under the tag pipeline's and memory's rules.
module cf_formal_wbuf
  import cf_pkg::*;
#(
    parameter int unsigned Check = 0,  // the one property asserted, 0 for all
    parameter cf_cfg_t Cfg = '{
        Sets: 2,
        AddrWidth: 10,
        UpIdWidth: 2,
        DnIdWidth: 2,
        SliceLsb: 8,
        SliceWidth: 0,
        ReturnSlots: 2,
        WriteSlots: 2,
        Mshrs: 2,
        MshrTargets: 2,
        WbufEntries: 4,
        WbufTrackers: 2,
        ReadQueue: 2,
        CompEntries: 2,
        ScrubStarveLimit: 4,
        LeaderSets: 1
    },
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned WbufWidth = index_width(Cfg.WbufEntries),
    localparam int unsigned TrackerWidth = index_width(Cfg.WbufTrackers),
    localparam int unsigned MshrWidth = index_width(Cfg.Mshrs),
    localparam int unsigned FreeWidth = $clog2(Cfg.WbufEntries + 1),
    localparam int unsigned Writebacks = 2 * SuperLines,
    localparam int unsigned AllocPorts = Writebacks + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // tag pipeline
    input logic  [   AllocPorts-1:0]                    alloc_valid_i,
    input logic  [   AllocPorts-1:0][LineAddrWidth-1:0] alloc_laddr_i,
    input part_t [   AllocPorts-1:0]                    alloc_part_i,
    input logic                                         tp_waiting_i,
    input logic  [    FreeWidth-1:0]                    alloc_limit_i,
    input logic  [LineAddrWidth-1:0]                    fwd_laddr_i,
    input logic                                         fwd_req_valid_i,
    input logic  [    MshrWidth-1:0]                    fwd_req_mshr_i,
    input logic                                         hold_start_i,
    input logic                                         hold_end_i,
    input logic  [LineAddrWidth-1:0]                    hold_laddr_i,

    // data path, MSHR and downstream
    input logic                     data_valid_i,
    input logic [    WbufWidth-1:0] data_wbuf_i,
    input logic                     fwd_ready_i,
    input logic                     mshr_lookup_valid_i,
    input logic [LineAddrWidth-1:0] mshr_lookup_laddr_i,
    input logic                     part_next_valid_i,
    input logic [LineAddrWidth-1:0] part_next_laddr_i,
    input logic                     part_valid_i,
    input logic [LineAddrWidth-1:0] part_laddr_i,
    input logic [    LineBytes-1:0] part_strb_i,
    input logic                     wr_ready_i,
    input logic                     rsp_valid_i,
    input logic [ TrackerWidth-1:0] rsp_tracker_i,
    input logic                     rsp_error_i,

    // drain controls
    input logic [WbufMarkWidth-1:0] high_mark_i,
    input logic [WbufMarkWidth-1:0] low_mark_i,
    input logic [     AgeWidth-1:0] age_limit_i,
    input logic                     drain_all_i,
    input logic                     read_queue_empty_i
);

  `include "cf_typedef.svh"
  `CF_TYPEDEF_ALL(Cfg)

  localparam int unsigned Entries = Cfg.WbufEntries;
  localparam int unsigned Trackers = Cfg.WbufTrackers;

  typedef logic [Entries-1:0] entry_mask_t;
  typedef logic [Trackers-1:0] tracker_mask_t;

  // DEVICE UNDER PROOF
  logic fwd_hit;
  wbuf_idx_t fwd_idx;
  logic [FreeWidth-1:0] free_count;
  wbuf_idx_t [Writebacks-1:0] free_list;
  wb_alloc_t [AllocPorts-1:0] alloc;
  fwd_req_t fwd_req;
  logic fwd_valid;
  mshr_data_t fwd;
  wbuf_data_t data;
  logic part_ready;
  wb_part_t part;
  logic wr_valid;
  wb_req_t wr;
  wb_rsp_t rsp;
  entry_mask_t busy;
  laddr_t [Entries-1:0] busy_laddr;
  tracker_mask_t tracker_busy;
  laddr_t [Trackers-1:0] tracker_laddr;
  logic issue_valid;
  wbuf_idx_t issue_entry;
  wtrk_idx_t issue_tracker;

  cf_wbuf #(
      .Cfg        (Cfg),
      .wb_alloc_t (wb_alloc_t),
      .fwd_req_t  (fwd_req_t),
      .wbuf_data_t(wbuf_data_t),
      .mshr_data_t(mshr_data_t),
      .wb_part_t  (wb_part_t),
      .wb_req_t   (wb_req_t),
      .wb_rsp_t   (wb_rsp_t),
      .err_log_t  (err_log_t)
  ) u_wbuf (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .fwd_laddr_i        (fwd_laddr_i),
      .fwd_hit_o          (fwd_hit),
      .fwd_idx_o          (fwd_idx),
      .fwd_line_busy_o    (),
      .free_count_o       (free_count),
      .free_list_o        (free_list),
      .tp_waiting_i       (tp_waiting_i),
      .alloc_limit_i      (alloc_limit_i),
      .alloc_valid_i      (alloc_valid_i),
      .alloc_i            (alloc),
      .fwd_req_valid_i    (fwd_req_valid_i),
      .fwd_req_i          (fwd_req),
      .fwd_valid_o        (fwd_valid),
      .fwd_ready_i        (fwd_ready_i),
      .fwd_o              (fwd),
      .data_valid_i       (data_valid_i),
      .data_i             (data),
      .mshr_lookup_valid_i(mshr_lookup_valid_i),
      .mshr_lookup_laddr_i(mshr_lookup_laddr_i),
      .mshr_lookup_hit_o  (),
      .part_next_valid_i  (part_next_valid_i),
      .part_next_laddr_i  (part_next_laddr_i),
      .part_valid_i       (part_valid_i),
      .part_ready_o       (part_ready),
      .part_i             (part),
      .wr_valid_o         (wr_valid),
      .wr_ready_i         (wr_ready_i),
      .wr_o               (wr),
      .rsp_valid_i        (rsp_valid_i),
      .rsp_i              (rsp),
      .high_mark_i        (high_mark_i),
      .low_mark_i         (low_mark_i),
      .age_limit_i        (age_limit_i),
      .drain_all_i        (drain_all_i),
      .read_queue_empty_i (read_queue_empty_i),
      .busy_o             (busy),
      .busy_laddr_o       (busy_laddr),
      .busy_part_o        (),
      .tracker_busy_o     (tracker_busy),
      .tracker_laddr_o    (tracker_laddr),
      .tracker_part_o     (),
      .issue_valid_o      (issue_valid),
      .issue_entry_o      (issue_entry),
      .issue_tracker_o    (issue_tracker),
      .err_valid_o        (),
      .err_o              (),
      .events_o           ()
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // TAG PIPELINE RULES
  // A leaving pass takes the lowest free entries offered, one per write-back in port order,
  // and never more than the limit it gives, which is at most the count offered. The limit
  // may exceed what the pass takes, and may be given by a pass that takes nothing. The copy
  // of a line that is not installed (the last port) takes the lowest free entry and never
  // comes with victims. The lines of one pass are distinct.
  logic [AllocPorts-1:0][FreeWidth-1:0] rank;
  logic [FreeWidth:0] alloc_count;

  always_comb begin
    alloc_count = '0;
    for (int unsigned port = 0; port < Writebacks; port++) begin
      rank[port] = alloc_count[FreeWidth-1:0];
      alloc_count += (FreeWidth + 1)'(alloc_valid_i[port]);
    end
    rank[Writebacks] = '0;
    alloc_count += (FreeWidth + 1)'(alloc_valid_i[Writebacks]);
    for (int unsigned port = 0; port < AllocPorts; port++) begin
      alloc[port] = '{
          idx: free_list[rank[port]],
          laddr: alloc_laddr_i[port],
          part: alloc_part_i[port]
      };
    end
  end

  always_comb begin
    assume (32'(alloc_count) <= 32'(alloc_limit_i));
    assume (alloc_limit_i <= free_count);
    if (alloc_valid_i[Writebacks]) assume (alloc_valid_i[Writebacks-1:0] == '0);
    for (int unsigned port = 0; port < AllocPorts; port++) begin
      for (int unsigned other = port + 1; other < AllocPorts; other++) begin
        if (alloc_valid_i[port] && alloc_valid_i[other])
          assume (alloc_laddr_i[port] != alloc_laddr_i[other]);
      end
    end
  end

  // ALLOCATIONS IN FLIGHT
  // They reach the buffer one cycle after the leave.
  logic [AllocPorts-1:0] alloc_valid_q;
  wb_alloc_t [AllocPorts-1:0] alloc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= '0;
      alloc_q       <= '0;
    end else begin
      alloc_valid_q <= alloc_valid_i;
      alloc_q       <= alloc;
    end
  end

  // VICTIM DATA
  // Data comes once for each allocation, at least a cycle after it reaches the buffer.
  entry_mask_t awaiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awaiting_q <= '0;
    end else begin
      if (data_valid_i) awaiting_q[data_wbuf_i] <= 1'b0;
      for (int unsigned port = 0; port < AllocPorts; port++) begin
        if (alloc_valid_q[port]) awaiting_q[alloc_q[port].idx] <= 1'b1;
      end
    end
  end

  assign data = '{wbuf: data_wbuf_i, line: '0, error: 1'b0};

  always_comb begin
    if (data_valid_i) assume (awaiting_q[data_wbuf_i]);
  end

  // LINE IN AN MSHR
  // A line held by an MSHR never gains a write-back entry, and only such a line can come
  // back as a partial line or be forwarded. The MSHR hands off only after its forward has
  // been taken. One held line is modelled.
  logic   held_q;
  laddr_t held_laddr_q;
  logic   pinned_q;
  logic   hold_now;
  laddr_t hold_laddr;

  assign hold_now   = held_q || hold_start_i;
  assign hold_laddr = held_q ? held_laddr_q : hold_laddr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= 1'b0;
      held_laddr_q <= '0;
    end else if (!held_q && hold_start_i) begin
      held_q       <= 1'b1;
      held_laddr_q <= hold_laddr_i;
    end else if (held_q && hold_end_i && !part_valid_i && !part_next_valid_i && !pinned_q) begin
      held_q <= 1'b0;
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < AllocPorts; port++) begin
      if (hold_now) assume (!(alloc_valid_i[port] && alloc_laddr_i[port] == hold_laddr));
    end
    if (part_next_valid_i) assume (held_q && part_next_laddr_i == held_laddr_q);
    if (part_valid_i) assume (held_q && part_laddr_i == held_laddr_q);
  end

  // FORWARDS
  // A forward request follows a forward hit of the same cycle on the held line, and at most
  // one forward is pinned at a time.
  wbuf_idx_t pin_idx_q;
  logic      fwd_take;

  assign fwd_take = fwd_valid && fwd_ready_i;
  assign fwd_req  = '{wbuf: fwd_idx, mshr: fwd_req_mshr_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pinned_q  <= 1'b0;
      pin_idx_q <= '0;
    end else begin
      if (fwd_req_valid_i) begin
        pinned_q  <= 1'b1;
        pin_idx_q <= fwd_idx;
      end else if (fwd_take) begin
        pinned_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (fwd_req_valid_i) assume (fwd_hit && !pinned_q && hold_now && fwd_laddr_i == hold_laddr);
  end

  // PARTIAL LINES
  // The walker announces a partial line a cycle ahead with its line address. A request is
  // always announced in the cycle before, and is held until it is taken.
  logic announced_q;
  laddr_t announced_laddr_q;
  logic part_wait_q;
  laddr_t part_laddr_q;
  logic [LineBytes-1:0] part_strb_q;
  logic part_take;

  assign part = '{laddr: part_laddr_i, part: '0, line: '0, strb: part_strb_i};
  assign part_take = part_valid_i && part_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      announced_q       <= 1'b0;
      announced_laddr_q <= '0;
      part_wait_q       <= 1'b0;
    end else begin
      announced_q       <= part_next_valid_i;
      announced_laddr_q <= part_next_laddr_i;
      part_wait_q       <= part_valid_i && !part_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    part_laddr_q <= part_laddr_i;
    part_strb_q  <= part_strb_i;
  end

  always_comb begin
    if (part_valid_i) assume (announced_q && part_laddr_i == announced_laddr_q);
    if (part_wait_q)
      assume (part_valid_i && part_laddr_i == part_laddr_q && part_strb_i == part_strb_q);
  end

  // DOWNSTREAM WRITES
  // A response names a write that was taken and not yet answered.
  tracker_mask_t open_q;
  laddr_t [Trackers-1:0] open_laddr_q;
  tracker_mask_t answered;
  logic wr_take;

  assign wr_take = wr_valid && wr_ready_i;
  assign rsp = '{tracker: rsp_tracker_i, error: rsp_error_i};

  always_comb begin
    answered = '0;
    if (rsp_valid_i) answered[rsp_tracker_i] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= '0;
      open_laddr_q <= '0;
    end else begin
      open_q <= open_q & ~answered;
      if (wr_take) begin
        open_q[wr.tracker]       <= 1'b1;
        open_laddr_q[wr.tracker] <= wr.laddr;
      end
    end
  end

  always_comb begin
    if (rsp_valid_i) assume (open_q[rsp_tracker_i]);
  end

  // ISSUED WRITES
  // Each tracker as the issues report it, from its issue until its B.
  tracker_mask_t sent_q;
  laddr_t [Trackers-1:0] sent_laddr_q;
  laddr_t issue_laddr;

  assign issue_laddr = busy_laddr[issue_entry];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q       <= '0;
      sent_laddr_q <= '0;
    end else begin
      sent_q <= sent_q & ~answered;
      if (issue_valid) begin
        sent_q[issue_tracker]       <= 1'b1;
        sent_laddr_q[issue_tracker] <= issue_laddr;
      end
    end
  end

  // PROPERTIES
  logic unissued_unique;
  logic write_unique;
  logic tracker_unique;
  logic issue_after_response;
  logic tracker_idle_at_issue;
  logic response_for_busy;
  logic reserved_apart;
  logic pinned_kept;

  always_comb begin
    unissued_unique = 1'b1;
    for (int unsigned first = 0; first < Entries; first++) begin
      for (int unsigned second = first + 1; second < Entries; second++) begin
        if (u_wbuf.unissued[first] && u_wbuf.unissued[second] &&
            u_wbuf.laddr_q[first] == u_wbuf.laddr_q[second]) begin
          unissued_unique = 1'b0;
        end
      end
    end

    // a response in the same cycle closes its write first
    write_unique = 1'b1;
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      if (wr_take && open_q[tracker] && !answered[tracker] && open_laddr_q[tracker] == wr.laddr)
        write_unique = 1'b0;
    end

    tracker_unique = 1'b1;
    for (int unsigned first = 0; first < Trackers; first++) begin
      for (int unsigned second = first + 1; second < Trackers; second++) begin
        if (tracker_busy[first] && tracker_busy[second] &&
            tracker_laddr[first] == tracker_laddr[second]) begin
          tracker_unique = 1'b0;
        end
      end
    end

    // The issue is reported a cycle after it, so a B of that cycle has already closed its
    // tracker here.
    issue_after_response = 1'b1;
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      if (issue_valid && sent_q[tracker] && sent_laddr_q[tracker] == issue_laddr)
        issue_after_response = 1'b0;
    end

    tracker_idle_at_issue = !(issue_valid && sent_q[issue_tracker]) &&
        !(wr_take && open_q[wr.tracker] && !answered[wr.tracker]);

    response_for_busy = !rsp_valid_i || tracker_busy[rsp_tracker_i];

    // The reserved entry is neither offered nor taken by T3, and the partial line takes an
    // entry that nothing else holds or takes.
    reserved_apart = 1'b1;
    if (u_wbuf.part_resv_valid_q) begin
      for (int unsigned slot = 0; slot < Writebacks; slot++) begin
        if (32'(slot) < 32'(free_count) && free_list[slot] == u_wbuf.part_resv_idx_q)
          reserved_apart = 1'b0;
      end
      for (int unsigned port = 0; port < AllocPorts; port++) begin
        if (alloc_valid_i[port] && alloc[port].idx == u_wbuf.part_resv_idx_q) reserved_apart = 1'b0;
      end
    end
    if (part_take) begin
      if (busy[u_wbuf.part_resv_idx_q]) reserved_apart = 1'b0;
      for (int unsigned port = 0; port < AllocPorts; port++) begin
        if (alloc_valid_q[port] && alloc_q[port].idx == u_wbuf.part_resv_idx_q)
          reserved_apart = 1'b0;
      end
    end

    // A pinned entry stays allocated, and its data is neither written nor taken by a new
    // allocation, until its forward has been taken.
    pinned_kept = 1'b1;
    if (pinned_q) begin
      if (!busy[pin_idx_q]) pinned_kept = 1'b0;
      if (u_wbuf.ram_we && u_wbuf.ram_waddr == pin_idx_q) pinned_kept = 1'b0;
      for (int unsigned port = 0; port < AllocPorts; port++) begin
        if (alloc_valid_i[port] && alloc[port].idx == pin_idx_q) pinned_kept = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (Check inside {0, 1}) one_unissued_per_line_a : assert (unissued_unique);
      if (Check inside {0, 2}) one_write_per_line_a : assert (write_unique);
      if (Check inside {0, 3}) one_tracker_per_line_a : assert (tracker_unique);
      if (Check inside {0, 4}) issue_after_response_a : assert (issue_after_response);
      if (Check inside {0, 5}) tracker_idle_at_issue_a : assert (tracker_idle_at_issue);
      if (Check inside {0, 6}) response_for_busy_a : assert (response_for_busy);
      if (Check inside {0, 7}) reserved_apart_a : assert (reserved_apart);
      if (Check inside {0, 8}) pinned_kept_a : assert (pinned_kept);
    end
  end

  // REACHED STATES
  // A tracker used again, and a line written again after its B.
  tracker_mask_t used_q;
  logic answered_any_q;
  laddr_t answered_laddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q           <= '0;
      answered_any_q   <= 1'b0;
      answered_laddr_q <= '0;
    end else begin
      if (issue_valid) used_q[issue_tracker] <= 1'b1;
      if (rsp_valid_i) begin
        answered_any_q   <= 1'b1;
        answered_laddr_q <= sent_laddr_q[rsp_tracker_i];
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      tracker_reused_c : cover (issue_valid && used_q[issue_tracker]);
      line_written_again_c :
      cover (issue_valid && answered_any_q && issue_laddr == answered_laddr_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      trackers_full_c : cover (tracker_busy == '1);
      reserved_taken_c : cover (part_take && alloc_valid_q != '0);
      pinned_sent_c : cover (pinned_q && wr_take && wr.laddr == busy_laddr[pin_idx_q]);
    end
  end

endmodule
