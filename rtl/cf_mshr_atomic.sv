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

  // A Store, Load or Swap location lies in one aligned 8-byte word. Its old value and operand
  // are registered as 64-bit numbers whose most significant byte is byte 7, with zeros below
  // a shorter location, so the sum wraps at the size and the comparisons need no size. A
  // Compare needs no numbers: the bytes are compared in place and the swap value is taken
  // from the other half of the window in the second stage.
  localparam int unsigned WordBytes = 8;
  localparam int unsigned HalfBytes = LineBytes / 2;
  localparam int unsigned Lengths = 5;  // 1, 2, 4, 8 and 16 bytes

  typedef logic [WordBytes-1:0][7:0] word_t;
  typedef logic [LineBytes-1:0][7:0] line_bytes_t;
  typedef logic [HalfBytes-1:0][7:0] half_t;
  typedef logic [WordBytes*8-1:0] number_t;
  typedef logic [2:0] byte_index_t;

  // STAGE 1: LANES
  logic                                 compare;
  logic        [                   2:0] length_log;
  logic        [           Lengths-1:0] length;  // one-hot
  logic        [LineOffsetWidth-1:0]    length_mask;  // offset bits inside the location
  byte_index_t                          word_offset;
  line_bytes_t                          line_bytes;
  line_bytes_t                          data_bytes;
  word_t                                line_word;
  word_t                                data_word;
  word_t                                line_down;
  word_t                                data_down;
  number_t                              old_number_in;
  number_t                              operand_number_in;
  logic        [         LineBytes-1:0] location;
  logic        [         LineBytes-1:0] equal;
  byte_index_t [         WordBytes-1:0] place;  // byte of the result that goes to each word byte
  half_t                                data_half;

  assign compare = in_atomic_i.kind == AtomicCompare;

  always_comb begin
    if (compare) begin
      length_log = in_atomic_i.size == '0 ? 3'd0 : in_atomic_i.size - 3'd1;
    end else begin
      length_log = in_atomic_i.size > 3'd3 ? 3'd3 : in_atomic_i.size;
    end
  end

  assign length = Lengths'(1) << length_log;
  assign length_mask = LineOffsetWidth'({length[4], length[4:3] != '0, length[4:2] != '0,
                                         length[4:1] != '0});
  assign word_offset = in_atomic_i.offset[2:0];

  assign line_bytes = in_line_i;
  assign data_bytes = in_data_i;
  assign line_word = line_bytes[in_atomic_i.offset[5:3]*WordBytes+:WordBytes];
  assign data_word = data_bytes[in_atomic_i.offset[5:3]*WordBytes+:WordBytes];

  // The location moves down to byte 0 of the word, bytes past it become zero, and the
  // number is formed in its byte order.
  always_comb begin
    byte_index_t source;
    for (int unsigned index = 0; index < WordBytes; index++) begin
      source = byte_index_t'(index) + word_offset;
      line_down[index] = line_word[source];
      data_down[index] = data_word[source];
      if (index >= 2 && length[1:0] != '0 || index >= 4 && length[2] || index == 1 && length[0]) begin
        line_down[index] = '0;
        data_down[index] = '0;
      end
    end
  end

  always_comb begin
    old_number_in = '0;
    operand_number_in = '0;
    for (int unsigned index = 0; index < WordBytes; index++) begin
      if (in_atomic_i.big_endian) begin
        old_number_in[index*8+:8]     = line_down[WordBytes-1-index];
        operand_number_in[index*8+:8] = data_down[WordBytes-1-index];
      end else if (length[0]) begin
        if (index == 7) begin
          old_number_in[index*8+:8]     = line_down[0];
          operand_number_in[index*8+:8] = data_down[0];
        end
      end else if (length[1]) begin
        if (index >= 6) begin
          old_number_in[index*8+:8]     = line_down[index-6];
          operand_number_in[index*8+:8] = data_down[index-6];
        end
      end else if (length[2]) begin
        if (index >= 4) begin
          old_number_in[index*8+:8]     = line_down[index-4];
          operand_number_in[index*8+:8] = data_down[index-4];
        end
      end else begin
        old_number_in[index*8+:8]     = line_down[index];
        operand_number_in[index*8+:8] = data_down[index];
      end
    end
  end

  // Word byte q holds location byte q - offset, which is number byte 7 - i under big endian
  // and 8 - L + i under little endian.
  always_comb begin
    byte_index_t location_byte;
    byte_index_t shift;
    shift = length[0] ? 3'd7 : length[1] ? 3'd6 : length[2] ? 3'd4 : 3'd0;
    for (int unsigned index = 0; index < WordBytes; index++) begin
      location_byte = byte_index_t'(index) - word_offset;
      place[index] = in_atomic_i.big_endian ? 3'd7 - location_byte : location_byte + shift;
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < LineBytes; index++) begin
      location[index] = ((LineOffsetWidth'(index) ^ in_atomic_i.offset) & ~length_mask) == '0;
      equal[index] = line_bytes[index] == data_bytes[index];
    end
  end

  assign data_half = data_bytes[in_atomic_i.offset[5]*HalfBytes+:HalfBytes];

  logic                                 stage_valid_q;
  line_t                                stage_line_q;
  logic        [         LineBytes-1:0] stage_location_q;
  logic        [         LineBytes-1:0] stage_equal_q;
  number_t                              stage_old_q;
  number_t                              stage_operand_q;
  half_t                                stage_half_q;
  byte_index_t [         WordBytes-1:0] stage_place_q;
  logic        [           Lengths-1:0] stage_length_q;
  atomic_kind_e                         stage_kind_q;
  atomic_op_e                           stage_op_q;
  ctx_t                                 stage_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      stage_line_q     <= in_line_i;
      stage_location_q <= location;
      stage_equal_q    <= equal;
      stage_old_q      <= old_number_in;
      stage_operand_q  <= operand_number_in;
      stage_half_q     <= data_half;
      stage_place_q    <= place;
      stage_length_q   <= length;
      stage_kind_q     <= in_atomic_i.kind;
      stage_op_q       <= in_atomic_i.op;
      stage_ctx_q      <= in_ctx_i;
    end
  end

  // STAGE 2: ARITHMETIC AND MERGE
  // The adder and the comparators are written as log-depth trees, because a plain + and <
  // are mapped as ripple chains that take the whole cycle.
  localparam int unsigned NumberBits = WordBytes * 8;
  localparam int unsigned LowBits = NumberBits - 1;

  function automatic number_t prefix_sum(number_t a, number_t b);
    number_t generate_bits;
    number_t propagate_bits;
    number_t next_generate;
    number_t next_propagate;
    generate_bits  = a & b;
    propagate_bits = a ^ b;
    for (int unsigned span = 1; span < NumberBits; span *= 2) begin
      next_generate  = generate_bits;
      next_propagate = propagate_bits;
      for (int unsigned bit_index = span; bit_index < NumberBits; bit_index++) begin
        next_generate[bit_index] = generate_bits[bit_index] ||
            propagate_bits[bit_index] && generate_bits[bit_index-span];
        next_propagate[bit_index] = propagate_bits[bit_index] && propagate_bits[bit_index-span];
      end
      generate_bits  = next_generate;
      propagate_bits = next_propagate;
    end
    return a ^ b ^ {generate_bits[NumberBits-2:0], 1'b0};
  endfunction

  // Less of the bits below the sign, merged in pairs from the top.
  function automatic logic low_less(logic [LowBits-1:0] a, logic [LowBits-1:0] b);
    logic [LowBits-1:0] less;
    logic [LowBits-1:0] equal_bits;
    less       = ~a & b;
    equal_bits = ~(a ^ b);
    for (int unsigned width = LowBits; width > 1; width = (width + 1) / 2) begin
      for (int unsigned pair = 0; pair < width / 2; pair++) begin
        less[pair]       = less[2*pair+1] || equal_bits[2*pair+1] && less[2*pair];
        equal_bits[pair] = equal_bits[2*pair+1] && equal_bits[2*pair];
      end
      if (width % 2 == 1) begin
        less[width/2]       = less[width-1];
        equal_bits[width/2] = equal_bits[width-1];
      end
    end
    return less[0];
  endfunction

  number_t              old_number;
  number_t              operand_number;
  number_t              sum;
  logic                 lower_less;
  logic                 sign_equal;
  logic                 signed_less;
  logic                 unsigned_less;
  number_t              result;
  word_t                result_bytes;
  word_t                placed;
  line_bytes_t          swapped;
  logic                 match;
  logic                 written;
  line_bytes_t          line_in;
  line_bytes_t          merged;

  assign old_number = stage_old_q;
  assign operand_number = stage_operand_q;

  assign sum = prefix_sum(old_number, operand_number);
  assign lower_less = low_less(old_number[LowBits-1:0], operand_number[LowBits-1:0]);
  assign sign_equal = old_number[LowBits] == operand_number[LowBits];
  assign signed_less = old_number[LowBits] && !operand_number[LowBits] || sign_equal && lower_less;
  assign unsigned_less = !old_number[LowBits] && operand_number[LowBits] ||
      sign_equal && lower_less;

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

  assign result_bytes = result;

  always_comb begin
    for (int unsigned index = 0; index < WordBytes; index++) begin
      placed[index] = result_bytes[stage_place_q[index]];
    end
  end

  // The swap value of location byte p is byte p XOR L, in the same half of the line.
  always_comb begin
    for (int unsigned index = 0; index < LineBytes; index++) begin
      swapped[index] = '0;
      for (int unsigned length_index = 0; length_index < Lengths; length_index++) begin
        if (stage_length_q[length_index]) begin
          swapped[index] = stage_half_q[(index^(1<<length_index))%HalfBytes];
        end
      end
    end
  end

  assign match = (stage_equal_q | ~stage_location_q) == '1;
  assign written = stage_kind_q != AtomicCompare || match;
  assign line_in = stage_line_q;

  always_comb begin
    merged = line_in;
    for (int unsigned index = 0; index < LineBytes; index++) begin
      if (stage_location_q[index] && written) begin
        merged[index] = stage_kind_q == AtomicCompare ? swapped[index] : placed[index%WordBytes];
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
