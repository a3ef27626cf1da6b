// Round-robin arbiter whose priority moves past the last accepted grant.
module cf_rr_arbiter #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    output logic [N-1:0] gnt_o,
    input  logic         accept_i  // the granted request was taken this cycle
);

  localparam int unsigned Levels = N > 1 ? $clog2(N) : 1;

  logic [N-1:0] priority_mask_q;  // requesters above the last accepted one
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_from;
  logic [N-1:0] prefix[Levels+1];  // OR of pick_from up to and including each bit
  logic [N-1:0] above_pick;

  // LOWEST REQUEST FIRST
  // The lowest set bit is found with a prefix OR of log2(N) levels instead of an increment,
  // whose carry would ripple through every requester.
  assign masked_req = req_i & priority_mask_q;
  assign pick_from  = |masked_req ? masked_req : req_i;
  assign prefix[0]  = pick_from;

  for (genvar level = 0; level < Levels; level++) begin : g_prefix
    assign prefix[level+1] = prefix[level] | (prefix[level] << (1 << level));
  end

  assign above_pick = prefix[Levels] << 1;
  assign gnt_o = pick_from & ~above_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask_q <= '1;
    end else if (accept_i && |req_i) begin
      priority_mask_q <= above_pick;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  grant_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));

  grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);

  grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |req_i |-> |gnt_o);

  accept_needs_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i |-> |gnt_o);
`endif

endmodule
