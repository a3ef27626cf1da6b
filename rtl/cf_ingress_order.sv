// Per-ID response order over a pool of slots, one linked list per ID.
module cf_ingress_order #(
    parameter int unsigned Slots = 64,
    parameter int unsigned IdWidth = 8,
    localparam int unsigned SlotWidth = cf_pkg::index_width(Slots)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 alloc_valid_i,
    input logic [SlotWidth-1:0] alloc_slot_i,
    input logic [  IdWidth-1:0] alloc_id_i,

    input logic                 retire_valid_i,
    input logic [SlotWidth-1:0] retire_slot_i,

    output logic [Slots-1:0] head_o  // oldest outstanding slot of its ID
);

  logic [    Slots-1:0] active_q;
  logic [    Slots-1:0] head_q;
  logic [    Slots-1:0] tail_q;  // youngest outstanding slot of its ID
  logic [  IdWidth-1:0] id_q                                           [Slots];
  logic [SlotWidth-1:0] next_q                                         [Slots];

  logic [    Slots-1:0] tail_match;
  logic                 tail_found;
  logic [SlotWidth-1:0] tail_slot;
  logic                 tail_retiring;
  logic                 new_is_head;
  logic                 successor_valid;
  logic [SlotWidth-1:0] successor;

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

  // The retiring tail has not linked the new slot yet, so the new slot becomes the head.
  assign tail_retiring = retire_valid_i && tail_match[retire_slot_i];
  assign new_is_head = !tail_found || tail_retiring;

  assign successor_valid = retire_valid_i && !tail_q[retire_slot_i];
  assign successor = next_q[retire_slot_i];

  // LIST UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      head_q   <= '0;
      tail_q   <= '0;
    end else begin
      if (retire_valid_i) begin
        active_q[retire_slot_i] <= 1'b0;
        head_q[retire_slot_i]   <= 1'b0;
        tail_q[retire_slot_i]   <= 1'b0;
      end
      if (successor_valid) begin
        head_q[successor] <= 1'b1;
      end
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
      id_q[alloc_slot_i] <= alloc_id_i;
    end
    if (alloc_valid_i && tail_found) begin
      next_q[tail_slot] <= alloc_slot_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  one_tail_per_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> $onehot0(tail_match));

  alloc_slot_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i |-> !active_q[alloc_slot_i]);

  retire_only_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_valid_i |-> active_q[retire_slot_i] && head_q[retire_slot_i]);

  head_is_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (head_q & ~active_q) == '0);
`endif

endmodule
