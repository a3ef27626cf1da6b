// WRITES BESIDE AN INVALIDATE WALK
localparam int unsigned HoldHalfPasses = WalkPasses / 2;
localparam int unsigned HoldDelay = 20;  // cycles from the GO access phase to the requests
localparam int unsigned HoldPart = 1;
localparam int unsigned HoldBurstWrites = 40;
localparam int unsigned HoldBurstIds = 8;
localparam int unsigned HoldBurstFirstId = 16;
localparam int unsigned HoldBurstStep = 2;  // cycles allowed per partial write ahead
localparam int unsigned HoldPartialId = 96;
localparam int unsigned HoldAtomicId = 97;
localparam int unsigned HoldFullId = 98;
localparam int unsigned HoldReadId = 99;
localparam int unsigned HoldBackId = 15;
// Cached lines in walk passes 0 to at least 119, one set left over for the read set.
localparam int unsigned HoldCandidateSets = TbSets > 64 ? 128 : TbSets - 1;
localparam int unsigned HoldCandidateWays = TbSets > 64 ? 1 : TbSets > 16 ? 2 : 8;
localparam int unsigned HoldReadSet = HoldCandidateSets;
localparam int unsigned HoldFirstTag = 20;
localparam int unsigned HoldReadTag = 30;  // sixteen super-tags from here fill the read set
localparam int unsigned HoldFullTag = 50;
localparam int unsigned HoldFullSet = 1;
localparam int unsigned HoldSideTag = 60;
localparam int unsigned HoldRangeTags = 64;  // the range covers the tags below
localparam int unsigned HoldOutsideTag = 80;
localparam int unsigned HoldSideLines = 8;
// An idle walk grants a pass per cycle, and a write reaches ingress about six cycles after
// it is issued, so writes are issued this many passes ahead of their line's pass.
localparam int unsigned HoldAimLead = 6;
localparam int unsigned HoldLeadSpan = 24;  // leads swept by the burst
localparam int unsigned HoldBurstSpacing = 2;  // passes between the lines of the burst
localparam int unsigned HoldAnswerLimit = 2 * WalkPasses + 2000;
localparam int unsigned HoldDoneLimit = 4 * WalkPasses + 4000;
localparam int unsigned HoldCycleBudget = 20000 + 6 * WalkPasses;
localparam logic [5:0] HoldAtopLoadAdd = 6'h20;

typedef enum int {
  HoldPartition,
  HoldSlice,
  HoldRange
} hold_kind_e;

typedef enum int {
  HoldNone,
  HoldPartial,
  HoldAtomic,
  HoldFull
} hold_request_e;

class hold_line;
  addr_t address;
  key_t key;
  int unsigned set;
  int pass;  // walk pass of its super-tag, -1 while not cached
  bit in_scope;
  line_t memory;  // memory before GO
  line_t dirty;  // written in full before GO
  hold_request_e request;
  strb_t strb;  // partial write bytes
  line_t data;
  addr_t target;  // atomic address
  beat_t operand;
  int unsigned trigger;  // walk passes granted before the write is issued
endclass

hold_line hold_candidates[$];
hold_line hold_sides[$];
hold_line hold_reads[$];
hold_line hold_full;

// RESPONSE MONITOR
// Slice 0 only. The measured requests use IDs of their own, each once per test.
bit hold_armed;
int unsigned hold_base;  // maintenance passes before GO
int hold_offer[UpIds];  // first cycle of AWVALID or ARVALID
int hold_handshake[UpIds];  // AW or AR handshake
int hold_b[UpIds];
int hold_r[UpIds];  // first R beat
int hold_passes_at[UpIds];  // walk passes granted at the last response
int unsigned hold_aw_cycles[UpIds][$];
int unsigned hold_burst_b;  // B of the burst IDs
int unsigned hold_burst_worst;
int hold_burst_last;
bit hold_done_seen;
int unsigned hold_done_cycle;
int hold_last_pass_cycle;

always @(posedge clk) begin
  if (hold_armed && rst_n === 1'b1) begin
    int unsigned passes;
    passes = pass_kinds[0][2] - hold_base;
    if (passes >= WalkPasses && hold_last_pass_cycle < 0) begin
      hold_last_pass_cycle = cycle;
    end

    if (s_awvalid[0] === 1'b1 && hold_offer[int'(f_awid)] < 0) begin
      hold_offer[int'(f_awid)] = cycle;
    end
    if (s_arvalid[0] === 1'b1 && hold_offer[int'(f_arid)] < 0) begin
      hold_offer[int'(f_arid)] = cycle;
    end
    if (s_awvalid[0] === 1'b1 && s_awready[0] === 1'b1) begin
      hold_aw_cycles[int'(f_awid)].push_back(cycle);
      if (hold_handshake[int'(f_awid)] < 0) begin
        hold_handshake[int'(f_awid)] = cycle;
      end
    end
    if (s_arvalid[0] === 1'b1 && s_arready[0] === 1'b1 && hold_handshake[int'(f_arid)] < 0) begin
      hold_handshake[int'(f_arid)] = cycle;
    end

    if (s_bvalid[0] === 1'b1 && s_bready[0] === 1'b1) begin
      int unsigned id;
      id = int'(s_bid[0]);
      if (hold_b[id] < 0) begin
        hold_b[id] = cycle;
        hold_passes_at[id] = passes;
      end
      if (id >= HoldBurstFirstId && id < HoldBurstFirstId + HoldBurstIds &&
          hold_aw_cycles[id].size() != 0) begin
        int unsigned latency;
        latency = cycle - hold_aw_cycles[id].pop_front();
        hold_burst_b++;
        hold_burst_last = cycle;
        hold_burst_worst = latency > hold_burst_worst ? latency : hold_burst_worst;
      end
    end
    if (s_rvalid[0] === 1'b1 && s_rready[0] === 1'b1 && hold_r[int'(s_rid[0])] < 0) begin
      hold_r[int'(s_rid[0])] = cycle;
      hold_passes_at[int'(s_rid[0])] = passes;
    end

    // The interrupt rises in the cycle after DONE.
    if (!hold_done_seen && irq[0] === 1'b1) begin
      hold_done_seen  = 1'b1;
      hold_done_cycle = cycle - 1;
    end
  end
end

// HELPERS
function automatic string hold_kind_name(hold_kind_e kind);
  case (kind)
    HoldPartition: return "partition 0 invalidate";
    HoldSlice: return "whole-slice invalidate";
    default: return "range invalidate";
  endcase
endfunction

function automatic logic [31:0] hold_command(hold_kind_e kind);
  case (kind)
    HoldPartition: return 32'h8000_0021;
    HoldSlice: return 32'h8000_0031;
    default: return 32'h8000_0011;
  endcase
endfunction

function automatic logic [63:0] hold_range_end();
  return 64'(line_at(0, HoldRangeTags)) - 64'd1;
endfunction

// Target lines are in partition 1, which the partition walk leaves alone.
function automatic bit hold_target_in_scope(hold_kind_e kind);
  return kind != HoldPartition;
endfunction

function automatic hold_line hold_new_line(addr_t address, bit in_scope);
  hold_line line;
  line = new();
  line.address = address;
  line.key = key_of(address);
  line.set = set_of_line(line.key);
  line.pass = -1;
  line.in_scope = in_scope;
  line.memory = memory_line(line.key);
  line.request = HoldNone;
  line.strb = '0;
  line.data = '0;
  line.target = address;
  line.operand = '0;
  line.trigger = 0;
  return line;
endfunction

// Every cached line gets both a partial write and an atomic planned, so that any of them can
// be picked once the walk's position is known. Bytes outside both stay apart between the
// dirty copy and memory, and the written bytes differ from both.
function automatic void hold_plan(hold_line line);
  strb_t atomic_strb;
  int unsigned offset;
  line.strb = '0;
  for (int unsigned half = 0; half < 2; half++) begin
    int unsigned set_bytes;
    set_bytes = 0;
    while (set_bytes < 8) begin
      int unsigned index;
      index = half * BeatBytes + $urandom_range(BeatBytes - 1);
      if (!line.strb[index]) begin
        line.strb[index] = 1'b1;
        set_bytes++;
      end
    end
  end
  offset = 8 * $urandom_range(LineBytes / 8 - 1);
  line.target = line.address | addr_t'(offset);
  atomic_strb = '0;
  atomic_strb[offset+:8] = 8'hFF;

  do begin
    line.dirty = make_line($urandom_range(2, 1));
  end while (!race_distinct(line.dirty, line.memory, line.strb | atomic_strb));

  line.data = '0;
  for (int unsigned index = 0; index < LineBytes; index++) begin
    if (line.strb[index]) begin
      line.data[index*8+:8] = race_byte(line.dirty[index*8+:8], line.memory[index*8+:8]);
    end
  end
  line.operand = atomic_beat();
  for (int unsigned index = 0; index < 8; index++) begin
    int unsigned position;
    position = offset + index;
    line.operand[(position%BeatBytes)*8+:8] =
        race_byte(line.dirty[position*8+:8], line.memory[position*8+:8]);
  end
endfunction

// Super-tag of a cached line from the tag shadow, -1 when absent.
function automatic int hold_way(hold_line line, bit want_dirty);
  tb_laddr_t laddr;
  laddr = {line.key[KeyWidth-1:SliceBits+LineIndexWidth], line.key[LineIndexWidth-1:0]};
  for (int unsigned way = 0; way < SuperTags; way++) begin
    cf_tagpipe_pkg::line_state_t state;
    state = tag_shadow[0][line.set][way].state[int'(line.key[LineIndexWidth-1:0])];
    if (tag_shadow[0][line.set][way].tag === laddr[TbLineAddrWidth-1-:TagBits] &&
        state.valid === 1'b1 && state.dirty === want_dirty) begin
      return way;
    end
  end
  return -1;
endfunction

// The walk takes super-tag w of set s in pass w x Sets + s.
task automatic hold_learn_pass(input string what, input hold_line line, input bit want_dirty);
  int way;
  way = hold_way(line, want_dirty);
  if (way < 0) begin
    fail($sformatf("%s: line %h is not cached %s before GO", what, line.key,
                   want_dirty ? "dirty" : "clean"));
    summary();
  end
  line.pass = way * TbSets + line.set;
endtask

function automatic line_t hold_applied(hold_line line, line_t base);
  case (line.request)
    HoldPartial: return merge_line(base, line.data, line.strb);
    HoldAtomic: return atomic_result(base, line.operand, HoldAtopLoadAdd, 3'd3, line.target);
    HoldFull: return line.data;
    default: return base;
  endcase
endfunction

function automatic string hold_request_name(hold_request_e request);
  case (request)
    HoldPartial: return "partial write";
    HoldAtomic: return "atomic";
    HoldFull: return "full write";
    default: return "no request";
  endcase
endfunction

function automatic string hold_outcome(hold_line line, line_t value);
  if (value == line.memory) begin
    return "M";
  end
  if (line.request != HoldNone && value == hold_applied(line, line.memory)) begin
    return "M+W";
  end
  if (line.request != HoldNone && line.request != HoldFull &&
      value == hold_applied(line, line.dirty)) begin
    return "D+W";
  end
  if (line.request != HoldFull && value == line.dirty) begin
    return "D";
  end
  return "other";
endfunction

// An invalidated line reads as memory held it, with or without the request that met the
// walk. The old value of an atomic ordered before the pass comes from the dirty copy.
function automatic bit hold_allowed(hold_line line, line_t value, beat_t old_half, bit has_old);
  int unsigned half;
  half = int'(line.target[5]);
  if (line.request == HoldNone) begin
    return value == line.memory;
  end
  if (value == line.memory) begin
    return line.request != HoldAtomic || !has_old ||
        old_half == line.dirty[half*BeatBits+:BeatBits];
  end
  if (value == hold_applied(line, line.memory)) begin
    return line.request != HoldAtomic || !has_old ||
        old_half == line.memory[half*BeatBits+:BeatBits];
  end
  return 0;
endfunction

task automatic hold_watchdog(input string what);
  int unsigned start;
  start = cycle;
  fork
    begin
      while (cycle - start < HoldCycleBudget) begin
        @(posedge clk);
      end
      fail($sformatf("%s: still running %0d cycles after it started", what, HoldCycleBudget));
      summary();
    end
  join_none
endtask

task automatic hold_check_size(input string what, input int unsigned sets);
  if (TbSets != sets) begin
    fail($sformatf("%s: built with %0d sets per slice, the test is for %0d", what, TbSets, sets));
    summary();
  end
endtask

// SETUP
// Dirty lines of partition 1 in the sets ahead of the walk, dirty lines of partition 0, and
// for the burst a read set full of clean lines, so that one line lies in a late pass.
task automatic hold_prepare(input string what, input hold_kind_e kind, input bit read_set);
  int unsigned side_tag;
  set_memory(WalkMemLatency);
  atomic_clear();
  hold_candidates.delete();
  hold_sides.delete();
  hold_reads.delete();

  for (int unsigned way = 0; way < HoldCandidateWays; way++) begin
    for (int unsigned set = 0; set < HoldCandidateSets; set++) begin
      hold_line line;
      line = hold_new_line(line_at(set, HoldFirstTag + way, (set + way) % SuperLines),
                           hold_target_in_scope(kind));
      hold_plan(line);
      hold_candidates.push_back(line);
      write_part(line.address, line.dirty, HoldPart, 1 + set % 8);
    end
    wait_idle();
  end

  side_tag = kind == HoldRange ? HoldOutsideTag : HoldSideTag;
  for (int unsigned set = 0; set < HoldSideLines; set++) begin
    hold_line line;
    line = hold_new_line(line_at(set, side_tag, 1), kind != HoldRange);
    do begin
      line.dirty = make_line($urandom_range(2, 1));
    end while (line.dirty == line.memory);
    hold_sides.push_back(line);
    write_part(line.address, line.dirty, 0, 1 + set % 8);
  end
  wait_idle();

  if (read_set) begin
    for (int unsigned tag = 0; tag < SuperTags; tag++) begin
      hold_line line;
      line = hold_new_line(line_at(HoldReadSet, HoldReadTag + tag, tag % SuperLines),
                           hold_target_in_scope(kind));
      hold_reads.push_back(line);
      write_part(line.address, make_line(1), HoldPart, 1 + tag % 8);
    end
    wait_idle();
    foreach (hold_reads[index]) begin
      clean_line(hold_reads[index].address);
      hold_reads[index].memory = memory_line(hold_reads[index].key);
    end
  end

  hold_full = hold_new_line(line_at(HoldFullSet, HoldFullTag, 2), hold_target_in_scope(kind));
  do begin
    hold_full.data = make_line(2);
  end while (hold_full.data == hold_full.memory);
  wait_idle(100);

  foreach (hold_candidates[index]) begin
    hold_learn_pass(what, hold_candidates[index], 1'b1);
  end
  foreach (hold_reads[index]) begin
    hold_learn_pass(what, hold_reads[index], 1'b0);
  end
  if (line_cached(0, hold_full.key)) begin
    fail($sformatf("%s: line %h of the full write is cached before GO", what, hold_full.key));
  end
endtask

// An invalidated line with dirty data leaves the model's checks, and the test judges it.
task automatic hold_go(input hold_kind_e kind, output int unsigned go_cycle);
  if (kind == HoldRange) begin
    maint_setup(0, '0, hold_range_end());
  end else begin
    maint_setup(0, '0, '0);
  end
  reg_write(0, RegIrqEnable, MaintDoneIrqBit);
  foreach (hold_candidates[index]) begin
    if (hold_candidates[index].in_scope) begin
      line_history entry;
      entry = history(hold_candidates[index].key);
      entry.lost = 1'b1;
    end
  end
  foreach (hold_sides[index]) begin
    if (hold_sides[index].in_scope) begin
      line_history entry;
      entry = history(hold_sides[index].key);
      entry.lost = 1'b1;
    end
  end
  if (hold_full.request == HoldFull && hold_full.in_scope) begin
    line_history entry;
    entry = history(hold_full.key);
    entry.lost = 1'b1;
  end

  hold_offer = '{default: -1};
  hold_handshake = '{default: -1};
  hold_b = '{default: -1};
  hold_r = '{default: -1};
  hold_passes_at = '{default: -1};
  foreach (hold_aw_cycles[id]) begin
    hold_aw_cycles[id].delete();
  end
  hold_burst_b = 0;
  hold_burst_worst = 0;
  hold_burst_last = -1;
  hold_done_seen = 1'b0;
  hold_last_pass_cycle = -1;
  hold_base = pass_kinds[0][2];
  hold_armed = 1'b1;
  reg_write(0, RegMaintCmd, hold_command(kind));
  go_cycle = cycle;
endtask

function automatic int unsigned hold_position();
  return pass_kinds[0][2] - hold_base;
endfunction

// The cached line with the lowest pass not below the given one, taken out of the pick.
function automatic hold_line hold_take(int unsigned lowest);
  int best;
  best = -1;
  foreach (hold_candidates[index]) begin
    if (hold_candidates[index].request == HoldNone && hold_candidates[index].pass >= int'(lowest) &&
        (best < 0 || hold_candidates[index].pass < hold_candidates[best].pass)) begin
      best = index;
    end
  end
  if (best < 0) begin
    return null;
  end
  return hold_candidates[best];
endfunction

// Waits until the predicate of the case holds or the limit passes. Walk passes count as
// progress for the testbench watchdog.
task automatic hold_wait_answers(input bit burst, input int unsigned go_cycle);
  int unsigned seen_passes;
  seen_passes = hold_position();
  while (cycle - go_cycle < HoldAnswerLimit) begin
    if (burst ? hold_b[HoldFullId] >= 0 && hold_r[HoldReadId] >= 0 &&
                hold_burst_b == HoldBurstWrites :
                hold_b[HoldPartialId] >= 0 && hold_b[HoldAtomicId] >= 0 &&
                hold_r[HoldAtomicId] >= 0) begin
      break;
    end
    @(posedge clk);
    if (hold_position() != seen_passes) begin
      seen_passes = hold_position();
      last_progress = cycle;
    end
  end
endtask

// Reads MAINT_STATUS once the answers are in. The walk must still be busy.
task automatic hold_expect_busy(input string what);
  logic [31:0] status;
  int unsigned read_cycle;
  reg_read(0, RegMaintStatus, status);
  read_cycle = cycle;
  $display("[%0d] %s: MAINT_STATUS %h after the answers, %0d walk passes granted", cycle, what,
           status, hold_position());
  if (status[0] !== 1'b1) begin
    fail($sformatf("%s: MAINT_STATUS %h read in cycle %0d after the answers, the walk is no longer busy",
                   what, status, read_cycle));
  end
endtask

task automatic hold_wait_done(input string what, input int unsigned go_cycle);
  logic [31:0] status;
  do begin
    reg_read(0, RegMaintStatus, status);
  end while (status[1] !== 1'b1 && cycle - go_cycle < HoldDoneLimit);
  if (status[1] !== 1'b1) begin
    fail($sformatf("%s: no DONE %0d cycles after GO, %0d of %0d walk passes granted", what,
                   cycle - go_cycle, hold_position(), WalkPasses));
    summary();
  end
  if (status[0] !== 1'b0) begin
    fail($sformatf("%s: MAINT_STATUS %h, DONE with BUSY", what, status));
  end
  clocks(2);
  hold_armed = 1'b0;
  if (hold_position() != WalkPasses) begin
    fail($sformatf("%s: %0d walk passes, expected %0d", what, hold_position(), WalkPasses));
  end
  $display("[%0d] %s: GO at %0d, last walk pass at %0d, DONE at %0d", cycle, what, go_cycle,
           hold_last_pass_cycle, hold_done_seen ? int'(hold_done_cycle) : -1);
  reg_write(0, RegMaintStatus, 32'h2);
  reg_write(0, RegIrqStatus, MaintDoneIrqBit);
  reg_write(0, RegIrqEnable, 32'h0);
endtask

// A response must come before the walk has granted its last pass and before DONE.
function automatic void hold_expect_inside(string what, string name, int answer, int id);
  if (answer < 0) begin
    return;
  end
  if (hold_passes_at[id] >= int'(WalkPasses) || (hold_done_seen && answer >= hold_done_cycle)) begin
    fail($sformatf("%s: %s answered in cycle %0d after %0d of %0d walk passes, DONE in cycle %0d",
                   what, name, answer, hold_passes_at[id], WalkPasses,
                   hold_done_seen ? int'(hold_done_cycle) : -1));
  end
endfunction

// Every touched line is cleaned by address, which at full size takes a small part of the
// time of a whole-slice walk, and memory is then compared with the model.
task automatic hold_flush(input string what, input hold_line lines[$]);
  wait_idle();
  foreach (lines[index]) begin
    clean_line(lines[index].address);
  end
  $display("%s: memory compared on %0d lines", what, compare_memory());
endtask

// OUTCOMES
// Memory at DONE, then a read of every line. Lines out of scope are judged by the model.
task automatic hold_check_lines(input string what);
  hold_line checked[$];
  beat_t beats[$];
  int unsigned counts[string];

  checked = hold_candidates;
  foreach (hold_sides[index]) begin
    checked.push_back(hold_sides[index]);
  end
  foreach (hold_reads[index]) begin
    checked.push_back(hold_reads[index]);
  end
  if (hold_full.request == HoldFull) begin
    checked.push_back(hold_full);
  end

  foreach (checked[index]) begin
    if (checked[index].in_scope && memory_line(checked[index].key) != checked[index].memory) begin
      fail($sformatf("%s: memory holds %s for line %h after DONE", what,
                     hold_outcome(checked[index], memory_line(checked[index].key)),
                     checked[index].key));
    end
  end

  // read back
  atomic_keep_reads = 1'b1;
  atomic_read_beats[HoldBackId].delete();
  foreach (checked[index]) begin
    read_part(checked[index].address, HoldPart, HoldBackId);
  end
  wait_idle();
  atomic_keep_reads = 1'b0;
  beats = atomic_read_beats[HoldBackId];
  if (beats.size() != 2 * checked.size()) begin
    fail($sformatf("%s: %0d read beats for %0d lines", what, beats.size(), checked.size()));
    summary();
  end

  foreach (checked[index]) begin
    hold_line line;
    line_t value;
    beat_t old_half;
    bit has_old;
    string outcome;
    line = checked[index];
    value = {beats[2*index+1], beats[2*index]};
    has_old = 0;
    old_half = '0;
    if (line.request == HoldAtomic) begin
      foreach (atomic_log[entry]) begin
        if (key_of(atomic_log[entry].address) == line.key) begin
          has_old = atomic_log[entry].r_done;
          old_half = atomic_log[entry].r_data;
          if (atomic_log[entry].r_resp != RespOkay || atomic_log[entry].b_resp != RespOkay) begin
            fail($sformatf("%s: atomic on %h answered R %0d B %0d", what, line.key,
                           atomic_log[entry].r_resp, atomic_log[entry].b_resp));
          end
        end
      end
      if (!has_old) begin
        fail($sformatf("%s: no R beat for the atomic on %h", what, line.key));
      end
    end

    outcome = hold_outcome(line, value);
    if (line.request == HoldAtomic && has_old) begin
      int unsigned half;
      half = int'(line.target[5]);
      outcome = {outcome, old_half == line.dirty[half*BeatBits+:BeatBits] ? ", old D" :
                 old_half == line.memory[half*BeatBits+:BeatBits] ? ", old M" : ", old other"};
    end
    if (line.request != HoldNone) begin
      $display("%s: line %h (pass %0d, %s) with its %s reads %s", what, line.key, line.pass,
               line.in_scope ? "in scope" : "out of scope", hold_request_name(line.request),
               outcome);
    end
    if (line.in_scope) begin
      string label;
      label = line.request == HoldNone ? outcome : {hold_request_name(line.request), " ", outcome};
      counts[label]++;
      if (!hold_allowed(line, value, old_half, has_old)) begin
        fail($sformatf("%s: line %h (pass %0d, %s) reads %s after DONE", what, line.key, line.pass,
                       hold_request_name(line.request), outcome));
      end
    end
  end
  foreach (counts[name]) begin
    $display("%s: %0d lines in scope read %s", what, counts[name], name);
  end

  // after a clean, memory holds what was read
  hold_flush(what, checked);
  foreach (checked[index]) begin
    line_t value;
    value = {beats[2*index+1], beats[2*index]};
    if (checked[index].in_scope && memory_line(checked[index].key) != value) begin
      fail($sformatf("%s: memory of line %h after the final clean is %s, the read gave %s", what,
                     checked[index].key, hold_outcome(checked[index],
                                                      memory_line(checked[index].key)),
                     hold_outcome(checked[index], value)));
    end
  end
endtask

// PARTIAL WRITE AND ATOMIC
// Twenty cycles after GO, a two-beat partial write of 16 bytes to one cached line and an
// AtomicLoad ADD of 8 bytes to another, aimed at the next passes of the walk.
task automatic hold_partial_atomic(input hold_kind_e kind, input int unsigned sets);
  string what;
  int unsigned go_cycle;
  int unsigned position;
  int partial_b;
  int atomic_b;
  int atomic_r;
  hold_line partial;
  hold_line atomic;
  what = $sformatf("partial write and atomic during a %s", hold_kind_name(kind));
  hold_check_size(what, sets);
  hold_watchdog(what);
  hold_prepare(what, kind, 1'b0);

  hold_go(kind, go_cycle);
  clocks(HoldDelay);
  position = hold_position();
  partial = hold_take(position + HoldAimLead);
  if (partial != null) begin
    partial.request = HoldPartial;
  end
  atomic = partial != null ? hold_take(partial.pass + 2) : null;
  if (partial == null || atomic == null) begin
    fail($sformatf("%s: no cached line ahead of walk pass %0d", what, position));
    summary();
  end
  atomic.request = HoldAtomic;
  u_master.write(HoldPartialId, partial.address, partial.data, partial.strb, 1, BurstIncr,
                 SizeBeat, HoldPart);
  u_master.atomic(HoldAtomicId, atomic.target, HoldAtopLoadAdd, 3'd3, atomic.operand, BurstIncr,
                  0, HoldPart);
  $display("[%0d] %s: walk at pass %0d, partial write to %h (pass %0d), atomic to %h (pass %0d)",
           cycle, what, position, partial.key, partial.pass, atomic.key, atomic.pass);

  hold_wait_answers(1'b0, go_cycle);
  hold_expect_busy(what);
  partial_b = hold_b[HoldPartialId] < 0 ? -1 : hold_b[HoldPartialId] -
      hold_handshake[HoldPartialId];
  atomic_b = hold_b[HoldAtomicId] < 0 ? -1 : hold_b[HoldAtomicId] - hold_handshake[HoldAtomicId];
  atomic_r = hold_r[HoldAtomicId] < 0 ? -1 : hold_r[HoldAtomicId] - hold_handshake[HoldAtomicId];
  $display("[%0d] %s: GO at %0d, partial write AW at %0d and B after %0d cycles (%0d walk passes), atomic AW at %0d, B after %0d and R after %0d cycles (%0d walk passes), bound %0d",
           cycle, what, go_cycle, hold_handshake[HoldPartialId], partial_b,
           hold_passes_at[HoldPartialId], hold_handshake[HoldAtomicId], atomic_b, atomic_r,
           hold_passes_at[HoldAtomicId], HoldHalfPasses);
  if (partial_b < 0 || atomic_b < 0 || atomic_r < 0) begin
    fail($sformatf("%s: not answered %0d cycles after GO: partial write B %0d, atomic B %0d R %0d",
                   what, HoldAnswerLimit, partial_b, atomic_b, atomic_r));
  end
  if (partial_b > int'(HoldHalfPasses) || atomic_b > int'(HoldHalfPasses) ||
      atomic_r > int'(HoldHalfPasses)) begin
    fail($sformatf("%s: partial write B %0d cycles after its AW, atomic B %0d and R %0d cycles after its AW, bound %0d (half of %0d walk passes)",
                   what, partial_b, atomic_b, atomic_r, HoldHalfPasses, WalkPasses));
  end

  hold_wait_done(what, go_cycle);
  hold_expect_inside(what, "the partial write", hold_b[HoldPartialId], HoldPartialId);
  hold_expect_inside(what, "the atomic", hold_b[HoldAtomicId], HoldAtomicId);
  wait_idle();
  hold_check_lines(what);
endtask

// WRITE BURST
// Forty partial writes from eight IDs to lines two passes apart, each issued 1 to 24 passes
// before its line's pass, then a full write from another ID and a two-beat read of a clean
// line in a late pass. The W channel takes a write every two cycles, so the writes reach
// ingress before, inside and after the window of their set.
task automatic hold_write_burst(input hold_kind_e kind, input int unsigned sets);
  string what;
  int unsigned go_cycle;
  int unsigned position;
  int unsigned bound;
  int full_b;
  int read_r;
  int unsigned full_issue;
  int first_pass;
  int last_pass;
  hold_line burst[$];
  hold_line reader;
  int unsigned next;
  what = $sformatf("write burst during a %s", hold_kind_name(kind));
  bound = HoldHalfPasses + HoldBurstStep * HoldBurstWrites;
  hold_check_size(what, sets);
  hold_watchdog(what);
  hold_prepare(what, kind, 1'b1);
  hold_full.request = HoldFull;
  reader = hold_reads[0];
  foreach (hold_reads[index]) begin
    if (hold_reads[index].pass > reader.pass) begin
      reader = hold_reads[index];
    end
  end

  hold_go(kind, go_cycle);
  clocks(HoldDelay);
  position = hold_position();
  for (int unsigned index = 0; index < HoldBurstWrites; index++) begin
    hold_line line;
    int unsigned lead;
    line = hold_take(position + HoldAimLead + HoldBurstSpacing * index);
    if (line == null) begin
      fail($sformatf("%s: only %0d cached lines ahead of walk pass %0d", what, index, position));
      summary();
    end
    line.request = HoldPartial;
    lead = 1 + index * 7 % HoldLeadSpan;
    line.trigger = !line.in_scope || line.pass < lead ? 0 : line.pass - lead;
    burst.push_back(line);
  end
  first_pass = burst[0].pass;
  last_pass = burst[$].pass;
  burst.sort() with (item.trigger);

  // issue as the walk comes near
  next = 0;
  while (next < burst.size()) begin
    while (next < burst.size() &&
           (burst[next].trigger <= hold_position() || cycle - go_cycle > HoldAnswerLimit)) begin
      u_master.write(HoldBurstFirstId + next % HoldBurstIds, burst[next].address, burst[next].data,
                     burst[next].strb, 1, BurstIncr, SizeBeat, HoldPart);
      next++;
    end
    @(posedge clk);
  end
  // The manager sends AWs in order and raises AWVALID of the full write only once the
  // partial writes ahead of it have been taken, so its wait counts from its issue.
  full_issue = cycle;
  write_part(hold_full.address, hold_full.data, HoldPart, HoldFullId);
  u_master.read(HoldReadId, reader.address, 1, BurstIncr, SizeBeat, HoldPart);
  $display("[%0d] %s: walk at pass %0d at the first write and %0d after the last, partial writes to passes %0d to %0d, read of %h (pass %0d)",
           cycle, what, position, hold_position(), first_pass, last_pass, reader.key, reader.pass);

  hold_wait_answers(1'b1, go_cycle);
  hold_expect_busy(what);
  full_b = hold_b[HoldFullId] < 0 ? -1 : hold_b[HoldFullId] - int'(full_issue);
  read_r = hold_r[HoldReadId] < 0 || hold_offer[HoldReadId] < 0 ? -1 :
      hold_r[HoldReadId] - hold_offer[HoldReadId];
  $display("[%0d] %s: GO at %0d, %0d partial writes answered, the last in cycle %0d, the slowest %0d cycles after its AW; full write issued at %0d, AWVALID at %0d, AW at %0d, B %0d cycles after its issue (%0d walk passes); read offered at %0d, first beat after %0d cycles (%0d walk passes); bound %0d",
           cycle, what, go_cycle, hold_burst_b, hold_burst_last, hold_burst_worst,
           full_issue, hold_offer[HoldFullId], hold_handshake[HoldFullId], full_b,
           hold_passes_at[HoldFullId],
           hold_offer[HoldReadId], read_r, hold_passes_at[HoldReadId], bound);
  if (full_b < 0 || read_r < 0 || hold_burst_b != HoldBurstWrites) begin
    fail($sformatf("%s: not answered %0d cycles after GO: %0d of %0d partial writes, full write B %0d, read %0d",
                   what, HoldAnswerLimit, hold_burst_b, HoldBurstWrites, full_b, read_r));
  end
  if (full_b > int'(bound)) begin
    fail($sformatf("%s: full write B %0d cycles after it was offered, bound %0d (half of %0d walk passes and %0d per partial write)",
                   what, full_b, bound, WalkPasses, HoldBurstStep));
  end
  if (read_r > int'(bound)) begin
    fail($sformatf("%s: read answered %0d cycles after ARVALID, bound %0d", what, read_r, bound));
  end
  if (line_read_since(reader.key, go_cycle)) begin
    fail($sformatf("%s: the read of %h went to memory", what, reader.key));
  end

  hold_wait_done(what, go_cycle);
  hold_expect_inside(what, "the read", hold_r[HoldReadId], HoldReadId);
  wait_idle();
  hold_check_lines(what);
endtask

`CF_TB_TEST("test_walk_hold_partition_partial_atomic", hold_partial_atomic(HoldPartition, 16))
`CF_TB_TEST("test_walk_hold_slice_partial_atomic", hold_partial_atomic(HoldSlice, 16))
`CF_TB_TEST("test_walk_hold_range_partial_atomic", hold_partial_atomic(HoldRange, 16))
`CF_TB_TEST("test_walk_hold_partition_write_burst", hold_write_burst(HoldPartition, 16))
`CF_TB_TEST("test_walk_hold_slice_write_burst", hold_write_burst(HoldSlice, 16))
`CF_TB_TEST("test_walk_hold_range_write_burst", hold_write_burst(HoldRange, 16))

// run with dv/top/tb_cf_top_64.f
`CF_TB_TEST("test_walk_hold_partition_partial_atomic_64sets",
            hold_partial_atomic(HoldPartition, 64))
`CF_TB_TEST("test_walk_hold_slice_partial_atomic_64sets", hold_partial_atomic(HoldSlice, 64))
`CF_TB_TEST("test_walk_hold_range_partial_atomic_64sets", hold_partial_atomic(HoldRange, 64))
`CF_TB_TEST("test_walk_hold_partition_write_burst_64sets", hold_write_burst(HoldPartition, 64))
`CF_TB_TEST("test_walk_hold_slice_write_burst_64sets", hold_write_burst(HoldSlice, 64))
`CF_TB_TEST("test_walk_hold_range_write_burst_64sets", hold_write_burst(HoldRange, 64))

// run with dv/top/tb_cf_top_full.f
`CF_TB_TEST("test_walk_hold_partition_partial_atomic_full",
            hold_partial_atomic(HoldPartition, 2048))
`CF_TB_TEST("test_walk_hold_slice_partial_atomic_full", hold_partial_atomic(HoldSlice, 2048))
`CF_TB_TEST("test_walk_hold_range_partial_atomic_full", hold_partial_atomic(HoldRange, 2048))
`CF_TB_TEST("test_walk_hold_partition_write_burst_full", hold_write_burst(HoldPartition, 2048))
`CF_TB_TEST("test_walk_hold_slice_write_burst_full", hold_write_burst(HoldSlice, 2048))
`CF_TB_TEST("test_walk_hold_range_write_burst_full", hold_write_burst(HoldRange, 2048))
