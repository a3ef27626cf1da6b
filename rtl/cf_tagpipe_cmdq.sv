// Data command queue between T3 and the data path, one entry per pass.
module cf_tagpipe_cmdq
  import cf_pkg::*;
#(
    parameter int unsigned Depth = 4,
    parameter int unsigned Reads = 2 * SuperLines,
    parameter type pass_t = logic,
    parameter type dcmd_t = logic,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic  room_o,  // registered
    input  logic  push_i,
    input  pass_t pass_i,

    output logic  dcmd_valid_o,
    input  logic  dcmd_ready_i,
    output dcmd_t                 dcmd_o,
    output logic  [CountWidth-1:0] count_o,  // registered
    output logic                   pop_o     // an entry leaves for the data path
);

  localparam int unsigned PointerWidth = $clog2(Depth);
  localparam int unsigned ReadWidth = $clog2(Reads);

  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [Reads-1:0] read_mask_t;

  pass_t [Depth-1:0] entries_q;
  pointer_t head_q;
  pointer_t tail_q;
  count_t count_q;
  logic room_q;
  read_mask_t taken_q;  // victim reads of the head entry already handed over

  // HEAD COMMAND
  // The victim reads of the head entry go first, lowest item first, then its own command.
  pass_t head;
  read_mask_t left;
  read_mask_t next_read;
  logic [ReadWidth-1:0] read_index;
  dcmd_t read_cmd;

  assign head = entries_q[head_q];
  assign left = head.reads & ~taken_q;
  assign next_read = left & (~left + 1'b1);

  always_comb begin
    read_index = '0;
    for (int unsigned read = 0; read < Reads; read++) begin
      if (next_read[read]) read_index |= ReadWidth'(read);
    end
    read_cmd       = '0;
    read_cmd.kind  = DcRead;
    read_cmd.set   = head.final_cmd.set;
    read_cmd.sink  = SinkWbuf;
    read_cmd.dirty = 1'b1;
    read_cmd.mask  = head.read[read_index].mask;
    read_cmd.slots = head.read[read_index].slots;
    read_cmd.size  = head.read[read_index].size;
    read_cmd.wbuf  = head.read[read_index].wbuf;
    read_cmd.laddr = head.read[read_index].laddr;
  end

  // HANDSHAKES
  // An empty queue hands a pass without victim reads straight to the data path, so an idle
  // read hit reaches the regions in its T3 cycle.
  logic   empty;
  logic   direct;
  logic   take;
  logic   pop;
  logic   store;
  count_t count;

  assign empty = count_q == '0;
  assign direct = empty && push_i && pass_i.reads == '0;
  assign dcmd_valid_o = !empty || direct;
  assign dcmd_o = empty ? pass_i.final_cmd : (left != '0 ? read_cmd : head.final_cmd);
  assign take = !empty && dcmd_ready_i;
  assign pop = take && (left == '0 || (left == next_read && !head.final_valid));
  assign store = push_i && !(direct && dcmd_ready_i);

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
      taken_q <= '0;
    end else begin
      count_q <= count;
      room_q  <= count < count_t'(Depth);
      if (store) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q  <= head_q + 1'b1;
        taken_q <= '0;
      end else if (take) begin
        taken_q <= taken_q | next_read;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store) begin
      entries_q[tail_q] <= pass_i;
    end
  end

  assign room_o  = room_q;
  assign count_o = count_q;
  assign pop_o   = pop;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Depth == 2 ** PointerWidth)
    else $fatal(1, "queue depth must be a power of two");
  end

  push_with_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> room_q);

  push_has_command_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i |-> pass_i.final_valid || pass_i.reads != '0);

  count_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(Depth));

  room_matches_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) room_q == (count_q < count_t'(Depth)));

  taken_within_head_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !empty |-> (taken_q & ~head.reads) == '0 && (left != '0 || head.final_valid));

  dcmd_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dcmd_valid_o && !dcmd_ready_i |=> dcmd_valid_o && $stable(
      dcmd_o
  ));
`endif

endmodule
