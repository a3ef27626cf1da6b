// Simulation copies of the write-back buffer's line, tracker, reservation and pin properties.
module cf_sva_wbuf #(
    parameter int unsigned Entries = 16,
    parameter int unsigned Trackers = 16,
    parameter int unsigned Writebacks = 8,
    parameter int unsigned LineAddrWidth = 8,
    localparam int unsigned IdxWidth = cf_pkg::index_width(Entries),
    localparam int unsigned TrackerWidth = cf_pkg::index_width(Trackers),
    localparam int unsigned CountWidth = $clog2(Entries + 1)
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic [      Entries-1:0]                    valid_i,
    input logic [      Entries-1:0]                    unissued_i,
    input logic [      Entries-1:0][LineAddrWidth-1:0] laddr_i,
    input logic                                        wr_take_i,
    input logic [ TrackerWidth-1:0]                    wr_tracker_i,
    input logic [LineAddrWidth-1:0]                    wr_laddr_i,
    input logic                                        rsp_valid_i,
    input logic [ TrackerWidth-1:0]                    rsp_tracker_i,
    input logic [     Trackers-1:0]                    tracker_busy_i,
    input logic [     Trackers-1:0][LineAddrWidth-1:0] tracker_laddr_i,
    input logic                                        issue_valid_i,
    input logic [     IdxWidth-1:0]                    issue_entry_i,
    input logic [ TrackerWidth-1:0]                    issue_tracker_i,
    input logic                                        resv_valid_i,
    input logic [     IdxWidth-1:0]                    resv_idx_i,
    input logic [   CountWidth-1:0]                    offer_count_i,
    input logic [   Writebacks-1:0][     IdxWidth-1:0] offer_list_i,
    input logic [      Entries-1:0]                    alloc_now_i,      // taken by T3 now
    input logic [      Entries-1:0]                    alloc_new_i,      // taken by T3 a cycle ago
    input logic                                        part_take_i,
    input logic                                        fwd_req_valid_i,
    input logic [     IdxWidth-1:0]                    fwd_req_idx_i,
    input logic                                        fwd_take_i,
    input logic [     IdxWidth-1:0]                    fwd_take_idx_i,
    input logic                                        ram_we_i,
    input logic [     IdxWidth-1:0]                    ram_waddr_i
);

  typedef logic [Entries-1:0] entry_mask_t;
  typedef logic [Trackers-1:0] tracker_mask_t;
  typedef logic [LineAddrWidth-1:0] laddr_t;

  // WRITES TAKEN DOWNSTREAM AND NOT YET ANSWERED
  tracker_mask_t open_q;
  laddr_t [Trackers-1:0] open_laddr_q;
  tracker_mask_t answered;

  assign answered = rsp_valid_i ? Trackers'(1) << rsp_tracker_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= open_q & ~answered;
      if (wr_take_i) begin
        open_q[wr_tracker_i]       <= 1'b1;
        open_laddr_q[wr_tracker_i] <= wr_laddr_i;
      end
    end
  end

  // TRACKERS AS THE ISSUES REPORT THEM
  tracker_mask_t sent_q;
  laddr_t [Trackers-1:0] sent_laddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      sent_q <= sent_q & ~answered;
      if (issue_valid_i) begin
        sent_q[issue_tracker_i]       <= 1'b1;
        sent_laddr_q[issue_tracker_i] <= laddr_i[issue_entry_i];
      end
    end
  end

  // FORWARD PINS
  entry_mask_t pinned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pinned_q <= '0;
    end else begin
      if (fwd_take_i) pinned_q[fwd_take_idx_i] <= 1'b0;
      if (fwd_req_valid_i) pinned_q[fwd_req_idx_i] <= 1'b1;
    end
  end

  // CHECKS
  // Each state goes in as arguments, so that the assertions see sampled values.
  function automatic logic entries_unique(entry_mask_t open, laddr_t [Entries-1:0] laddr);
    for (int unsigned first = 0; first < Entries; first++) begin
      for (int unsigned second = first + 1; second < Entries; second++) begin
        if (open[first] && open[second] && laddr[first] == laddr[second]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic trackers_unique(tracker_mask_t busy, laddr_t [Trackers-1:0] laddr);
    for (int unsigned first = 0; first < Trackers; first++) begin
      for (int unsigned second = first + 1; second < Trackers; second++) begin
        if (busy[first] && busy[second] && laddr[first] == laddr[second]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic line_tracked(tracker_mask_t busy, laddr_t [Trackers-1:0] laddr,
                                        laddr_t line);
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      if (busy[tracker] && laddr[tracker] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic reserved_offered(logic [CountWidth-1:0] count,
                                            logic [Writebacks-1:0][IdxWidth-1:0] list,
                                            logic [IdxWidth-1:0] entry);
    for (int unsigned slot = 0; slot < Writebacks; slot++) begin
      if (slot < count && list[slot] == entry) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ASSERTIONS
  one_unissued_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_unique(unissued_i, laddr_i));

  // A response in the same cycle closes its write first.
  one_write_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_take_i |-> !line_tracked(
      open_q & ~answered, open_laddr_q, wr_laddr_i
  ));

  one_tracker_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trackers_unique(
      tracker_busy_i, tracker_laddr_i
  ));

  // The issue is reported a cycle after it, so a B of that cycle has closed its tracker.
  issue_after_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i |-> !line_tracked(
      sent_q, sent_laddr_q, laddr_i[issue_entry_i]
  ));

  tracker_idle_at_issue_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(issue_valid_i && sent_q[issue_tracker_i]) &&
        !(wr_take_i && open_q[wr_tracker_i] && !answered[wr_tracker_i]));

  response_for_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_i |-> tracker_busy_i[rsp_tracker_i]);

  reserved_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(resv_valid_i && (reserved_offered(
      offer_count_i, offer_list_i, resv_idx_i
  ) || alloc_now_i[resv_idx_i])) &&
      !(part_take_i && (valid_i[resv_idx_i] || alloc_new_i[resv_idx_i])));

  pinned_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pinned_q & ~valid_i) == '0 && (pinned_q & alloc_now_i) == '0 &&
        !(ram_we_i && pinned_q[ram_waddr_i]));

endmodule
