// Flop-based FIFO with valid/ready on both sides.
module cf_fifo #(
    parameter int unsigned Depth = 4,
    parameter type data_t = logic [7:0],
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  data_t                  in_data_i,
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output data_t                  out_data_o,
    output logic  [CountWidth-1:0] count_o
);

  localparam int unsigned PointerWidth = Depth > 1 ? $clog2(Depth) : 1;
  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(Depth - 1);

  data_t                    entries_q       [Depth];
  logic  [PointerWidth-1:0] write_pointer_q;
  logic  [PointerWidth-1:0] read_pointer_q;
  logic  [  CountWidth-1:0] count_q;
  logic                     push;
  logic                     pop;

  // Ready does not look at out_ready_i, so a full FIFO takes no push in the cycle it pops.
  assign in_ready_o  = count_q != CountWidth'(Depth);
  assign out_valid_o = count_q != '0;
  assign out_data_o  = entries_q[read_pointer_q];
  assign count_o     = count_q;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // POINTERS AND COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= write_pointer_q == LastEntry ? '0 : write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= read_pointer_q == LastEntry ? '0 : read_pointer_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      entries_q[write_pointer_q] <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q < CountWidth'(Depth));

  no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0);

  // The count can pass Depth only when Depth is not one less than a power of two.
  if (Depth != 2 ** CountWidth - 1) begin : gen_count_check
    count_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth));
  end

  output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));
`endif

endmodule
