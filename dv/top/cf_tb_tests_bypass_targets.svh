// BYPASS TARGETS
localparam logic [11:0] TargetBypassCtrl = 12'h098;
localparam logic [11:0] TargetBypassStatus = 12'h09C;
localparam logic [11:0] TargetCntBypass = 12'h150;
localparam logic [11:0] TargetCntLowPriority = 12'h154;
localparam int unsigned TargetMinSizeShift = 4;
localparam int unsigned TargetAwareShift = 16;
localparam int unsigned TargetMinSize = 4;

localparam int unsigned MixedIds = 16;
localparam int unsigned MixedHotLines = 16;  // one-sub-block lines per set, one per super-block
localparam int unsigned MixedRawLines = 2;  // raw lines per set and round, each read once
localparam int unsigned MixedRounds = 10;
localparam int unsigned DuelingReadCutPct = 35;
localparam int unsigned DuelingRowCutPct = 50;
localparam int unsigned AwareReadCutPct = 40;
localparam int unsigned InstallSettle = 100;

localparam int unsigned PhaseLines = SetSlots / RawSize / 2;  // raw lines per set, half the cache
localparam int unsigned PhaseRounds = 10;
localparam int unsigned PhaseNormalWithin = 4;
localparam int unsigned PhaseHitFrom = 8;
localparam int unsigned PhaseHitPct = 95;
localparam int unsigned SaturateCycles = 60000;
localparam int unsigned SelectorPollGap = 8;

localparam int unsigned HotTag = 3000;
localparam int unsigned RawTag = 4000;  // each mode and round takes fresh tags above it
localparam int unsigned PhaseTag = 9000;

// SET KINDS
typedef enum int unsigned {
  TargetFollower,
  TargetNormalLeader,
  TargetAwareLeader
} target_set_e;

// The top bits of the set index name its constituency, whose normal leader has the
// constituency as its low bits and whose aware leader has their complement.
function automatic target_set_e leader_kind(int unsigned set, int unsigned set_bits,
                                          int unsigned leader_bits);
  int unsigned offset_bits;
  int unsigned mask;
  int unsigned constituency;
  int unsigned offset;
  offset_bits = set_bits - leader_bits;
  mask = (1 << offset_bits) - 1;
  constituency = set >> offset_bits;
  offset = set & mask;
  if (offset == constituency) begin
    return TargetNormalLeader;
  end
  if (offset == (~constituency & mask)) begin
    return TargetAwareLeader;
  end
  return TargetFollower;
endfunction

function automatic target_set_e target_set_kind(int unsigned set);
  return leader_kind(set, TbSetWidth, LeaderBits);
endfunction

function automatic string kind_name(target_set_e kind);
  case (kind)
    TargetNormalLeader: return "normal leaders";
    TargetAwareLeader: return "aware leaders";
    default: return "followers";
  endcase
endfunction

// The decode must give the leaders that the interface note lists at 64 sets and the
// {c, 0, c} and {c, 1, ~c} pattern of the architecture note at full size.
task automatic check_leader_rule();
  int unsigned normal_64[4];
  int unsigned aware_64[4];
  string normal_sets;
  string aware_sets;
  normal_64 = '{0, 17, 34, 51};
  aware_64  = '{15, 30, 45, 60};
  for (int unsigned set = 0; set < 64; set++) begin
    target_set_e expected;
    expected = TargetFollower;
    foreach (normal_64[index]) begin
      if (normal_64[index] == set) expected = TargetNormalLeader;
      if (aware_64[index] == set) expected = TargetAwareLeader;
    end
    if (leader_kind(set, 6, 2) != expected) begin
      fail($sformatf(
           "leader decode gives set %0d of 64 as %s", set, kind_name(leader_kind(set, 6, 2))));
    end
  end
  for (int unsigned constituency = 0; constituency < 32; constituency++) begin
    if (leader_kind(
            (constituency << 6) | constituency, 11, 5
        ) != TargetNormalLeader || leader_kind(
            (constituency << 6) | 32 | (~constituency & 31), 11, 5
        ) != TargetAwareLeader) begin
      fail($sformatf("leader decode at full size misses constituency %0d", constituency));
    end
  end

  normal_sets = "";
  aware_sets  = "";
  for (int unsigned set = 0; set < TbSets; set++) begin
    if (target_set_kind(set) == TargetNormalLeader) normal_sets = {normal_sets, $sformatf(" %0d", set)};
    if (target_set_kind(set) == TargetAwareLeader) aware_sets = {aware_sets, $sformatf(" %0d", set)};
  end
  $display("%0d sets, %0d leaders per policy: normal%s, aware%s, selector %0d bits", TbSets,
           Cfg.LeaderSets, normal_sets, aware_sets, SelectorBits);
endtask

// READS OF SLICE 0
// A read hits when no downstream AR of its line comes between its AR and its last R beat.
// Lines are counted by class, and reads of a class by the kind of their set.
typedef enum int unsigned {
  ClassNone,
  ClassHot,
  ClassRaw,
  ClassPhase
} line_class_e;

line_class_e target_class[key_t];
int unsigned target_down[key_t];  // downstream ARs of each line
int unsigned target_down_by_class[4];
int unsigned watched_reads[4][3];  // by class and set kind
int unsigned watched_hits[4][3];
key_t target_open_key[UpIds][$];
int unsigned target_open_down[UpIds][$];

function automatic line_class_e class_of(key_t key);
  return target_class.exists(key) ? target_class[key] : ClassNone;
endfunction

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    for (int unsigned id = 0; id < UpIds; id++) begin
      target_open_key[id].delete();
      target_open_down[id].delete();
    end
  end else begin
    if (g_slice[0].m_arvalid === 1'b1 && g_slice[0].m_arready === 1'b1) begin
      key_t key;
      line_class_e line_kind;
      key = key_of(g_slice[0].m_araddr);
      line_kind = class_of(key);
      target_down[key] = target_down.exists(key) ? target_down[key] + 1 : 1;
      target_down_by_class[line_kind] += 1;
    end

    if (s_arvalid[0] === 1'b1 && s_arready[0] === 1'b1) begin
      key_t key;
      key = key_of(f_araddr);
      target_open_key[f_arid].push_back(key);
      target_open_down[f_arid].push_back(target_down.exists(key) ? target_down[key] : 0);
    end

    if (s_rvalid[0] === 1'b1 && s_rready[0] === 1'b1 && s_rlast[0] === 1'b1 &&
        target_open_key[s_rid[0]].size() != 0) begin
      key_t key;
      int unsigned down_before;
      target_set_e kind;
      line_class_e line_kind;
      key = target_open_key[s_rid[0]].pop_front();
      down_before = target_open_down[s_rid[0]].pop_front();
      kind = target_set_kind(int'(key[4+:TbSetWidth]));
      line_kind = class_of(key);
      watched_reads[line_kind][kind] += 1;
      if ((target_down.exists(key) ? target_down[key] : 0) == down_before) begin
        watched_hits[line_kind][kind] += 1;
      end
    end
  end
end

// HELPERS
function automatic int unsigned region_row_writes(int unsigned slice);
  int unsigned writes;
  writes = 0;
  foreach (probe_slice[index]) begin
    if (probe_slice[index] == slice && is_data_region(index)) begin
      writes += probe_writes[index];
    end
  end
  return writes;
endfunction

function automatic int unsigned percent_cut(int unsigned base, int unsigned value);
  return base == 0 || value >= base ? 0 : (base - value) * 100 / base;
endfunction

function automatic real hit_pct(int unsigned hits, int unsigned reads);
  return reads == 0 ? 0.0 : 100.0 * real'(hits) / real'(reads);
endfunction

// Programs BYPASS_CTRL of every slice and reads it back from slice 0.
task automatic target_bypass_setup(input bypass_mode_e mode);
  logic [31:0] value;
  value = 32'(mode) | (32'(TargetMinSize) << TargetMinSizeShift);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    reg_write(slice, TargetBypassCtrl, value);
  end
  expect_reg(0, TargetBypassCtrl, value, "BYPASS_CTRL");
endtask

task automatic read_selector(output int unsigned selector, output bit aware);
  logic [31:0] value;
  reg_read(0, TargetBypassStatus, value);
  selector = int'(value[11:0]);
  aware = value[TargetAwareShift];
endtask

function automatic int unsigned target_line(int unsigned set, int unsigned tag);
  return hash32(longint'(set) * 131 + longint'(tag)) % SuperLines;
endfunction

// Memory gets the lines of the given size, so that the model sizes are known.
task automatic place_line(input addr_t address, input int unsigned size, input line_class_e kind);
  key_t key;
  key = key_of(address);
  mem_store[key] = make_line(size);
  target_class[key] = kind;
endtask

task automatic place_hot_lines(input int unsigned hot_tag);
  for (int unsigned set = 0; set < TbSets; set++) begin
    for (int unsigned tag = hot_tag; tag < hot_tag + MixedHotLines; tag++) begin
      place_line(line_at(set, tag, target_line(set, tag)), 1, ClassHot);
    end
  end
endtask

// Waits for the round to drain, reading BYPASS_STATUS meanwhile when asked to.
task automatic drain_round(input bit watch, output bit saturated);
  int unsigned start;
  int unsigned selector;
  bit aware;
  saturated = 1'b0;
  start = cycle;
  while (watch && !(u_master.idle() && reads_open == 0) && cycle - start < IdleTimeout) begin
    read_selector(selector, aware);
    if (selector == SelectorTop) saturated = 1'b1;
    clocks(SelectorPollGap);
  end
  wait_idle();
  if (watch) begin
    read_selector(selector, aware);
    if (selector == SelectorTop) saturated = 1'b1;
  end
endtask

// One round of the mixed traffic: every hot line once and the round's raw lines, shuffled.
task automatic mixed_round(input int unsigned hot_tag, input int unsigned raw_tag, input bit watch,
                           output bit saturated);
  addr_t order[$];
  for (int unsigned set = 0; set < TbSets; set++) begin
    for (int unsigned tag = hot_tag; tag < hot_tag + MixedHotLines; tag++) begin
      order.push_back(line_at(set, tag, target_line(set, tag)));
    end
    for (int unsigned tag = raw_tag; tag < raw_tag + MixedRawLines; tag++) begin
      addr_t address;
      address = line_at(set, tag, $urandom_range(SuperLines - 1));
      place_line(address, RawSize, ClassRaw);
      order.push_back(address);
    end
  end
  order.shuffle();
  foreach (order[index]) begin
    read_line(order[index], index % MixedIds);
  end
  drain_round(watch, saturated);
endtask

// MIXED TRAFFIC
typedef struct {
  int unsigned down_reads;
  int unsigned raw_down_reads;
  int unsigned row_writes;
  int unsigned bypassed;
  int unsigned low_priority;
  int unsigned hot_reads;
  int unsigned hot_hits;
  int unsigned selector;
  bit aware;
} mixed_result_t;

// Runs the rounds in one mode from an empty slice and measures all but the first.
task automatic mixed_run(input bypass_mode_e mode, input int unsigned hot_tag,
                         input int unsigned raw_tag, output mixed_result_t result);
  int unsigned down_base;
  int unsigned raw_base;
  int unsigned row_base;
  int unsigned hot_read_base;
  int unsigned hot_hit_base;
  bit saturated;

  run_maint(0, MaintCleanInvalidate, ScopeAll, '0, '0);
  target_bypass_setup(mode);
  place_hot_lines(hot_tag);
  mixed_round(hot_tag, raw_tag, 1'b0, saturated);

  // An install can write its rows after the read that it answered has ended.
  clocks(InstallSettle);
  down_base = mem_reads[0];
  raw_base = target_down_by_class[ClassRaw];
  row_base = region_row_writes(0);
  hot_read_base = 0;
  hot_hit_base = 0;
  for (int kind = 0; kind < 3; kind++) begin
    hot_read_base += watched_reads[ClassHot][kind];
    hot_hit_base += watched_hits[ClassHot][kind];
  end
  reg_write(0, RegCntClear, 1);

  for (int unsigned round = 1; round < MixedRounds; round++) begin
    mixed_round(hot_tag, raw_tag + round * MixedRawLines, 1'b0, saturated);
  end
  clocks(InstallSettle);

  result.down_reads = mem_reads[0] - down_base;
  result.raw_down_reads = target_down_by_class[ClassRaw] - raw_base;
  result.row_writes = region_row_writes(0) - row_base;
  result.hot_reads = 0;
  result.hot_hits = 0;
  for (int kind = 0; kind < 3; kind++) begin
    result.hot_reads += watched_reads[ClassHot][kind];
    result.hot_hits += watched_hits[ClassHot][kind];
  end
  result.hot_reads -= hot_read_base;
  result.hot_hits -= hot_hit_base;
  read_counter(0, TargetCntBypass, result.bypassed);
  read_counter(0, TargetCntLowPriority, result.low_priority);
  read_selector(result.selector, result.aware);

  $display(
      "%s",
      $sformatf(
          {"mixed traffic, mode %0d, rounds 2 to %0d: %0d downstream reads (%0d of raw lines), ",
           "%0d region row writes, hot lines hit %0.1f%% (%0d of %0d), CNT_BYPASS %0d, ",
           "CNT_LOW_PRIORITY %0d, SELECTOR %0d, AWARE %0d"}, mode, MixedRounds, result.down_reads,
            result.raw_down_reads, result.row_writes, hit_pct(result.hot_hits, result.hot_reads),
            result.hot_hits, result.hot_reads, result.bypassed, result.low_priority,
            result.selector, result.aware));

  // Reads alone never write back, so every install writes its line's size in rows: one for a
  // hot line and four for a raw line, less the raw lines bypassed.
  if (result.row_writes + RawSize * result.bypassed !=
      result.down_reads + (RawSize - 1) * result.raw_down_reads) begin
    fail($sformatf(
         "mode %0d: %0d region row writes with %0d downstream reads, %0d of raw lines, and %0d bypassed",
         mode,
         result.row_writes,
         result.down_reads,
         result.raw_down_reads,
         result.bypassed
         ));
  end
  if (result.raw_down_reads != (MixedRounds - 1) * TbSets * MixedRawLines) begin
    fail($sformatf(
         "mode %0d: %0d downstream reads of raw lines, each read once", mode, result.raw_down_reads
         ));
  end
  if (mode == BypassOff && (result.bypassed != 0 || result.low_priority != 0)) begin
    fail("CNT_BYPASS or CNT_LOW_PRIORITY counts in mode off");
  end
  if (mode == BypassOff && (result.selector != SelectorMid || result.aware)) begin
    fail($sformatf(
         "mode off: SELECTOR %0d and AWARE %0d, expected %0d and 0",
         result.selector,
         result.aware,
         SelectorMid
         ));
  end
  if (mode == BypassAware && !result.aware) begin
    fail("aware mode: BYPASS_STATUS.AWARE reads 0");
  end
endtask

task automatic test_bypass_target_mixed();
  mixed_result_t off;
  mixed_result_t dueling;
  mixed_result_t aware;

  check_leader_rule();
  mixed_run(BypassOff, HotTag, RawTag, off);
  mixed_run(BypassDueling, HotTag + MixedHotLines, RawTag + MixedRounds * MixedRawLines, dueling);
  mixed_run(BypassAware, HotTag + 2 * MixedHotLines, RawTag + 2 * MixedRounds * MixedRawLines,
            aware);

  $display(
      "%s",
      $sformatf(
          {"mixed traffic on slice 0: dueling %0d%% fewer downstream reads (target %0d%%) and ",
           "%0d%% fewer region row writes (target %0d%%), aware %0d%% fewer downstream reads ",
           "(target %0d%%) and %0d%% fewer region row writes, than mode off"}, percent_cut(
            off.down_reads, dueling.down_reads), DuelingReadCutPct, percent_cut(off.row_writes,
                                                                                dueling.row_writes
            ), DuelingRowCutPct, percent_cut(off.down_reads, aware.down_reads), AwareReadCutPct,
            percent_cut(off.row_writes, aware.row_writes)));
  if (dueling.down_reads * 100 > (100 - DuelingReadCutPct) * off.down_reads) begin
    fail($sformatf(
         "dueling: %0d downstream reads against %0d in mode off", dueling.down_reads, off.down_reads
         ));
  end
  if (dueling.row_writes * 100 > (100 - DuelingRowCutPct) * off.row_writes) begin
    fail(
        $sformatf(
        "dueling: %0d region row writes against %0d in mode off", dueling.row_writes, off.row_writes
        ));
  end
  if (aware.down_reads * 100 > (100 - AwareReadCutPct) * off.down_reads) begin
    fail($sformatf(
         "aware: %0d downstream reads against %0d in mode off", aware.down_reads, off.down_reads));
  end
  flush_and_compare();
endtask

// PHASE CHANGE
task automatic phase_counts(output int unsigned reads[3], output int unsigned hits[3]);
  for (int kind = 0; kind < 3; kind++) begin
    reads[kind] = watched_reads[ClassPhase][kind];
    hits[kind]  = watched_hits[ClassPhase][kind];
  end
endtask

task automatic test_bypass_target_phase();
  int unsigned start;
  int unsigned rounds;
  int unsigned selector;
  int unsigned normal_round;
  int unsigned late_reads[3];
  int unsigned late_hits[3];
  int unsigned reads_before[3];
  int unsigned hits_before[3];
  int unsigned reads_after[3];
  int unsigned hits_after[3];
  bit saturated;
  bit aware;
  addr_t lines[$];

  check_leader_rule();
  target_bypass_setup(BypassDueling);
  place_hot_lines(HotTag);
  start = cycle;
  rounds = 0;
  saturated = 1'b0;
  while (!saturated) begin
    mixed_round(HotTag, RawTag + rounds * MixedRawLines, 1'b1, saturated);
    rounds++;
    if (!saturated && cycle - start > SaturateCycles) begin
      read_selector(selector, aware);
      fail($sformatf(
           "SELECTOR reads %0d after %0d rounds of mixed traffic, not %0d",
           selector,
           rounds,
           SelectorTop
           ));
      summary();
    end
  end
  read_selector(selector, aware);
  $display("selector reached %0d within %0d rounds of mixed traffic (%0d cycles), AWARE %0d",
           SelectorTop, rounds, cycle - start, aware);
  if (!aware) begin
    fail("the selector has saturated but BYPASS_STATUS.AWARE reads 0");
  end

  // Whole super-blocks of raw lines. With one raw line per super-block the release victim
  // choice alone holds only about a third of such a working set, because it evicts the
  // super-block of the cold group that frees the most sub-blocks.
  for (int unsigned set = 0; set < TbSets; set++) begin
    for (int unsigned index = 0; index < PhaseLines; index++) begin
      addr_t address;
      address = line_at(set, PhaseTag + index / SuperLines, index % SuperLines);
      place_line(address, RawSize, ClassPhase);
      lines.push_back(address);
    end
  end

  normal_round = 0;
  late_reads = '{0, 0, 0};
  late_hits = '{0, 0, 0};
  for (int unsigned round = 1; round <= PhaseRounds; round++) begin
    phase_counts(reads_before, hits_before);
    lines.shuffle();
    foreach (lines[index]) begin
      read_line(lines[index], index % MixedIds);
    end
    drain_round(1'b0, saturated);
    phase_counts(reads_after, hits_after);
    read_selector(selector, aware);
    if (!aware && normal_round == 0) begin
      normal_round = round;
    end
    $display("%s",
             $sformatf(
                 {"raw working set round %0d: hits %0d of %0d in followers, %0d of %0d in normal ",
                  "leaders, %0d of %0d in aware leaders, SELECTOR %0d, AWARE %0d"}, round,
                   hits_after[TargetFollower] - hits_before[TargetFollower],
                   reads_after[TargetFollower] - reads_before[TargetFollower],
                   hits_after[TargetNormalLeader] - hits_before[TargetNormalLeader],
                   reads_after[TargetNormalLeader] - reads_before[TargetNormalLeader],
                   hits_after[TargetAwareLeader] - hits_before[TargetAwareLeader],
                   reads_after[TargetAwareLeader] - reads_before[TargetAwareLeader], selector, aware));
    if (round >= PhaseHitFrom) begin
      for (int kind = 0; kind < 3; kind++) begin
        late_reads[kind] += reads_after[kind] - reads_before[kind];
        late_hits[kind] += hits_after[kind] - hits_before[kind];
      end
    end
  end

  $display("%s",
           $sformatf(
               {"raw working set of %0d lines per set, rounds %0d to %0d: followers hit %0.1f%% ",
                "(target %0d%%), normal leaders %0.1f%%, aware leaders %0.1f%%, followers normal ",
                "from round %0d (target %0d)"}, PhaseLines, PhaseHitFrom, PhaseRounds, hit_pct(
                 late_hits[TargetFollower], late_reads[TargetFollower]), PhaseHitPct, hit_pct(
                 late_hits[TargetNormalLeader], late_reads[TargetNormalLeader]), hit_pct(
                 late_hits[TargetAwareLeader], late_reads[TargetAwareLeader]), normal_round,
                 PhaseNormalWithin));
  if (normal_round == 0 || normal_round > PhaseNormalWithin) begin
    fail($sformatf(
         "BYPASS_STATUS.AWARE still reads 1 after round %0d of the raw working set",
         normal_round == 0 ? PhaseRounds : PhaseNormalWithin
         ));
  end
  if (late_reads[TargetFollower] == 0 ||
      late_hits[TargetFollower] * 100 < PhaseHitPct * late_reads[TargetFollower]) begin
    fail($sformatf(
         "followers hit %0d of %0d raw working-set reads from round %0d on",
         late_hits[TargetFollower],
         late_reads[TargetFollower],
         PhaseHitFrom
         ));
  end
  flush_and_compare();
endtask

// RELEASE AND PREFETCHER TARGETS IN DUELING MODE
task automatic test_dr9_idle_hit_latency_dueling();
  target_bypass_setup(BypassDueling);
  test_dr9_idle_hit_latency();
endtask

task automatic test_dr12_line_read_utilization_dueling();
  target_bypass_setup(BypassDueling);
  test_dr12_line_read_utilization();
endtask

task automatic test_dr11_streaming_miss_utilization_dueling();
  target_bypass_setup(BypassDueling);
  test_dr11_streaming_miss_utilization();
endtask

// The aware sets bypass raw fills, and a bypassed fill leaves the dirty line in its set. So
// every fill that installs must evict one line, and the bypasses make up the rest. A line
// placed at low priority is the next victim of its set, so each such clean stream line can
// take the place of one dirty victim and its write-back.
task automatic measure_dirty_stream_dueling(input int unsigned size, input int unsigned first_tag,
                                            input string what);
  int unsigned blocks;  // super-blocks of dirty lines in each set
  int unsigned stream_tag;
  int unsigned count;
  int unsigned start_beats;
  int unsigned start_cycle;
  int unsigned beats;
  int unsigned cycles;
  logic [31:0] evictions;
  logic [31:0] writebacks;
  logic [31:0] bypasses;
  logic [31:0] low_priority;
  logic [31:0] fills;

  // DIRTY SETS
  blocks = SetSlots / (SuperLines * size);
  stream_tag = first_tag + 2 * SuperTags;
  count = DirtyStreamSets * DirtyStreamBlocks * SuperLines;
  for (int unsigned set = 0; set < DirtyStreamSets; set++) begin
    if (blocks < SuperTags) begin
      for (int unsigned block = 0; block < SuperTags / 2; block++) begin
        write_line(line_at(set, first_tag + block), '0, 9);
      end
      wait_idle();
    end
    for (int unsigned index = 0; index < blocks * SuperLines; index++) begin
      write_line(line_at(set, first_tag + SuperTags + index / SuperLines, index % SuperLines),
                 make_line(size), 1 + index % 8);
    end
    wait_idle();
    for (
        int unsigned block = SuperTags / 2 + blocks;
        block < SuperTags && blocks < SuperTags;
        block++
    ) begin
      write_line(line_at(set, first_tag + SuperTags + block), '0, 9);
    end
    wait_idle();
  end
  if (blocks < SuperTags) begin
    maint_start(0, MaintInvalidate, ScopeRange, line_at(0, first_tag), line_at(
                DirtyStreamSets - 1, first_tag + SuperTags / 2 - 1, SuperLines - 1));
    wait_maint_done(0);
    for (int unsigned set = 0; set < DirtyStreamSets; set++) begin
      for (int unsigned block = 0; block < SuperTags / 2; block++) begin
        forget_line(key_of(line_at(set, first_tag + block)));
      end
    end
  end
  for (int unsigned index = 0; index < count; index++) begin
    mem_store[key_of(dirty_stream_line(stream_tag, index))] = make_line(size);
  end
  reg_write(0, RegCntClear, 1);

  // STREAM
  for (int unsigned index = 0; index < count; index++) begin
    read_line(dirty_stream_line(stream_tag, index), index % 16);
  end
  clocks(DirtyStreamWarmup);
  start_beats = mem_r_beats[0];
  start_cycle = cycle;
  clocks(DirtyStreamWindow);
  beats  = mem_r_beats[0] - start_beats;
  cycles = cycle - start_cycle;
  $display("%s: %0d downstream R beats in %0d cycles, %0d%% (target %0d%%)", what, beats, cycles,
           beats * 100 / cycles, StreamingTargetPct);
  if (beats * 100 < StreamingTargetPct * cycles) begin
    fail($sformatf("%s reach %0d%% of downstream R beats", what, beats * 100 / cycles));
  end

  // EVERY INSTALLED FILL EVICTED DIRTY DATA
  wait_idle();
  reg_read(0, RegCntFill, fills);
  reg_read(0, RegCntBypass, bypasses);
  reg_read(0, RegCntLowPriority, low_priority);
  reg_read(0, RegCntEviction, evictions);
  reg_read(0, RegCntWriteBack, writebacks);
  for (int unsigned waited = 0; writebacks < evictions && waited < DirtyStreamDrain; waited += 100
       ) begin
    clocks(100);
    reg_read(0, RegCntWriteBack, writebacks);
  end
  $display("%s: %0d fills, %0d bypassed, %0d at low priority, %0d lines evicted, %0d written back",
           what, fills, bypasses, low_priority, evictions, writebacks);
  if (fills != count || bypasses > count || evictions != count - bypasses ||
      writebacks > evictions || writebacks + low_priority < evictions) begin
    fail($sformatf(
         "%s: %0d fills, %0d bypasses, %0d at low priority, %0d evictions, %0d write-backs for %0d lines",
         what,
         fills,
         bypasses,
         low_priority,
         evictions,
         writebacks,
         count
         ));
  end
endtask

task automatic test_dr11_streaming_dirty_utilization_dueling();
  target_bypass_setup(BypassDueling);
  set_memory(60, 1, 20);
  measure_dirty_stream_dueling(1, 1, "streaming misses over dirty lines of size one");
  maint_start(0, MaintCleanInvalidate, ScopeAll);
  wait_maint_done(0);
  measure_dirty_stream_dueling(RawSize, 40, "streaming misses over dirty raw lines");
  flush_and_compare();
endtask

task automatic test_capacity_dense_super_blocks_dueling();
  target_bypass_setup(BypassDueling);
  capacity_run(1'b0);
endtask

task automatic test_pf_sequential_stream_dueling();
  target_bypass_setup(BypassDueling);
  test_pf_sequential_stream();
endtask

`CF_TB_TEST("test_bypass_target_mixed", test_bypass_target_mixed())
`CF_TB_TEST("test_bypass_target_phase", test_bypass_target_phase())
`CF_TB_TEST("test_bypass_target_mixed_64sets", test_bypass_target_mixed())
`CF_TB_TEST("test_bypass_target_phase_64sets", test_bypass_target_phase())
`CF_TB_TEST("test_dr9_idle_hit_latency_dueling", test_dr9_idle_hit_latency_dueling())
`CF_TB_TEST("test_dr12_line_read_utilization_dueling", test_dr12_line_read_utilization_dueling())
`CF_TB_TEST("test_dr11_streaming_miss_utilization_dueling",
            test_dr11_streaming_miss_utilization_dueling())
`CF_TB_TEST("test_dr11_streaming_dirty_utilization_dueling",
            test_dr11_streaming_dirty_utilization_dueling())
`CF_TB_TEST("test_capacity_dense_super_blocks_dueling", test_capacity_dense_super_blocks_dueling())
`CF_TB_TEST("test_pf_sequential_stream_dueling", test_pf_sequential_stream_dueling())
