// Atomic arithmetic of the MSHR walks and the hand-off register behind it.
module cf_mshr_handoff
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type comp_in_t = logic,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned MshrWidth = index_width(Cfg.Mshrs)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 atomic_valid_i,
    input  atomic_t              atomic_i,
    input  line_t                atomic_line_i,
    input  line_t                atomic_data_i,
    input  logic                 atomic_handover_i,  // last target, the walk ends now
    input  logic [MshrWidth-1:0] atomic_idx_i,
    output logic                 atomic_ready_o,  // the result of an atomic fed now can leave
    output logic                 result_valid_o,  // result of a target that is not the last
    output line_t                result_line_o,

    input  logic     walker_comp_valid_i,
    output logic     walker_comp_ready_o,
    input  comp_in_t walker_comp_i,
    output logic     comp_valid_o,
    input  logic     comp_ready_i,
    output comp_in_t comp_o,

    output logic                     handoff_valid_o,
    output logic [    MshrWidth-1:0] handoff_idx_o,
    output logic [LineAddrWidth-1:0] handoff_laddr_o,
    output logic                     handoff_take_o,  // cf_comp took the line, free the entry
    output logic                     handover_busy_o,  // a handed-over entry is in the pipeline
    output logic [    MshrWidth-1:0] handover_idx_o
);

  typedef logic [LineAddrWidth-1:0] laddr_t;
  typedef logic [MshrWidth-1:0] idx_t;

  typedef struct packed {
    logic   handover;
    idx_t   idx;
    laddr_t laddr;
    part_t  part;
    logic   dirty_copy;
  } atomic_ctx_t;

  // ARITHMETIC
  atomic_ctx_t atomic_ctx;
  logic        out_valid;
  line_t       out_line;
  logic        out_written;
  atomic_ctx_t out_ctx;

  assign atomic_ctx.handover = atomic_handover_i;
  assign atomic_ctx.idx = atomic_idx_i;
  assign atomic_ctx.laddr = walker_comp_i.laddr;
  assign atomic_ctx.part = walker_comp_i.part;
  assign atomic_ctx.dirty_copy = walker_comp_i.dirty_copy;

  cf_mshr_atomic #(
      .ctx_t(atomic_ctx_t)
  ) u_atomic (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (atomic_valid_i),
      .in_atomic_i  (atomic_i),
      .in_line_i    (atomic_line_i),
      .in_data_i    (atomic_data_i),
      .in_ctx_i     (atomic_ctx),
      .out_valid_o  (out_valid),
      .out_line_o   (out_line),
      .out_written_o(out_written),
      .out_ctx_o    (out_ctx)
  );

  assign result_valid_o = out_valid && !out_ctx.handover;
  assign result_line_o = out_line;

  // HAND-OFF REGISTER
  // The output register of the arithmetic serves as the hand-off register. A handed-over
  // result stays there until cf_comp takes it, and the walker feeds no atomic meanwhile, so
  // the register is never overwritten. The walker's decision uses registers alone, which
  // keeps the compressor's ready off the end of the walk. The register wins cf_comp over the
  // walker, except that a walker offer that was not taken is kept, so the port stays stable.
  logic [1:0] fly_q;
  idx_t       fly_idx_q;
  logic       held_q;  // result offered and not yet taken
  logic       walker_lock_q;
  logic       held;
  logic       offer;
  logic       take;
  comp_in_t   handoff_comp;

  assign held = out_valid && out_ctx.handover || held_q;
  assign offer = held && !walker_lock_q;
  assign take = offer && comp_ready_i;
  assign atomic_ready_o = fly_q == '0 && !held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fly_q         <= '0;
      fly_idx_q     <= '0;
      held_q        <= 1'b0;
      walker_lock_q <= 1'b0;
    end else begin
      fly_q         <= {fly_q[0], atomic_handover_i};
      walker_lock_q <= walker_comp_valid_i && !offer && !comp_ready_i;
      held_q        <= held && !take;
      if (atomic_handover_i) begin
        fly_idx_q <= atomic_idx_i;
      end
    end
  end

  // A performed atomic leaves the line dirty even when it wrote nothing.
  always_comb begin
    handoff_comp       = '0;
    handoff_comp.laddr = out_ctx.laddr;
    handoff_comp.part  = out_ctx.part;
    handoff_comp.line  = out_line;
    handoff_comp.dirty = 1'b1;
    handoff_comp.dirty_copy = out_ctx.dirty_copy;
  end

  assign walker_comp_ready_o = comp_ready_i && !offer;
  assign comp_valid_o = offer || walker_comp_valid_i;
  assign comp_o = offer ? handoff_comp : walker_comp_i;

  assign handoff_valid_o = held;
  assign handoff_idx_o = out_ctx.idx;
  assign handoff_laddr_o = out_ctx.laddr;
  assign handoff_take_o = take;
  assign handover_busy_o = fly_q != '0;
  assign handover_idx_o = fly_idx_q;

  // The written bit of a compare is not needed, because the line carries the outcome.
  logic unused_written;
  assign unused_written = out_written;

  // ASSERTIONS
`ifndef SYNTHESIS
  register_never_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |-> !out_valid);

  held_result_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q |-> $stable(out_line) && $stable(out_ctx));

  fed_only_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) atomic_valid_i |-> atomic_ready_o);

  handover_arrives_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (out_valid && out_ctx.handover) == fly_q[1]);

  handover_is_fed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) atomic_handover_i |-> atomic_valid_i);

  handover_index_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid && out_ctx.handover |-> out_ctx.idx == fly_idx_q);

  walker_offer_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walker_lock_q |-> walker_comp_valid_i);
`endif

endmodule
