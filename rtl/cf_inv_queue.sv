// Request queue that takes several requests in one cycle.
module cf_inv_queue #(
    parameter int unsigned Depth = 17,
    parameter int unsigned Lanes = 5,
    parameter type data_t = logic [7:0]
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  [Lanes-1:0] push_i,
    input data_t [Lanes-1:0] data_i,

    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o
);

  localparam int unsigned PointerWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + Lanes + 1);

  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [PointerWidth:0] wide_pointer_t;
  typedef logic [CountWidth-1:0] count_t;

  function automatic pointer_t advance(pointer_t pointer, count_t step);
    wide_pointer_t sum;
    sum = wide_pointer_t'(pointer) + wide_pointer_t'(step);
    if (sum >= wide_pointer_t'(Depth)) sum = sum - wide_pointer_t'(Depth);
    return pointer_t'(sum);
  endfunction

  data_t [Depth-1:0] entries_q;
  logic [Lanes-1:0] push_q;
  data_t [Lanes-1:0] data_q;
  pointer_t head_q;
  pointer_t tail_q;
  count_t count_q;
  count_t [Lanes-1:0] offset;
  count_t pushes;
  logic pop;

  // REQUEST STAGE
  // Requests are registered before the entry write, so that the check stage that makes
  // them ends on a flop. The depth covers the cycle they spend here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= '0;
    end else begin
      push_q <= push_i;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= data_i;
  end

  // Each lane writes behind the requests of the lanes below it.
  always_comb begin
    pushes = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      offset[lane] = pushes;
      pushes = pushes + count_t'(push_q[lane]);
    end
  end

  assign out_valid_o = count_q != '0;
  assign out_data_o = entries_q[head_q];
  assign pop = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= pop ? advance(head_q, count_t'(1)) : head_q;
      tail_q  <= advance(tail_q, pushes);
      count_q <= count_q + pushes - count_t'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (push_q[lane]) begin
        entries_q[advance(tail_q, offset[lane])] <= data_q[lane];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  never_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q + pushes <= count_t'(Depth) + count_t'(pop));

  count_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(Depth));

  output_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
