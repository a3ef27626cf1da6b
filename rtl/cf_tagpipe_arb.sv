// Arbitration of the four operation sources at T0.
module cf_tagpipe_arb
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type op_t = logic,
    parameter type tp_req_t = logic,
    parameter type install_t = logic,
    parameter type maint_op_t = logic,
    parameter type scrub_op_t = logic,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                   can_accept_i,
    input logic [TpStages-1:0]                    busy_valid_i,
    input logic [TpStages-1:0][LineAddrWidth-1:0] busy_laddr_i,

    input  logic    req_valid_i,
    output logic    req_ready_o,
    input  tp_req_t req_i,

    input  logic     install_valid_i,
    output logic     install_ready_o,
    input  install_t install_i,

    input  logic      maint_valid_i,
    output logic      maint_ready_o,
    input  maint_op_t maint_i,

    input  logic      scrub_valid_i,
    output logic      scrub_ready_o,
    input  scrub_op_t scrub_i,

    output logic accept_o,
    output op_t  accept_op_o
);

  localparam int unsigned TagWidth = tag_width(Cfg);
  localparam int unsigned StarveWidth = $clog2(Cfg.ScrubStarveLimit + 1);

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [LineIndexWidth-1:0] line_idx_t;
  typedef logic [StarveWidth-1:0] starve_t;

  // INSTALL REGISTER
  // Installs enter T0 from a register. The compressor picks its install among its entries
  // late in the cycle, and the array read address and enables must not wait for that.
  logic install_held_q;
  install_t install_q;
  logic install_take;

  assign install_ready_o = !install_held_q || install_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_held_q <= 1'b0;
    end else if (install_ready_o) begin
      install_held_q <= install_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (install_valid_i && install_ready_o) begin
      install_q <= install_i;
    end
  end

  // CANDIDATES
  op_t install_op;
  op_t maint_op;
  op_t ingress_op;
  op_t scrub_op;

  always_comb begin
    install_op = '0;
    install_op.kind = TpInstall;
    install_op.has_line = 1'b1;
    install_op.laddr = install_q.laddr;
    install_op.part = install_q.part;
    install_op.size = install_q.size;
    install_op.dirty = install_q.dirty;
    install_op.poison = install_q.poison;
    install_op.ack = install_q.ack;
    install_op.wslot = install_q.wslot;
    install_op.entry = install_q.entry;

    maint_op = '0;
    maint_op.kind = maint_i.kind;
    maint_op.maint = 1'b1;
    maint_op.walk = maint_i.kind != TpEccInvalidate;
    maint_op.has_line = maint_i.kind == TpEccInvalidate;
    maint_op.laddr = maint_op.has_line ? maint_i.laddr : {tag_t'(0), maint_i.set, line_idx_t'(0)};
    maint_op.way = maint_i.way;
    maint_op.part_valid = maint_i.part_valid;
    maint_op.filter_part = maint_i.part;
    maint_op.range_valid = maint_i.range_valid;
    maint_op.range_first = maint_i.range_first;
    maint_op.range_last = maint_i.range_last;
    maint_op.regions = maint_i.regions;
    maint_op.mask = maint_i.mask;
    maint_op.slots = maint_i.slots;

    ingress_op = '0;
    ingress_op.kind = req_i.kind;
    ingress_op.maint    = req_i.kind == TpClean || req_i.kind == TpInvalidate ||
                          req_i.kind == TpCleanInvalidate;
    ingress_op.has_line = 1'b1;
    ingress_op.laddr = req_i.laddr;
    ingress_op.part = req_i.part;
    ingress_op.rslot = req_i.rslot;
    ingress_op.wslot = req_i.wslot;
    ingress_op.full = req_i.full;
    ingress_op.credit = req_i.credit;

    scrub_op = '0;
    scrub_op.kind = TpScrub;
    scrub_op.laddr = {tag_t'(0), scrub_i.set, line_idx_t'(0)};
    scrub_op.scrub_slot = scrub_i.slot;
  end

  // ARBITRATION
  logic install_ok;
  logic maint_ok;
  logic ingress_ok;
  logic scrub_ok;
  logic ecc_line_busy;
  logic scrub_starved;
  starve_t scrub_wait_q;

  always_comb begin
    ecc_line_busy = 1'b0;
    for (int unsigned stage = 0; stage < TpStages; stage++) begin
      if (busy_valid_i[stage] && busy_laddr_i[stage] == maint_i.laddr) ecc_line_busy = 1'b1;
    end
  end

  assign install_ok = install_held_q;
  assign maint_ok = maint_valid_i && !(maint_op.has_line && ecc_line_busy);

  // Ingress and scrub also wait behind an ECC invalidation that waits for its line. Passes
  // granted meanwhile could add ECC requests, and the request queue is sized without them.
  assign ingress_ok = req_valid_i && !maint_valid_i;
  assign scrub_ok = scrub_valid_i && !maint_valid_i;
  assign scrub_starved = scrub_wait_q >= starve_t'(Cfg.ScrubStarveLimit);

  // The ingress offer arrives last in the cycle, so it only steers the final choice, and
  // its ready does not look at it.
  logic other_take;
  op_t  other_op;
  logic req_take;

  assign other_take = install_ok || maint_ok || (scrub_ok && scrub_starved);
  assign other_op = install_ok ? install_op : (maint_ok ? maint_op : scrub_op);

  assign install_take = can_accept_i && install_ok;
  assign maint_ready_o = can_accept_i && !install_ok && maint_ok;
  assign req_ready_o = can_accept_i && !other_take && !maint_valid_i;
  assign req_take = req_ready_o && ingress_ok;
  assign scrub_ready_o = can_accept_i && scrub_ok && !install_ok && !maint_ok &&
      (scrub_starved || !ingress_ok);
  assign accept_op_o = req_take ? ingress_op : other_op;
  assign accept_o = can_accept_i && (other_take || ingress_ok || scrub_ok);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_wait_q <= '0;
    end else if (!scrub_valid_i || scrub_ready_o) begin
      scrub_wait_q <= '0;
    end else if (!scrub_starved) begin
      scrub_wait_q <= scrub_wait_q + 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  one_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {req_take, install_take, maint_ready_o, scrub_ready_o}
  ));

  accept_is_take_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept_o == (req_take || install_take || maint_ready_o || scrub_ready_o));
`endif

endmodule
