// Per-ID response order of an ingress slot pool against a shadow age order, in simulation.
module cf_sva_order #(
    parameter int unsigned Slots = 64,
    parameter int unsigned IdWidth = 8,
    parameter int unsigned Retires = 1,
    parameter int unsigned Allocs = 1,  // with two, alloc 1 is the older of a pair
    localparam int unsigned SlotWidth = cf_pkg::index_width(Slots)
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic [   Allocs-1:0]                alloc_valid_i,
    input logic [   Allocs-1:0][SlotWidth-1:0] alloc_slot_i,
    input logic [   Allocs-1:0][  IdWidth-1:0] alloc_id_i,
    input logic [  Retires-1:0]                retire_valid_i,
    input logic [  Retires-1:0][SlotWidth-1:0] retire_slot_i,
    input logic [    Slots-1:0]                head_i
);

  // older_q[a][b] is set while slots a and b are both outstanding and a came first.
  logic [Slots-1:0] active_q;
  logic [Slots-1:0][IdWidth-1:0] id_q;
  logic [Slots-1:0][Slots-1:0] older_q;
  logic [Slots-1:0] retired;
  logic [Slots-1:0] expected_head;

  always_comb begin
    retired = '0;
    for (int unsigned source = 0; source < Retires; source++) begin
      if (retire_valid_i[source]) retired[retire_slot_i[source]] = 1'b1;
    end
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      expected_head[slot] = active_q[slot];
      for (int unsigned other = 0; other < Slots; other++) begin
        if (active_q[other] && id_q[other] == id_q[slot] && older_q[other][slot]) begin
          expected_head[slot] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      id_q     <= '0;
      older_q  <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (retired[slot]) begin
          active_q[slot] <= 1'b0;
          older_q[slot]  <= '0;
        end
        for (int unsigned other = 0; other < Slots; other++) begin
          if (retired[other]) older_q[slot][other] <= 1'b0;
        end
      end
      for (int unsigned alloc = 0; alloc < Allocs; alloc++) begin
        if (alloc_valid_i[alloc]) begin
          active_q[alloc_slot_i[alloc]] <= 1'b1;
          id_q[alloc_slot_i[alloc]] <= alloc_id_i[alloc];
          for (int unsigned slot = 0; slot < Slots; slot++) begin
            older_q[slot][alloc_slot_i[alloc]] <= active_q[slot] && !retired[slot];
            older_q[alloc_slot_i[alloc]][slot] <= 1'b0;
          end
        end
      end

      // Of two slots allocated together, alloc 1 is the older.
      if (Allocs > 1 && alloc_valid_i[0] && alloc_valid_i[Allocs-1]) begin
        older_q[alloc_slot_i[Allocs-1]][alloc_slot_i[0]] <= 1'b1;
      end
    end
  end

  head_is_oldest_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_i == expected_head);

endmodule
