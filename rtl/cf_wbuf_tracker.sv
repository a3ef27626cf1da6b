// Write trackers of the write-back buffer, one per sent write until its B.
module cf_wbuf_tracker
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter int unsigned Lookups = 1,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned TrackerWidth = index_width(Cfg.WbufTrackers)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      take_i,
    input  logic  [LineAddrWidth-1:0] take_laddr_i,
    input  part_t                     take_part_i,
    output logic                      free_any_o,
    output logic  [ TrackerWidth-1:0] take_idx_o,    // lowest free tracker

    input logic                    rsp_valid_i,
    input logic [TrackerWidth-1:0] rsp_idx_i,

    input  logic [Lookups-1:0][LineAddrWidth-1:0] lookup_laddr_i,
    output logic [Lookups-1:0]                    lookup_hit_o,    // busy and not freed now
    output logic [Lookups-1:0][ TrackerWidth-1:0] lookup_idx_o,

    output logic  [Cfg.WbufTrackers-1:0]                    freed_o,
    output logic  [Cfg.WbufTrackers-1:0]                    busy_o,
    output logic  [Cfg.WbufTrackers-1:0][LineAddrWidth-1:0] laddr_o,
    output part_t [Cfg.WbufTrackers-1:0]                    part_o
);

  localparam int unsigned Trackers = Cfg.WbufTrackers;

  typedef logic [Trackers-1:0] tracker_mask_t;
  typedef logic [TrackerWidth-1:0] idx_t;

  function automatic idx_t encode(tracker_mask_t mask);
    idx_t index;
    index = '0;
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      if (mask[tracker]) begin
        index |= idx_t'(tracker);
      end
    end
    return index;
  endfunction

  tracker_mask_t busy_q;
  logic [Trackers-1:0][LineAddrWidth-1:0] laddr_q;
  part_t [Trackers-1:0] part_q;
  tracker_mask_t pick;
  tracker_mask_t responded;

  assign pick = ~busy_q & (busy_q + 1'b1);
  assign free_any_o = busy_q != '1;
  assign take_idx_o = encode(pick);

  always_comb begin
    responded = '0;
    if (rsp_valid_i) begin
      responded[rsp_idx_i] = 1'b1;
    end
  end

  // LINE LOOKUPS
  always_comb begin
    for (int unsigned lookup = 0; lookup < Lookups; lookup++) begin
      tracker_mask_t match;
      for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
        match[tracker] = busy_q[tracker] && !responded[tracker] &&
            laddr_q[tracker] == lookup_laddr_i[lookup];
      end
      lookup_hit_o[lookup] = match != '0;
      lookup_idx_o[lookup] = encode(match);
    end
  end

  // TRACKER STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~responded) | (take_i ? pick : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      if (take_i && pick[tracker]) begin
        laddr_q[tracker] <= take_laddr_i;
        part_q[tracker]  <= take_part_i;
      end
    end
  end

  assign freed_o = responded;
  assign busy_o  = busy_q;
  assign laddr_o = laddr_q;
  assign part_o  = part_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar first = 0; first < Trackers; first++) begin : g_line_pairs
    for (genvar second = first + 1; second < Trackers; second++) begin : g_other
      one_tracker_per_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        busy_q[first] && busy_q[second] |-> laddr_q[first] != laddr_q[second]);
    end
  end

  response_for_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> busy_q[rsp_idx_i]);

  take_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> free_any_o);

  // The tracker state goes in as arguments, so the assertion sees its sampled value.
  function automatic logic line_not_tracked(tracker_mask_t busy,
                                            logic [Trackers-1:0][LineAddrWidth-1:0] laddrs,
                                            logic [LineAddrWidth-1:0] laddr);
    for (int unsigned tracker = 0; tracker < Trackers; tracker++) begin
      if (busy[tracker] && laddrs[tracker] == laddr) return 1'b0;
    end
    return 1'b1;
  endfunction

  take_line_not_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> line_not_tracked(
      busy_q, laddr_q, take_laddr_i
  ));
`endif

endmodule
