// Per-ID response order of the ingress slot pool against a shadow age order.
module cf_formal_order #(
    parameter int unsigned Slots = 4,
    parameter int unsigned IdWidth = 1,
    parameter int unsigned Retires = 3,
    localparam int unsigned SlotWidth = cf_pkg::index_width(Slots)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                 alloc_valid_i,
    input logic [SlotWidth-1:0] alloc_slot_i,
    input logic [  IdWidth-1:0] alloc_id_i,

    input logic [Retires-1:0]                retire_valid_i,
    input logic [Retires-1:0][SlotWidth-1:0] retire_slot_i
);

  logic [Slots-1:0] head;

  cf_ingress_order #(
      .Slots  (Slots),
      .IdWidth(IdWidth),
      .Retires(Retires)
  ) u_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_slot_i  (alloc_slot_i),
      .alloc_id_i    (alloc_id_i),
      .retire_valid_i(retire_valid_i),
      .retire_slot_i (retire_slot_i),
      .head_o        (head)
  );

  // SHADOW ORDER
  // older_q[a][b] is set while slots a and b are both outstanding and a was allocated first.
  logic [Slots-1:0] active_q;
  logic [Slots-1:0][IdWidth-1:0] id_q;
  logic [Slots-1:0][Slots-1:0] older_q;
  logic [Slots-1:0] retired;

  always_comb begin
    retired = '0;
    for (int unsigned source = 0; source < Retires; source++) begin
      if (retire_valid_i[source]) retired[retire_slot_i[source]] = 1'b1;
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
      if (alloc_valid_i) begin
        active_q[alloc_slot_i] <= 1'b1;
        id_q[alloc_slot_i] <= alloc_id_i;
        for (int unsigned slot = 0; slot < Slots; slot++) begin
          older_q[slot][alloc_slot_i] <= active_q[slot] && !retired[slot];
          older_q[alloc_slot_i][slot] <= 1'b0;
        end
      end
    end
  end

  // The head of an ID is its outstanding slot with no older outstanding slot of that ID.
  logic [Slots-1:0] expected_head;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      expected_head[slot] = active_q[slot];
      for (int unsigned other = 0; other < Slots; other++) begin
        if (active_q[other] && id_q[other] == id_q[slot] && older_q[other][slot]) begin
          expected_head[slot] = 1'b0;
        end
      end
    end
  end

  // SLOT POOL RULES
  // The buffers allocate only an idle slot, retire at most one slot a cycle and retire
  // only the head of its ID, as their response pickers look at head_o alone.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
    assume ((retire_valid_i & (retire_valid_i - 1'b1)) == '0);
    if (alloc_valid_i) assume (!active_q[alloc_slot_i]);
    for (int unsigned source = 0; source < Retires; source++) begin
      if (retire_valid_i[source])
        assume (active_q[retire_slot_i[source]] && head[retire_slot_i[source]]);
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      head_is_oldest_a : assert (head == expected_head);
    end
  end

endmodule
