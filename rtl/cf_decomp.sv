// Line decompressor, one line per cycle.
module cf_decomp
  import cf_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // The format has no configurable field and leaves Cfg unused.
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    // verilator lint_on UNUSEDPARAM
    parameter type ctx_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                          in_valid_i,
    output logic                          in_ready_o,
    input  logic  [MaxCompressedBits-1:0] in_stream_i,
    input  size_t                         in_size_i,
    input  ctx_t                          in_ctx_i,

    output logic  out_valid_o,       // words 0 to 7
    output beat_t out_data_o,
    output logic  out_malformed_o,
    output ctx_t  out_ctx_o,
    output logic  line_valid_o,      // words 8 to 15, with the whole line
    output line_t line_o,
    output logic  line_malformed_o,
    output ctx_t  line_ctx_o
);

  localparam int unsigned HalfWords = LineWords / 2;
  localparam int unsigned RefWidth = $clog2(LineWords);
  localparam int unsigned RefWords = LineWords - GroupWords;
  localparam int unsigned NibbleBits = 4;
  localparam int unsigned WordNibbles = WordBits / NibbleBits;
  localparam int unsigned OffsetWidth = $clog2(LineBits / NibbleBits + 1);
  localparam int unsigned PayloadBits = MaxCompressedBits - CodeFieldBits;
  localparam int unsigned StreamBlocks = MaxCompressedBits / SubBlockBits;
  localparam int unsigned PrefixLevels = $clog2(LineWords);

  // Payload nibbles that fit in one, two and three sub-blocks
  localparam int unsigned OneBlockNibbles = (SubBlockBits - CodeFieldBits) / NibbleBits;
  localparam int unsigned TwoBlockNibbles = (2 * SubBlockBits - CodeFieldBits) / NibbleBits;
  localparam int unsigned ThreeBlockNibbles = (3 * SubBlockBits - CodeFieldBits) / NibbleBits;

  typedef logic [WordBits-1:0] word_t;
  typedef logic [OffsetWidth-1:0] offset_t;

  function automatic offset_t payload_nibbles(logic [CodeBits-1:0] code);
    case (code)
      CodeDict: return offset_t'(1);
      CodeSext: return offset_t'(2);
      CodeUpper: return offset_t'(3);
      CodeLiteral: return offset_t'(WordNibbles);
      default: return offset_t'(0);
    endcase
  endfunction

  // A reference outside the earlier groups reads as zero to keep a malformed line deterministic.
  function automatic word_t earlier_word(logic [RefWords-1:0][WordBits-1:0] words,
                                         logic [RefWidth-1:0] index, int unsigned count);
    word_t word;
    word = '0;
    for (int unsigned j = 0; j < RefWords; j++) begin
      if (j < count && index == RefWidth'(j)) begin
        word = words[j];
      end
    end
    return word;
  endfunction

  function automatic word_t decode_word(logic [CodeBits-1:0] code, word_t payload, word_t earlier);
    case (code)
      CodeDict: return earlier;
      CodeSext: return {{(WordBits - 8) {payload[7]}}, payload[7:0]};
      CodeUpper: return {earlier[WordBits-1:8], payload[11:4]};
      CodeLiteral: return payload;
      default: return '0;
    endcase
  endfunction

  function automatic logic is_reference(logic [CodeBits-1:0] code);
    return (code == CodeDict) || (code == CodeUpper);
  endfunction

  // INPUT REGISTER
  logic                          first_valid_q;
  logic  [MaxCompressedBits-1:0] first_stream_q;
  size_t                         first_size_q;
  ctx_t                          first_ctx_q;
  logic                          enable_q;
  logic                          in_fire;

  assign in_ready_o = enable_q;
  assign in_fire = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      first_valid_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
      first_valid_q <= in_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      first_stream_q <= in_stream_i;
      first_size_q <= in_size_i;
      first_ctx_q <= in_ctx_i;
    end
  end

  // OFFSET STAGE
  logic [MaxCompressedBits-1:0] masked_stream;
  logic [LineWords-1:0][CodeBits-1:0] codes;
  offset_t sums[PrefixLevels+1][LineWords];
  offset_t [LineWords-1:1] offsets;
  offset_t payload_total;
  offset_t payload_limit;
  logic reserved_code;

  // Bits past the sub-blocks present are cleared, and an overrunning stream decodes from zeros.
  always_comb begin
    for (int unsigned k = 0; k < StreamBlocks; k++) begin
      masked_stream[k*SubBlockBits+:SubBlockBits] =
          (size_t'(k) < first_size_q) ? first_stream_q[k*SubBlockBits+:SubBlockBits] : '0;
    end
  end

  assign codes = masked_stream[CodeFieldBits-1:0];

  always_comb begin
    reserved_code = 1'b0;
    for (int unsigned i = 0; i < LineWords; i++) begin
      reserved_code |= (codes[i] > CodeLiteral);
    end
  end

  // Kogge-Stone prefix sum of the payload sizes
  always_comb begin
    for (int unsigned i = 0; i < LineWords; i++) begin
      sums[0][i] = payload_nibbles(codes[i]);
    end
    for (int unsigned level = 0; level < PrefixLevels; level++) begin
      for (int unsigned i = 0; i < LineWords; i++) begin
        if (i >= (1 << level)) begin
          sums[level+1][i] = sums[level][i] + sums[level][i-(1<<level)];
        end else begin
          sums[level+1][i] = sums[level][i];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 1; i < LineWords; i++) begin
      offsets[i] = sums[PrefixLevels][i-1];
    end
  end

  assign payload_total = sums[PrefixLevels][LineWords-1];

  always_comb begin
    case (first_size_q)
      size_t'(1): payload_limit = offset_t'(OneBlockNibbles);
      size_t'(2): payload_limit = offset_t'(TwoBlockNibbles);
      default: payload_limit = offset_t'(ThreeBlockNibbles);
    endcase
  end

  logic                                    second_valid_q;
  logic    [PayloadBits-1:0]               second_payloads_q;
  logic    [  LineWords-1:0][CodeBits-1:0] second_codes_q;
  offset_t [  LineWords-1:1]               second_offsets_q;
  logic                                    second_reserved_q;
  offset_t                                 second_total_q;
  offset_t                                 second_limit_q;
  logic                                    second_overrun;
  ctx_t                                    second_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_valid_q <= 1'b0;
    end else begin
      second_valid_q <= first_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_valid_q) begin
      second_payloads_q <= masked_stream[MaxCompressedBits-1:CodeFieldBits];
      second_codes_q <= codes;
      second_offsets_q <= offsets;
      second_reserved_q <= reserved_code;
      second_total_q <= payload_total;
      second_limit_q <= payload_limit;
      second_ctx_q <= first_ctx_q;
    end
  end

  // PAYLOAD EXTRACTION
  assign second_overrun = (second_total_q > second_limit_q);

  logic [LineWords-1:0][WordBits-1:0] payloads;
  logic [LineWords-1:0] bad_reference;

  assign payloads[0] = second_payloads_q[WordBits-1:0];

  // Word i starts within eight nibbles per earlier word, and its shifter covers only that range.
  for (genvar i = 1; i < LineWords; i++) begin : g_extract
    localparam int unsigned ShiftWidth = $clog2(WordNibbles * i + 1);
    logic [ShiftWidth-1:0] shift;

    assign shift = second_offsets_q[i][ShiftWidth-1:0];
    assign payloads[i] = WordBits'(second_payloads_q >> {shift, 2'b00});
  end

  for (genvar i = 0; i < LineWords; i++) begin : g_check
    localparam int unsigned Limit = GroupWords * (i / GroupWords);

    if (Limit == 0) begin : g_first
      assign bad_reference[i] = is_reference(second_codes_q[i]);
    end else begin : g_later
      assign bad_reference[i] = is_reference(
          second_codes_q[i]
      ) && (payloads[i][RefWidth-1:0] >= RefWidth'(Limit));
    end
  end

  // FIRST HALF DECODE
  logic [GroupWords-1:0][WordBits-1:0] group_zero;
  logic [GroupWords-1:0][WordBits-1:0] group_one;
  logic [  RefWords-1:0][WordBits-1:0] first_refs;

  always_comb begin
    for (int unsigned k = 0; k < GroupWords; k++) begin
      group_zero[k] = decode_word(second_codes_q[k], payloads[k], '0);
    end
  end

  assign first_refs = {{(RefWords - GroupWords) {word_t'(0)}}, group_zero};

  always_comb begin
    for (int unsigned k = 0; k < GroupWords; k++) begin
      group_one[k] = decode_word(
        second_codes_q[GroupWords+k],
        payloads[GroupWords+k],
        earlier_word(
          first_refs, payloads[GroupWords+k][RefWidth-1:0], GroupWords)
      );
    end
  end

  logic                               third_valid_q;
  logic [HalfWords-1:0][CodeBits-1:0] third_codes_q;
  logic [HalfWords-1:0][WordBits-1:0] third_payloads_q;
  logic                               third_malformed_q;
  ctx_t                               third_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      third_valid_q <= 1'b0;
    end else begin
      third_valid_q <= second_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (second_valid_q) begin
      third_codes_q <= second_codes_q[LineWords-1:HalfWords];
      third_payloads_q <= payloads[LineWords-1:HalfWords];
      third_malformed_q <= second_reserved_q || second_overrun || (|bad_reference);
      third_ctx_q <= second_ctx_q;
    end
  end

  // SECOND HALF DECODE
  // Words 0 to 7 are read back from the first output register, which holds this line's
  // first half until the next line's first half replaces it at the end of this cycle.
  logic [GroupWords-1:0][WordBits-1:0] group_two;
  logic [GroupWords-1:0][WordBits-1:0] group_three;
  logic [RefWords-1:0][WordBits-1:0] second_refs;
  logic [RefWords-1:0][WordBits-1:0] third_refs;
  beat_t out_data_q;

  assign second_refs = {{(RefWords - HalfWords) {word_t'(0)}}, out_data_q};

  always_comb begin
    for (int unsigned k = 0; k < GroupWords; k++) begin
      group_two[k] = decode_word(
        third_codes_q[k],
        third_payloads_q[k],
        earlier_word(
          second_refs, third_payloads_q[k][RefWidth-1:0], HalfWords)
      );
    end
  end

  assign third_refs = {group_two, out_data_q};

  always_comb begin
    for (int unsigned k = 0; k < GroupWords; k++) begin
      group_three[k] = decode_word(
        third_codes_q[GroupWords+k],
        third_payloads_q[GroupWords+k],
        earlier_word(
          third_refs, third_payloads_q[GroupWords+k][RefWidth-1:0], RefWords)
      );
    end
  end

  // FIRST HALF OUTPUT
  logic out_valid_q;
  logic out_malformed_q;
  ctx_t out_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= second_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (second_valid_q) begin
      out_data_q <= {group_one, group_zero};
      out_malformed_q <= second_reserved_q || second_overrun || (|bad_reference);
      out_ctx_q <= second_ctx_q;
    end
  end

  // LINE OUTPUT
  // The first half is copied along, because the next line's first half may already
  // occupy the first output register.
  logic  line_valid_q;
  beat_t line_lower_q;
  beat_t line_upper_q;
  logic  line_malformed_q;
  ctx_t  line_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= 1'b0;
    end else begin
      line_valid_q <= third_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (third_valid_q) begin
      line_lower_q <= out_data_q;
      line_upper_q <= {group_three, group_two};
      line_malformed_q <= third_malformed_q;
      line_ctx_q <= third_ctx_q;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o = out_data_q;
  assign out_malformed_o = out_malformed_q;
  assign out_ctx_o = out_ctx_q;
  assign line_valid_o = line_valid_q;
  assign line_o = {line_upper_q, line_lower_q};
  assign line_malformed_o = line_malformed_q;
  assign line_ctx_o = line_ctx_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  in_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      {in_stream_i, in_size_i, in_ctx_i}
  ));

  in_size_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> in_size_i >= size_t'(1) && in_size_i <= size_t'(StreamBlocks));

  fixed_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_fire |-> ##3 out_valid_o ##1 line_valid_o);

  line_follows_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_valid_o |-> $past(
      out_valid_o
  ) && line_ctx_o === $past(
      out_ctx_o
  ) && line_o[BeatBits-1:0] === $past(
      out_data_o
  ));

  output_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(
      {out_data_o, out_malformed_o}
  ));

  line_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_valid_o |-> !$isunknown(
      {line_o, line_malformed_o}
  ));
`endif

endmodule
