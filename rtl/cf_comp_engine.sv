// Compression engine that encodes one four-word group of a line per cycle.
module cf_comp_engine
  import cf_pkg::*;
#(
    parameter int unsigned TagWidth = 3
) (
    input logic clk_i,
    input logic rst_ni,

    output logic                 ready_o,
    input  logic                 start_i,
    input  line_t                line_i,
    input  logic  [TagWidth-1:0] tag_i,

    output logic                          done_o,
    output logic  [         TagWidth-1:0] done_tag_o,
    output logic  [MaxCompressedBits-1:0] stream_o,
    output size_t                         size_o
);

  localparam int unsigned Groups = LineWords / GroupWords;
  localparam int unsigned GroupWidth = $clog2(Groups);
  localparam int unsigned LastGroup = Groups - 1;
  localparam int unsigned DictWords = LastGroup * GroupWords;
  localparam int unsigned RefWidth = $clog2(LineWords);
  localparam int unsigned NibbleBits = 4;
  localparam int unsigned WordNibbles = WordBits / NibbleBits;
  localparam int unsigned WordNibbleWidth = $clog2(WordNibbles + 1);
  localparam int unsigned GroupBits = GroupWords * WordBits;
  localparam int unsigned GroupNibbles = GroupBits / NibbleBits;
  localparam int unsigned GroupNibbleWidth = $clog2(GroupNibbles + 1);
  localparam int unsigned LineNibbleWidth = $clog2(LineBits / NibbleBits + 1);
  localparam int unsigned GroupCodeBits = GroupWords * CodeBits;
  localparam int unsigned PayloadBits = MaxCompressedBits - CodeFieldBits;
  localparam int unsigned UpperBits = WordBits - 8;

  // Payload nibbles that still fit in one, two and three sub-blocks
  localparam int unsigned OneBlockNibbles = (SubBlockBits - CodeFieldBits) / NibbleBits;
  localparam int unsigned TwoBlockNibbles = (2 * SubBlockBits - CodeFieldBits) / NibbleBits;
  localparam int unsigned ThreeBlockNibbles = (3 * SubBlockBits - CodeFieldBits) / NibbleBits;

  typedef logic [WordBits-1:0] word_t;
  typedef logic [WordNibbleWidth-1:0] word_nibbles_t;

  function automatic logic [RefWidth-1:0] lowest_hit(logic [DictWords-1:0] hits);
    logic [RefWidth-1:0] index;
    index = '0;
    for (int j = DictWords - 1; j >= 0; j--) begin
      if (hits[j]) begin
        index = RefWidth'(j);
      end
    end
    return index;
  endfunction

  // GROUP SEQUENCING
  logic                   detect_valid_q;
  logic  [GroupWidth-1:0] detect_group_q;
  logic  [  TagWidth-1:0] detect_tag_q;
  line_t                  line_q;

  assign ready_o = !detect_valid_q || (detect_group_q == GroupWidth'(LastGroup));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detect_valid_q <= 1'b0;
      detect_group_q <= '0;
    end else if (start_i) begin
      detect_valid_q <= 1'b1;
      detect_group_q <= '0;
    end else if (detect_valid_q) begin
      detect_valid_q <= (detect_group_q != GroupWidth'(LastGroup));
      detect_group_q <= detect_group_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      line_q <= line_i;
      detect_tag_q <= tag_i;
    end
  end

  // WORD DETECTION
  logic [LineWords-1:0][WordBits-1:0] line_words;
  logic [GroupWords-1:0][WordBits-1:0] group_words;
  logic [DictWords-1:0] dict_allowed;
  word_code_e [GroupWords-1:0] detect_code;
  logic [GroupWords-1:0][WordBits-1:0] detect_payload;
  word_nibbles_t [GroupWords-1:0] detect_nibbles;

  assign line_words  = line_q;
  assign group_words = line_words[GroupWords*detect_group_q+:GroupWords];

  always_comb begin
    for (int unsigned j = 0; j < DictWords; j++) begin
      dict_allowed[j] = (GroupWidth'(j / GroupWords) < detect_group_q);
    end
  end

  for (genvar k = 0; k < GroupWords; k++) begin : g_detect
    word_t word;
    logic [DictWords-1:0] full_hit;
    logic [DictWords-1:0] upper_hit;
    logic is_zero;
    logic is_sext;

    assign word = group_words[k];
    assign is_zero = (word == '0);
    assign is_sext = (word[WordBits-1:8] == {UpperBits{word[7]}});

    always_comb begin
      for (int unsigned j = 0; j < DictWords; j++) begin
        full_hit[j]  = dict_allowed[j] && (word == line_words[j]);
        upper_hit[j] = dict_allowed[j] && (word[WordBits-1:8] == line_words[j][WordBits-1:8]);
      end
    end

    always_comb begin
      if (is_zero) begin
        detect_code[k] = CodeZero;
        detect_payload[k] = '0;
        detect_nibbles[k] = word_nibbles_t'(0);
      end else if (|full_hit) begin
        detect_code[k] = CodeDict;
        detect_payload[k] = WordBits'(lowest_hit(full_hit));
        detect_nibbles[k] = word_nibbles_t'(1);
      end else if (is_sext) begin
        detect_code[k] = CodeSext;
        detect_payload[k] = WordBits'(word[7:0]);
        detect_nibbles[k] = word_nibbles_t'(2);
      end else if (|upper_hit) begin
        detect_code[k] = CodeUpper;
        detect_payload[k] = WordBits'({word[7:0], lowest_hit(upper_hit)});
        detect_nibbles[k] = word_nibbles_t'(3);
      end else begin
        detect_code[k] = CodeLiteral;
        detect_payload[k] = word;
        detect_nibbles[k] = word_nibbles_t'(WordNibbles);
      end
    end
  end

  // GROUP PACKING
  logic                                               pack_valid_q;
  logic          [      GroupWidth-1:0]               pack_group_q;
  logic          [        TagWidth-1:0]               pack_tag_q;
  word_code_e    [      GroupWords-1:0]               pack_code_q;
  logic          [      GroupWords-1:0][WordBits-1:0] pack_payload_q;
  word_nibbles_t [      GroupWords-2:0]               pack_nibbles_q;  // the last word places no other
  (* keep *) word_nibbles_t [GroupWords-1:0]          size_nibbles_q;
  logic          [GroupNibbleWidth-1:0]               word_offset    [GroupWords];
  logic          [GroupNibbleWidth-1:0]               group_nibbles;
  logic          [       GroupBits-1:0]               group_field;
  logic          [ LineNibbleWidth-1:0]               base_q;
  logic          [ LineNibbleWidth-1:0]               group_base;
  logic          [ LineNibbleWidth-1:0]               line_nibbles;
  size_t                                              line_size;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_valid_q <= 1'b0;
    end else begin
      pack_valid_q <= detect_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (detect_valid_q) begin
      pack_group_q <= detect_group_q;
      pack_tag_q <= detect_tag_q;
      pack_code_q <= detect_code;
      pack_payload_q <= detect_payload;
      pack_nibbles_q <= detect_nibbles[GroupWords-2:0];
      size_nibbles_q <= detect_nibbles;
    end
  end

  assign word_offset[0] = '0;
  assign word_offset[1] = GroupNibbleWidth'(pack_nibbles_q[0]);
  assign word_offset[2] = word_offset[1] + GroupNibbleWidth'(pack_nibbles_q[1]);
  assign word_offset[3] = word_offset[2] + GroupNibbleWidth'(pack_nibbles_q[2]);

  // The size sums a copy of the nibble counts of its own. Sharing the registers that place
  // the payloads, or the codes that they are derived from, put the size behind fanouts of
  // 40 to 80 and missed the clock.
  assign group_nibbles = GroupNibbleWidth'(size_nibbles_q[0]) + GroupNibbleWidth'(size_nibbles_q[1])
      + GroupNibbleWidth'(size_nibbles_q[2]) + GroupNibbleWidth'(size_nibbles_q[3]);

  always_comb begin
    group_field = '0;
    for (int unsigned k = 0; k < GroupWords; k++) begin
      group_field |= GroupBits'(pack_payload_q[k]) << {word_offset[k], 2'b00};
    end
  end

  assign group_base   = (pack_group_q == '0) ? '0 : base_q;
  assign line_nibbles = group_base + LineNibbleWidth'(group_nibbles);

  // Every nonzero word carries a payload, so no payload means an all-zero line.
  always_comb begin
    if (line_nibbles == '0) begin
      line_size = size_t'(0);
    end else if (line_nibbles <= LineNibbleWidth'(OneBlockNibbles)) begin
      line_size = size_t'(1);
    end else if (line_nibbles <= LineNibbleWidth'(TwoBlockNibbles)) begin
      line_size = size_t'(2);
    end else if (line_nibbles <= LineNibbleWidth'(ThreeBlockNibbles)) begin
      line_size = size_t'(3);
    end else begin
      line_size = size_t'(RawSize);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_valid_q) begin
      base_q <= line_nibbles;
    end
  end

  // STREAM ASSEMBLY
  logic                          shift_valid_q;
  logic  [       GroupWidth-1:0] shift_group_q;
  logic  [         TagWidth-1:0] shift_tag_q;
  logic  [    GroupCodeBits-1:0] shift_codes_q;
  logic  [        GroupBits-1:0] shift_field_q;
  logic  [  LineNibbleWidth-1:0] shift_base_q;
  size_t                         shift_size_q;
  logic  [      PayloadBits-1:0] shifted_field;
  logic  [    CodeFieldBits-1:0] placed_codes;
  logic  [MaxCompressedBits-1:0] stream_q;
  logic  [MaxCompressedBits-1:0] stream_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_valid_q <= 1'b0;
    end else begin
      shift_valid_q <= pack_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_valid_q) begin
      shift_group_q <= pack_group_q;
      shift_tag_q   <= pack_tag_q;
      shift_codes_q <= pack_code_q;
      shift_field_q <= group_field;
      shift_base_q  <= group_base;
      shift_size_q  <= line_size;
    end
  end

  // A field starting past the last sub-block shifts out entirely, which only happens to a raw line.
  assign shifted_field = PayloadBits'(shift_field_q) << {shift_base_q, 2'b00};
  assign placed_codes  = CodeFieldBits'(shift_codes_q) << (GroupCodeBits * shift_group_q);

  always_comb begin
    if (shift_group_q == '0) begin
      stream_next = {shifted_field, placed_codes};
    end else begin
      stream_next = stream_q | {shifted_field, placed_codes};
    end
  end

  always_ff @(posedge clk_i) begin
    if (shift_valid_q) begin
      stream_q <= stream_next;
    end
  end

  assign done_o = shift_valid_q && (shift_group_q == GroupWidth'(LastGroup));
  assign done_tag_o = shift_tag_q;
  assign stream_o = stream_next;
  assign size_o = shift_size_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  start_when_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ready_o);

  groups_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      detect_valid_q && detect_group_q != GroupWidth'(LastGroup) |=> detect_valid_q);

  done_size_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !$isunknown(size_o));
`endif

endmodule
