// WALK AGAINST PARTIAL WRITES AND ATOMICS
// Every line of slice 0 is dirty, one line per super-tag, and a whole-slice walk runs while
// each line gets one partial write or atomic, aimed a few passes ahead of the line's own pass.
localparam int unsigned RaceLeadSpan = 24;  // passes of lead swept
localparam int unsigned RaceWindow = 32;  // grant distances shown in the histogram
localparam int unsigned RaceFirstTag = 64;

class race_line;
  addr_t address;
  key_t key;
  int unsigned set;
  int unsigned pass;  // walk pass of its super-tag
  int unsigned trigger;  // walk passes seen before it is issued
  line_t memory;  // memory before the walk
  line_t dirty;  // the cached line, written in full before GO
  bit atomic;
  addr_t target;  // address of the write or atomic
  line_t data;
  strb_t strb;
  logic [5:0] atop;
  beat_t operand;
  int grant_cycle;  // T0 grant of the write or atomic
  int drop_cycle;  // first cycle seen absent from the tags after GO
  int install_cycle;  // first install handshake after the write
  bit reached;  // its entry was open across the line's pass
  string outcome;
endclass

race_line race_lines[$];
int race_index[key_t];
int race_pass_cycle[$];  // T0 grant of each walk pass, in walk order
bit race_watch;

always @(posedge clk) begin
  if (race_watch && rst_n === 1'b1) begin
    key_t request_line;
    key_t install_line;
    request_line = key_of_laddr(0, tb_laddr_t'(g_slice[0].u_slice.tp_req.laddr));
    install_line = key_of_laddr(0, tb_laddr_t'(g_slice[0].u_slice.install.laddr));

    if (g_slice[0].u_slice.maint_op_valid === 1'b1 && g_slice[0].u_slice.maint_op_ready === 1'b1)
    begin
      race_pass_cycle.push_back(cycle);
    end
    if (g_slice[0].u_slice.tp_req_valid === 1'b1 && g_slice[0].u_slice.tp_req_ready === 1'b1 &&
        race_index.exists(request_line)) begin
      race_line line;
      line = race_lines[race_index[request_line]];
      if (line.grant_cycle < 0) begin
        line.grant_cycle = cycle;
      end
    end
    if (g_slice[0].u_slice.install_valid === 1'b1 && g_slice[0].u_slice.install_ready === 1'b1 &&
        race_index.exists(install_line)) begin
      race_line line;
      line = race_lines[race_index[install_line]];
      if (line.grant_cycle >= 0 && line.install_cycle < 0) begin
        line.install_cycle = cycle;
      end
    end

    // pass order seen in the tags
    if (race_pass_cycle.size() != 0) begin
      foreach (race_lines[index]) begin
        if (race_lines[index].drop_cycle < 0 && !line_cached(0, race_lines[index].key)) begin
          race_lines[index].drop_cycle = cycle;
        end
      end
    end
  end
end

// SETUP
// A line whose bytes outside the strobes differ from memory in both halves, so that every
// outcome below can be told apart.
function automatic bit race_distinct(line_t first, line_t second, strb_t strb);
  int unsigned differ[2];
  differ = '{0, 0};
  for (int unsigned index = 0; index < LineBytes; index++) begin
    if (!strb[index] && first[index*8+:8] != second[index*8+:8]) begin
      differ[index / BeatBytes]++;
    end
  end
  return differ[0] >= 4 && differ[1] >= 4;
endfunction

function automatic logic [7:0] race_byte(logic [7:0] avoid_first, logic [7:0] avoid_second);
  logic [7:0] value;
  value = 8'($urandom);
  while (value == avoid_first || value == avoid_second) begin
    value++;
  end
  return value;
endfunction

// One line per super-tag and set, written in rounds of super-tag index so that round t takes
// super-tag t of every set. The pass of each line is then read from the tag shadow.
task automatic race_prepare(input int unsigned trial, input bit atomics);
  race_lines.delete();
  race_index.delete();
  for (int unsigned way = 0; way < SuperTags; way++) begin
    for (int unsigned set = 0; set < TbSets; set++) begin
      race_line line;
      line = new();
      line.set = set;
      line.address = line_at(set, RaceFirstTag + trial * SuperTags + way, (set + way) % SuperLines);
      line.key = key_of(line.address);
      line.memory = memory_line(line.key);
      line.atomic = atomics;
      line.grant_cycle = -1;
      line.drop_cycle = -1;
      line.install_cycle = -1;

      // the write, one beat in one half
      line.target = line.address | addr_t'(32 * $urandom_range(1));
      line.strb = '0;
      if (!atomics) begin
        while (line.strb == '0) begin
          line.strb[int'(line.target[5])*BeatBytes+:BeatBytes] = {$urandom, $urandom};
        end
      end

      do begin
        line.dirty = make_line($urandom_range(2, 1));
      end while (!race_distinct(line.dirty, line.memory, line.strb));

      if (atomics) begin
        int unsigned offset;
        offset = 8 * $urandom_range(BeatBytes / 8 - 1);
        line.target = line.target | addr_t'(offset);
        line.atop = $urandom_range(1) ? AtopSwap : atop_code(AtomicLoad, AtomicAdd);
        line.operand = atomic_beat();
        for (int unsigned index = 0; index < 8; index++) begin
          int unsigned position;
          position = int'(line.target[5:0]) + index;
          line.operand[(position%BeatBytes)*8+:8] =
              race_byte(line.dirty[position*8+:8], line.memory[position*8+:8]);
        end
      end else begin
        line.data = '0;
        for (int unsigned index = 0; index < LineBytes; index++) begin
          if (line.strb[index]) begin
            line.data[index*8+:8] = race_byte(line.dirty[index*8+:8], line.memory[index*8+:8]);
          end
        end
      end

      race_index[line.key] = race_lines.size();
      race_lines.push_back(line);
      write_line(line.address, line.dirty, 1 + set % 8);
    end
    wait_idle();
  end

  foreach (race_lines[index]) begin
    race_line line;
    tb_laddr_t laddr;
    int way;
    line = race_lines[index];
    laddr = {line.key[KeyWidth-1:SliceBits+LineIndexWidth], line.key[LineIndexWidth-1:0]};
    way = -1;
    for (int unsigned candidate = 0; candidate < SuperTags; candidate++) begin
      cf_tagpipe_pkg::line_state_t state;
      state = tag_shadow[0][line.set][candidate].state[int'(line.key[LineIndexWidth-1:0])];
      if (tag_shadow[0][line.set][candidate].tag === laddr[TbLineAddrWidth-1-:TagBits] &&
          state.valid === 1'b1 && state.dirty === 1'b1) begin
        way = candidate;
      end
    end
    if (way < 0) begin
      fail($sformatf("walk race: line %h is not cached dirty before GO", line.key));
      way = 0;
    end
    // The walk takes the sets in turn for each super-tag index. The report gives the delay
    // from each pass grant to the line leaving the tags, which shows the order held.
    line.pass = way * TbSets + line.set;
    line.trigger = line.pass > (line.pass * 7 + trial) % RaceLeadSpan ?
        line.pass - (line.pass * 7 + trial) % RaceLeadSpan : 0;
  end
endtask

// Issues each line's write or atomic once the walk has granted its trigger count of passes.
task automatic race_issue(input int unsigned start_passes);
  race_line order[$];
  int unsigned next;
  order = race_lines;
  order.sort() with (item.trigger);
  next = 0;
  while (next < order.size()) begin
    while (next < order.size() && order[next].trigger <= pass_kinds[0][2] - start_passes) begin
      race_line line;
      line = order[next];
      if (line.atomic) begin
        u_master.atomic(64 + next % 16, line.target, line.atop, 3'd3, line.operand);
      end else begin
        u_master.write(16 + next % 16, line.target, line.data, line.strb, 0, BurstIncr);
      end
      next++;
    end
    @(posedge clk);
  end
endtask

// OUTCOMES
function automatic line_t race_applied(race_line line, line_t base);
  if (line.atomic) begin
    return atomic_result(base, line.operand, line.atop, 3'd3, line.target);
  end
  return merge_line(base, line.data, line.strb);
endfunction

function automatic string race_name(race_line line, line_t value);
  if (value == line.memory) begin
    return "M";
  end
  if (value == race_applied(line, line.memory)) begin
    return "M+W";
  end
  if (value == race_applied(line, line.dirty)) begin
    return "D+W";
  end
  if (value == line.dirty) begin
    return "D";
  end
  return "other";
endfunction

// The old value of an atomic ordered before the walk comes from D, and after it from M.
function automatic bit race_allowed(race_line line, maint_op_e op, line_t value, beat_t old_half,
                                    bit has_old);
  int unsigned half;
  half = int'(line.target[5]);
  if (op == MaintInvalidate) begin
    if (value == line.memory) begin
      return !has_old || old_half == line.dirty[half*BeatBits+:BeatBits];
    end
    if (value == race_applied(line, line.memory)) begin
      return !has_old || old_half == line.memory[half*BeatBits+:BeatBits];
    end
    return 0;
  end
  return value == race_applied(line, line.dirty) &&
      (!has_old || old_half == line.dirty[half*BeatBits+:BeatBits]);
endfunction

// ONE WALK
task automatic race_trial(input maint_op_e op, input bit atomics, input int unsigned trial,
                          inout int unsigned bad_total);
  int unsigned start_passes;
  int unsigned counts[string];
  int unsigned reached;
  int unsigned reached_bad;
  int unsigned before_pass;
  int unsigned histogram[RaceWindow];
  int drop_low;
  int drop_high;
  beat_t beats[$];
  string what;
  what = $sformatf("walk race %s %s", op.name(), atomics ? "atomics" : "partial writes");

  apply_reset();
  wait_init();
  atomic_clear();
  race_prepare(trial, atomics);
  foreach (race_lines[index]) begin
    if (op == MaintInvalidate) begin
      race_line line;
      line_history entry;
      line = race_lines[index];
      entry = history(line.key);
      entry.lost = 1'b1;
    end
  end

  // walk with the traffic
  race_pass_cycle.delete();
  race_watch = 1'b1;
  start_passes = pass_kinds[0][2];
  maint_start(0, op, ScopeAll);
  race_issue(start_passes);
  wait_maint_done(0);
  wait_idle(200);
  race_watch = 1'b0;
  if (race_pass_cycle.size() != SuperTags * TbSets) begin
    fail($sformatf("%s: %0d walk passes, expected %0d", what, race_pass_cycle.size(),
                   SuperTags * TbSets));
  end

  // memory at DONE, before any read brings a line back
  foreach (race_lines[index]) begin
    race_line line;
    line_t stored;
    line = race_lines[index];
    stored = memory_line(line.key);
    if (op == MaintInvalidate ? stored != line.memory :
        stored != line.dirty && stored != race_applied(line, line.dirty)) begin
      fail($sformatf("%s: memory holds %s for line %h after DONE", what,
                     race_name(line, stored), line.key));
    end
  end

  // read every line back
  atomic_keep_reads = 1'b1;
  atomic_read_beats[15].delete();
  foreach (race_lines[index]) begin
    read_line(race_lines[index].address, 15);
  end
  wait_idle();
  atomic_keep_reads = 1'b0;
  beats = atomic_read_beats[15];
  if (beats.size() != 2 * race_lines.size()) begin
    fail($sformatf("%s: %0d read beats for %0d lines", what, beats.size(), race_lines.size()));
    summary();
  end

  reached = 0;
  reached_bad = 0;
  before_pass = 0;
  histogram = '{default: 0};
  drop_low = 1 << 30;
  drop_high = -(1 << 30);
  foreach (race_lines[index]) begin
    race_line line;
    line_t value;
    beat_t old_half;
    bit has_old;
    int pass_cycle;
    line = race_lines[index];
    value = {beats[2*index+1], beats[2*index]};
    has_old = 0;
    old_half = '0;
    foreach (atomic_log[entry]) begin
      if (line.atomic && key_of(atomic_log[entry].address) == line.key) begin
        has_old = 1;
        old_half = atomic_log[entry].r_data;
        if (atomic_log[entry].r_resp != RespOkay || atomic_log[entry].b_resp != RespOkay) begin
          fail($sformatf("%s: atomic on %h answered R %0d B %0d", what, line.key,
                         atomic_log[entry].r_resp, atomic_log[entry].b_resp));
        end
      end
    end
    if (line.atomic && !has_old) begin
      fail($sformatf("%s: no R beat for the atomic on %h", what, line.key));
    end

    line.outcome = race_name(line, value);
    if (line.atomic && has_old) begin
      int unsigned half;
      half = int'(line.target[5]);
      line.outcome = {line.outcome, old_half == line.dirty[half*BeatBits+:BeatBits] ? " old D" :
                      old_half == line.memory[half*BeatBits+:BeatBits] ? " old M" : " old other"};
    end
    counts[line.outcome]++;

    // distance from the grant to the line's pass
    pass_cycle = line.pass < race_pass_cycle.size() ? race_pass_cycle[line.pass] : -1;
    if (line.grant_cycle >= 0 && pass_cycle > line.grant_cycle) begin
      before_pass++;
      if (pass_cycle - line.grant_cycle < RaceWindow) begin
        histogram[pass_cycle-line.grant_cycle]++;
      end
      line.reached = line.install_cycle >= pass_cycle;
    end
    if (op != MaintClean && line.drop_cycle >= 0 && pass_cycle >= 0) begin
      drop_low  = line.drop_cycle - pass_cycle < drop_low ? line.drop_cycle - pass_cycle : drop_low;
      drop_high = line.drop_cycle - pass_cycle > drop_high ? line.drop_cycle - pass_cycle :
          drop_high;
    end
    reached += int'(line.reached);

    if (!race_allowed(line, op, value, old_half, has_old)) begin
      bad_total++;
      reached_bad += int'(line.reached);
      fail($sformatf(
           "%s: line %h (pass %0d, write granted %0d and install %0d cycles before it) reads %s",
           what,
           line.key,
           line.pass,
           pass_cycle - line.grant_cycle,
           pass_cycle - line.install_cycle,
           line.outcome
           ));
    end
  end

  // report
  $display("%s: %0d lines, %0d walk passes from cycle %0d to %0d", what, race_lines.size(),
           race_pass_cycle.size(), race_pass_cycle.size() != 0 ? race_pass_cycle[0] : 0,
           race_pass_cycle.size() != 0 ? race_pass_cycle[$] : 0);
  foreach (counts[name]) begin
    $display("%s: outcome %s on %0d lines", what, name, counts[name]);
  end
  $display("%s: %0d writes granted before their line's pass, %0d with the entry open across it",
           what, before_pass, reached);
  if (reached_bad != 0) begin
    $display("%s: %0d of those read a disallowed value", what, reached_bad);
  end
  for (int unsigned distance = 1; distance < RaceWindow; distance++) begin
    if (histogram[distance] != 0) begin
      $display("%s: %0d writes granted %0d cycles before their line's pass", what,
               histogram[distance], distance);
    end
  end
  if (op != MaintClean) begin
    $display("%s: lines left the tags %0d to %0d cycles after their pass was granted", what,
             drop_low, drop_high);
  end

  // after a clean, memory matches what was read
  flush_and_compare();
  foreach (race_lines[index]) begin
    line_t value;
    value = {beats[2*index+1], beats[2*index]};
    if (memory_line(race_lines[index].key) != value) begin
      fail($sformatf("%s: memory of line %h after the final clean is %s, the read gave %s", what,
                     race_lines[index].key,
                     race_name(race_lines[index], memory_line(race_lines[index].key)),
                     race_lines[index].outcome));
    end
  end
endtask

task automatic test_walk_race(input maint_op_e op);
  int unsigned bad;
  bad = 0;
  for (int unsigned trial = 0; trial < 4; trial++) begin
    race_trial(op, trial % 2 == 1, trial, bad);
  end
  $display("walk race %s: %0d lines outside the allowed outcomes", op.name(), bad);
endtask

`CF_TB_COVER_TEST("test_maint_walk_race_invalidate", test_walk_race(MaintInvalidate))
`CF_TB_TEST("test_maint_walk_race_clean_invalidate", test_walk_race(MaintCleanInvalidate))
`CF_TB_TEST("test_maint_walk_race_clean", test_walk_race(MaintClean))
