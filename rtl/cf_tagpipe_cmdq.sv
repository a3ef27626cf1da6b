// Data command queue between T3 and the data path.
module cf_tagpipe_cmdq #(
    parameter int unsigned Depth = 4,
    parameter type dcmd_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    output logic  room_o,  // registered
    input  logic  push_i,
    input  dcmd_t cmd_i,

    output logic  dcmd_valid_o,
    input  logic  dcmd_ready_i,
    output dcmd_t dcmd_o,
    output logic  empty_o
);

  localparam int unsigned PointerWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [CountWidth-1:0] count_t;

  dcmd_t [Depth-1:0] entries_q;
  pointer_t head_q;
  pointer_t tail_q;
  count_t count_q;
  logic room_q;
  logic empty;
  logic pop;
  logic store;
  count_t count;

  // An empty queue hands a command straight to the data path, so an idle read hit
  // reaches the regions in its T3 cycle.
  assign empty = count_q == '0;
  assign dcmd_valid_o = !empty || push_i;
  assign dcmd_o = empty ? cmd_i : entries_q[head_q];
  assign pop = !empty && dcmd_ready_i;
  assign store = push_i && !(empty && dcmd_ready_i);

  always_comb begin
    count = count_q;
    if (store && !pop) begin
      count = count_q + 1'b1;
    end else if (!store && pop) begin
      count = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      room_q  <= 1'b1;
    end else begin
      count_q <= count;
      room_q  <= count < count_t'(Depth);
      if (store) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store) begin
      entries_q[tail_q] <= cmd_i;
    end
  end

  assign room_o  = room_q;
  assign empty_o = empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Depth == 2 ** PointerWidth)
    else $fatal(1, "queue depth must be a power of two");
  end

  push_with_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> room_q);

  count_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(Depth));

  room_matches_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) room_q == (count_q < count_t'(Depth)));

  dcmd_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dcmd_valid_o && !dcmd_ready_i |=> dcmd_valid_o && $stable(
      dcmd_o
  ));
`endif

endmodule
