`include "cf_typedef.svh"

// The runner names the tree under test with +cf_root, else the path is taken from here.
`ifndef CF_EXAMPLES_FILE
`define CF_EXAMPLES_FILE "dv/tests/cases/compression_examples.txt"
`endif

// Testbench code runs on clock edges with blocking updates of its own state,
// reads model results field by field and uses the reset as a checker enable.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module tb_cf_comp;
  import cf_pkg::*;
  import cf_ref_comp_pkg::*;

  localparam cf_cfg_t Cfg = CfDefaultCfg;
  `CF_TYPEDEF_ALL(Cfg)

  localparam int unsigned Entries = Cfg.CompEntries;
  localparam int unsigned EntryWidth = index_width(Entries);
  localparam int unsigned LineAddrWidth = line_addr_width(Cfg);
  localparam int unsigned StreamInBits = MaxCompressedBits;
  localparam int unsigned WatchdogCycles = 10000;
  localparam int unsigned DecompLatency = 3;
  localparam int unsigned InstallMinDelay = 4;
  localparam int unsigned MessageLimit = 10;
  localparam int unsigned MaxUnits = (RefStreamBits - CodeFieldBits) / 4;
  localparam int unsigned DefaultLines = 100000;
  localparam int unsigned ThroughputLines = 400;
  localparam realtime ClockPeriod = 3.125ns;

  typedef logic [31:0] ctx_t;  // sequence number through the decompressor
  typedef logic [StreamInBits-1:0] stream_in_t;

  typedef enum int {
    CheckModel,
    CheckExamples,
    CheckHeaderOrder,
    CheckHeaderField,
    CheckSize,
    CheckStream,
    CheckLine,
    CheckEntry,
    CheckBusyMissing,
    CheckBusyStale,
    CheckBusyDirtyCopy,
    CheckDecompData,
    CheckDecompMalformed,
    CheckDecompOrder,
    CheckDecompLatency,
    CheckThroughput,
    CheckCoverage,
    CheckWatchdog,
    CheckCount
  } check_e;

  typedef enum int {
    GenZero,
    GenSingle,
    GenRandom,
    GenCodes,
    GenLength,
    GenMix,
    GenSextEdge,
    GenKinds
  } gen_e;

  typedef enum int {
    DecompCanonical,
    DecompRtl,
    DecompPadding,
    DecompFree,
    DecompMalformed
  } decomp_source_e;

  typedef struct {
    int unsigned id;
    comp_in_t data;
    size_t size;
    ref_length_t length;
    line_t stored;
    longint unsigned accept_cycle;
  } line_item_t;

  typedef struct {
    line_item_t item;
    comp_idx_t entry;
    logic data_needed;
    longint unsigned due;
  } install_item_t;

  typedef struct {
    line_item_t item;
    comp_idx_t entry;
    longint unsigned due;
  } read_item_t;

  typedef struct {
    comp_idx_t entry;
    longint unsigned due;
  } release_item_t;

  typedef struct {
    int unsigned seq;
    stream_in_t stream;
    size_t size;
    line_t line;
    bit malformed;
    decomp_source_e source;
  } decomp_item_t;

  typedef struct {
    decomp_item_t item;
    bit half;
    longint unsigned accept_cycle;
  } decomp_expect_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned last_progress;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // DUT SIGNALS
  logic wr_valid;
  logic wr_ready;
  comp_in_t wr_data;
  logic fill_valid;
  logic fill_ready;
  comp_in_t fill_data;
  logic install_valid;
  logic install_ready;
  install_t install;
  logic install_done_valid;
  install_done_t install_done;
  logic [EntryWidth-1:0] rd_entry;
  line_t rd_stream;
  line_t rd_line;
  logic release_valid;
  logic [EntryWidth-1:0] release_entry;
  logic [Entries-1:0] busy_valid;
  logic [Entries-1:0][LineAddrWidth-1:0] busy_laddr;
  logic [Entries-1:0] busy_dirty_copy;

  logic dec_in_valid;
  logic dec_in_ready;
  stream_in_t dec_in_stream;
  size_t dec_in_size;
  ctx_t dec_in_ctx;
  logic dec_out_valid;
  beat_t dec_out_data;
  logic dec_out_malformed;
  ctx_t dec_out_ctx;
  logic dec_line_valid;
  line_t dec_line;
  logic dec_line_malformed;
  ctx_t dec_line_ctx;

  cf_comp #(
      .Cfg(Cfg),
      .comp_in_t(comp_in_t),
      .install_t(install_t),
      .install_done_t(install_done_t)
  ) u_comp (
      .clk_i(clk),
      .rst_ni(rst_n),
      .wr_valid_i(wr_valid),
      .wr_ready_o(wr_ready),
      .wr_i(wr_data),
      .fill_valid_i(fill_valid),
      .fill_ready_o(fill_ready),
      .fill_i(fill_data),
      .install_valid_o(install_valid),
      .install_ready_i(install_ready),
      .install_o(install),
      .install_done_valid_i(install_done_valid),
      .install_done_i(install_done),
      .rd_entry_i(rd_entry),
      .rd_stream_o(rd_stream),
      .rd_line_o(rd_line),
      .release_valid_i(release_valid),
      .release_entry_i(release_entry),
      .busy_valid_o(busy_valid),
      .busy_laddr_o(busy_laddr),
      .busy_dirty_copy_o(busy_dirty_copy)
  );

  cf_decomp #(
      .Cfg  (Cfg),
      .ctx_t(ctx_t)
  ) u_decomp (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_valid_i(dec_in_valid),
      .in_ready_o(dec_in_ready),
      .in_stream_i(dec_in_stream),
      .in_size_i(dec_in_size),
      .in_ctx_i(dec_in_ctx),
      .out_valid_o(dec_out_valid),
      .out_data_o(dec_out_data),
      .out_malformed_o(dec_out_malformed),
      .out_ctx_o(dec_out_ctx),
      .line_valid_o(dec_line_valid),
      .line_o(dec_line),
      .line_malformed_o(dec_line_malformed),
      .line_ctx_o(dec_line_ctx)
  );

  // KNOBS
  int unsigned wr_gap_max;
  int unsigned fill_gap_max;
  int unsigned ready_percent;
  int unsigned done_delay_max;
  int unsigned read_delay_max;
  int unsigned needed_percent;
  int unsigned poison_percent;
  int unsigned dec_gap_max;
  int unsigned garbage_percent;
  bit measure_comp;
  bit measure_decomp;

  // SCOREBOARD STATE
  line_item_t wr_pending[$];
  line_item_t fill_pending[$];
  line_item_t order_queue[$];
  install_item_t install_queue[$];
  read_item_t read_queue[$];
  release_item_t release_queue[$];
  decomp_item_t decomp_pending[$];
  decomp_expect_t decomp_expect[2][$];  // first halves, then whole lines
  int unsigned busy_expect[laddr_t];
  bit dirty_copy_of[laddr_t];
  int unsigned dirty_copy_cycles;
  bit entry_held[Entries];

  // COUNTERS
  int unsigned error_count[CheckCount];
  int unsigned total_errors;
  longint unsigned rng_state;
  int unsigned next_id;
  int unsigned next_seq;
  int unsigned lines_in;
  int unsigned headers_seen;
  int unsigned reads_checked;
  int unsigned decomp_lines;
  int unsigned decomp_rtl_lines;
  int unsigned decomp_malformed_lines;
  int unsigned example_lines;
  int unsigned model_lines;
  int unsigned size_count[RawSize+1];
  int unsigned code_count[4][8];
  int unsigned dict_index_count[LineWords];
  int unsigned upper_index_count[LineWords];
  int unsigned length_count[RefStreamBits+1];
  int unsigned same_cycle_accepts;
  int unsigned comp_busy_cycles;
  int unsigned comp_busy_accepts;
  int unsigned dec_busy_cycles;
  int unsigned dec_busy_accepts;
  longint unsigned latency_min;
  longint unsigned latency_max;
  bit latency_track;
  int unsigned dec_latency_ok;
  int unsigned dec_overlaps;  // cycles with a first half and a whole line out
  int unsigned dec_overlaps_mixed[2];  // of them, only the first half or only the line malformed

  // REPORTING
  function automatic void fail(check_e kind, string text);
    error_count[kind]++;
    total_errors++;
    if (error_count[kind] <= MessageLimit) begin
      $error("%s: %s", kind.name(), text);
    end
  endfunction

  function automatic longint unsigned wide(int unsigned value);
    return {32'b0, value};
  endfunction

  function automatic void progress();
    last_progress = cycle;
  endfunction

  // RANDOM NUMBERS
  function automatic logic [31:0] rand32();
    logic [63:0] product;
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    product = rng_state * 64'h2545_f491_4f6c_dd1d;
    return product[63:32];
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    if (limit == 0) begin
      return 0;
    end
    return rand32() % limit;
  endfunction

  function automatic logic [7:0] rand_byte();
    logic [31:0] value;
    value = rand32();
    return value[7:0];
  endfunction

  function automatic logic rand_bit();
    logic [31:0] value;
    value = rand32();
    return value[0];
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int unsigned i = 0; i < LineWords; i++) begin
      line[i*WordBits+:WordBits] = rand32();
    end
    return line;
  endfunction

  function automatic stream_in_t random_stream();
    line_t line;
    line = random_line();
    return line[StreamInBits-1:0];
  endfunction

  function automatic decomp_item_t empty_decomp(decomp_source_e source);
    decomp_item_t item;
    item.seq = 0;
    item.stream = '0;
    item.size = '0;
    item.line = '0;
    item.malformed = 1'b0;
    item.source = source;
    return item;
  endfunction

  // LINE GENERATORS
  function automatic ref_word_t sext_word(logic [7:0] value);
    return {{24{value[7]}}, value};
  endfunction

  function automatic ref_word_t literal_word();
    ref_word_t word;
    word = rand32();
    if (cf_ref_is_sext(word)) begin
      word[8] = ~word[8];
    end
    return word;
  endfunction

  function automatic line_t set_word(line_t line, int unsigned index, ref_word_t word);
    line_t result;
    result = line;
    result[index*WordBits+:WordBits] = word;
    return result;
  endfunction

  function automatic line_t line_from_codes(ref_codes_t codes);
    line_t line;
    ref_word_t word;
    ref_word_t base;
    logic [7:0] low;
    int unsigned limit;
    int unsigned pick;
    bit found;

    line = '0;
    for (int unsigned i = 0; i < LineWords; i++) begin
      limit = (i / GroupWords) * GroupWords;
      word  = literal_word();
      case (codes[i])
        CodeZero: word = '0;
        CodeDict: begin
          found = 1'b0;
          for (int unsigned attempt = 0; attempt < 8 && !found && limit > 0; attempt++) begin
            pick = rand_below(limit);
            if (cf_ref_word(line, pick) != '0) begin
              word  = cf_ref_word(line, pick);
              found = 1'b1;
            end
          end
        end
        CodeSext: begin
          low = rand_byte();
          if (chance(25)) begin
            low = chance(50) ? 8'h80 : 8'h7f;
          end
          if (low == 8'h00) begin
            low = 8'h01;
          end
          word = sext_word(low);
        end
        CodeUpper: begin
          if (limit > 0) begin
            base = cf_ref_word(line, rand_below(limit));
            low  = rand_byte();
            if (base[31:8] == 24'h000000) begin
              low[7] = 1'b1;
            end
            if (base[31:8] == 24'hffffff) begin
              low[7] = 1'b0;
            end
            word = {base[31:8], low};
          end
        end
        default:  word = literal_word();
      endcase
      line = set_word(line, i, word);
    end
    return line;
  endfunction

  function automatic logic [CodeBits-1:0] random_code(int unsigned index);
    if (index < GroupWords) begin
      case (rand_below(
          3
      ))
        0: return CodeZero;
        1: return CodeSext;
        default: return CodeLiteral;
      endcase
    end
    return CodeBits'(rand_below(5));
  endfunction

  // Picks codes whose payloads add up to length - 48, one nibble being the unit.
  function automatic ref_codes_t codes_for_length(int unsigned length);
    bit reach[LineWords+1][MaxUnits+1];
    int unsigned unit_of[5];
    logic [CodeBits-1:0] options[5];
    int unsigned option_count;
    int unsigned remaining;
    int unsigned choice;
    int unsigned nibbles;
    ref_codes_t codes;

    unit_of[0] = 0;
    unit_of[1] = 1;
    unit_of[2] = 2;
    unit_of[3] = 3;
    unit_of[4] = 8;
    for (int i = 0; i <= LineWords; i++) begin
      for (int t = 0; t <= MaxUnits; t++) begin
        reach[i][t] = (i == LineWords) && (t == 0);
      end
    end

    for (int i = LineWords - 1; i >= 0; i--) begin
      for (int t = 0; t <= MaxUnits; t++) begin
        for (int c = 0; c < 5; c++) begin
          if (i < GroupWords && (c == 1 || c == 3)) begin
            continue;
          end
          if (unit_of[c] <= t && reach[i+1][t-unit_of[c]]) begin
            reach[i][t] = 1'b1;
          end
        end
      end
    end

    codes = '0;
    remaining = (length - CodeFieldBits) / 4;
    if (!reach[0][remaining]) begin
      return codes;
    end
    for (int unsigned i = 0; i < LineWords; i++) begin
      option_count = 0;
      for (int c = 0; c < 5; c++) begin
        if (i < GroupWords && (c == 1 || c == 3)) begin
          continue;
        end
        if (unit_of[c] <= remaining && reach[i+1][remaining-unit_of[c]]) begin
          options[option_count] = CodeBits'(c);
          option_count++;
        end
      end
      choice   = rand_below(option_count);
      codes[i] = options[choice];
      nibbles  = unit_of[int'(options[choice])];
      remaining -= nibbles;
    end
    return codes;
  endfunction

  // Retries until the model picks the intended codes, which fails only by chance.
  function automatic line_t line_with_codes(ref_codes_t codes);
    line_t line;
    ref_enc_t encoded;
    for (int unsigned attempt = 0; attempt < 16; attempt++) begin
      line = line_from_codes(codes);
      encoded = cf_ref_encode(line);
      if (encoded.codes == codes) begin
        return line;
      end
    end
    return line;
  endfunction

  function automatic line_t line_with_length(int unsigned length);
    line_t line;
    ref_enc_t encoded;
    for (int unsigned attempt = 0; attempt < 16; attempt++) begin
      line = line_with_codes(codes_for_length(length));
      encoded = cf_ref_encode(line);
      if (int'(encoded.length) == length) begin
        return line;
      end
    end
    return line;
  endfunction

  function automatic line_t mix_line();
    ref_word_t pool[8];
    line_t line;
    pool[0] = '0;
    pool[1] = sext_word(rand_byte());
    pool[2] = literal_word();
    pool[3] = {pool[2][31:8], rand_byte()};
    pool[4] = literal_word();
    pool[5] = 32'hffff_ffff;
    pool[6] = {pool[4][31:8], rand_byte()};
    pool[7] = chance(50) ? 32'h0000_0080 : 32'hffff_ff7f;
    for (int unsigned i = 0; i < LineWords; i++) begin
      line = set_word(line, i, pool[rand_below(8)]);
    end
    return line;
  endfunction

  function automatic ref_word_t edge_word();
    case (rand_below(
        8
    ))
      0: return 32'hffff_ff80;
      1: return 32'h0000_007f;
      2: return 32'h0000_0080;
      3: return 32'hffff_ff7f;
      4: return 32'h0000_0001;
      5: return 32'hffff_ffff;
      6: return 32'h0000_0100;
      default: return 32'hffff_ff00;
    endcase
  endfunction

  function automatic line_t single_line();
    ref_word_t word;
    case (rand_below(
        3
    ))
      0: word = edge_word();
      1: word = sext_word(rand_byte());
      default: word = rand32();
    endcase
    if (word == '0) begin
      word = 32'h1;
    end
    return set_word('0, rand_below(LineWords), word);
  endfunction

  function automatic line_t sext_edge_line();
    line_t line;
    line = '0;
    for (int unsigned i = 0; i < LineWords; i++) begin
      if (chance(60)) begin
        line = set_word(line, i, edge_word());
      end
    end
    return line;
  endfunction

  function automatic line_t gen_line(gen_e kind);
    ref_codes_t  codes;
    int unsigned boundary;
    case (kind)
      GenZero: return '0;
      GenSingle: return single_line();
      GenRandom: return random_line();
      GenCodes: begin
        for (int unsigned i = 0; i < LineWords; i++) begin
          codes[i] = random_code(i);
        end
        return line_with_codes(codes);
      end
      GenLength: begin
        boundary = 128 * (1 + rand_below(3));
        return line_with_length(boundary - 8 + 4 * rand_below(5));
      end
      GenMix: return mix_line();
      default: return sext_edge_line();
    endcase
  endfunction

  function automatic line_t weighted_line();
    int unsigned roll;
    roll = rand_below(100);
    if (roll < 3) return gen_line(GenZero);
    if (roll < 10) return gen_line(GenSingle);
    if (roll < 25) return gen_line(GenRandom);
    if (roll < 55) return gen_line(GenCodes);
    if (roll < 75) return gen_line(GenLength);
    if (roll < 92) return gen_line(GenMix);
    return gen_line(GenSextEdge);
  endfunction

  // EXPECTED VALUES
  function automatic void note_coverage(ref_enc_t encoded);
    logic [CodeBits-1:0] code;
    logic [3:0] index;
    int unsigned offset;

    size_count[encoded.size]++;
    length_count[encoded.length]++;
    offset = CodeFieldBits;
    for (int unsigned i = 0; i < LineWords; i++) begin
      code = encoded.codes[i];
      code_count[i/GroupWords][code]++;
      index = encoded.stream[offset+:4];
      if (code == CodeDict) begin
        dict_index_count[index]++;
      end
      if (code == CodeUpper) begin
        upper_index_count[index]++;
      end
      offset += cf_ref_payload_bits(code);
    end
  endfunction

  function automatic line_item_t make_item(line_t line, bit poison);
    line_item_t item;
    ref_enc_t   encoded;
    ref_dec_t   decoded;

    encoded = cf_ref_encode(line);
    decoded = cf_ref_decode(encoded.stored, encoded.size);
    model_lines++;
    if (decoded.malformed || decoded.line != line) begin
      fail(CheckModel, $sformatf("model round trip of line %h", line));
    end

    item = '{default: '0};
    item.id = next_id;
    next_id++;
    item.data.laddr = laddr_t'(item.id * 32'h9e37_79b1);
    item.data.part = part_t'(rand32());
    item.data.line = line;
    item.data.dirty = rand_bit();
    item.data.poison = poison;
    item.data.ack = rand_bit();
    item.data.wslot = wslot_t'(rand32());
    item.data.prefetch = !item.data.dirty && !item.data.ack && !poison && rand_bit();
    // Taken from the line number, so that the random draws stay as they were.
    item.data.clean_fill = !item.data.dirty && !item.data.ack && !poison &&
        (item.data.prefetch || item.id % 3 == 0);
    item.data.dirty_copy = item.data.dirty && item.id % 4 == 1;
    item.length = encoded.length;
    if (poison) begin
      item.size   = size_t'(RawSize);
      item.stored = line;
    end else begin
      item.size   = encoded.size;
      item.stored = encoded.stored;
      note_coverage(encoded);
    end
    return item;
  endfunction

  task automatic push_item(line_item_t item, int unsigned port);
    if (port == 0) begin
      wr_pending.push_back(item);
    end else begin
      fill_pending.push_back(item);
    end
  endtask

  task automatic push_line(line_t line);
    push_item(make_item(line, chance(poison_percent)), rand_below(2));
  endtask

  // INPUT DRIVERS
  function automatic void accept_line(line_item_t item);
    line_item_t accepted;
    accepted = item;
    accepted.accept_cycle = cycle;
    if (order_queue.size() > 0 && order_queue[$].accept_cycle == cycle) begin
      same_cycle_accepts++;
    end
    order_queue.push_back(accepted);
    dirty_copy_of[item.data.laddr] = item.data.dirty_copy;
    if (busy_expect.exists(item.data.laddr)) begin
      busy_expect[item.data.laddr]++;
    end else begin
      busy_expect[item.data.laddr] = 1;
    end
    lines_in++;
    progress();
  endfunction

  line_item_t  wr_item;
  line_item_t  fill_item;
  int unsigned wr_gap;
  int unsigned fill_gap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
      wr_data  <= '0;
      wr_gap = 0;
    end else begin
      bit free;
      free = !wr_valid;
      if (wr_valid && wr_ready) begin
        accept_line(wr_item);
        free   = 1'b1;
        wr_gap = rand_below(wr_gap_max + 1);
      end
      if (free) begin
        wr_valid <= 1'b0;
        if (wr_gap > 0) begin
          wr_gap--;
        end else if (wr_pending.size() > 0) begin
          wr_item = wr_pending.pop_front();
          wr_valid <= 1'b1;
          wr_data  <= wr_item.data;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
      fill_data  <= '0;
      fill_gap = 0;
    end else begin
      bit free;
      free = !fill_valid;
      if (fill_valid && fill_ready) begin
        accept_line(fill_item);
        free = 1'b1;
        fill_gap = rand_below(fill_gap_max + 1);
      end
      if (free) begin
        fill_valid <= 1'b0;
        if (fill_gap > 0) begin
          fill_gap--;
        end else if (fill_pending.size() > 0) begin
          fill_item = fill_pending.pop_front();
          fill_valid <= 1'b1;
          fill_data  <= fill_item.data;
        end
      end
    end
  end

  // Throughput counts only cycles in which both inputs offer a line.
  always @(posedge clk) begin
    if (rst_n && measure_comp && wr_valid && fill_valid) begin
      comp_busy_cycles++;
      if ((wr_valid && wr_ready) || (fill_valid && fill_ready)) begin
        comp_busy_accepts++;
      end
    end
  end

  // INSTALL SIDE
  function automatic void receive_header();
    line_item_t item;
    install_item_t pending;
    int unsigned slot;
    longint unsigned due;

    headers_seen++;
    progress();
    if (order_queue.size() == 0) begin
      fail(CheckHeaderOrder, $sformatf("header for laddr %h with no line outstanding", install.laddr
           ));
      return;
    end

    // Lines accepted in the same cycle may install in either order.
    slot = 0;
    if (order_queue.size() > 1 && order_queue[1].accept_cycle == order_queue[0].accept_cycle &&
        order_queue[1].data.laddr == install.laddr) begin
      slot = 1;
    end
    item = order_queue[slot];
    if (item.data.laddr != install.laddr) begin
      fail(CheckHeaderOrder, $sformatf(
           "header laddr %h, expected %h (line %h)", install.laddr, item.data.laddr, item.data.line
           ));
      for (int unsigned i = 0; i < order_queue.size(); i++) begin
        if (order_queue[i].data.laddr == install.laddr) begin
          slot = i;
          item = order_queue[i];
          break;
        end
      end
    end
    order_queue.delete(slot);

    if (install.part != item.data.part || install.dirty != item.data.dirty ||
        install.poison != item.data.poison || install.ack != item.data.ack ||
        install.wslot != item.data.wslot || install.prefetch != item.data.prefetch ||
        install.clean_fill != item.data.clean_fill) begin
      fail(CheckHeaderField, $sformatf(
           {
             "laddr %h part/dirty/poison/ack/wslot/prefetch/clean %0d/%0d/%0d/%0d/%0d/%0d/%0d, ",
             "expected %0d/%0d/%0d/%0d/%0d/%0d/%0d"
           },
           install.laddr,
           install.part,
           install.dirty,
           install.poison,
           install.ack,
           install.wslot,
           install.prefetch,
           install.clean_fill,
           item.data.part,
           item.data.dirty,
           item.data.poison,
           item.data.ack,
           item.data.wslot,
           item.data.prefetch,
           item.data.clean_fill
           ));
    end
    if (install.size != item.size) begin
      fail(CheckSize, $sformatf(
           "line %h poison %0d: size %0d, expected %0d (length %0d)",
           item.data.line,
           item.data.poison,
           install.size,
           item.size,
           item.length
           ));
    end

    if (int'(install.entry) >= Entries || entry_held[install.entry]) begin
      fail(CheckEntry, $sformatf("header names entry %0d, which is not free", install.entry));
    end else begin
      entry_held[install.entry] = 1'b1;
    end

    if (latency_track) begin
      if (cycle - item.accept_cycle < latency_min) latency_min = cycle - item.accept_cycle;
      if (cycle - item.accept_cycle > latency_max) latency_max = cycle - item.accept_cycle;
    end

    due = cycle + wide(InstallMinDelay + rand_below(done_delay_max + 1));
    if (install_queue.size() > 0 && install_queue[$].due >= due) begin
      due = install_queue[$].due + 1;
    end
    pending.item = item;
    pending.entry = install.entry;
    pending.data_needed = chance(needed_percent);
    pending.due = due;
    install_queue.push_back(pending);
  endfunction

  function automatic void check_read(line_item_t item, comp_idx_t entry);
    decomp_item_t decomp;
    reads_checked++;
    progress();
    if (rd_line != item.data.line) begin
      fail(CheckLine, $sformatf("entry %0d rd_line %h, expected %h", entry, rd_line, item.data.line
           ));
    end
    if (item.size != '0 && rd_stream != item.stored) begin
      fail(CheckStream, $sformatf(
           "line %h size %0d: rd_stream %h, expected %h",
           item.data.line,
           item.size,
           rd_stream,
           item.stored
           ));
    end

    // Absent sub-blocks carry garbage at times because the decoder must ignore them.
    if (item.size != '0 && item.size < size_t'(RawSize) && !item.data.poison) begin
      decomp = empty_decomp(DecompRtl);
      decomp.stream = rd_stream[StreamInBits-1:0];
      if (chance(garbage_percent)) begin
        for (int unsigned b = int'(item.size) * SubBlockBits; b < StreamInBits; b++) begin
          decomp.stream[b] = rand_bit();
        end
      end
      decomp.size   = item.size;
      decomp.line   = item.data.line;
      decomp.source = DecompRtl;
      decomp_pending.push_back(decomp);
    end
  endfunction

  bit read_pending;
  line_item_t read_item;
  comp_idx_t read_entry;
  install_item_t done_item;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_ready <= 1'b0;
      install_done_valid <= 1'b0;
      install_done <= '0;
      rd_entry <= '0;
      release_valid <= 1'b0;
      release_entry <= '0;
      read_pending = 1'b0;
    end else begin
      read_item_t data_read;
      release_item_t release_plan;

      // sampled this edge
      if (install_valid && install_ready) begin
        receive_header();
      end
      if (read_pending) begin
        check_read(read_item, read_entry);
        read_pending = 1'b0;
      end
      if (install_done_valid) begin
        if (busy_expect.exists(done_item.item.data.laddr)) begin
          busy_expect.delete(done_item.item.data.laddr);
        end
        if (!install_done.data_needed) begin
          entry_held[install_done.entry] = 1'b0;
        end
        progress();
      end
      if (release_valid) begin
        entry_held[release_entry] = 1'b0;
      end

      // next cycle
      install_ready <= chance(ready_percent);
      install_done_valid <= 1'b0;
      release_valid <= 1'b0;

      if (install_queue.size() > 0 && install_queue[0].due <= cycle + 1) begin
        done_item = install_queue.pop_front();
        install_done_valid <= 1'b1;
        install_done.entry <= done_item.entry;
        install_done.data_needed <= done_item.data_needed;
        if (done_item.data_needed) begin
          data_read.item  = done_item.item;
          data_read.entry = done_item.entry;
          data_read.due   = cycle + wide(2 + rand_below(read_delay_max + 1));
          read_queue.push_back(data_read);
        end else begin
          rd_entry <= done_item.entry;
          read_item = done_item.item;
          read_entry = done_item.entry;
          read_pending = 1'b1;
        end
      end

      if (!read_pending && read_queue.size() > 0 && read_queue[0].due <= cycle + 1) begin
        data_read = read_queue.pop_front();
        rd_entry <= data_read.entry;
        read_item = data_read.item;
        read_entry = data_read.entry;
        read_pending = 1'b1;
        release_plan.entry = data_read.entry;
        release_plan.due = cycle + 2;
        release_queue.push_back(release_plan);
      end

      if (release_queue.size() > 0 && release_queue[0].due <= cycle + 1) begin
        release_plan = release_queue.pop_front();
        release_valid <= 1'b1;
        release_entry <= release_plan.entry;
      end
    end
  end

  // Busy flags are compared after each edge, against lines accepted before it.
  always @(negedge clk) begin
    if (rst_n) begin
      foreach (busy_expect[laddr]) begin
        bit found;
        found = 1'b0;
        for (int unsigned i = 0; i < Entries; i++) begin
          if (busy_valid[i] && busy_laddr[i] == laddr) begin
            found = 1'b1;
          end
        end
        if (!found) begin
          fail(CheckBusyMissing, $sformatf("laddr %h held but not shown busy", laddr));
        end
      end
      for (int unsigned i = 0; i < Entries; i++) begin
        if (busy_valid[i] && !busy_expect.exists(busy_laddr[i])) begin
          fail(CheckBusyStale, $sformatf(
               "busy entry %0d shows laddr %h, which is not held", i, busy_laddr[i]));
        end
      end
      // An entry made from a dirty cached copy shows it while busy, and a free entry never.
      for (int unsigned i = 0; i < Entries; i++) begin
        bit expected;
        expected = busy_valid[i] && dirty_copy_of.exists(busy_laddr[i]) &&
            dirty_copy_of[busy_laddr[i]];
        if (busy_dirty_copy[i] !== expected) begin
          fail(CheckBusyDirtyCopy, $sformatf(
               "entry %0d of laddr %h shows dirty copy %b, expected %b", i, busy_laddr[i],
               busy_dirty_copy[i], expected));
        end
        dirty_copy_cycles += int'(expected);
      end
    end
  end

  // DECOMPRESSOR DRIVER
  decomp_item_t dec_item;
  int unsigned  dec_gap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_in_valid <= 1'b0;
      dec_in_stream <= '0;
      dec_in_size <= '0;
      dec_in_ctx <= '0;
      dec_gap = 0;
    end else begin
      bit free;
      decomp_expect_t expect_half;
      free = !dec_in_valid;
      if (measure_decomp && dec_in_valid) begin
        dec_busy_cycles++;
        if (dec_in_ready) begin
          dec_busy_accepts++;
        end
      end
      if (dec_in_valid && dec_in_ready) begin
        expect_half.item = dec_item;
        expect_half.accept_cycle = cycle;
        expect_half.half = 1'b0;
        decomp_expect[0].push_back(expect_half);
        expect_half.half = 1'b1;
        decomp_expect[1].push_back(expect_half);
        free = 1'b1;
        dec_gap = rand_below(dec_gap_max + 1);
        progress();
      end
      if (free) begin
        dec_in_valid <= 1'b0;
        if (dec_gap > 0) begin
          dec_gap--;
        end else if (decomp_pending.size() > 0) begin
          dec_item = decomp_pending.pop_front();
          dec_item.seq = next_seq;
          next_seq++;
          dec_in_valid <= 1'b1;
          dec_in_stream <= dec_item.stream;
          dec_in_size <= dec_item.size;
          dec_in_ctx <= ctx_t'(dec_item.seq);
        end
      end
    end
  end

  // The first half of one line and the whole of the line before it can come in one cycle.
  task automatic check_decomp(bit half, beat_t data, line_t line, bit malformed, ctx_t ctx);
    decomp_expect_t expected;
    beat_t want;
    longint unsigned latency;
    progress();
    if (decomp_expect[half].size() == 0) begin
      fail(CheckDecompOrder, $sformatf("output half %0d ctx %0d with no line outstanding", half, ctx
           ));
      return;
    end
    expected = decomp_expect[half].pop_front();
    want = expected.item.line[half*BeatBits+:BeatBits];
    latency = cycle - expected.accept_cycle;
    if (ctx != ctx_t'(expected.item.seq)) begin
      fail(CheckDecompOrder, $sformatf(
           "output half %0d ctx %0d, expected ctx %0d", half, ctx, expected.item.seq));
    end
    if (latency != wide(DecompLatency + half)) begin
      fail(CheckDecompLatency, $sformatf(
           "half %0d out %0d cycles after the input, expected %0d",
           half,
           latency,
           DecompLatency + half
           ));
    end else begin
      dec_latency_ok++;
    end
    if (expected.item.malformed) begin
      if (!malformed) begin
        fail(CheckDecompMalformed, $sformatf(
             "malformed stream %h size %0d not flagged on half %0d",
             expected.item.stream,
             expected.item.size,
             half
             ));
      end
    end else begin
      if (malformed) begin
        fail(CheckDecompMalformed, $sformatf(
             "%s stream %h size %0d flagged malformed on half %0d",
             expected.item.source.name(),
             expected.item.stream,
             expected.item.size,
             half
             ));
      end
      if (data != want) begin
        fail(CheckDecompData, $sformatf(
             "%s stream %h size %0d half %0d: data %h, expected %h",
             expected.item.source.name(),
             expected.item.stream,
             expected.item.size,
             half,
             data,
             want
             ));
      end
      if (half && line != expected.item.line) begin
        fail(CheckDecompData, $sformatf(
             "%s stream %h size %0d: line %h, expected %h",
             expected.item.source.name(),
             expected.item.stream,
             expected.item.size,
             line,
             expected.item.line
             ));
      end
    end
    if (half) begin
      decomp_lines++;
      if (expected.item.source == DecompRtl) decomp_rtl_lines++;
      if (expected.item.malformed) decomp_malformed_lines++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && dec_out_valid) begin
      check_decomp(1'b0, dec_out_data, '0, dec_out_malformed, dec_out_ctx);
    end
    if (rst_n && dec_line_valid) begin
      check_decomp(1'b1, dec_line[BeatBits+:BeatBits], dec_line, dec_line_malformed, dec_line_ctx);
    end
    if (rst_n && dec_out_valid && dec_line_valid) begin
      dec_overlaps++;
      if (dec_out_malformed && !dec_line_malformed) dec_overlaps_mixed[0]++;
      if (!dec_out_malformed && dec_line_malformed) dec_overlaps_mixed[1]++;
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (rst_n && cycle - last_progress > wide(WatchdogCycles)) begin
      fail(CheckWatchdog, $sformatf(
           "no progress for %0d cycles: %0d lines waiting for a header, %0d for install_done, %0d decoder outputs outstanding",
           WatchdogCycles,
           order_queue.size(),
           install_queue.size(),
           decomp_expect[1].size()
           ));
      print_summary();
      $finish;
    end
  end

  // DECOMPRESSOR STIMULUS
  function automatic line_t compressible_line();
    line_t line;
    ref_enc_t encoded;
    for (int unsigned attempt = 0; attempt < 64; attempt++) begin
      line = chance(50) ? gen_line(GenLength) : weighted_line();
      encoded = cf_ref_encode(line);
      if (encoded.size != '0 && encoded.size < size_t'(RawSize)) begin
        return line;
      end
    end
    return set_word('0, 0, 32'h1);
  endfunction

  function automatic decomp_item_t canonical_decomp(bit padding_garbage);
    decomp_item_t item;
    ref_enc_t encoded;
    item = empty_decomp(DecompCanonical);
    item.line = compressible_line();
    encoded = cf_ref_encode(item.line);
    item.size = encoded.size;
    item.stream = encoded.stored[StreamInBits-1:0];
    item.source = DecompCanonical;
    if (padding_garbage) begin
      for (int unsigned b = int'(encoded.length); b < StreamInBits; b++) begin
        item.stream[b] = rand_bit();
      end
      item.source = DecompPadding;
    end
    return item;
  endfunction

  // Random codes and payloads that obey every rule but need not be the encoder's choice.
  function automatic ref_packed_t free_stream(output ref_codes_t codes,
                                              output ref_payloads_t payloads);
    ref_packed_t packed_stream;
    int unsigned limit;
    for (int unsigned attempt = 0; attempt < 64; attempt++) begin
      for (int unsigned i = 0; i < LineWords; i++) begin
        limit = (i / GroupWords) * GroupWords;
        codes[i] = random_code(i);
        if (codes[i] == CodeLiteral && chance(50)) begin
          codes[i] = CodeZero;
        end
        payloads[i] = rand32();
        if (codes[i] == CodeDict || codes[i] == CodeUpper) begin
          payloads[i][3:0] = 4'(rand_below(limit));
        end
      end
      packed_stream = cf_ref_pack(codes, payloads);
      if (int'(packed_stream.length) <= MaxCompressedBits) begin
        return packed_stream;
      end
    end
    codes = '0;
    payloads = '0;
    return cf_ref_pack(codes, payloads);
  endfunction

  function automatic decomp_item_t free_decomp();
    decomp_item_t item;
    ref_codes_t codes;
    ref_payloads_t payloads;
    ref_packed_t packed_stream;
    ref_dec_t decoded;
    int unsigned least;
    item = empty_decomp(DecompFree);
    packed_stream = free_stream(codes, payloads);
    least = (int'(packed_stream.length) + SubBlockBits - 1) / SubBlockBits;
    item.size = size_t'(least + rand_below(4 - least));
    item.stream = packed_stream.stream[StreamInBits-1:0];
    for (int unsigned b = int'(item.size) * SubBlockBits; b < StreamInBits; b++) begin
      item.stream[b] = rand_bit();
    end
    decoded = cf_ref_decode(LineBits'(item.stream), item.size);
    if (decoded.malformed) begin
      fail(CheckModel, $sformatf(
           "valid free stream %h size %0d decoded as malformed", item.stream, item.size));
    end
    item.line   = decoded.line;
    item.source = DecompFree;
    return item;
  endfunction

  function automatic decomp_item_t malformed_decomp();
    decomp_item_t item;
    ref_codes_t codes;
    ref_payloads_t payloads;
    ref_packed_t packed_stream;
    ref_enc_t encoded;
    ref_dec_t decoded;
    int unsigned word;
    int unsigned limit;
    int unsigned sub_blocks;

    item = empty_decomp(DecompMalformed);
    item.malformed = 1'b1;
    item.source = DecompMalformed;
    case (rand_below(
        3
    ))
      0: begin
        // reserved code in a valid stream
        packed_stream = free_stream(codes, payloads);
        codes[rand_below(LineWords)] = CodeBits'(5 + rand_below(3));
        packed_stream = cf_ref_pack(codes, payloads);
        item.size = size_t'(1 + rand_below(3));
        item.stream = packed_stream.stream[StreamInBits-1:0];
      end
      1: begin
        // DICT or UPPER index not below 4g
        do begin
          packed_stream = free_stream(codes, payloads);
          word = rand_below(LineWords);
          limit = (word / GroupWords) * GroupWords;
          codes[word] = chance(50) ? CodeDict : CodeUpper;
          payloads[word][3:0] = 4'(limit + rand_below(LineWords - limit));
          packed_stream = cf_ref_pack(codes, payloads);
        end while (int'(packed_stream.length) > MaxCompressedBits);
        item.size   = size_t'(RawSize - 1);
        item.stream = packed_stream.stream[StreamInBits-1:0];
      end
      default: begin
        // stream longer than the sub-blocks present, often by one nibble
        sub_blocks = 1 + rand_below(3);
        do begin
          if (chance(50)) begin
            encoded = cf_ref_encode(line_with_length(sub_blocks * SubBlockBits + 4));
          end else begin
            encoded =
                cf_ref_encode(line_with_length(sub_blocks * SubBlockBits + 4 + 4 * rand_below(40)));
          end
        end while (int'(encoded.length) <= sub_blocks * SubBlockBits);
        item.size   = size_t'(sub_blocks);
        item.stream = encoded.stream[StreamInBits-1:0];
        for (int unsigned b = sub_blocks * SubBlockBits; b < StreamInBits; b++) begin
          item.stream[b] = rand_bit();
        end
      end
    endcase

    decoded = cf_ref_decode(LineBits'(item.stream), item.size);
    if (!decoded.malformed) begin
      fail(CheckModel, $sformatf(
           "malformed stream %h size %0d passed the model", item.stream, item.size));
    end
    return item;
  endfunction

  // DIRECTED LINES
  task automatic push_directed();
    line_t line;
    ref_word_t value;
    ref_word_t other;
    int unsigned later;
    ref_word_t edges[8];

    // zero lines, one of them poisoned
    push_item(make_item('0, 1'b0), 0);
    push_item(make_item('0, 1'b0), 1);
    push_item(make_item('0, 1'b1), 0);

    // one nonzero word in every position
    for (int unsigned i = 0; i < LineWords; i++) begin
      push_item(make_item(set_word('0, i, 32'h1), 1'b0), i % 2);
      push_item(make_item(set_word('0, i, 32'h0000_0080), 1'b0), i % 2);
      push_item(make_item(set_word('0, i, 32'hdead_beef), 1'b0), (i + 1) % 2);
    end

    // SEXT boundaries alone and next to a word sharing the upper bytes
    edges[0] = 32'hffff_ff80;
    edges[1] = 32'h0000_007f;
    edges[2] = 32'h0000_0080;
    edges[3] = 32'hffff_ff7f;
    edges[4] = 32'hffff_ff81;
    edges[5] = 32'h0000_007e;
    edges[6] = 32'h0000_0081;
    edges[7] = 32'hffff_ff00;
    for (int unsigned e = 0; e < 8; e++) begin
      push_item(make_item(set_word('0, 0, edges[e]), 1'b0), e % 2);
      line = set_word('0, 1, 32'h0000_0001);
      line = set_word(line, 2, 32'hffff_ff01);
      line = set_word(line, 3, 32'h1234_5678);
      line = set_word(line, 4 + e, edges[e]);
      line = set_word(line, 12 + (e % 4), edges[e]);
      push_item(make_item(line, 1'b0), e % 2);
    end

    // DICT at every index, alone and with a later copy in an earlier group
    for (int unsigned j = 0; j < 12; j++) begin
      later = ((j / GroupWords) + 1) * GroupWords;
      for (int unsigned tie = 0; tie < 2; tie++) begin
        line = '0;
        for (int unsigned i = 0; i < later; i++) begin
          line = set_word(line, i, literal_word());
        end
        value = literal_word();
        line  = set_word(line, j, value);
        if (tie == 1 && j + 1 < later) begin
          line = set_word(line, later - 1, value);
        end
        line = set_word(line, later + rand_below(LineWords - later), value);
        line = set_word(line, LineWords - 1, value);
        push_item(make_item(line, 1'b0), tie);
      end
    end

    // UPPER at every index, alone and with a tie
    for (int unsigned j = 0; j < 12; j++) begin
      later = ((j / GroupWords) + 1) * GroupWords;
      for (int unsigned tie = 0; tie < 2; tie++) begin
        line = '0;
        for (int unsigned i = 0; i < later; i++) begin
          line = set_word(line, i, literal_word());
        end
        value = literal_word();
        line  = set_word(line, j, value);
        if (tie == 1 && j + 1 < later) begin
          other = value;
          other[7:0] = value[7:0] + 8'h01;
          line = set_word(line, later - 1, other);
        end
        other = value;
        other[7:0] = value[7:0] ^ 8'h5a;
        line = set_word(line, LineWords - 1, other);
        push_item(make_item(line, 1'b0), tie);
      end
    end

    // DICT ahead of SEXT, SEXT ahead of UPPER
    line = set_word('0, 0, 32'h0000_0005);
    line = set_word(line, 4, 32'h0000_0005);
    line = set_word(line, 5, 32'hffff_ff00);
    line = set_word(line, 8, 32'hffff_ff85);
    line = set_word(line, 9, 32'hffff_ff05);
    push_item(make_item(line, 1'b0), 0);

    // streams around each sub-block boundary and the raw threshold
    for (int unsigned boundary = 1; boundary <= 3; boundary++) begin
      for (int unsigned offset = 0; offset < 5; offset++) begin
        for (int unsigned copy = 0; copy < 3; copy++) begin
          push_item(make_item(line_with_length(boundary * SubBlockBits - 8 + 4 * offset), 1'b0),
                    copy % 2);
        end
      end
    end
    push_item(make_item(line_with_length(CodeFieldBits + 4), 1'b0), 0);
    push_item(make_item(random_line(), 1'b0), 1);
    push_item(make_item(random_line(), 1'b1), 0);
    push_item(make_item(line_with_length(200), 1'b1), 1);
  endtask

  // EXAMPLES FILE
  function automatic line_t example_line(int unsigned index);
    line_t line;
    line = '0;
    case (index)
      0: line = '0;
      1: line = set_word('0, 0, 32'h0000_0001);
      2: begin
        line = set_word('0, 0, 32'h1234_5678);
        line = set_word(line, 4, 32'h1234_5678);
      end
      3: begin
        line = set_word('0, 0, 32'h1234_5678);
        line = set_word(line, 4, 32'h1234_56ab);
      end
      4: begin
        for (int unsigned i = 0; i < LineWords; i++) begin
          line = set_word(line, i, 32'hdead_beef);
        end
      end
      5: begin
        for (int unsigned i = 0; i < LineWords; i++) begin
          line = set_word(line, i, 32'hffff_ff80 + i);
        end
      end
      6: begin
        line = set_word('0, 0, 32'h0000_0080);
        line = set_word(line, 1, 32'hffff_ff7f);
        line = set_word(line, 4, 32'h0000_00ff);
        line = set_word(line, 5, 32'hffff_ff80);
        line = set_word(line, 8, 32'h0000_0080);
        line = set_word(line, 12, 32'hffff_ff00);
      end
      7: line = line_with_length(128);
      8: line = line_with_length(132);
      9: line = line_with_length(256);
      10: line = line_with_length(260);
      11: line = line_with_length(384);
      12: line = line_with_length(388);
      13: line = random_line();
      default: line = mix_line();
    endcase
    return line;
  endfunction

  task automatic write_examples(string path, int unsigned seed);
    int fd;
    line_t line;
    ref_enc_t encoded;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      fail(CheckExamples, $sformatf("cannot write %s", path));
      return;
    end
    $fdisplay(
        fd,
        "# Written by tb_cf_comp +seed=%0d +write_examples=FILE from cf_ref_encode (cf_ref_comp_pkg), not edited by hand.",
        seed);
    $fdisplay(fd, "# line size length stored (line and stored sub-blocks as 512-bit hex)");
    for (int unsigned i = 0; i < 16; i++) begin
      line = example_line(i);
      encoded = cf_ref_encode(line);
      $fdisplay(fd, "%h %0d %0d %h", line, encoded.size, encoded.length, encoded.stored);
    end
    $fclose(fd);
  endtask

  task automatic push_examples(string path);
    int fd;
    int fields;
    string text;
    line_t line;
    line_t stored;
    int size;
    int length;
    line_item_t item;
    ref_enc_t encoded;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail(CheckExamples, $sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(
        fd
    )) begin
      text = "";
      void'($fgets(text, fd));
      if (text.len() == 0 || text[0] == "#" || text[0] == "\n") begin
        continue;
      end
      fields = $sscanf(text, "%h %d %d %h", line, size, length, stored);
      if (fields != 4) begin
        fail(CheckExamples, $sformatf("unparsed line in %s: %s", path, text));
        continue;
      end

      encoded = cf_ref_encode(line);
      if (int'(encoded.size) != size || int'(encoded.length) != length || encoded.stored != stored)
      begin
        fail(CheckExamples, $sformatf("model disagrees with the examples file on line %h", line));
      end
      item = make_item(line, 1'b0);
      item.size = size_t'(size);
      item.stored = stored;
      push_item(item, example_lines % 2);
      example_lines++;
    end
    $fclose(fd);
    if (example_lines < 8) begin
      fail(CheckExamples, $sformatf("only %0d examples in %s", example_lines, path));
    end
  endtask

  // MODEL SELF-TEST
  task automatic check_model_case(line_t line, int unsigned size, int unsigned length,
                                  ref_stream_t stream);
    ref_enc_t encoded;
    encoded = cf_ref_encode(line);
    if (int'(encoded.size) != size || int'(encoded.length) != length || encoded.stream != stream)
    begin
      fail(CheckModel, $sformatf(
           "line %h: size %0d length %0d stream %h, expected %0d %0d %h",
           line,
           encoded.size,
           encoded.length,
           encoded.stream,
           size,
           length,
           stream
           ));
    end
  endtask

  task automatic model_self_test(int unsigned count);
    line_t line;
    ref_enc_t encoded;
    ref_dec_t decoded;

    // hand-computed streams
    check_model_case('0, 0, 48, '0);
    check_model_case(set_word('0, 0, 32'h1), 1, 56,
                     (ref_stream_t'(8'h01) << 48) | ref_stream_t'(3'b010));
    line = set_word('0, 0, 32'h1234_5678);
    line = set_word(line, 4, 32'h1234_5678);
    check_model_case(line, 1, 84, (ref_stream_t'(32'h1234_5678) << 48) | ref_stream_t'(16'h1004));
    line = set_word(line, 4, 32'h1234_56ab);
    check_model_case(line, 1, 92,
                     (ref_stream_t'(12'hab0) << 80) |
                     (ref_stream_t'(32'h1234_5678) << 48) | ref_stream_t'(16'h3004));
    line = set_word('0, 4, 32'h0000_0080);
    check_model_case(line, 1, 60, (ref_stream_t'(12'h800) << 48) | ref_stream_t'(16'h3000));
    line = set_word('0, 0, 32'h0000_0080);
    check_model_case(line, 1, 80, (ref_stream_t'(32'h80) << 48) | ref_stream_t'(3'b100));
    line = set_word('0, 15, 32'hffff_ff80);
    check_model_case(line, 1, 56, (ref_stream_t'(8'h80) << 48) | (ref_stream_t'(3'b010) << 45));

    // decoder on hand-made faults
    decoded = cf_ref_decode(LineBits'(3'b101), 1);
    if (!decoded.malformed) fail(CheckModel, "reserved code accepted");
    decoded = cf_ref_decode(LineBits'(16'h1000) | (LineBits'(4'h4) << 48), 1);
    if (!decoded.malformed) fail(CheckModel, "DICT index 4 in group 1 accepted");
    decoded = cf_ref_decode(LineBits'(16'h1000), 1);
    if (decoded.malformed) fail(CheckModel, "DICT index 0 in group 1 rejected");

    for (int unsigned n = 0; n < count; n++) begin
      line = weighted_line();
      encoded = cf_ref_encode(line);
      decoded = cf_ref_decode(encoded.stored, encoded.size);
      if (decoded.malformed || decoded.line != line) begin
        fail(CheckModel, $sformatf("round trip of line %h", line));
      end
    end
  endtask

  // PHASES
  task automatic set_knobs(int unsigned gap, int unsigned ready, int unsigned done_delay,
                           int unsigned needed);
    wr_gap_max = gap;
    fill_gap_max = gap;
    ready_percent = ready;
    done_delay_max = done_delay;
    read_delay_max = done_delay;
    needed_percent = needed;
    dec_gap_max = gap;
  endtask

  function automatic bit drained();
    bit held;
    held = 1'b0;
    for (int unsigned i = 0; i < Entries; i++) begin
      held |= entry_held[i];
    end
    return wr_pending.size() == 0 && fill_pending.size() == 0 && !wr_valid && !fill_valid &&
        order_queue.size() == 0 && install_queue.size() == 0 && read_queue.size() == 0 &&
        release_queue.size() == 0 && !read_pending && !held && decomp_pending.size() == 0 &&
        !dec_in_valid && decomp_expect[1].size() == 0;
  endfunction

  task automatic wait_drained();
    do begin
      @(posedge clk);
    end while (!drained());
    repeat (4) @(posedge clk);
  endtask

  task automatic run_decomp_direct(int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned roll;
      roll = rand_below(100);
      if (roll < 55) decomp_pending.push_back(canonical_decomp(1'b0));
      else if (roll < 70) decomp_pending.push_back(canonical_decomp(1'b1));
      else if (roll < 85) decomp_pending.push_back(free_decomp());
      else decomp_pending.push_back(malformed_decomp());
      while (decomp_pending.size() > 16) @(posedge clk);
    end
    wait_drained();
  endtask

  task automatic run_comp_latency();
    set_knobs(0, 100, 0, 50);
    latency_min   = '1;
    latency_max   = 0;
    latency_track = 1'b1;
    for (int unsigned n = 0; n < 8; n++) begin
      push_item(make_item(weighted_line(), 1'b0), n % 2);
      wait_drained();
    end
    latency_track = 1'b0;
  endtask

  task automatic run_random(int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      if (n % 2000 == 0) begin
        case (rand_below(
            4
        ))
          0: set_knobs(0, 100, 2, 50);
          1: set_knobs(2, 70, 6, 50);
          2: set_knobs(6, 40, 20, 80);
          default: set_knobs(1, 90, 12, 20);
        endcase
      end
      push_line(weighted_line());
      while (wr_pending.size() + fill_pending.size() > 8) @(posedge clk);
    end
    wait_drained();
  endtask

  task automatic run_comp_throughput();
    set_knobs(0, 100, 0, 0);
    for (int unsigned n = 0; n < ThroughputLines; n++) begin
      push_item(make_item(weighted_line(), 1'b0), 0);
      push_item(make_item(weighted_line(), 1'b0), 1);
    end
    latency_min   = '1;
    latency_max   = 0;
    latency_track = 1'b1;
    measure_comp  = 1'b1;
    wait_drained();
    measure_comp  = 1'b0;
    latency_track = 1'b0;
    if (comp_busy_accepts * 2 + 2 < comp_busy_cycles) begin
      fail(CheckThroughput, $sformatf(
           "compressor took %0d lines in %0d cycles with both inputs busy",
           comp_busy_accepts,
           comp_busy_cycles
           ));
    end
  endtask

  task automatic run_decomp_throughput();
    set_knobs(0, 100, 0, 0);
    for (int unsigned n = 0; n < 2 * ThroughputLines; n++) begin
      decomp_pending.push_back(canonical_decomp(1'b0));
    end
    measure_decomp = 1'b1;
    wait_drained();
    measure_decomp = 1'b0;
    if (dec_busy_accepts != dec_busy_cycles) begin
      fail(CheckThroughput, $sformatf(
           "decompressor took %0d lines in %0d cycles of valid input",
           dec_busy_accepts,
           dec_busy_cycles
           ));
    end
    if (dec_overlaps == 0) begin
      fail(CheckThroughput, "no cycle with the first half of one line and the whole of another");
    end
  endtask

  task automatic check_coverage();
    int unsigned boundaries[9];
    boundaries = '{124, 128, 132, 252, 256, 260, 380, 384, 388};
    if (dirty_copy_cycles == 0) fail(CheckCoverage, "no busy entry made from a dirty copy");
    for (int unsigned s = 0; s <= RawSize; s++) begin
      if (size_count[s] == 0) fail(CheckCoverage, $sformatf("no line of size %0d", s));
    end
    if (dec_overlaps_mixed[0] == 0 || dec_overlaps_mixed[1] == 0) begin
      fail(CheckCoverage, $sformatf(
           "malformed and good lines met in the decompressor output %0d and %0d times",
           dec_overlaps_mixed[0],
           dec_overlaps_mixed[1]
           ));
    end
    for (int unsigned g = 0; g < 4; g++) begin
      for (int unsigned c = 0; c < 5; c++) begin
        if (g == 0 && (CodeBits'(c) == CodeDict || CodeBits'(c) == CodeUpper)) continue;
        if (code_count[g][c] == 0) fail(CheckCoverage, $sformatf("no code %0d in group %0d", c, g));
      end
    end
    for (int unsigned j = 0; j < 12; j++) begin
      if (dict_index_count[j] == 0) fail(CheckCoverage, $sformatf("no DICT index %0d", j));
      if (upper_index_count[j] == 0) fail(CheckCoverage, $sformatf("no UPPER index %0d", j));
    end
    foreach (boundaries[b]) begin
      if (length_count[boundaries[b]] == 0) begin
        fail(CheckCoverage, $sformatf("no stream of length %0d", boundaries[b]));
      end
    end
  endtask

  function automatic void print_summary();
    $display(
        "tb_cf_comp: %0d lines in, %0d headers, %0d entry reads, %0d decoded (%0d from the compressor, %0d malformed), %0d examples, %0d model lines",
        lines_in, headers_seen, reads_checked, decomp_lines, decomp_rtl_lines,
        decomp_malformed_lines, example_lines, model_lines);
    $display("tb_cf_comp: sizes 0..4 = %0d %0d %0d %0d %0d, same-cycle accepts %0d", size_count[0],
             size_count[1], size_count[2], size_count[3], size_count[4], same_cycle_accepts);
    $display(
        "tb_cf_comp: compressor %0d lines in %0d cycles with both inputs busy, latency %0d to %0d cycles to the header",
        comp_busy_accepts, comp_busy_cycles, latency_min, latency_max);
    $display(
        "tb_cf_comp: decompressor %0d lines in %0d cycles of valid input, %0d halves on time, %0d overlaps (%0d and %0d with one line malformed)",
        dec_busy_accepts, dec_busy_cycles, dec_latency_ok, dec_overlaps, dec_overlaps_mixed[0],
        dec_overlaps_mixed[1]);
    for (int k = 0; k < CheckCount; k++) begin
      check_e kind;
      kind = check_e'(k);
      if (error_count[k] > 0) begin
        $display("tb_cf_comp: %0d failures of %s", error_count[k], kind.name());
      end
    end
    $display("tb_cf_comp: %0d errors in %0d cycles", total_errors, cycle);
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
  endfunction

  // MAIN
  initial begin
    int unsigned lines;
    int unsigned seed;
    string examples;
    string written;

    if (!$value$plusargs("lines=%d", lines)) lines = DefaultLines;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    if (!$value$plusargs("examples=%s", examples)) begin
      string root;
      examples = `CF_EXAMPLES_FILE;
      if ($value$plusargs("cf_root=%s", root)) begin
        examples = {root, "/dv/tests/cases/compression_examples.txt"};
      end
    end
    rng_state = {32'h9e37_79b9, seed} ^ 64'h0123_4567_89ab_cdef;
    $display("tb_cf_comp: seed %0d, %0d lines", seed, lines);

    last_progress = 0;
    rst_n = 1'b0;
    set_knobs(0, 100, 0, 50);
    poison_percent  = 3;
    garbage_percent = 50;

    if ($value$plusargs("write_examples=%s", written)) begin
      write_examples(written, seed);
      $finish;
    end

    model_self_test(lines);
    model_lines = 0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    progress();

    run_decomp_direct(lines / 5 + 100);
    push_examples(examples);
    wait_drained();
    run_comp_latency();
    push_directed();
    wait_drained();
    run_random(lines);
    run_comp_throughput();
    run_decomp_throughput();
    check_coverage();

    print_summary();
    $finish;
  end

  // ASSERTIONS
  install_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    install_valid && !install_ready |=> install_valid && $stable(
      install
  ));

  install_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {install_valid, wr_ready, fill_ready, busy_valid, dec_in_ready, dec_out_valid, dec_line_valid}
  ));

  install_fields_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) install_valid |-> !$isunknown(install));

  half_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) dec_out_valid |=> dec_line_valid);

  half_after_a :
  assert property (@(posedge clk) disable iff (!rst_n) dec_line_valid |-> $past(dec_out_valid));

  decomp_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) dec_out_valid |-> !$isunknown(
      {dec_out_data, dec_out_malformed, dec_out_ctx}
  ));

  line_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) dec_line_valid |-> !$isunknown(
      {dec_line, dec_line_malformed, dec_line_ctx}
  ));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
