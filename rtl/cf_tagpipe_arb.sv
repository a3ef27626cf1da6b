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
    parameter int unsigned ReadCopies = 4,  // arrays with a read select of their own
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned SetWidth = set_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                   can_accept_i,
    input logic [TpStages-1:0]                    busy_valid_i,
    input logic [TpStages-1:0][LineAddrWidth-1:0] busy_laddr_i,

    input logic [Cfg.CompEntries-1:0] comp_busy_valid_i,
    input logic [Cfg.CompEntries-1:0][LineAddrWidth-1:0] comp_busy_laddr_i,
    input logic [3:0] comp_in_valid_i,  // write, fill and write path
    input logic [3:0][LineAddrWidth-1:0] comp_in_laddr_i,
    input logic [Cfg.Mshrs-1:0] mshr_valid_i,
    input logic [Cfg.Mshrs-1:0][LineAddrWidth-1:0] mshr_laddr_i,

    input  logic                                   req_valid_i,
    output logic                                   req_ready_o,
    input  tp_req_t                                req_i,
    input  logic    [ReadCopies-1:0][SetWidth-1:0] req_set_i,    // copies of req_i's set

    input  logic     install_valid_i,
    output logic     install_ready_o,
    input  install_t install_i,

    input  logic      maint_valid_i,
    output logic      maint_ready_o,
    input  maint_op_t maint_i,
    input  logic      ecc_pending_i,  // the ECC request queue holds a request

    input  logic      scrub_valid_i,
    output logic      scrub_ready_o,
    input  scrub_op_t scrub_i,

    output logic accept_o,
    output op_t  accept_op_o,

    output logic [ReadCopies-1:0]               read_o,
    output logic [ReadCopies-1:0][SetWidth-1:0] read_set_o,

    output logic                     grant_valid_o,  // line an ECC invalidation may take
    output logic [LineAddrWidth-1:0] grant_laddr_o
);

  localparam int unsigned TagWidth = tag_width(Cfg);
  localparam int unsigned StarveWidth = $clog2(Cfg.ScrubStarveLimit + 1);

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [LineIndexWidth-1:0] line_idx_t;
  typedef logic [StarveWidth-1:0] starve_t;
  typedef logic [SetWidth-1:0] set_t;

  // INSTALL REGISTER
  // Installs enter T0 from a register. The compressor picks its install among its entries
  // late in the cycle, and the array read address and enables must not wait for that.
  // The held bit and the set are copied once per array. The copies must not be merged.
  logic install_held_q;
  install_t install_q;
  (* keep *) logic [ReadCopies-1:0] install_copy_held_q;
  (* keep *) set_t [ReadCopies-1:0] install_copy_set_q;
  logic install_take;

  assign install_ready_o = !install_held_q || install_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_held_q <= 1'b0;
      install_copy_held_q <= '0;
    end else if (install_ready_o) begin
      install_held_q <= install_valid_i;
      install_copy_held_q <= {ReadCopies{install_valid_i}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (install_valid_i && install_ready_o) begin
      install_q <= install_i;
      install_copy_set_q <= {ReadCopies{install_i.laddr[LineIndexWidth+:SetWidth]}};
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
    install_op.prefetch = install_q.prefetch;
    install_op.clean_fill = install_q.clean_fill;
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
    ingress_op.credit = req_i.credit;
    ingress_op.atomic = req_i.atomic;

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
  logic scrub_starved;
  logic ecc_offered;
  logic walk_ok;
  logic ingress_held;
  logic walk_turn_q;  // a walk pass waits behind a granted ingress request
  starve_t scrub_wait_q;

  // ECC LINE CHECK
  // An ECC invalidation waits until its line was found free in the cycle before: free of
  // T1 to T3, the holding queue and that cycle's grant, and of every source of an install,
  // which T0 grants without a line check. The request is held stable while it waits, so
  // the registered result still belongs to it.
  //
  // A full write that ingress sends on in the second offered cycle reaches the compressor
  // input in the fourth, so checks made before the fourth cycle do not count.
  localparam int unsigned RetireStage = 3;  // gone by the next cycle
  localparam int unsigned EccSettle = 3;  // offered cycles before a check counts

  typedef logic [$clog2(EccSettle+1)-1:0] ecc_age_t;

  logic ecc_line_busy;
  logic ecc_wait;
  logic ecc_held_q;
  logic ecc_clear_q;
  ecc_age_t ecc_age_q;
  logic [LineAddrWidth-1:0] ecc_line_q;

  always_comb begin
    ecc_line_busy = accept_o && accept_op_o.has_line && accept_op_o.laddr == maint_i.laddr;
    for (int unsigned stage = 0; stage < TpStages; stage++) begin
      if (stage != RetireStage && busy_valid_i[stage] && busy_laddr_i[stage] == maint_i.laddr) begin
        ecc_line_busy = 1'b1;
      end
    end
    for (int unsigned entry = 0; entry < Cfg.CompEntries; entry++) begin
      if (comp_busy_valid_i[entry] && comp_busy_laddr_i[entry] == maint_i.laddr) begin
        ecc_line_busy = 1'b1;
      end
    end
    for (int unsigned port = 0; port < 4; port++) begin
      if (comp_in_valid_i[port] && comp_in_laddr_i[port] == maint_i.laddr) begin
        ecc_line_busy = 1'b1;
      end
    end
    for (int unsigned entry = 0; entry < Cfg.Mshrs; entry++) begin
      if (mshr_valid_i[entry] && mshr_laddr_i[entry] == maint_i.laddr) begin
        ecc_line_busy = 1'b1;
      end
    end
  end

  assign ecc_wait = maint_valid_i && !maint_ready_o && maint_op.has_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_held_q  <= 1'b0;
      ecc_clear_q <= 1'b0;
      ecc_age_q   <= '0;
    end else begin
      ecc_held_q  <= ecc_wait;
      ecc_clear_q <= ecc_wait && !ecc_line_busy && ecc_age_q == ecc_age_t'(EccSettle);
      if (!ecc_wait) begin
        ecc_age_q <= '0;
      end else if (ecc_age_q != ecc_age_t'(EccSettle)) begin
        ecc_age_q <= ecc_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ecc_line_q <= maint_i.laddr;
  end

  assign install_ok = install_held_q;
  assign ecc_offered = maint_valid_i && maint_op.has_line;
  assign walk_ok = maint_valid_i && !maint_op.has_line;
  assign maint_ok = walk_ok || (ecc_offered && ecc_clear_q);

  // Ingress waits while ECC requests are queued, also behind a walk pass that was offered
  // before them and still waits. Passes granted meanwhile could add ECC requests, and the
  // request queue is sized without them. Scrub waits behind any maintenance offer.
  assign ingress_held = ecc_offered || ecc_pending_i;
  assign ingress_ok = req_valid_i && !ingress_held;
  assign scrub_ok = scrub_valid_i && !maint_valid_i;
  assign scrub_starved = scrub_wait_q >= starve_t'(Cfg.ScrubStarveLimit);

  // The ingress offer arrives last in the cycle, so it only steers the final choice, and
  // its ready does not look at it. The turn moves only on a grant of either side, so
  // walks and traffic alternate also while the pipeline is full.
  logic other_take;
  op_t  other_op;
  logic req_take;

  assign other_take = install_ok || (ecc_offered && ecc_clear_q) || (walk_ok && walk_turn_q) ||
      (scrub_ok && scrub_starved);
  assign other_op = install_ok ? install_op : (maint_ok ? maint_op : scrub_op);

  assign install_take = can_accept_i && install_ok;
  assign req_ready_o = can_accept_i && !other_take && !ingress_held;
  assign req_take = req_ready_o && ingress_ok;
  assign maint_ready_o = can_accept_i && !install_ok && maint_ok && !req_take;
  assign scrub_ready_o = can_accept_i && scrub_ok && !install_ok && !maint_ok &&
      (scrub_starved || !ingress_ok);
  assign accept_op_o = req_take ? ingress_op : other_op;
  assign accept_o = can_accept_i && (install_ok || maint_ok || ingress_ok || scrub_ok);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_turn_q <= 1'b0;
    end else if (walk_ok && maint_ready_o) begin
      walk_turn_q <= 1'b0;
    end else if (walk_ok && req_take) begin
      walk_turn_q <= 1'b1;
    end
  end

  // Ingress holds the line of a waiting ECC invalidation from its second offered cycle, so
  // that no full write of the line leaves for the compressor after the check window opens.
  // An install's line is held through the compressor, which keeps it until the install
  // leaves T3.
  assign grant_valid_o = ecc_held_q;
  assign grant_laddr_o = ecc_line_q;

  // ARRAY READS
  // Each array gets the enable and set of the grant above from its own copies, a few
  // gates after registers.
  set_t maint_set;
  set_t scrub_set;

  assign maint_set = maint_op.laddr[LineIndexWidth+:SetWidth];
  assign scrub_set = scrub_i.set;

  always_comb begin
    for (int unsigned copy = 0; copy < ReadCopies; copy++) begin
      logic other_copy;
      other_copy = install_copy_held_q[copy] || (ecc_offered && ecc_clear_q) ||
          (walk_ok && walk_turn_q) || (scrub_ok && scrub_starved);
      read_o[copy] = can_accept_i && (install_copy_held_q[copy] || maint_ok || ingress_ok
          || scrub_ok);
      if (!other_copy && ingress_ok) begin
        read_set_o[copy] = req_set_i[copy];
      end else if (install_copy_held_q[copy]) begin
        read_set_o[copy] = install_copy_set_q[copy];
      end else if (maint_ok) begin
        read_set_o[copy] = maint_set;
      end else begin
        read_set_o[copy] = scrub_set;
      end
    end
  end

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

  for (genvar copy = 0; copy < ReadCopies; copy++) begin : g_copy_checks
    read_copy_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_o[copy] == accept_o
        && (!accept_o || read_set_o[copy] == accept_op_o.laddr[LineIndexWidth+:SetWidth]));

    install_copy_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        install_copy_held_q[copy] == install_held_q
        && (!install_held_q || install_copy_set_q[copy]
            == install_q.laddr[LineIndexWidth+:SetWidth]));
  end

  // No ingress request is granted while ECC requests wait, and a walk pass that waited
  // behind an ingress grant goes next.
  ecc_holds_ingress_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ingress_held |-> !req_take);

  walk_after_ingress_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_ok && req_take |=> walk_turn_q || !walk_ok);

  walk_turn_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_turn_q && walk_ok && can_accept_i && !install_ok |-> maint_ready_o);

  walk_idle_taken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_ok && can_accept_i && !install_ok && !req_valid_i |-> maint_ready_o);

  ecc_line_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_ready_o && maint_op.has_line |-> ecc_clear_q && ecc_line_q == maint_i.laddr);

  // Ingress held the line in the three cycles before the grant.
  logic [EccSettle-1:0] held_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_before_q <= '0;
    end else begin
      held_before_q <= {held_before_q[EccSettle-2:0], grant_valid_o};
    end
  end

  ecc_held_before_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_ready_o && maint_op.has_line |-> grant_valid_o && &held_before_q);

  // The compressor lists the line of the install register, which the ECC check relies on.
  logic install_listed;

  always_comb begin
    install_listed = 1'b0;
    for (int unsigned entry = 0; entry < Cfg.CompEntries; entry++) begin
      if (comp_busy_valid_i[entry] && comp_busy_laddr_i[entry] == install_q.laddr) begin
        install_listed = 1'b1;
      end
    end
  end

  install_listed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) install_held_q |-> install_listed);
`endif

endmodule
