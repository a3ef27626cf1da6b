package cf_ref_comp_pkg;
  import cf_pkg::*;

  // STREAM GEOMETRY
  localparam int unsigned RefStreamBits = CodeFieldBits + LineWords * WordBits;  // 560
  localparam int unsigned RefLengthWidth = 10;
  localparam int unsigned DictIndexBits = 4;
  localparam int unsigned ByteBits = 8;

  typedef logic [RefStreamBits-1:0] ref_stream_t;
  typedef logic [RefLengthWidth-1:0] ref_length_t;
  typedef logic [WordBits-1:0] ref_word_t;
  typedef logic [LineWords-1:0][CodeBits-1:0] ref_codes_t;
  typedef logic [LineWords-1:0][WordBits-1:0] ref_payloads_t;

  typedef struct packed {
    size_t       size;
    ref_length_t length;
    ref_codes_t  codes;
    ref_stream_t stream;  // whole stream, meaningful below length
    line_t       stored;  // sub-blocks as stored, zero above them
  } ref_enc_t;

  typedef struct packed {
    line_t line;
    logic  malformed;
  } ref_dec_t;

  typedef struct packed {
    ref_stream_t stream;
    ref_length_t length;
  } ref_packed_t;

  // WORD HELPERS
  function automatic ref_word_t cf_ref_word(line_t line, int unsigned index);
    return line[index*WordBits+:WordBits];
  endfunction

  function automatic bit cf_ref_is_sext(ref_word_t word);
    return word == {{(WordBits - ByteBits) {word[ByteBits-1]}}, word[ByteBits-1:0]};
  endfunction

  // Reserved codes report zero payload bits. Such a stream is malformed anyway.
  function automatic int unsigned cf_ref_payload_bits(logic [CodeBits-1:0] code);
    case (code)
      CodeZero: return 0;
      CodeDict: return DictIndexBits;
      CodeSext: return ByteBits;
      CodeUpper: return DictIndexBits + ByteBits;
      CodeLiteral: return WordBits;
      default: return 0;
    endcase
  endfunction

  // STREAM PACKING
  function automatic ref_packed_t cf_ref_pack(ref_codes_t codes, ref_payloads_t payloads);
    ref_packed_t result;
    int unsigned offset;
    int unsigned width;

    result = '0;
    for (int unsigned i = 0; i < LineWords; i++) begin
      result.stream[i*CodeBits+:CodeBits] = codes[i];
    end

    offset = CodeFieldBits;
    for (int unsigned i = 0; i < LineWords; i++) begin
      width = cf_ref_payload_bits(codes[i]);
      for (int unsigned b = 0; b < width; b++) begin
        result.stream[offset+b] = payloads[i][b];
      end
      offset += width;
    end
    result.length = ref_length_t'(offset);
    return result;
  endfunction

  // Sizes 1 to 3 for a compressed stream, 4 for raw.
  function automatic size_t cf_ref_size_of_length(int unsigned length);
    if (length > MaxCompressedBits) begin
      return size_t'(RawSize);
    end
    return size_t'((length + SubBlockBits - 1) / SubBlockBits);
  endfunction

  // ENCODER
  function automatic ref_enc_t cf_ref_encode(line_t line);
    /* verilator no_inline_task */
    ref_enc_t result;
    ref_codes_t codes;
    ref_payloads_t payloads;
    ref_packed_t packed_stream;
    ref_word_t word;
    ref_word_t earlier;
    int unsigned limit;
    int dict_index;
    int upper_index;

    codes = '0;
    payloads = '0;
    for (int unsigned i = 0; i < LineWords; i++) begin
      word = cf_ref_word(line, i);
      limit = (i / GroupWords) * GroupWords;

      // lowest matching index in earlier groups
      dict_index = -1;
      upper_index = -1;
      for (int unsigned j = 0; j < limit; j++) begin
        earlier = cf_ref_word(line, j);
        if (dict_index < 0 && earlier == word) begin
          dict_index = j;
        end
        if (upper_index < 0 && earlier[WordBits-1:ByteBits] == word[WordBits-1:ByteBits]) begin
          upper_index = j;
        end
      end

      if (word == '0) begin
        codes[i] = CodeZero;
      end else if (dict_index >= 0) begin
        codes[i] = CodeDict;
        payloads[i] = WordBits'(dict_index);
      end else if (cf_ref_is_sext(word)) begin
        codes[i] = CodeSext;
        payloads[i] = WordBits'(word[ByteBits-1:0]);
      end else if (upper_index >= 0) begin
        codes[i] = CodeUpper;
        payloads[i] = WordBits'({word[ByteBits-1:0], DictIndexBits'(upper_index)});
      end else begin
        codes[i] = CodeLiteral;
        payloads[i] = word;
      end
    end

    packed_stream = cf_ref_pack(codes, payloads);
    result = '0;
    result.codes = codes;
    result.stream = packed_stream.stream;
    result.length = packed_stream.length;

    if (line == '0) begin
      result.size = '0;
    end else begin
      result.size = cf_ref_size_of_length(int'(packed_stream.length));
      if (result.size == size_t'(RawSize)) begin
        result.stored = line;
      end else begin
        for (int unsigned b = 0; b < int'(result.size) * SubBlockBits; b++) begin
          result.stored[b] = packed_stream.stream[b];
        end
      end
    end
    return result;
  endfunction

  // DECODER
  function automatic ref_dec_t cf_ref_decode(line_t stored, size_t size);
    /* verilator no_inline_task */
    ref_dec_t result;
    line_t present;
    logic [CodeBits-1:0] code;
    logic [WordBits-1:0] payload;
    ref_word_t word;
    int unsigned offsets[LineWords];
    int unsigned offset;
    int unsigned width;
    int unsigned index;
    int unsigned limit;

    result = '0;
    if (size == '0) begin
      return result;
    end
    if (size == size_t'(RawSize)) begin
      result.line = stored;
      return result;
    end
    if (size > size_t'(RawSize)) begin
      result.malformed = 1'b1;
      return result;
    end

    // sub-blocks present
    present = '0;
    for (int unsigned b = 0; b < int'(size) * SubBlockBits; b++) begin
      present[b] = stored[b];
    end

    // codes and payload offsets
    offset = CodeFieldBits;
    for (int unsigned i = 0; i < LineWords; i++) begin
      code = present[i*CodeBits+:CodeBits];
      if (code > CodeLiteral) begin
        result.malformed = 1'b1;
      end
      offsets[i] = offset;
      offset += cf_ref_payload_bits(code);
    end
    if (offset > int'(size) * SubBlockBits) begin
      result.malformed = 1'b1;
    end

    // words in order, so DICT and UPPER see decoded words
    for (int unsigned i = 0; i < LineWords; i++) begin
      code = present[i*CodeBits+:CodeBits];
      width = cf_ref_payload_bits(code);
      payload = '0;
      for (int unsigned b = 0; b < width; b++) begin
        if (offsets[i] + b < LineBits) begin
          payload[b] = present[offsets[i]+b];
        end
      end
      limit = (i / GroupWords) * GroupWords;
      index = int'(payload[DictIndexBits-1:0]);

      word  = '0;
      case (code)
        CodeZero: word = '0;
        CodeDict: begin
          if (index < limit) begin
            word = cf_ref_word(result.line, index);
          end else begin
            result.malformed = 1'b1;
          end
        end
        CodeSext: word = {{(WordBits - ByteBits) {payload[ByteBits-1]}}, payload[ByteBits-1:0]};
        CodeUpper: begin
          if (index < limit) begin
            word = cf_ref_word(result.line, index);
            word[ByteBits-1:0] = payload[DictIndexBits+:ByteBits];
          end else begin
            result.malformed = 1'b1;
          end
        end
        CodeLiteral: word = payload;
        default: word = '0;
      endcase
      result.line[i*WordBits+:WordBits] = word;
    end
    return result;
  endfunction

endpackage
