// Per-ID response order over a pool of slots, one linked list per ID.
module cf_ingress_order #(
    parameter int unsigned Slots = 64,
    parameter int unsigned IdWidth = 8,
    parameter int unsigned Retires = 1,  // retire sources, at most one valid per cycle
    parameter int unsigned Allocs = 1,  // with two, alloc 1 is linked ahead of alloc 0
    localparam int unsigned SlotWidth = cf_pkg::index_width(Slots)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Allocs-1:0]                alloc_valid_i,
    input logic [Allocs-1:0][SlotWidth-1:0] alloc_slot_i,
    input logic [Allocs-1:0][  IdWidth-1:0] alloc_id_i,

    input logic [Retires-1:0]                retire_valid_i,
    input logic [Retires-1:0][SlotWidth-1:0] retire_slot_i,

    output logic [Slots-1:0] head_o  // oldest outstanding slot of its ID
);

  logic [    Slots-1:0] active_q;
  logic [    Slots-1:0] head_q;
  logic [    Slots-1:0] tail_q;  // youngest outstanding slot of its ID
  logic [  IdWidth-1:0] id_q                                           [  Slots];
  logic [SlotWidth-1:0] prev_q                                         [  Slots];

  logic [   Allocs-1:0][    Slots-1:0] tail_match;
  logic [   Allocs-1:0]                tail_found;
  logic [   Allocs-1:0][SlotWidth-1:0] tail_slot;
  logic [   Allocs-1:0]                tail_retiring;
  logic [   Allocs-1:0]                new_is_head;
  logic [   Allocs-1:0]                new_is_tail;
  logic [   Allocs-1:0][SlotWidth-1:0] new_prev;
  logic                                behind;  // alloc 0 joins alloc 1 of its ID
  logic [    Slots-1:0]                successor                       [Retires];
  logic [Retires-1:0][   Allocs-1:0]   tail_hit;
  logic [    Slots-1:0]                retired;
  logic [    Slots-1:0]                promoted;
  logic [    Slots-1:0]                linked;
  logic [    Slots-1:0]                untailed;

  assign head_o = head_q;

  // TAIL OF EACH NEW ID
  always_comb begin
    for (int unsigned alloc = 0; alloc < Allocs; alloc++) begin
      tail_slot[alloc] = '0;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        tail_match[alloc][slot] = active_q[slot] && tail_q[slot]
            && id_q[slot] == alloc_id_i[alloc];
        if (tail_match[alloc][slot]) begin
          tail_slot[alloc] = tail_slot[alloc] | SlotWidth'(slot);
        end
      end
      tail_found[alloc] = |tail_match[alloc];
    end
  end

  // RETIRE AND PROMOTE
  // Every slot compares its own predecessor with each retire slot, so the promotion does not
  // wait for the source to be chosen and then index a successor table. The compares need
  // no valid, which comes late from the straight return and gates last. The predecessor of
  // a slot that is not a head is always current.
  always_comb begin
    for (int unsigned source = 0; source < Retires; source++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        successor[source][slot] = active_q[slot] && !head_q[slot]
            && retire_slot_i[source] == prev_q[slot];
      end
      for (int unsigned alloc = 0; alloc < Allocs; alloc++) begin
        tail_hit[source][alloc] = tail_found[alloc] && retire_slot_i[source] == tail_slot[alloc];
      end
    end
  end

  always_comb begin
    tail_retiring = '0;
    retired = '0;
    promoted = '0;
    for (int unsigned source = 0; source < Retires; source++) begin
      tail_retiring |= tail_hit[source] & {Allocs{retire_valid_i[source]}};
      if (retire_valid_i[source]) begin
        retired[retire_slot_i[source]] = 1'b1;
      end
      promoted |= successor[source] & {Slots{retire_valid_i[source]}};
    end
  end

  // NEW LINKS
  // A retiring tail has not linked the new slot yet, so the new slot becomes the head. When
  // both allocations carry one ID, alloc 0 is linked behind alloc 1, which is not active
  // yet and so cannot retire in this cycle.
  assign behind = Allocs > 1 && alloc_valid_i[Allocs-1]
      && alloc_id_i[0] == alloc_id_i[Allocs-1];

  always_comb begin
    for (int unsigned alloc = 0; alloc < Allocs; alloc++) begin
      new_is_head[alloc] = !tail_found[alloc] || tail_retiring[alloc];
      new_is_tail[alloc] = 1'b1;
      new_prev[alloc] = tail_slot[alloc];
    end
    if (behind) begin
      new_is_head[0] = 1'b0;
      new_prev[0] = alloc_slot_i[Allocs-1];
      new_is_tail[Allocs-1] = !alloc_valid_i[0];
    end
  end

  always_comb begin
    linked = '0;
    untailed = '0;
    for (int unsigned alloc = 0; alloc < Allocs; alloc++) begin
      if (alloc_valid_i[alloc]) begin
        linked[alloc_slot_i[alloc]] = 1'b1;
        untailed |= tail_match[alloc];
      end
    end
  end

  // LIST UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      head_q   <= '0;
      tail_q   <= '0;
    end else begin
      active_q <= (active_q & ~retired) | linked;
      head_q   <= (head_q & ~retired) | promoted;
      tail_q   <= tail_q & ~retired & ~untailed;
      for (int unsigned alloc = 0; alloc < Allocs; alloc++) begin
        if (alloc_valid_i[alloc]) begin
          head_q[alloc_slot_i[alloc]] <= new_is_head[alloc];
          tail_q[alloc_slot_i[alloc]] <= new_is_tail[alloc];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned alloc = 0; alloc < Allocs; alloc++) begin
      if (alloc_valid_i[alloc]) begin
        id_q[alloc_slot_i[alloc]]   <= alloc_id_i[alloc];
        prev_q[alloc_slot_i[alloc]] <= new_prev[alloc];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The IDs linked in the last cycle each have exactly one tail now.
  logic [Allocs-1:0]              checked_valid_q;
  logic [Allocs-1:0][IdWidth-1:0] checked_id_q;
  logic [Allocs-1:0][  Slots-1:0] id_tails;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_valid_q <= '0;
      checked_id_q    <= '0;
    end else begin
      checked_valid_q <= alloc_valid_i;
      checked_id_q    <= alloc_id_i;
    end
  end

  always_comb begin
    for (int unsigned alloc = 0; alloc < Allocs; alloc++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        id_tails[alloc][slot] = active_q[slot] && tail_q[slot]
            && id_q[slot] == checked_id_q[alloc];
      end
    end
  end

  one_tail_per_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (checked_valid_q[0] |-> $onehot(id_tails[0]))
      and (checked_valid_q[Allocs-1] |-> $onehot(id_tails[Allocs-1])));

  one_tail_per_new_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (alloc_valid_i[0] |-> $onehot0(tail_match[0]))
      and (alloc_valid_i[Allocs-1] |-> $onehot0(tail_match[Allocs-1])));

  alloc_slot_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (alloc_valid_i[0] |-> !active_q[alloc_slot_i[0]])
      and (alloc_valid_i[Allocs-1] |-> !active_q[alloc_slot_i[Allocs-1]]));

  // A same-ID pair leaves alloc 1 in the middle, neither head nor tail unless it was the
  // first of its ID, with alloc 0 as its successor.
  if (Allocs > 1) begin : gen_double_link
    two_allocs_differ :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      &alloc_valid_i |-> alloc_slot_i[0] != alloc_slot_i[1]);

    double_link_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      &alloc_valid_i && behind |=>
        !head_q[$past(alloc_slot_i[0])] && tail_q[$past(alloc_slot_i[0])]
        && !tail_q[$past(alloc_slot_i[1])]
        && prev_q[$past(alloc_slot_i[0])] == $past(alloc_slot_i[1]));

    double_link_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      &alloc_valid_i && !behind |=>
        tail_q[$past(alloc_slot_i[0])] && tail_q[$past(alloc_slot_i[1])]);
  end

  one_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(retire_valid_i));

  retire_only_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (retired & ~(active_q & head_q)) == '0);

  one_successor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(promoted));

  head_is_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (head_q & ~active_q) == '0);
`endif

endmodule
