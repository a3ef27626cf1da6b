// Pass tracking from T1 to T3 with the grant limit and the holding queue.
module cf_tagpipe_flow
  import cf_pkg::*;
  import cf_tagpipe_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type op_t = logic,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned SetWidth = set_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic can_grant_o,
    input  logic grant_i,
    input  op_t  grant_op_i,

    input logic leave_i,  // the T3 pass leaves
    input logic rows_kept_i,  // the T3 pass writes no row of its set and keeps occupancy
    output logic interlock_o,

    output stage_ctrl_t stage_o,
    output op_t         t2_op_o,
    output logic        t3_valid_o,
    output op_t         t3_op_o,

    output logic [TpStages-1:0]                    busy_valid_o,
    output logic [TpStages-1:0][LineAddrWidth-1:0] busy_laddr_o,
    output logic [MaxPasses-1:0]                   write_valid_o,  // write passes in T1 to T3
    output logic [MaxPasses-1:0][SetWidth-1:0]     write_set_o
);

  localparam int unsigned PassWidth = $clog2(MaxPasses + 1);
  localparam int unsigned HoldWidth = $clog2(HoldDepth + 1);
  localparam int unsigned SetLsb = LineIndexWidth;
  localparam int unsigned SetMsb = SetWidth + LineIndexWidth - 1;

  typedef logic [PassWidth-1:0] pass_count_t;
  typedef logic [HoldWidth-1:0] hold_count_t;
  typedef logic [LineAddrWidth-1:0] laddr_t;

  // GRANT LIMIT
  pass_count_t passes_q;
  logic can_grant_q;
  pass_count_t passes;

  always_comb begin
    passes = passes_q;
    if (grant_i && !leave_i) begin
      passes = passes_q + 1'b1;
    end else if (!grant_i && leave_i) begin
      passes = passes_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_q    <= '0;
      can_grant_q <= 1'b1;
    end else begin
      passes_q    <= passes;
      can_grant_q <= passes < pass_count_t'(MaxPasses);
    end
  end

  assign can_grant_o = can_grant_q;

  // STAGE MOVES
  logic interlock;
  logic t1_valid_q;
  logic t2_valid_q;
  logic t3_valid_q;
  hold_count_t held_q;
  logic t2_free;
  logic from_hold;
  hold_count_t kept;
  stage_ctrl_t stage;

  always_comb begin
    stage = '0;
    stage.t2_move = t2_valid_q && (!t3_valid_q || leave_i) && !interlock;
    t2_free = !t2_valid_q || stage.t2_move;
    from_hold = held_q != '0;
    stage.from_hold = from_hold;
    stage.t2_load = t2_free && (from_hold || t1_valid_q);
    stage.hold_shift = t2_free && from_hold;
    kept = stage.hold_shift ? held_q - 1'b1 : held_q;
    for (int unsigned entry = 0; entry < HoldDepth; entry++) begin
      stage.hold_load[entry] = t1_valid_q && !(t2_free && !from_hold) &&
          kept == hold_count_t'(entry);
    end
  end

  assign stage_o = stage;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
      t2_valid_q <= 1'b0;
      t3_valid_q <= 1'b0;
      held_q     <= '0;
    end else begin
      t1_valid_q <= grant_i;
      t2_valid_q <= (t2_valid_q && !stage.t2_move) || stage.t2_load;
      t3_valid_q <= stage.t2_move || (t3_valid_q && !leave_i);
      held_q     <= kept + hold_count_t'(|stage.hold_load);
    end
  end

  // PASS REGISTERS
  op_t t1_op_q;
  op_t t2_op_q;
  op_t t3_op_q;
  op_t [HoldDepth-1:0] hold_op_q;

  // INTERLOCK
  // A pass entering T2 is compared with the pass that will be in T3 beside it. When that
  // pass leaves, a pass of its set, or an install behind an occupancy change, stays one
  // cycle in T2 and recomputes from the forwarded rows. A leaving pass that writes no row
  // (a read miss or join, a partial write that clears no prefetched bit, a prefetch pass)
  // releases a pass of its set at once. A bypassed install writes no row and changes no
  // occupancy, so it releases both.
  logic same_set_q;
  logic quota_stale_q;
  op_t entering;
  logic [SetMsb:SetLsb] ahead_set;
  tp_kind_e ahead_kind;
  logic ahead_valid;

  assign entering = from_hold ? hold_op_q[0] : t1_op_q;
  assign ahead_set = stage.t2_move ? t2_op_q.laddr[SetMsb:SetLsb] : t3_op_q.laddr[SetMsb:SetLsb];
  assign ahead_kind = stage.t2_move ? t2_op_q.kind : t3_op_q.kind;
  assign ahead_valid = stage.t2_move || (t3_valid_q && !leave_i);
  assign interlock = t2_valid_q && leave_i && (same_set_q || quota_stale_q) && !rows_kept_i;
  assign interlock_o = interlock;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_set_q    <= 1'b0;
      quota_stale_q <= 1'b0;
    end else if (stage.t2_load) begin
      same_set_q <= ahead_valid && ahead_set == entering.laddr[SetMsb:SetLsb];
      quota_stale_q <= ahead_valid && entering.kind == TpInstall && changes_occupancy(ahead_kind);
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_i) begin
      t1_op_q <= grant_op_i;
    end
    if (stage.t2_load) begin
      t2_op_q <= entering;
    end
    if (stage.t2_move) begin
      t3_op_q <= t2_op_q;
    end
    for (int unsigned entry = 0; entry < HoldDepth; entry++) begin
      if (stage.hold_load[entry]) begin
        hold_op_q[entry] <= t1_op_q;
      end else if (stage.hold_shift && entry + 1 < HoldDepth) begin
        hold_op_q[entry] <= hold_op_q[(entry+1)%HoldDepth];
      end
    end
  end
  assign t2_op_o = t2_op_q;
  assign t3_valid_o = t3_valid_q;
  assign t3_op_o = t3_op_q;

  // BUSY LINES
  // The T1 pass and the holding entries export their lines from copies of their own. The
  // copies keep the compares of the MSHRs and of ingress off the fanout of the pass
  // registers, which once left those paths 84 ps and 4 ps over the clock.
  logic retire_valid_q;
  laddr_t retire_laddr_q;
  (* keep *) laddr_t t1_busy_laddr_q;
  (* keep *) laddr_t [HoldDepth-1:0] hold_busy_laddr_q;

  always_ff @(posedge clk_i) begin
    if (grant_i) begin
      t1_busy_laddr_q <= grant_op_i.laddr;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < HoldDepth; entry++) begin
      if (stage.hold_load[entry]) begin
        hold_busy_laddr_q[entry] <= t1_op_q.laddr;
      end else if (stage.hold_shift && entry + 1 < HoldDepth) begin
        hold_busy_laddr_q[entry] <= hold_busy_laddr_q[(entry+1)%HoldDepth];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
    end else begin
      retire_valid_q <= leave_i && t3_op_q.has_line;
    end
  end

  always_ff @(posedge clk_i) begin
    if (leave_i) begin
      retire_laddr_q <= t3_op_q.laddr;
    end
  end

  always_comb begin
    busy_valid_o[0] = t1_valid_q && t1_op_q.has_line;
    busy_laddr_o[0] = t1_busy_laddr_q;
    busy_valid_o[1] = t2_valid_q && t2_op_q.has_line;
    busy_laddr_o[1] = t2_op_q.laddr;
    busy_valid_o[2] = t3_valid_q && t3_op_q.has_line;
    busy_laddr_o[2] = t3_op_q.laddr;
    busy_valid_o[3] = retire_valid_q;
    busy_laddr_o[3] = retire_laddr_q;
    for (int unsigned entry = 0; entry < HoldDepth; entry++) begin
      busy_valid_o[4+entry] = held_q > hold_count_t'(entry) && hold_op_q[entry].has_line;
      busy_laddr_o[4+entry] = hold_busy_laddr_q[entry];
    end
  end

  // WRITE PASSES
  // One bit and set per pass in flight, the bit set for a write pass, in a ring that a
  // grant fills and a leave empties in pass order. They are kept apart from the pass
  // registers so that the T3 kind, which starts the leave into the write-back buffer, gains
  // no load, and only the read pointer and the bits see the leave.
  localparam int unsigned PassSlotWidth = $clog2(MaxPasses);

  typedef logic [PassSlotWidth-1:0] pass_slot_t;

  logic [MaxPasses-1:0] write_flags_q;
  logic [MaxPasses-1:0][SetWidth-1:0] write_sets_q;
  pass_slot_t grant_slot_q;
  pass_slot_t leave_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_flags_q <= '0;
      grant_slot_q  <= '0;
      leave_slot_q  <= '0;
    end else begin
      if (grant_i) begin
        grant_slot_q <= grant_slot_q + 1'b1;
        write_flags_q[grant_slot_q] <= grant_op_i.kind == TpWrite;
      end
      if (leave_i) begin
        leave_slot_q <= leave_slot_q + 1'b1;
        write_flags_q[leave_slot_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_i) begin
      write_sets_q[grant_slot_q] <= grant_op_i.laddr[SetMsb:SetLsb];
    end
  end

  assign write_valid_o = write_flags_q;
  assign write_set_o   = write_sets_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A grant and a leave meet in one slot only when no pass or every pass is in flight,
  // and neither case takes both.
  write_slots_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_i && leave_i |-> grant_slot_q != leave_slot_q);

  write_slots_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_slot_t'(grant_slot_q - leave_slot_q) == pass_slot_t'(passes_q) &&
      (passes_q != '0 || write_flags_q == '0));

  logic t3_write_seen;
  assign t3_write_seen = t3_valid_q && t3_op_q.kind == TpWrite;

  // The T3 pass is the oldest in flight.
  write_flag_covers_t3_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t3_valid_q |-> write_flags_q[leave_slot_q] == t3_write_seen &&
      (!t3_write_seen || write_sets_q[leave_slot_q] == t3_op_q.laddr[SetMsb:SetLsb]));

  logic   [HoldDepth+2:0] line_valid;
  laddr_t [HoldDepth+2:0] line_addr;

  always_comb begin
    line_valid = {busy_valid_o[4+:HoldDepth], busy_valid_o[2:0]};
    line_addr  = {busy_laddr_o[4+:HoldDepth], busy_laddr_o[2:0]};
  end

  for (genvar first = 0; first < HoldDepth + 3; first++) begin : g_line_pairs
    for (genvar second = first + 1; second < HoldDepth + 3; second++) begin : g_other
      one_pass_per_line_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        line_valid[first] && line_valid[second] |-> line_addr[first] != line_addr[second]);
    end
  end

  grant_limit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> can_grant_q);

  pass_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      passes_q <= pass_count_t'(MaxPasses) &&
      32'(passes_q) == 32'(t1_valid_q) + 32'(t2_valid_q) + 32'(t3_valid_q) + 32'(held_q));

  hold_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= hold_count_t'(HoldDepth));

  hold_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |stage.hold_load |-> kept < hold_count_t'(HoldDepth));

  leave_from_t3_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave_i |-> t3_valid_q);

  t3_empty_after_interlock_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) interlock |=> !t3_valid_q);

  set_pair_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t2_valid_q && t3_valid_q |->
      same_set_q == (t2_op_q.laddr[SetMsb:SetLsb] == t3_op_q.laddr[SetMsb:SetLsb]));

  t1_busy_copy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t1_valid_q |-> t1_busy_laddr_q == t1_op_q.laddr);

  for (genvar entry = 0; entry < HoldDepth; entry++) begin : g_busy_copy
    busy_copy_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_q > hold_count_t'(entry) |-> hold_busy_laddr_q[entry] == hold_op_q[entry].laddr);
  end

  hold_only_behind_t2_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q != '0 |-> t2_valid_q);
`endif

endmodule
