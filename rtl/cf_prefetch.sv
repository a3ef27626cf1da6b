// Super-block prefetcher with its queue of missing lines and the throttle of its degree.
module cf_prefetch
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type pf_trigger_t = logic,
    parameter type pf_req_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                        enable_i,
    input logic       [Partitions-1:0] part_mask_i,
    input degree_t                     max_degree_i,
    input threshold_t                  low_i,
    input threshold_t                  high_i,
    input logic                        quiet_i,       // not initialized, maintenance or power busy

    input logic        trigger_valid_i,
    input pf_trigger_t trigger_i,

    input logic issued_i,
    input logic useful_i,
    input logic late_i,

    output logic    req_valid_o,
    input  logic    req_ready_i,
    output pf_req_t req_o,

    output degree_t    degree_o,
    output cf_events_t events_o
);

  localparam int unsigned LineAddrWidth = line_addr_width(Cfg);
  localparam int unsigned BlockWidth = LineAddrWidth - LineIndexWidth;
  localparam int unsigned EntryIdxWidth = index_width(PrefetchEntries);
  localparam int unsigned WindowWidth = $clog2(PrefetchWindow);
  localparam int unsigned SampleWidth = $clog2(PrefetchSample);
  localparam degree_t TopDegree = 2'd2;

  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [SuperLines-1:0] lines_t;
  typedef logic [LineIndexWidth-1:0] line_idx_t;
  typedef logic [EntryIdxWidth-1:0] entry_idx_t;
  typedef logic [PrefetchEntries-1:0] entry_mask_t;

  // First line of the mask upward from a given line, wrapping.
  function automatic line_idx_t first_from(lines_t lines, line_idx_t from);
    line_idx_t line;
    line_idx_t pick;
    logic found;
    pick  = from;
    found = 1'b0;
    for (int unsigned step = 0; step < SuperLines; step++) begin
      line = from + line_idx_t'(step);
      if (!found && lines[line]) begin
        pick  = line;
        found = 1'b1;
      end
    end
    return pick;
  endfunction

  // CONTROL
  logic active;
  logic start;
  logic enable_q;
  degree_t degree_q;
  degree_t max_degree;

  assign active = enable_i && !quiet_i;
  assign start = enable_i && !enable_q;
  assign max_degree = max_degree_i > TopDegree ? TopDegree : max_degree_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= enable_i;
    end
  end

  // TRIGGER REGISTER
  // The trigger valid is decided late in T3, so only the port rules are applied on arrival
  // and the compares wait for the next cycle.
  logic trigger_valid_q;
  pf_trigger_t trigger_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trigger_valid_q <= 1'b0;
      trigger_q <= '0;
    end else begin
      trigger_valid_q <= trigger_valid_i && active && part_mask_i[trigger_i.part];
      if (trigger_valid_i) begin
        trigger_q <= trigger_i;
      end
    end
  end

  // CANDIDATES
  logic taken;
  logic sampled;
  logic [SampleWidth-1:0] sample_count_q;
  line_idx_t demand_line;
  line_idx_t after_demand;
  block_t trigger_block;
  lines_t open_lines;  // invalid and not the demand line
  lines_t next_line;
  lines_t candidates;

  assign taken = trigger_valid_q && active;
  assign sampled = sample_count_q == '1;
  assign demand_line = trigger_q.laddr[LineIndexWidth-1:0];
  assign after_demand = demand_line + 1'b1;
  assign trigger_block = trigger_q.laddr[LineAddrWidth-1:LineIndexWidth];
  assign open_lines = ~trigger_q.valid_lines & ~(lines_t'(1) << demand_line);
  assign next_line = open_lines & (lines_t'(1) << after_demand);

  always_comb begin
    if (degree_q >= TopDegree) begin
      candidates = open_lines;
    end else if (degree_q == 2'd1 || sampled) begin
      candidates = next_line;
    end else begin
      candidates = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_count_q <= '0;
    end else if (!enable_i) begin
      sample_count_q <= '0;
    end else if (taken) begin
      sample_count_q <= sample_count_q + 1'b1;
    end
  end

  // QUEUE
  // Entries are freed only at the head, because only the head issues, so the queue is a
  // ring whose entries can still take merged lines.
  entry_mask_t entry_valid_q;
  block_t [PrefetchEntries-1:0] entry_block_q;
  part_t [PrefetchEntries-1:0] entry_part_q;
  line_idx_t [PrefetchEntries-1:0] entry_demand_q;
  lines_t [PrefetchEntries-1:0] entry_lines_q;
  entry_idx_t head_q;
  entry_idx_t tail_q;

  entry_mask_t hit;
  logic full;
  logic merge;
  logic allocate;
  logic drop;

  always_comb begin
    for (int unsigned entry = 0; entry < PrefetchEntries; entry++) begin
      hit[entry] = entry_valid_q[entry] && entry_block_q[entry] == trigger_block;
    end
  end

  assign full = &entry_valid_q;
  assign merge = taken && candidates != '0 && hit != '0;
  assign allocate = taken && candidates != '0 && hit == '0 && !full;
  assign drop = taken && candidates != '0 && hit == '0 && full;

  // ISSUE
  logic head_valid;
  line_idx_t head_start;
  line_idx_t head_line;
  logic load;
  lines_t issue_line;
  logic req_valid_q;
  pf_req_t req_q;

  assign head_valid = entry_valid_q[head_q];
  assign head_start = entry_demand_q[head_q] + 1'b1;
  assign head_line = first_from(entry_lines_q[head_q], head_start);
  assign load = active && head_valid && (!req_valid_q || req_ready_i);
  assign issue_line = load ? lines_t'(1) << head_line : '0;

  // A line that a merge adds while the same line leaves is already on its way.
  lines_t [PrefetchEntries-1:0] lines_next;
  logic head_free;

  always_comb begin
    for (int unsigned entry = 0; entry < PrefetchEntries; entry++) begin
      lines_next[entry] = entry_lines_q[entry];
      if (taken && hit[entry]) begin
        lines_next[entry] |= candidates;
      end
      if (entry_idx_t'(entry) == head_q) begin
        lines_next[entry] &= ~issue_line;
      end
    end
  end

  assign head_free = load && lines_next[head_q] == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q  <= '0;
      entry_block_q  <= '0;
      entry_part_q   <= '0;
      entry_demand_q <= '0;
      entry_lines_q  <= '0;
      head_q         <= '0;
      tail_q         <= '0;
    end else if (!active) begin
      entry_valid_q <= '0;
      entry_lines_q <= '0;
      head_q        <= '0;
      tail_q        <= '0;
    end else begin
      entry_lines_q <= lines_next;
      if (head_free) begin
        entry_valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      if (allocate) begin
        entry_valid_q[tail_q]  <= 1'b1;
        entry_block_q[tail_q]  <= trigger_block;
        entry_part_q[tail_q]   <= trigger_q.part;
        entry_demand_q[tail_q] <= demand_line;
        entry_lines_q[tail_q]  <= candidates;
        tail_q                 <= tail_q + 1'b1;
      end
    end
  end

  // REQUEST REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else if (!active) begin
      req_valid_q <= 1'b0;
    end else if (!req_valid_q || req_ready_i) begin
      req_valid_q <= head_valid;
      if (head_valid) begin
        req_q.laddr <= {entry_block_q[head_q], head_line};
        req_q.part  <= entry_part_q[head_q];
      end
    end
  end

  assign req_valid_o = req_valid_q && active;
  assign req_o = req_q;

  // THROTTLE
  // The events come from decisions late in their cycle, so they are registered before the
  // window adds them.
  logic issued_q;
  logic useful_q;
  logic late_q;
  logic [WindowWidth-1:0] window_issued_q;
  threshold_t window_useful_q;
  logic [ThresholdWidth:0] useful_sum;
  threshold_t useful_total;  // saturates
  logic window_end;
  logic window_drop;
  logic window_raise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= 1'b0;
      useful_q <= 1'b0;
      late_q   <= 1'b0;
    end else begin
      issued_q <= issued_i;
      useful_q <= useful_i;
      late_q   <= late_i;
    end
  end

  assign useful_sum = window_useful_q + (ThresholdWidth + 1)'(useful_q) +
      (ThresholdWidth + 1)'(late_q);
  assign useful_total = useful_sum[ThresholdWidth] ? '1 : useful_sum[ThresholdWidth-1:0];
  assign window_end = enable_i && !start && issued_q && window_issued_q == '1;
  assign window_drop = window_end && useful_total < low_i;
  assign window_raise = window_end && !window_drop && useful_total >= high_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_issued_q <= '0;
      window_useful_q <= '0;
    end else if (!enable_i || start) begin
      window_issued_q <= '0;
      window_useful_q <= '0;
    end else begin
      if (issued_q) begin
        window_issued_q <= window_issued_q + 1'b1;
      end
      window_useful_q <= window_end ? '0 : useful_total;
    end
  end

  // A maximum lowered below the degree in use takes effect in the next cycle. The degree
  // reads 0 while the unit is disabled.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      degree_q <= '0;
    end else if (!enable_i) begin
      degree_q <= '0;
    end else if (start) begin
      degree_q <= max_degree;
    end else if (window_drop) begin
      degree_q <= '0;
    end else if (degree_q > max_degree) begin
      degree_q <= max_degree;
    end else if (window_raise && degree_q < max_degree) begin
      degree_q <= degree_q + 1'b1;
    end
  end

  assign degree_o = degree_q;

  // EVENTS
  logic dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= 1'b0;
    end else begin
      dropped_q <= drop;
    end
  end

  always_comb begin
    events_o = '0;
    events_o.pf_dropped = dropped_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  req_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o && !req_ready_i ##1 active |-> req_valid_o && $stable(
      req_o
  ));

  req_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_o |-> !$isunknown(req_o));

  quiet_no_req_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active |-> !req_valid_o);

  degree_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) degree_q <= TopDegree);

  degree_off_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_q |-> degree_q == '0);

  head_first_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_valid_q != '0 |-> head_valid);

  tail_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !full |-> !entry_valid_q[tail_q]);

  issue_in_mask_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load |-> entry_lines_q[head_q][head_line]);

  drop_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop |-> full && !merge && !allocate);

  idle_when_disabled_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !enable_q |-> entry_valid_q == '0 && !req_valid_q && !trigger_valid_q);

  for (genvar entry = 0; entry < PrefetchEntries; entry++) begin : g_entry
    lines_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_q[entry] |-> entry_lines_q[entry] != '0);

    freed_at_head_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_q[entry] && active && entry_idx_t'(entry) != head_q |=> entry_valid_q[entry]);

    for (genvar other = entry + 1; other < PrefetchEntries; other++) begin : g_other
      one_entry_per_block_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid_q[entry] && entry_valid_q[other] |->
            entry_block_q[entry] != entry_block_q[other]);
    end
  end
`endif

endmodule
