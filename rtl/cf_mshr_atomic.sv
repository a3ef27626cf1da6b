// Arithmetic of one atomic on a line, pipelined.
module cf_mshr_atomic
  import cf_pkg::*;
#(
    parameter type ctx_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    in_valid_i,
    input atomic_t in_atomic_i,
    input line_t   in_line_i,  // line as the earlier targets left it
    input line_t   in_data_i,  // write slot data, operands in their lanes
    input ctx_t    in_ctx_i,

    output logic  out_valid_o,  // a fixed number of cycles after in_valid_i
    output line_t out_line_o,  // line with the result written
    output logic  out_written_o,  // location written: every type but a compare that differs
    output ctx_t  out_ctx_o
);

  // Every location lies in one aligned 16-byte chunk of the line, because it is at most 16
  // bytes long and aligned to its length. Both stages work on that chunk through one rotation
  // amount. Going down by it, the location of a Store, Load or Swap lands in bytes 0 to 7 as a
  // number whose most significant byte is byte 7, and a Compare location lands in bytes 0 up.
  // The result goes back up by the same amount.
  localparam int unsigned ChunkBytes = 16;
  localparam int unsigned WordBytes = 8;

  typedef logic [ChunkBytes-1:0][7:0] chunk_t;
  typedef logic [LineBytes-1:0][7:0] line_bytes_t;
  typedef logic [3:0] rot_t;

  function automatic chunk_t rotate_down(chunk_t value, rot_t amount);
    chunk_t moved;
    rot_t   source;
    for (int unsigned byte_index = 0; byte_index < ChunkBytes; byte_index++) begin
      source = rot_t'(byte_index) + amount;
      moved[byte_index] = value[source];
    end
    return moved;
  endfunction

  function automatic chunk_t rotate_up(chunk_t value, rot_t amount);
    chunk_t moved;
    rot_t   source;
    for (int unsigned byte_index = 0; byte_index < ChunkBytes; byte_index++) begin
      source = rot_t'(byte_index) - amount;
      moved[byte_index] = value[source];
    end
    return moved;
  endfunction

  function automatic chunk_t reverse(chunk_t value);
    chunk_t reversed;
    for (int unsigned byte_index = 0; byte_index < ChunkBytes; byte_index++) begin
      reversed[byte_index] = value[ChunkBytes-1-byte_index];
    end
    return reversed;
  endfunction

  // STAGE 1: LANES
  logic                             compare;
  logic        [               2:0] length_log;  // location of 1 to 16 bytes
  logic        [               4:0] length;
  logic        [LineOffsetWidth-1:0] swap_offset;
  rot_t                             rot;
  line_bytes_t                      line_bytes;
  line_bytes_t                      data_bytes;
  chunk_t                           line_chunk;
  chunk_t                           data_chunk;
  chunk_t                           swap_chunk;
  chunk_t                           line_down;
  chunk_t                           data_down;
  chunk_t                           line_number;
  chunk_t                           data_number;
  chunk_t                           old_value;
  chunk_t                           operand_value;
  chunk_t                           swap_value;
  logic        [     LineBytes-1:0] location;

  assign compare = in_atomic_i.kind == AtomicCompare;

  always_comb begin
    if (compare) begin
      length_log = in_atomic_i.size == '0 ? 3'd0 : in_atomic_i.size - 3'd1;
    end else begin
      length_log = in_atomic_i.size > 3'd3 ? 3'd3 : in_atomic_i.size;
    end
  end

  assign length = 5'd1 << length_log;

  // The swap value fills the other half of the outbound window.
  assign swap_offset = in_atomic_i.offset ^ LineOffsetWidth'(length);

  always_comb begin
    if (compare) begin
      rot = in_atomic_i.offset[3:0];
    end else if (in_atomic_i.big_endian) begin
      rot = in_atomic_i.offset[3:0] + rot_t'(8);
    end else begin
      rot = in_atomic_i.offset[3:0] + rot_t'(length) + rot_t'(8);
    end
  end

  assign line_bytes = in_line_i;
  assign data_bytes = in_data_i;
  assign line_chunk = line_bytes[in_atomic_i.offset[5:4]*ChunkBytes+:ChunkBytes];
  assign data_chunk = data_bytes[in_atomic_i.offset[5:4]*ChunkBytes+:ChunkBytes];
  assign swap_chunk = data_bytes[swap_offset[5:4]*ChunkBytes+:ChunkBytes];

  assign line_down = rotate_down(line_chunk, rot);
  assign data_down = rotate_down(data_chunk, rot);
  assign line_number = in_atomic_i.big_endian ? reverse(line_down) : line_down;
  assign data_number = in_atomic_i.big_endian ? reverse(data_down) : data_down;
  assign swap_value = rotate_down(swap_chunk, swap_offset[3:0]);

  // Bytes outside the location are zero, so the numbers are left-aligned in 64 bits.
  always_comb begin
    old_value = '0;
    operand_value = '0;
    for (int unsigned byte_index = 0; byte_index < ChunkBytes; byte_index++) begin
      if (compare) begin
        if (byte_index < 32'(length)) begin
          old_value[byte_index]     = line_down[byte_index];
          operand_value[byte_index] = data_down[byte_index];
        end
      end else if (byte_index < WordBytes && byte_index >= WordBytes - 32'(length)) begin
        old_value[byte_index]     = line_number[byte_index];
        operand_value[byte_index] = data_number[byte_index];
      end
    end
  end

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      location[byte_index] = ((LineOffsetWidth'(byte_index) ^ in_atomic_i.offset) &
                              ~LineOffsetWidth'(length - 5'd1)) == '0;
    end
  end

  logic                 stage_valid_q;
  line_t                stage_line_q;
  logic [LineBytes-1:0] stage_location_q;
  chunk_t               stage_old_q;
  chunk_t               stage_operand_q;
  chunk_t               stage_swap_q;
  rot_t                 stage_rot_q;
  atomic_kind_e         stage_kind_q;
  atomic_op_e           stage_op_q;
  logic                 stage_big_endian_q;
  ctx_t                 stage_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      stage_line_q       <= in_line_i;
      stage_location_q   <= location;
      stage_old_q        <= old_value;
      stage_operand_q    <= operand_value;
      stage_swap_q       <= swap_value;
      stage_rot_q        <= rot;
      stage_kind_q       <= in_atomic_i.kind;
      stage_op_q         <= in_atomic_i.op;
      stage_big_endian_q <= in_atomic_i.big_endian;
      stage_ctx_q        <= in_ctx_i;
    end
  end

  // STAGE 2: ARITHMETIC AND MERGE
  logic   [WordBytes*8-1:0] old_number;
  logic   [WordBytes*8-1:0] operand_number;
  logic   [WordBytes*8-1:0] sum;
  logic                     signed_less;
  logic                     unsigned_less;
  logic   [WordBytes*8-1:0] result;
  logic                     match;
  logic                     written;
  chunk_t                   result_chunk;
  chunk_t                   placed;
  line_bytes_t              merged;

  assign old_number = stage_old_q[WordBytes-1:0];
  assign operand_number = stage_operand_q[WordBytes-1:0];

  assign sum = old_number + operand_number;
  assign signed_less = $signed(old_number) < $signed(operand_number);
  assign unsigned_less = old_number < operand_number;

  always_comb begin
    case (stage_op_q)
      AtomicAdd:  result = sum;
      AtomicClr:  result = old_number & ~operand_number;
      AtomicEor:  result = old_number ^ operand_number;
      AtomicSet:  result = old_number | operand_number;
      AtomicSmax: result = signed_less ? operand_number : old_number;
      AtomicSmin: result = signed_less ? old_number : operand_number;
      AtomicUmax: result = unsigned_less ? operand_number : old_number;
      default:    result = unsigned_less ? old_number : operand_number;
    endcase
    if (stage_kind_q == AtomicSwap) begin
      result = operand_number;
    end
  end

  assign match = stage_old_q == stage_operand_q;
  assign written = stage_kind_q != AtomicCompare || match;

  always_comb begin
    if (stage_kind_q == AtomicCompare) begin
      result_chunk = stage_swap_q;
    end else if (stage_big_endian_q) begin
      result_chunk = reverse({{(ChunkBytes - WordBytes) * 8{1'b0}}, result});
    end else begin
      result_chunk = {{(ChunkBytes - WordBytes) * 8{1'b0}}, result};
    end
  end

  assign placed = rotate_up(result_chunk, stage_rot_q);

  always_comb begin
    merged = stage_line_q;
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      if (stage_location_q[byte_index] && written) begin
        merged[byte_index] = placed[byte_index%ChunkBytes];
      end
    end
  end

  logic  valid_q;
  line_t line_q;
  logic  written_q;
  ctx_t  ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= stage_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      line_q    <= merged;
      written_q <= written;
      ctx_q     <= stage_ctx_q;
    end
  end

  assign out_valid_o = valid_q;
  assign out_line_o = line_q;
  assign out_written_o = written_q;
  assign out_ctx_o = ctx_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == $past(in_valid_i, 2));

  line_t outside;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      outside[byte_index*8+:8] = {8{!stage_location_q[byte_index]}};
    end
  end

  only_location_changes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_q |-> ((merged ^ stage_line_q) & outside) == '0);
`endif

endmodule
