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
    output logic                 atomic_handover_ok_o,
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
  // The entry stays valid and closing until cf_comp takes the line. The walker hands over only
  // when the register is free by the time the result arrives, that is when it is empty or
  // drains now and no other hand-over is in the pipeline. The register wins cf_comp over the
  // walker, except that a walker offer that was not taken is kept, so the port stays stable.
  logic [1:0] fly_q;
  idx_t       fly_idx_q;
  logic       valid_q;
  line_t      line_q;
  laddr_t     laddr_q;
  part_t      part_q;
  idx_t       idx_q;
  logic       walker_lock_q;
  logic       load;
  logic       offer;
  logic       take;
  comp_in_t   handoff_comp;

  assign load = out_valid && out_ctx.handover;
  assign offer = valid_q && !walker_lock_q;
  assign take = offer && comp_ready_i;
  assign atomic_handover_ok_o = fly_q == '0 && (!valid_q || take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fly_q         <= '0;
      fly_idx_q     <= '0;
      valid_q       <= 1'b0;
      laddr_q       <= '0;
      part_q        <= '0;
      idx_q         <= '0;
      walker_lock_q <= 1'b0;
    end else begin
      fly_q         <= {fly_q[0], atomic_handover_i};
      walker_lock_q <= walker_comp_valid_i && !offer && !comp_ready_i;
      if (atomic_handover_i) begin
        fly_idx_q <= atomic_idx_i;
      end
      if (load) begin
        valid_q <= 1'b1;
        laddr_q <= out_ctx.laddr;
        part_q  <= out_ctx.part;
        idx_q   <= out_ctx.idx;
      end else if (take) begin
        valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      line_q <= out_line;
    end
  end

  // A performed atomic leaves the line dirty even when it wrote nothing.
  always_comb begin
    handoff_comp       = '0;
    handoff_comp.laddr = laddr_q;
    handoff_comp.part  = part_q;
    handoff_comp.line  = line_q;
    handoff_comp.dirty = 1'b1;
  end

  assign walker_comp_ready_o = comp_ready_i && !offer;
  assign comp_valid_o = offer || walker_comp_valid_i;
  assign comp_o = offer ? handoff_comp : walker_comp_i;

  assign handoff_valid_o = valid_q;
  assign handoff_idx_o = idx_q;
  assign handoff_laddr_o = laddr_q;
  assign handoff_take_o = take;
  assign handover_busy_o = fly_q != '0;
  assign handover_idx_o = fly_idx_q;

  // The written bit of a compare is not needed, because the line carries the outcome.
  logic unused_written;
  assign unused_written = out_written;

  // ASSERTIONS
`ifndef SYNTHESIS
  register_never_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !valid_q || take);

  handover_arrives_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load == fly_q[1]);

  handover_is_fed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) atomic_handover_i |-> atomic_valid_i);

  handover_index_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> out_ctx.idx == fly_idx_q);

  walker_offer_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walker_lock_q |-> walker_comp_valid_i);
`endif

endmodule
