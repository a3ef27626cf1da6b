// Per-ID response order over a pool of slots, one linked list per ID.
module cf_ingress_order #(
    parameter int unsigned Slots = 64,
    parameter int unsigned IdWidth = 8,
    parameter int unsigned Retires = 1,  // retire sources, at most one valid per cycle
    localparam int unsigned SlotWidth = cf_pkg::index_width(Slots)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 alloc_valid_i,
    input logic [SlotWidth-1:0] alloc_slot_i,
    input logic [  IdWidth-1:0] alloc_id_i,

    input logic [Retires-1:0]                retire_valid_i,
    input logic [Retires-1:0][SlotWidth-1:0] retire_slot_i,

    output logic [Slots-1:0] head_o  // oldest outstanding slot of its ID
);

  logic [    Slots-1:0] active_q;
  logic [    Slots-1:0] head_q;
  logic [    Slots-1:0] tail_q;  // youngest outstanding slot of its ID
  logic [  IdWidth-1:0] id_q                                           [  Slots];
  logic [SlotWidth-1:0] prev_q                                         [  Slots];

  logic [    Slots-1:0] tail_match;
  logic                 tail_found;
  logic [SlotWidth-1:0] tail_slot;
  logic                 tail_retiring;
  logic                 new_is_head;
  logic [    Slots-1:0] successor                                      [Retires];
  logic [  Retires-1:0] tail_hit;
  logic [    Slots-1:0] retired;
  logic [    Slots-1:0] promoted;

  assign head_o = head_q;

  // TAIL OF THE NEW ID
  always_comb begin
    tail_slot = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      tail_match[slot] = active_q[slot] && tail_q[slot] && id_q[slot] == alloc_id_i;
      if (tail_match[slot]) begin
        tail_slot = tail_slot | SlotWidth'(slot);
      end
    end
  end

  assign tail_found = |tail_match;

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
      tail_hit[source] = tail_found && retire_slot_i[source] == tail_slot;
    end
  end

  always_comb begin
    tail_retiring = 1'b0;
    retired = '0;
    promoted = '0;
    for (int unsigned source = 0; source < Retires; source++) begin
      tail_retiring |= retire_valid_i[source] && tail_hit[source];
      if (retire_valid_i[source]) begin
        retired[retire_slot_i[source]] = 1'b1;
      end
      promoted |= successor[source] & {Slots{retire_valid_i[source]}};
    end
  end

  // The retiring tail has not linked the new slot yet, so the new slot becomes the head.
  assign new_is_head = !tail_found || tail_retiring;

  // LIST UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      head_q   <= '0;
      tail_q   <= '0;
    end else begin
      active_q <= active_q & ~retired;
      head_q   <= (head_q & ~retired) | promoted;
      tail_q   <= tail_q & ~retired;
      if (alloc_valid_i && tail_found) begin
        tail_q[tail_slot] <= 1'b0;
      end
      if (alloc_valid_i) begin
        active_q[alloc_slot_i] <= 1'b1;
        head_q[alloc_slot_i]   <= new_is_head;
        tail_q[alloc_slot_i]   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      id_q[alloc_slot_i]   <= alloc_id_i;
      prev_q[alloc_slot_i] <= tail_slot;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  one_tail_per_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> $onehot0(tail_match));

  alloc_slot_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i |-> !active_q[alloc_slot_i]);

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
