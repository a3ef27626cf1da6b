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

  logic [N-1:0] priority_mask_q;  // requesters above the last accepted one
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_from;

  // LOWEST REQUEST FIRST
  assign masked_req = req_i & priority_mask_q;
  assign pick_from  = |masked_req ? masked_req : req_i;
  assign gnt_o      = pick_from & (~pick_from + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask_q <= '1;
    end else if (accept_i && |gnt_o) begin
      priority_mask_q <= ~((gnt_o << 1) - 1'b1);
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
