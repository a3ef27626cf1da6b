// Testbench of cf_mshr_atomic against a byte-array reference of the atomic operations.
module tb_cf_mshr_atomic;
  import cf_pkg::*;

  localparam int unsigned Latency = 2;  // two register stages
  localparam int unsigned EdgeValues = 9;
  localparam int unsigned CompareVariants = 8;
  localparam int unsigned RandomCases = 6000;
  localparam int unsigned ResetTrials = 20;
  localparam int unsigned ReportLimit = 30;
  localparam int unsigned WatchdogCycles = 200000;

  typedef logic [31:0] ctx_t;

  typedef struct packed {
    atomic_t atomic;
    line_t   old_line;
    line_t   data_line;
    ctx_t    ctx;
  } stimulus_t;

  typedef struct packed {
    stimulus_t   stimulus;
    line_t       line;
    logic        written;
    logic [31:0] number;
    logic [31:0] due;
  } expected_t;

  logic        clk;
  logic        rst_n;

  logic        in_valid;
  atomic_t     in_atomic;
  line_t       in_line;
  line_t       in_data;
  ctx_t        in_ctx;
  logic        out_valid;
  line_t       out_line;
  logic        out_written;
  ctx_t        out_ctx;

  expected_t   in_flight      [$];
  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int unsigned reported;
  int unsigned sent;
  int unsigned checked;
  int unsigned gap_percent;
  int unsigned kind_cases     [4];
  int unsigned op_cases       [8];
  int unsigned endian_cases   [2];
  int unsigned size_cases     [6];
  int unsigned compare_matched;
  int unsigned compare_differed;
  int unsigned reset_checks;
  int unsigned known_answers;
  int unsigned longest_burst;
  int unsigned burst;

  cf_mshr_atomic #(
      .ctx_t(ctx_t)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_valid_i   (in_valid),
      .in_atomic_i  (in_atomic),
      .in_line_i    (in_line),
      .in_data_i    (in_data),
      .in_ctx_i     (in_ctx),
      .out_valid_o  (out_valid),
      .out_line_o   (out_line),
      .out_written_o(out_written),
      .out_ctx_o    (out_ctx)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // REFERENCE
  // The line is handled as an array of bytes in address order and the location as a
  // 64-bit number, with byte significance mapped to an address by the byte order.
  function automatic int unsigned lane_of(int unsigned start, int unsigned length,
                                          int unsigned significance, bit big_endian);
    return big_endian ? start + length - 1 - significance : start + significance;
  endfunction

  function automatic longint unsigned size_mask(int unsigned length);
    return length == 8 ? 64'hffff_ffff_ffff_ffff : (64'd1 << (8 * length)) - 1;
  endfunction

  function automatic longint signed_value(longint unsigned value, int unsigned length);
    int unsigned unused = 64 - 8 * length;
    longint shifted = longint'(value << unused);
    return shifted >>> unused;
  endfunction

  function automatic longint unsigned operation_result(atomic_op_e op,
                                                       longint unsigned old_value,
                                                       longint unsigned operand,
                                                       int unsigned length);
    longint unsigned mask = size_mask(length);
    longint signed_old = signed_value(old_value, length);
    longint signed_operand = signed_value(operand, length);
    bit signed_greater;
    bit unsigned_greater;

    signed_greater = signed_old > signed_operand;
    unsigned_greater = old_value > operand;
    case (op)
      AtomicAdd:  return (old_value + operand) & mask;
      AtomicClr:  return old_value & ~operand & mask;
      AtomicEor:  return (old_value ^ operand) & mask;
      AtomicSet:  return (old_value | operand) & mask;
      AtomicSmax: return signed_greater ? old_value : operand;
      AtomicSmin: return signed_greater ? operand : old_value;
      AtomicUmax: return unsigned_greater ? old_value : operand;
      default:    return unsigned_greater ? operand : old_value;
    endcase
  endfunction

  function automatic void reference(input atomic_t atomic, input line_t old_line,
                                    input line_t data_line, output line_t new_line,
                                    output logic written);
    byte unsigned    line_bytes[LineBytes];
    byte unsigned    data_bytes[LineBytes];
    int unsigned     start = int'(atomic.offset);
    int unsigned     outbound = 1 << atomic.size;
    int unsigned     length;
    int unsigned     swap_start;
    bit              big_endian;
    bit              match;
    longint unsigned old_value;
    longint unsigned operand;
    longint unsigned result;

    for (int unsigned index = 0; index < LineBytes; index++) begin
      line_bytes[index] = old_line[8*index+:8];
      data_bytes[index] = data_line[8*index+:8];
    end
    big_endian = atomic.big_endian == 1'b1;
    written = 1'b1;

    case (atomic.kind)
      AtomicCompare: begin
        length = outbound / 2;
        swap_start = start % outbound == 0 ? start + length : start - length;
        match = 1'b1;
        for (int unsigned index = 0; index < length; index++) begin
          if (line_bytes[start+index] != data_bytes[start+index]) begin
            match = 1'b0;
          end
        end
        if (match) begin
          for (int unsigned index = 0; index < length; index++) begin
            line_bytes[start+index] = data_bytes[swap_start+index];
          end
        end
        written = match;
      end

      AtomicSwap: begin
        for (int unsigned index = 0; index < outbound; index++) begin
          line_bytes[start+index] = data_bytes[start+index];
        end
      end

      default: begin
        length = outbound;
        old_value = 0;
        operand = 0;
        for (int unsigned significance = 0; significance < length; significance++) begin
          int unsigned lane = lane_of(start, length, significance, big_endian);
          old_value |= longint'(line_bytes[lane]) << (8 * significance);
          operand |= longint'(data_bytes[lane]) << (8 * significance);
        end
        result = operation_result(atomic.op, old_value, operand, length);
        for (int unsigned significance = 0; significance < length; significance++) begin
          line_bytes[lane_of(start, length, significance, big_endian)] =
              8'(result >> (8 * significance));
        end
      end
    endcase

    for (int unsigned index = 0; index < LineBytes; index++) begin
      new_line[8*index+:8] = line_bytes[index];
    end
  endfunction

  // STIMULUS
  function automatic line_t random_line();
    line_t line;
    for (int unsigned part = 0; part < LineBits / 32; part++) begin
      line[part*32+:32] = $urandom;
    end
    return line;
  endfunction

  function automatic longint unsigned random_number(int unsigned length);
    longint unsigned value = {$urandom, $urandom};
    return value & size_mask(length);
  endfunction

  function automatic longint unsigned edge_value(int unsigned index, int unsigned length);
    longint unsigned top = 64'd1 << (8 * length - 1);
    case (index)
      0: return 0;
      1: return 1;
      2: return 2;
      3: return top - 1;
      4: return top - 2;
      5: return top;
      6: return top + 1;
      7: return size_mask(length);
      default: return random_number(length);
    endcase
  endfunction

  function automatic line_t place(line_t line, int unsigned start, int unsigned length,
                                  bit big_endian, longint unsigned value);
    for (int unsigned significance = 0; significance < length; significance++) begin
      line[8*lane_of(start, length, significance, big_endian)+:8] = value[8*significance+:8];
    end
    return line;
  endfunction

  function automatic atomic_t make_atomic(atomic_kind_e kind, atomic_op_e op, bit big_endian,
                                          int unsigned size, int unsigned offset);
    atomic_t atomic;
    atomic.kind = kind;
    atomic.op = op;
    atomic.big_endian = big_endian;
    atomic.size = 3'(size);
    atomic.offset = LineOffsetWidth'(offset);
    return atomic;
  endfunction

  function automatic int unsigned random_offset(int unsigned length);
    return length * $urandom_range(LineBytes / length - 1);
  endfunction

  function automatic stimulus_t number_case(atomic_t atomic, longint unsigned old_value,
                                            longint unsigned operand);
    stimulus_t   stimulus;
    int unsigned length = 1 << atomic.size;
    stimulus.atomic = atomic;
    stimulus.old_line = place(random_line(), atomic.offset, length, atomic.big_endian, old_value);
    stimulus.data_line = place(random_line(), atomic.offset, length, atomic.big_endian, operand);
    stimulus.ctx = $urandom;
    return stimulus;
  endfunction

  function automatic byte unsigned nonzero_byte();
    return 8'($urandom_range(255, 1));
  endfunction

  // Variants: 0 equal, 1 lowest address differs, 2 highest address differs, 3 one bit
  // differs, 4 equal with the swap value equal to the compare value, 5 zero location and
  // ones swap value, 6 ones location and zero swap value, 7 random.
  function automatic stimulus_t compare_case(atomic_t atomic, int unsigned variant);
    stimulus_t   stimulus;
    int unsigned outbound = 1 << atomic.size;
    int unsigned length = outbound / 2;
    int unsigned start = int'(atomic.offset);
    int unsigned swap_start = start % outbound == 0 ? start + length : start - length;
    int unsigned flipped;

    stimulus.atomic = atomic;
    stimulus.old_line = random_line();
    stimulus.data_line = random_line();
    stimulus.ctx = $urandom;
    if (variant == 5 || variant == 6) begin
      for (int unsigned index = 0; index < length; index++) begin
        stimulus.old_line[8*(start+index)+:8] = variant == 5 ? 8'h00 : 8'hff;
        stimulus.data_line[8*(swap_start+index)+:8] = variant == 5 ? 8'hff : 8'h00;
      end
    end
    if (variant != 7) begin
      for (int unsigned index = 0; index < length; index++) begin
        stimulus.data_line[8*(start+index)+:8] = stimulus.old_line[8*(start+index)+:8];
      end
    end
    case (variant)
      1: stimulus.data_line[8*start+:8] ^= nonzero_byte();
      2: stimulus.data_line[8*(start+length-1)+:8] ^= nonzero_byte();
      3: begin
        flipped = 8 * start + $urandom_range(8 * length - 1);
        stimulus.data_line[flipped] = !stimulus.data_line[flipped];
      end
      4: begin
        for (int unsigned index = 0; index < length; index++) begin
          stimulus.data_line[8*(swap_start+index)+:8] = stimulus.data_line[8*(start+index)+:8];
        end
      end
      default: ;
    endcase
    return stimulus;
  endfunction

  function automatic stimulus_t random_case();
    atomic_kind_e kind = atomic_kind_e'($urandom_range(3));
    atomic_op_e   op = atomic_op_e'($urandom_range(7));
    bit           big_endian = 1'($urandom);
    int unsigned  size = kind == AtomicCompare ? $urandom_range(5, 1) : $urandom_range(3);
    int unsigned  length = kind == AtomicCompare ? (1 << size) / 2 : 1 << size;
    atomic_t      atomic = make_atomic(kind, op, big_endian, size, random_offset(length));
    longint unsigned old_value;
    longint unsigned operand;

    if (kind == AtomicCompare) begin
      return compare_case(atomic, $urandom_range(CompareVariants - 1));
    end
    old_value = $urandom_range(3) == 0 ? edge_value($urandom_range(EdgeValues - 1), length)
                                       : random_number(length);
    operand = $urandom_range(3) == 0 ? edge_value($urandom_range(EdgeValues - 1), length)
                                     : random_number(length);
    return number_case(atomic, old_value, operand);
  endfunction

  // CHECKS
  function automatic string kind_name(atomic_kind_e kind);
    case (kind)
      AtomicStore: return "Store";
      AtomicLoad:  return "Load";
      AtomicSwap:  return "Swap";
      default:     return "Compare";
    endcase
  endfunction

  function automatic string op_name(atomic_op_e op);
    case (op)
      AtomicAdd:  return "ADD";
      AtomicClr:  return "CLR";
      AtomicEor:  return "EOR";
      AtomicSet:  return "SET";
      AtomicSmax: return "SMAX";
      AtomicSmin: return "SMIN";
      AtomicUmax: return "UMAX";
      default:    return "UMIN";
    endcase
  endfunction

  function automatic string describe(atomic_t atomic);
    string order = "little";
    if (atomic.big_endian) begin
      order = "big";
    end
    return $sformatf("%s %s %s size %0d offset %0d", kind_name(atomic.kind), op_name(atomic.op),
                     order, atomic.size, atomic.offset);
  endfunction

  // Bytes in address order, as a 64-bit access would see them on a little-endian bus.
  function automatic string bytes_of(line_t line, int unsigned start, int unsigned length);
    string text = "";
    for (int unsigned index = 0; index < length; index++) begin
      if (index != 0) begin
        text = {text, "_"};
      end
      text = {text, $sformatf("%02h", line[8*(start+index)+:8])};
    end
    return text;
  endfunction

  task automatic report(string message);
    errors++;
    if (reported < ReportLimit) begin
      reported++;
      $error("%s", message);
    end
  endtask

  task automatic check_result(expected_t expected);
    atomic_t     atomic = expected.stimulus.atomic;
    int unsigned outbound = 1 << atomic.size;
    int unsigned window = atomic.kind == AtomicCompare
        ? int'(atomic.offset) / outbound * outbound : int'(atomic.offset);
    string       outside = "";

    checked++;
    if (out_line !== expected.line || out_written !== expected.written) begin
      for (int unsigned index = 0; index < LineBytes; index++) begin
        if ((index < window || index >= window + outbound) && outside == ""
            && out_line[8*index+:8] !== expected.line[8*index+:8]) begin
          outside = $sformatf(", byte %0d outside the window expected %02h seen %02h", index,
                              expected.line[8*index+:8], out_line[8*index+:8]);
        end
      end
      report($sformatf(
             "result of case %0d differs: %s, old %s, operand %s, expected %s written %b, seen %s written %b%s",
             expected.number, describe(atomic),
             bytes_of(expected.stimulus.old_line, window, outbound),
             bytes_of(expected.stimulus.data_line, window, outbound),
             bytes_of(expected.line, window, outbound), expected.written,
             bytes_of(out_line, window, outbound), out_written, outside));
    end
    if (out_ctx !== expected.stimulus.ctx) begin
      report($sformatf("context of case %0d is %h, expected %h", expected.number, out_ctx,
                       expected.stimulus.ctx));
    end
  endtask

  task automatic check_outputs();
    logic  due = in_flight.size() != 0 && in_flight[0].due == cycle;
    string which = "";

    if (due) begin
      which = $sformatf(" for case %0d", in_flight[0].number);
    end
    if (out_valid !== due) begin
      report($sformatf("out_valid_o is %b in cycle %0d, expected %b%s", out_valid, cycle, due,
                       which));
    end else if (due) begin
      check_result(in_flight[0]);
    end
    if (due) begin
      void'(in_flight.pop_front());
    end
  endtask

  // DRIVER
  // Inputs change at the falling edge, after the outputs of the cycle have been checked.
  task automatic tick(logic valid, stimulus_t stimulus);
    expected_t expected;

    @(negedge clk);
    check_outputs();
    in_valid = valid;
    if (valid) begin
      expected.stimulus = stimulus;
      reference(stimulus.atomic, stimulus.old_line, stimulus.data_line, expected.line,
                expected.written);
      expected.number = sent;
      expected.due = cycle + Latency;
      in_flight.push_back(expected);
      in_atomic = stimulus.atomic;
      in_line = stimulus.old_line;
      in_data = stimulus.data_line;
      in_ctx = stimulus.ctx;
      count(stimulus.atomic, expected.written);
      sent++;
      burst++;
      longest_burst = burst > longest_burst ? burst : longest_burst;
    end else begin
      in_atomic = 'x;
      in_line = 'x;
      in_data = 'x;
      in_ctx = 'x;
      burst = 0;
    end
    cycle++;
  endtask

  task automatic send(stimulus_t stimulus);
    while ($urandom_range(99) < gap_percent) begin
      tick(1'b0, '0);
    end
    tick(1'b1, stimulus);
  endtask

  task automatic drain();
    repeat (Latency + 3) tick(1'b0, '0);
  endtask

  function automatic void count(atomic_t atomic, logic written);
    kind_cases[atomic.kind]++;
    size_cases[atomic.size]++;
    if (atomic.kind == AtomicStore || atomic.kind == AtomicLoad) begin
      op_cases[atomic.op]++;
      endian_cases[atomic.big_endian]++;
    end
    if (atomic.kind == AtomicCompare) begin
      if (written) begin
        compare_matched++;
      end else begin
        compare_differed++;
      end
    end
  endfunction

  // PHASES
  task automatic sweep_offsets();
    gap_percent = 0;
    for (int kind = AtomicStore; kind <= AtomicLoad; kind++) begin
      for (int op = 0; op < 8; op++) begin
        for (int big_endian = 0; big_endian < 2; big_endian++) begin
          for (int unsigned size = 0; size < 4; size++) begin
            for (int unsigned offset = 0; offset < LineBytes; offset += 1 << size) begin
              send(number_case(make_atomic(atomic_kind_e'(kind), atomic_op_e'(op), 1'(big_endian),
                                           size, offset), random_number(1 << size),
                               random_number(1 << size)));
            end
          end
        end
      end
    end

    // Swap and Compare as ingress decodes AWATOP 110000 and 110001.
    for (int unsigned size = 0; size < 4; size++) begin
      for (int unsigned offset = 0; offset < LineBytes; offset += 1 << size) begin
        repeat (2) begin
          send(number_case(make_atomic(AtomicSwap, AtomicAdd, 1'b0, size, offset),
                           random_number(1 << size), random_number(1 << size)));
        end
      end
    end
    for (int unsigned size = 1; size < 6; size++) begin
      for (int unsigned offset = 0; offset < LineBytes; offset += 1 << (size - 1)) begin
        for (int unsigned variant = 0; variant < CompareVariants; variant++) begin
          send(compare_case(make_atomic(AtomicCompare, AtomicClr, 1'b0, size, offset), variant));
        end
      end
    end
    drain();
  endtask

  task automatic edge_operands();
    gap_percent = 30;
    for (int kind = AtomicStore; kind <= AtomicLoad; kind++) begin
      for (int op = 0; op < 8; op++) begin
        for (int big_endian = 0; big_endian < 2; big_endian++) begin
          for (int unsigned size = 0; size < 4; size++) begin
            automatic int unsigned length = 1 << size;
            automatic int unsigned top_shift = 8 * (length - 1);

            for (int unsigned old_index = 0; old_index < EdgeValues; old_index++) begin
              for (int unsigned operand_index = 0; operand_index < EdgeValues; operand_index++) begin
                send(number_case(make_atomic(atomic_kind_e'(kind), atomic_op_e'(op),
                                             1'(big_endian), size, random_offset(length)),
                                 edge_value(old_index, length),
                                 edge_value(operand_index, length)));
              end
            end

            // Equal values, then values that differ in the top or in the bottom byte alone.
            repeat (3) begin
              automatic longint unsigned base = random_number(length);
              automatic longint unsigned top = longint'(nonzero_byte()) << top_shift;
              automatic longint unsigned bottom = longint'(nonzero_byte());
              automatic atomic_t atomic = make_atomic(atomic_kind_e'(kind), atomic_op_e'(op),
                                                      1'(big_endian), size, 0);
              atomic.offset = LineOffsetWidth'(random_offset(length));
              send(number_case(atomic, base, base));
              send(number_case(atomic, base, base ^ top));
              send(number_case(atomic, base ^ top, base));
              send(number_case(atomic, base, base ^ bottom));
              send(number_case(atomic, base ^ bottom, base));
            end
          end
        end
      end
    end

    for (int unsigned size = 0; size < 4; size++) begin
      for (int unsigned index = 0; index < EdgeValues; index++) begin
        send(number_case(make_atomic(AtomicSwap, AtomicAdd, 1'b0, size,
                                     random_offset(1 << size)),
                         edge_value(EdgeValues - 1 - index, 1 << size),
                         edge_value(index, 1 << size)));
      end
    end
    drain();
  endtask

  // Hand-worked results, which check the reference as well as the unit. Bytes are listed in
  // address order from the location, or from the outbound window of a Compare.
  function automatic line_t with_bytes(line_t line, int unsigned start, string text);
    for (int unsigned index = 0; 3 * index < text.len(); index++) begin
      line[8*(start+index)+:8] = 8'(text.substr(3 * index, 3 * index + 1).atohex());
    end
    return line;
  endfunction

  task automatic known_answer(atomic_kind_e kind, atomic_op_e op, bit big_endian,
                              int unsigned size, int unsigned offset, string old_text,
                              string data_text, string expected_text, logic written);
    stimulus_t   stimulus;
    line_t       line;
    logic        reference_written;
    int unsigned outbound = 1 << size;
    int unsigned window = kind == AtomicCompare ? offset / outbound * outbound : offset;

    stimulus.atomic = make_atomic(kind, op, big_endian, size, offset);
    stimulus.old_line = with_bytes(random_line(), window, old_text);
    stimulus.data_line = with_bytes(random_line(), window, data_text);
    stimulus.ctx = $urandom;
    reference(stimulus.atomic, stimulus.old_line, stimulus.data_line, line, reference_written);
    known_answers++;
    if (line !== with_bytes(stimulus.old_line, window, expected_text)
        || reference_written !== written) begin
      errors++;
      $error("reference gives %s written %b for %s, old %s, operand %s, expected %s written %b",
             bytes_of(line, window, outbound), reference_written, describe(stimulus.atomic),
             old_text, data_text, expected_text, written);
    end
    send(stimulus);
  endtask

  task automatic known_answers_all();
    gap_percent = 0;
    known_answer(AtomicStore, AtomicAdd, 1'b0, 2, 4, "ff_ff_00_00", "01_00_00_00", "00_00_01_00", 1'b1);
    known_answer(AtomicStore, AtomicAdd, 1'b1, 2, 4, "00_00_ff_ff", "00_00_00_01", "00_01_00_00", 1'b1);
    known_answer(AtomicLoad, AtomicAdd, 1'b0, 3, 56, "ff_ff_ff_ff_ff_ff_ff_ff", "01_00_00_00_00_00_00_00",
                 "00_00_00_00_00_00_00_00", 1'b1);
    known_answer(AtomicLoad, AtomicAdd, 1'b1, 3, 16, "00_00_00_00_00_00_00_ff", "00_00_00_00_00_00_00_01",
                 "00_00_00_00_00_00_01_00", 1'b1);
    known_answer(AtomicStore, AtomicSmax, 1'b0, 1, 62, "ff_7f", "00_80", "ff_7f", 1'b1);
    known_answer(AtomicStore, AtomicUmax, 1'b0, 1, 62, "ff_7f", "00_80", "00_80", 1'b1);
    known_answer(AtomicStore, AtomicSmin, 1'b0, 1, 62, "ff_7f", "00_80", "00_80", 1'b1);
    known_answer(AtomicStore, AtomicUmin, 1'b0, 1, 62, "ff_7f", "00_80", "ff_7f", 1'b1);
    known_answer(AtomicLoad, AtomicSmax, 1'b1, 1, 0, "7f_ff", "80_00", "7f_ff", 1'b1);
    known_answer(AtomicLoad, AtomicUmin, 1'b1, 1, 0, "7f_ff", "80_00", "7f_ff", 1'b1);
    known_answer(AtomicLoad, AtomicSmax, 1'b0, 1, 0, "7f_ff", "80_00", "80_00", 1'b1);
    known_answer(AtomicStore, AtomicSmin, 1'b1, 0, 33, "80", "7f", "80", 1'b1);
    known_answer(AtomicStore, AtomicUmin, 1'b0, 0, 33, "80", "7f", "7f", 1'b1);
    known_answer(AtomicStore, AtomicSmax, 1'b0, 2, 40, "00_00_00_80", "ff_ff_ff_ff", "ff_ff_ff_ff", 1'b1);
    known_answer(AtomicStore, AtomicClr, 1'b0, 0, 5, "f0", "3c", "c0", 1'b1);
    known_answer(AtomicStore, AtomicEor, 1'b1, 0, 5, "f0", "3c", "cc", 1'b1);
    known_answer(AtomicStore, AtomicSet, 1'b0, 0, 5, "f0", "3c", "fc", 1'b1);
    known_answer(AtomicSwap, AtomicAdd, 1'b0, 3, 8, "aa_bb_cc_dd_ee_ff_00_11", "01_02_03_04_05_06_07_08",
                 "01_02_03_04_05_06_07_08", 1'b1);
    known_answer(AtomicCompare, AtomicClr, 1'b0, 2, 2, "aa_bb_12_34", "55_66_12_34", "aa_bb_55_66", 1'b1);
    known_answer(AtomicCompare, AtomicClr, 1'b0, 2, 0, "12_34_aa_bb", "12_34_55_66", "55_66_aa_bb", 1'b1);
    known_answer(AtomicCompare, AtomicClr, 1'b0, 2, 0, "12_34_aa_bb", "12_35_55_66", "12_34_aa_bb", 1'b0);
    known_answer(AtomicCompare, AtomicClr, 1'b0, 1, 63, "01_02", "09_02", "01_09", 1'b1);
    known_answer(AtomicCompare, AtomicClr, 1'b0, 1, 62, "01_02", "01_09", "09_02", 1'b1);
    drain();
  endtask

  // Random fields, op and endianness included for Swap and Compare, which must ignore them.
  task automatic random_mix();
    for (int unsigned index = 0; index < RandomCases; index++) begin
      if (index % 200 == 0) begin
        gap_percent = $urandom_range(2) == 0 ? 0 : $urandom_range(60);
      end
      send(random_case());
    end
    drain();
  endtask

  // Reset with cases in flight, released before their outputs are due or just after.
  task automatic reset_in_flight();
    gap_percent = 0;
    for (int unsigned trial = 0; trial < ResetTrials; trial++) begin
      repeat ($urandom_range(Latency + 1, 1)) send(random_case());
      @(negedge clk);
      rst_n = 1'b0;
      in_valid = 1'b0;
      in_flight.delete();
      #1;
      reset_checks++;
      if (out_valid !== 1'b0) begin
        report($sformatf("out_valid_o is %b at once after reset in cycle %0d", out_valid, cycle));
      end
      repeat (2) begin
        @(posedge clk);
        #1;
        reset_checks++;
        if (out_valid !== 1'b0) begin
          report($sformatf("out_valid_o is %b in reset in cycle %0d", out_valid, cycle));
        end
      end
      rst_n = 1'b1;
      cycle++;
      drain();
    end
  endtask

  // SEQUENCE
  initial begin
    errors = 0;
    reported = 0;
    sent = 0;
    checked = 0;
    cycle = 0;
    burst = 0;
    longest_burst = 0;
    compare_matched = 0;
    compare_differed = 0;
    reset_checks = 0;
    known_answers = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end

    in_valid = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    if (out_valid !== 1'b0) begin
      report($sformatf("out_valid_o is %b in reset", out_valid));
    end
    rst_n = 1'b1;
    drain();

    known_answers_all();
    sweep_offsets();
    edge_operands();
    random_mix();
    reset_in_flight();

    if (in_flight.size() != 0) begin
      report($sformatf("%0d cases still in flight at the end", in_flight.size()));
    end
    $display("cases: %0d sent, %0d checked, longest back-to-back run %0d", sent, checked,
             longest_burst);
    $display("by type: Store %0d, Load %0d, Swap %0d, Compare %0d (%0d matched, %0d differed)",
             kind_cases[AtomicStore], kind_cases[AtomicLoad], kind_cases[AtomicSwap],
             kind_cases[AtomicCompare], compare_matched, compare_differed);
    $display("Store and Load by operation: ADD %0d, CLR %0d, EOR %0d, SET %0d, SMAX %0d, SMIN %0d, UMAX %0d, UMIN %0d",
             op_cases[0], op_cases[1], op_cases[2], op_cases[3], op_cases[4], op_cases[5],
             op_cases[6], op_cases[7]);
    $display("Store and Load by byte order: little %0d, big %0d", endian_cases[0],
             endian_cases[1]);
    $display("by size field: %0d %0d %0d %0d %0d %0d", size_cases[0], size_cases[1],
             size_cases[2], size_cases[3], size_cases[4], size_cases[5]);
    $display("hand-worked cases: %0d, reset checks: %0d", known_answers, reset_checks);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
