// INVALIDATE WINDOW SETTINGS
localparam int unsigned SetsTrackedTags = TbSets > 16 ? 6 : 10;  // per set, dirty lines under test
localparam int unsigned SetsZeroTags = 3;  // clean zero lines per set for background hits
localparam int unsigned SetsRawTags = 3;  // clean raw lines per set that load the data path
localparam int unsigned SetsFirstTag = 200;
localparam int unsigned SetsQuietTag = 480;
localparam int unsigned SetsWindow = TbSets / 2 < 16 ? TbSets / 2 : 16;
localparam int unsigned SetsHoldLeak = 2;  // first cycles of a hold that may still grant
localparam int unsigned SetsLeadSpan = SetsWindow + 10;  // passes of lead swept at the issue
localparam int unsigned SetsFreeGrants = 20;  // queue entries, the offer and the hold's lag
localparam int unsigned SetsFreeQuiet = 32;  // free cycles a write may wait with no ingress grant
localparam int unsigned SetsEdgeHits = 8;  // grants wanted in each edge offset of a sweep
localparam int SetsHistLow = -4;
localparam int SetsHistHigh = SetsWindow + 5;
localparam int unsigned SetsDropLimit = 40;  // cycles from a pass to its line leaving the tags
localparam int unsigned SetsReadsOpen = 3;  // background reads kept open
localparam int unsigned SetsReadId = 100;
localparam int unsigned SetsMissId = 110;
localparam int unsigned SetsFullId = 32;
localparam int unsigned SetsJoinId = 40;
localparam int unsigned SetsPowerId = 48;
localparam int unsigned SetsBackId = 15;
localparam int unsigned SetsPowerWriteBound = 64;
localparam int unsigned SetsPowerWrites = 24;
localparam int unsigned SetsGoTrials = TbSets > 16 ? 3 : 6;
localparam int unsigned SetsEdgeTrials = TbSets > 16 ? 3 : 4;
localparam int unsigned SetsRangeTags = 6;  // a range of more lines than a walk has passes
localparam int unsigned SetsDrainLatency = 120;

typedef enum int {
  SetsLoadNone,
  SetsLoadReads,
  SetsLoadComp,
  SetsLoadFill,
  SetsLoadQueue,
  SetsLoadAll
} sets_load_e;

typedef enum int {
  SetsJoinNone,
  SetsJoinFull,
  SetsJoinRead,
  SetsJoinBoth
} sets_join_e;

typedef struct {
  maint_scope_e scope;
  int unsigned part;  // walked partition
  sets_load_e load;
  int unsigned lead_low;
  int unsigned lead_span;
  int unsigned set_first;  // first set that gets writes
  int unsigned set_count;
  int unsigned atomic_pct;
  bit joins;
  bit scrub;  // scrub passes between the walk passes
} sets_case_t;

class set_line extends race_line;
  int unsigned part;
  bit in_scope;
  bit written;
  int lead;
  int aw_cycle;
  int grant_passes;
  bit first_hold;
  int free_cycles;
  int free_grants;  // other ingress grants since its set last left the window
  int free_quiet;  // free cycles since the last ingress grant
  int grants;
  sets_join_e join_kind;
  line_t full_data;
  int join_delay;
  bit has_read;
  line_t read_value;
  line_t memory_done;
  bit late;  // written after a power sequence, at the start of the deferred walk
  int full_cycle;  // AW of the full write
  int read_cycle;  // AR of the read
  int unsigned grant_cycles[$];  // every T0 grant of the line
  int unsigned grant_counts[$];  // walk passes granted before each
  int unsigned install_cycles[$];
  int w_cycle;  // last W beat of the write
  int aw_id;
endclass

set_line sets_lines[$];
int sets_index[key_t];
int sets_by_pass[int];
int unsigned sets_pass_cycle[$];
int unsigned sets_skip;  // passes of a power-down walk ahead of the invalidate
int unsigned sets_skipped;
bit sets_watch;
int sets_go_cycle;
bit sets_power_armed;
int sets_power_done;
int sets_pending[$];
int sets_dropping[$];
int sets_w_order[$];  // line of every AW of slice 0 whose W beats are due, -1 for others
addr_t sets_zero_lines[$];
addr_t sets_raw_lines[$];
addr_t sets_miss_lines[$];
int sets_read_order[UpIds][$];
int unsigned sets_aw_cycles[UpIds][$];
int unsigned sets_power_latency_max;
int unsigned sets_power_writes_done;
bit sets_load_on;
bit sets_free_check;  // off under loads that stall T0 for long
int unsigned sets_free_longest;  // cycles a write waited with its set not held
int unsigned sets_quiet_longest;  // free cycles a write waited with no ingress grant

// totals of one test
int unsigned sets_lead_hits[int];
int unsigned sets_first_hold_hits;
int unsigned sets_hold_errors;
int unsigned sets_free_errors;
int unsigned sets_bad_lines;
int unsigned sets_waited_passes;
int unsigned sets_reached;
int unsigned sets_scrub_passes;  // granted between the first and the last walk pass

// The first ten failures of each check are reported, and the rest only counted.
function automatic void sets_fail(int unsigned count, string message);
  if (count <= 10) begin
    fail(message);
  end else begin
    errors++;
  end
endfunction

// WINDOW
function automatic int unsigned sets_lead(int unsigned set, int unsigned passes);
  return (set + TbSets - passes % TbSets) % TbSets;
endfunction

// A set is held in a cycle when its next pass is one of the SetsWindow after the passes
// granted before that cycle. The window opens when the drains at the start of the walk end, which
// shows at no port, so before the first pass no set counts as held here. A set with no pass
// left is not judged.
function automatic bit sets_held(int unsigned set, int unsigned passes);
  int unsigned lead;
  if (passes == 0 || passes >= WalkPasses) begin
    return 0;
  end
  lead = sets_lead(set, passes);
  return lead < SetsWindow && passes + lead < WalkPasses;
endfunction

// Cycles from the first hold cycle of a held set to the given cycle.
function automatic int sets_since_entry(int unsigned set, int unsigned passes, int unsigned at);
  int entered;
  entered = int'(passes) - int'(SetsWindow - 1 - sets_lead(set, passes));
  if (entered < 1) begin
    return -1;
  end
  return int'(at) - int'(sets_pass_cycle[entered-1]) - 1;
endfunction

// The hold reaches the ingress pick one cycle after the window moves and the offer
// register one cycle after that, so T0 may still grant a write of a set in the first two
// cycles after the pass that brought the set into the window.
function automatic bit sets_first_hold(int unsigned set, int unsigned passes, int unsigned at);
  int since;
  since = sets_since_entry(set, passes, at);
  return passes != 0 && since >= 0 && since < SetsHoldLeak;
endfunction

function automatic void sets_note_grant(set_line line, int unsigned passes, int unsigned at);
  int lead;
  line.grant_cycle = at;
  line.grant_passes = passes;
  lead = int'(line.pass) - int'(passes);
  line.first_hold = sets_first_hold(line.set, passes, at);
  if (sets_held(line.set, passes) && !line.first_hold) begin
    sets_hold_errors++;
    sets_fail(sets_hold_errors, $sformatf(
         "walk window: write to %h (set %0d) granted at %0d with set %0d of pass %0d next, %0d passes and %0d cycles after the set was held",
         line.key,
         line.set,
         at,
         passes % TbSets,
         passes,
         SetsWindow - 1 - sets_lead(line.set, passes),
         sets_since_entry(line.set, passes, at)
         ));
  end
  if (line.first_hold && lead == int'(SetsWindow) - 1) begin
    sets_first_hold_hits++;
  end else begin
    sets_lead_hits[lead < SetsHistLow ? SetsHistLow - 1 : lead > SetsHistHigh ? SetsHistHigh + 1 :
                   lead]++;
  end
endfunction

// The writes of the lines under test that were accepted before a write that waits too long
// and are not granted yet, with their IDs.
function automatic void sets_show_older(set_line line, int unsigned passes);
  foreach (sets_pending[index]) begin
    set_line older;
    older = sets_lines[sets_pending[index]];
    if (older.grant_cycle < 0 && older.aw_cycle < line.aw_cycle) begin
      $display("[%0d] walk window: before %h, write to %h (set %0d, ID %0d, AW at %0d) waits, its set %s",
               cycle, line.key, older.key, older.set, older.aw_id, older.aw_cycle,
               sets_held(older.set, passes) ? "held" : "not held");
    end
  end
  $display("[%0d] walk window: the waiting write to %h has ID %0d", cycle, line.key, line.aw_id);
endfunction

// MONITOR
always @(posedge clk) begin
  if (sets_watch && rst_n === 1'b1) begin
    key_t request_line;
    key_t install_line;
    int unsigned passes;
    bit ingress_grant;
    int keep[$];
    keep.delete();
    passes = sets_pass_cycle.size();
    ingress_grant = (g_slice[0].u_slice.tp_req_valid === 1'b1 &&
                     g_slice[0].u_slice.tp_req_ready === 1'b1) ||
        (g_slice[0].u_slice.ing_comp_valid === 1'b1 && g_slice[0].u_slice.ing_comp_ready === 1'b1);
    request_line = key_of_laddr(0, tb_laddr_t'(g_slice[0].u_slice.tp_req.laddr));
    install_line = key_of_laddr(0, tb_laddr_t'(g_slice[0].u_slice.install.laddr));

    if (apb_psel[0] === 1'b1 && apb_penable === 1'b1 && apb_pwrite === 1'b1 &&
        apb_paddr == ApbAddrWidth'(RegMaintCmd) && apb_pready[0] === 1'b1 &&
        apb_pwdata[31] === 1'b1 && sets_go_cycle < 0) begin
      sets_go_cycle = cycle;
    end
    if (sets_power_armed && sets_power_done < 0 && irq[0] === 1'b1) begin
      sets_power_done = cycle - 1;
    end

    // requests and installs of the lines under test
    if (s_wvalid[0] === 1'b1 && s_wready[0] === 1'b1 && f_wlast === 1'b1 &&
        sets_w_order.size() != 0) begin
      int index;
      index = sets_w_order.pop_front();
      if (index >= 0) begin
        sets_lines[index].w_cycle = cycle;
      end
    end
    if (s_awvalid[0] === 1'b1 && s_awready[0] === 1'b1) begin
      int first;
      first = -1;
      if (sets_index.exists(key_of(f_awaddr))) begin
        set_line line;
        line = sets_lines[sets_index[key_of(f_awaddr)]];
        if (line.written && line.aw_cycle < 0) begin
          line.aw_cycle = cycle;
          line.aw_id = int'(f_awid);
          first = sets_index[key_of(f_awaddr)];
          sets_pending.push_back(sets_index[key_of(f_awaddr)]);
        end else if (line.written && line.full_cycle < 0) begin
          line.full_cycle = cycle;
        end
      end
      sets_w_order.push_back(first);
      if (int'(f_awid) >= SetsPowerId && int'(f_awid) < SetsPowerId + 16) begin
        sets_aw_cycles[int'(f_awid)].push_back(cycle);
      end
    end
    if (s_arvalid[0] === 1'b1 && s_arready[0] === 1'b1 && sets_index.exists(key_of(f_araddr)))
    begin
      set_line line;
      line = sets_lines[sets_index[key_of(f_araddr)]];
      if (line.has_read && line.read_cycle < 0) begin
        line.read_cycle = cycle;
      end
    end
    if (s_bvalid[0] === 1'b1 && s_bready[0] === 1'b1 && int'(s_bid[0]) >= SetsPowerId &&
        int'(s_bid[0]) < SetsPowerId + 16 && sets_aw_cycles[int'(s_bid[0])].size() != 0) begin
      int unsigned latency;
      latency = cycle - sets_aw_cycles[int'(s_bid[0])].pop_front();
      sets_power_writes_done++;
      if (latency > sets_power_latency_max) begin
        sets_power_latency_max = latency;
      end
    end
    if (g_slice[0].u_slice.tp_req_valid === 1'b1 && g_slice[0].u_slice.tp_req_ready === 1'b1 &&
        sets_index.exists(request_line)) begin
      set_line line;
      line = sets_lines[sets_index[request_line]];
      line.grants++;
      line.grant_cycles.push_back(cycle);
      line.grant_counts.push_back(passes);

      // The grant of a joined line's write is told apart from those of its read and full
      // write only once the order of their AW and AR is known, at the end.
      if (line.written && line.grants == 1) begin
        if (line.join_kind == SetsJoinNone) begin
          sets_note_grant(line, passes, cycle);
        end else begin
          line.grant_cycle = cycle;
        end
      end
    end
    if (g_slice[0].u_slice.install_valid === 1'b1 && g_slice[0].u_slice.install_ready === 1'b1 &&
        sets_index.exists(install_line)) begin
      set_line line;
      line = sets_lines[sets_index[install_line]];
      line.install_cycles.push_back(cycle);
      if (line.grant_cycle >= 0 && line.install_cycle < 0) begin
        line.install_cycle = cycle;
      end
    end

    // writes waiting with their data while their set is not held
    // The order of requests to different lines is free, so only the round-robin pick bounds
    // the wait, by one grant of each other queue entry while the write stays eligible. A
    // write offered as its set enters the window is dropped and loses its turn, so the count
    // starts again each time the set leaves the window. At 16 sets a set is free for only
    // eight passes, about as many ingress grants as there are other eligible entries, so a
    // write can wait through several windows.
    foreach (sets_pending[index]) begin
      set_line line;
      bit free;
      line = sets_lines[sets_pending[index]];
      if (line.grant_cycle >= 0) begin
        continue;
      end
      free = line.w_cycle >= 0 && passes != 0 && !sets_held(line.set, passes);
      if (ingress_grant) begin
        line.free_quiet = 0;
      end
      if (!free) begin
        line.free_grants = 0;
      end else begin
        line.free_cycles++;
        line.free_grants += int'(ingress_grant);
        line.free_quiet += int'(!ingress_grant);
        if (line.free_cycles > sets_free_longest) begin
          sets_free_longest = line.free_cycles;
        end
        if (line.free_quiet > sets_quiet_longest) begin
          sets_quiet_longest = line.free_quiet;
        end
      end
      if (free && line.free_quiet == SetsFreeQuiet && sets_free_check) begin
        sets_free_errors++;
        if (sets_free_errors <= 10) begin
          sets_show_older(line, passes);
        end
        sets_fail(sets_free_errors, $sformatf(
             "walk window: write to %h (set %0d, AW at %0d, W at %0d) waits %0d cycles with its set not held and no request granted by ingress, %0d passes granted",
             line.key,
             line.set,
             line.aw_cycle,
             line.w_cycle,
             SetsFreeQuiet,
             passes
             ));
      end
      if (free && ingress_grant && line.free_grants == SetsFreeGrants + 1 && sets_free_check) begin
        sets_free_errors++;
        if (sets_free_errors <= 10) begin
          sets_show_older(line, passes);
        end
        sets_fail(sets_free_errors, $sformatf(
             "walk window: write to %h (set %0d, AW at %0d, W at %0d, full write AW at %0d, read AR at %0d) waits while %0d other requests are granted with its set not held, %0d passes granted",
             line.key,
             line.set,
             line.aw_cycle,
             line.w_cycle,
             line.full_cycle,
             line.read_cycle,
             SetsFreeGrants + 1,
             passes
             ));
      end
      keep.push_back(sets_pending[index]);
    end
    sets_pending = keep;

    // lines leaving the tags after their pass
    keep.delete();
    foreach (sets_dropping[index]) begin
      set_line line;
      line = sets_lines[sets_dropping[index]];
      if (!line_cached(0, line.key)) begin
        line.drop_cycle = cycle;
      end else if (cycle < sets_pass_cycle[line.pass] + SetsDropLimit) begin
        keep.push_back(sets_dropping[index]);
      end
    end
    sets_dropping = keep;

    if (g_slice[0].u_slice.scrub_valid === 1'b1 && g_slice[0].u_slice.scrub_ready === 1'b1 &&
        passes != 0 && passes < WalkPasses) begin
      sets_scrub_passes++;
    end
    if (g_slice[0].u_slice.maint_op_valid === 1'b1 && g_slice[0].u_slice.maint_op_ready === 1'b1)
    begin
      if (sets_skipped < sets_skip) begin
        sets_skipped++;
      end else begin
        sets_pass_cycle.push_back(cycle);
        if (sets_by_pass.exists(passes) && sets_lines[sets_by_pass[passes]].in_scope) begin
          sets_dropping.push_back(sets_by_pass[passes]);
        end
      end
    end
  end
end

// SETUP
function automatic sets_case_t sets_default();
  sets_case_t setup;
  setup.scope = ScopeAll;
  setup.part = 0;
  setup.load = SetsLoadNone;
  setup.lead_low = 0;
  setup.lead_span = SetsLeadSpan;
  setup.set_first = 0;
  setup.set_count = TbSets;
  setup.atomic_pct = 50;
  setup.joins = 0;
  setup.scrub = 0;
  return setup;
endfunction

function automatic bit sets_wanted(sets_case_t setup, int unsigned set);
  return (set + TbSets - setup.set_first) % TbSets < setup.set_count;
endfunction

// The write or atomic of a line, and a line whose bytes outside the strobes differ from
// memory in both halves.
function automatic void sets_make_write(set_line line, bit atomic);
  line.atomic = atomic;
  line.target = line.address | addr_t'(32 * $urandom_range(1));
  line.strb = '0;
  if (!atomic) begin
    while (line.strb == '0) begin
      line.strb[int'(line.target[5])*BeatBytes+:BeatBytes] = {$urandom, $urandom};
    end
  end
  do begin
    line.dirty = make_line($urandom_range(2, 1));
  end while (!race_distinct(line.dirty, line.memory, line.strb));
  if (atomic) begin
    line.target = line.target | addr_t'(8 * $urandom_range(BeatBytes / 8 - 1));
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
endfunction

// Dirty lines under test first, one super-tag per set and round, then clean zero and raw
// lines read from memory, which keep every set full without a victim during the walk.
task automatic sets_prepare(input int unsigned trial, input sets_case_t setup);
  sets_lines.delete();
  sets_index.delete();
  sets_by_pass.delete();
  sets_zero_lines.delete();
  sets_raw_lines.delete();
  sets_miss_lines.delete();
  for (int unsigned round = 0; round < SetsTrackedTags; round++) begin
    for (int unsigned set = 0; set < TbSets; set++) begin
      set_line line;
      line = new();
      line.set = set;
      line.address = line_at(set, SetsFirstTag + trial * SuperTags + round,
                             (set + round) % SuperLines);
      line.key = key_of(line.address);
      line.memory = memory_line(line.key);
      line.grant_cycle = -1;
      line.late = 0;
      line.drop_cycle = -1;
      line.install_cycle = -1;
      line.aw_cycle = -1;
      line.w_cycle = -1;
      line.free_cycles = 0;
      line.free_grants = 0;
      line.free_quiet = 0;
      line.grants = 0;
      line.join_kind = SetsJoinNone;
      line.full_cycle = -1;
      line.read_cycle = -1;
      line.part = 0;
      line.in_scope = 1;
      if (setup.scope == ScopePartition) begin
        line.part = round % 2 == 0 ? setup.part : (setup.part + 1) % Partitions;
        line.in_scope = round % 2 == 0;
      end else if (setup.scope == ScopeRange) begin
        line.in_scope = round < SetsTrackedTags / 2;
      end
      sets_make_write(line, $urandom_range(99) < setup.atomic_pct);
      sets_index[line.key] = sets_lines.size();
      sets_lines.push_back(line);
      write_part(line.address, line.dirty, line.part, 1 + set % 8);
    end
    wait_idle();
  end

  for (int unsigned round = 0; round < SetsZeroTags + SetsRawTags; round++) begin
    for (int unsigned set = 0; set < TbSets; set++) begin
      addr_t address;
      key_t key;
      address = line_at(set, SetsQuietTag + round, set % SuperLines);
      key = key_of(address);
      if (!mem_store.exists(key)) begin
        mem_store[key] = round < SetsZeroTags ? '0 : make_line(RawSize);
      end
      if (round < SetsZeroTags) begin
        sets_zero_lines.push_back(address);
      end else begin
        sets_raw_lines.push_back(address);
      end
      read_line(address, 1 + set % 8);
    end
    wait_idle();
  end

  // absent lines beside the lines under test, for misses during the walk
  foreach (sets_lines[index]) begin
    sets_miss_lines.push_back(sets_lines[index].address ^ addr_t'(64));
  end

  foreach (sets_lines[index]) begin
    set_line line;
    tb_laddr_t laddr;
    int way;
    line = sets_lines[index];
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
      fail($sformatf("walk window: line %h is not cached dirty before GO", line.key));
      way = 0;
    end
    line.pass = way * TbSets + line.set;
    sets_by_pass[line.pass] = index;
  end
  foreach (sets_zero_lines[index]) begin
    if (!line_cached(0, key_of(sets_zero_lines[index]))) begin
      fail($sformatf("walk window: zero line %h is not cached before GO",
                     key_of(sets_zero_lines[index])));
    end
  end
endtask

// Picks the lines that get a write and the lead, in passes, at which each is issued.
task automatic sets_aim(input sets_case_t setup);
  foreach (sets_lines[index]) begin
    set_line line;
    line = sets_lines[index];
    line.written = sets_wanted(setup, line.set);
    line.lead = int'(setup.lead_low + $urandom_range(setup.lead_span - 1));
    line.trigger = int'(line.pass) > line.lead ? line.pass - line.lead : 0;
    if (setup.joins && line.written) begin
      line.join_kind = sets_join_e'(1 + index % 3);
      line.full_data = make_line($urandom_range(3, 1));
      line.join_delay = $urandom_range(6);
    end
  end
endtask

// TRAFFIC
task automatic sets_issue_write(input set_line line, input int unsigned number);
  if (line.atomic) begin
    u_master.atomic(64 + number % 16, line.target, line.atop, 3'd3, line.operand, BurstIncr, 0,
                    line.part);
  end else begin
    u_master.write(16 + number % 16, line.target, line.data, line.strb, 0, BurstIncr, SizeBeat,
                   line.part);
  end
endtask

task automatic sets_issue_join(input set_line line, input int unsigned number);
  if (line.join_kind == SetsJoinFull || line.join_kind == SetsJoinBoth) begin
    write_part(line.address, line.full_data, line.part, SetsFullId + number % 8);
  end
  if (line.join_kind == SetsJoinRead || line.join_kind == SetsJoinBoth) begin
    sets_read_order[SetsJoinId+number%8].push_back(sets_index[line.key]);
    line.has_read = 1;
    read_part(line.address, line.part, SetsJoinId + number % 8);
  end
endtask

// Issues each write once the walk has granted its trigger count of passes, and the requests
// that join it a few cycles later.
task automatic sets_issue_by_pass();
  set_line order[$];
  set_line follow[$];
  int unsigned follow_due[$];
  int unsigned next;
  foreach (sets_lines[index]) begin
    if (sets_lines[index].written) begin
      order.push_back(sets_lines[index]);
    end
  end
  order.sort() with (item.trigger);
  next = 0;
  while (next < order.size() || follow.size() != 0) begin
    while (next < order.size() && order[next].trigger <= sets_pass_cycle.size()) begin
      sets_issue_write(order[next], next);
      if (order[next].join_kind != SetsJoinNone) begin
        follow.push_back(order[next]);
        follow_due.push_back(cycle + order[next].join_delay);
      end
      next++;
    end
    while (follow.size() != 0 && follow_due[0] <= cycle) begin
      sets_issue_join(follow[0], next);
      void'(follow.pop_front());
      void'(follow_due.pop_front());
    end
    @(posedge clk);
  end
endtask

// Background load while the walk runs. Reads hit clean zero lines, full writes rewrite clean
// lines with their own data, and misses read absent lines beside the lines under test.
task automatic sets_load(input sets_load_e load);
  int unsigned number;
  number = 0;
  while (sets_load_on) begin
    bit reads;
    bit comp;
    bit fill;
    bit queue;
    reads = load == SetsLoadReads || load == SetsLoadAll;
    comp  = load == SetsLoadComp || load == SetsLoadAll;
    fill  = load == SetsLoadFill || load == SetsLoadAll;
    queue = load == SetsLoadQueue || load == SetsLoadAll;
    if (reads && u_master.ar_queue.size() == 0 && reads_open < SetsReadsOpen) begin
      u_master.read(SetsReadId + number % 8,
                    sets_zero_lines[$urandom_range(sets_zero_lines.size() - 1)] |
                        addr_t'(32 * $urandom_range(1)), 0, BurstIncr);
    end
    if (queue && u_master.ar_queue.size() < 4) begin
      u_master.read(SetsReadId + number % 8,
                    sets_raw_lines[$urandom_range(sets_raw_lines.size() - 1)], 1, BurstIncr);
    end
    if (comp && u_master.aw_queue.size() < 2) begin
      addr_t address;
      address = $urandom_range(1) ? sets_raw_lines[$urandom_range(sets_raw_lines.size() - 1)] :
          sets_zero_lines[$urandom_range(sets_zero_lines.size() - 1)];
      write_line(address, memory_line(key_of(address)), SetsFullId + 8 + number % 8);
    end
    if (fill && number % 4 == 0 && sets_pass_cycle.size() + 8 < WalkPasses) begin
      int unsigned ahead;
      ahead = sets_pass_cycle.size() + $urandom_range(3, 7);
      if (sets_by_pass.exists(ahead)) begin
        u_master.read(SetsMissId + number % 8, sets_miss_lines[sets_by_pass[ahead]], 1,
                      BurstIncr);
      end
    end
    number++;
    @(posedge clk);
  end
endtask

task automatic sets_knobs(input sets_load_e load, input bit on);
  bit fill;
  bit queue;
  fill  = load == SetsLoadFill || load == SetsLoadAll;
  queue = load == SetsLoadQueue || load == SetsLoadAll;
  mem_latency[0] = on && fill ? 60 : 20;
  mem_r_gap_pct[0] = on && fill ? 50 : 0;
  rready_pct = on && queue ? 15 : 100;
endtask

// OUTCOMES
function automatic string sets_name(set_line line, line_t value);
  if (line.join_kind != SetsJoinNone && line.join_kind != SetsJoinRead && value == line.full_data) begin
    return "F";
  end
  return race_name(line, value);
endfunction

// The write W, a full write F and a read R of one line take effect in the order the slice
// accepted their AW and AR, a write first in a shared cycle. The invalidate may fall before,
// between or after them, and the read and the final line must agree with one such place.
function automatic bit sets_join_allowed(set_line line, line_t value);
  typedef enum int {
    EventWrite,
    EventFull,
    EventRead
  } event_e;
  event_e events[$];
  int unsigned times[$];
  events.push_back(EventWrite);
  times.push_back(2 * line.aw_cycle);
  if (line.full_cycle >= 0) begin
    events.push_back(EventFull);
    times.push_back(2 * line.full_cycle);
  end
  if (line.read_cycle >= 0) begin
    events.push_back(EventRead);
    times.push_back(2 * line.read_cycle + 1);
  end
  for (int unsigned first = 0; first < events.size(); first++) begin
    for (int unsigned later = first + 1; later < events.size(); later++) begin
      if (times[later] < times[first]) begin
        event_e event_swap;
        int unsigned time_swap;
        event_swap = events[first];
        events[first] = events[later];
        events[later] = event_swap;
        time_swap = times[first];
        times[first] = times[later];
        times[later] = time_swap;
      end
    end
  end
  for (int unsigned place = 0; place <= events.size(); place++) begin
    line_t current;
    line_t seen;
    current = place == 0 ? line.memory : line.dirty;
    seen = '0;
    foreach (events[index]) begin
      case (events[index])
        EventWrite: current = race_applied(line, current);
        EventFull: current = line.full_data;
        default: seen = current;
      endcase
      if (index + 1 == place) begin
        current = line.memory;
      end
    end
    if (current == value && (line.read_cycle < 0 || seen == line.read_value)) begin
      return 1;
    end
  end
  return 0;
endfunction

// The order in which the slice accepted the requests of a joined line, as letters.
function automatic string sets_order(set_line line);
  string letters[$];
  int times[$];
  string order;
  letters = '{"W"};
  times = '{2 * line.aw_cycle};
  if (line.full_cycle >= 0) begin
    letters.push_back("F");
    times.push_back(2 * line.full_cycle);
  end
  if (line.read_cycle >= 0) begin
    letters.push_back("R");
    times.push_back(2 * line.read_cycle + 1);
  end
  order = "";
  while (times.size() != 0) begin
    int first;
    first = 0;
    foreach (times[index]) begin
      if (times[index] < times[first]) begin
        first = index;
      end
    end
    order = {order, letters[first]};
    letters.delete(first);
    times.delete(first);
  end
  return order;
endfunction

function automatic bit sets_allowed(set_line line, line_t value, beat_t old_half, bit has_old);
  if (line.join_kind != SetsJoinNone) begin
    if (line.aw_cycle < 0 || (line.join_kind != SetsJoinRead && line.full_cycle < 0) ||
        (line.has_read && line.read_cycle < 0)) begin
      return 0;
    end
    return sets_join_allowed(line, value);
  end
  if (!line.in_scope) begin
    if (!line.written) begin
      return value == line.dirty;
    end
    return race_allowed(line, MaintClean, value, old_half, has_old);
  end
  if (!line.written) begin
    return value == line.memory;
  end
  return race_allowed(line, MaintInvalidate, value, old_half, has_old);
endfunction

// A late write falls before or after the pass of its line, on memory's copy or on the copy
// that the power-down walk wrote back. A merged raw line cannot be installed while a region
// is off, so it may have gone to memory.
function automatic bit sets_late_allowed(set_line line, line_t value, beat_t old_half, bit has_old);
  line_t bases[2];
  int unsigned half;
  half = int'(line.target[5]);
  bases = '{line.memory, line.dirty};
  foreach (bases[index]) begin
    line_t merged;
    merged = race_applied(line, bases[index]);
    if (value == bases[index] && line.memory_done == bases[index] &&
        (!has_old || old_half == line.dirty[half*BeatBits+:BeatBits])) begin
      return 1;
    end
    if (value == merged && (line.memory_done == bases[index] || line.memory_done == merged) &&
        (!has_old || old_half == bases[index][half*BeatBits+:BeatBits])) begin
      return 1;
    end
  end
  return 0;
endfunction

function automatic bit sets_written_back(set_line line);
  return line.written && line.in_scope && line.memory_done == race_applied(line, line.memory) &&
      mem_write_done.exists(line.key) && line.pass < sets_pass_cycle.size() &&
      mem_write_done[line.key] > sets_pass_cycle[line.pass];
endfunction

// Memory at DONE, the final read of every line, and the entries that must have installed
// before their pass.
task automatic sets_judge(input string what, input bit power);
  beat_t beats[$];
  int unsigned counts[string];
  int drop_low;
  int drop_high;
  int unsigned dropped;
  int unsigned waited;
  int unsigned written_back;

  // memory before any read brings a line back
  foreach (sets_lines[index]) begin
    set_line line;
    line = sets_lines[index];
    line.memory_done = memory_line(line.key);
    // A write after the pass brings the line back as a new dirty line, which traffic may
    // evict, so memory may hold it as well. The read below must then agree.
    if (power ? line.memory_done != line.memory && line.memory_done != line.dirty &&
        line.memory_done != race_applied(line, line.dirty) &&
        !(line.late && line.memory_done == race_applied(line, line.memory)) :
        line.memory_done != line.memory && !sets_written_back(line))
    begin
      fail($sformatf("%s: memory holds %s for line %h after DONE", what,
                     race_name(line, line.memory_done), line.key));
    end
  end

  // reads that joined a write
  foreach (sets_read_order[id]) begin
    beat_t joined[$];
    if (sets_read_order[id].size() == 0) begin
      continue;
    end
    joined = atomic_read_beats[id];
    if (joined.size() != 2 * sets_read_order[id].size()) begin
      fail($sformatf("%s: %0d read beats on ID %0d for %0d reads", what, joined.size(), id,
                     sets_read_order[id].size()));
      continue;
    end
    foreach (sets_read_order[id][index]) begin
      sets_lines[sets_read_order[id][index]].read_value = {joined[2*index+1], joined[2*index]};
    end
  end

  atomic_keep_reads = 1'b1;
  atomic_read_beats[SetsBackId].delete();
  foreach (sets_lines[index]) begin
    read_part(sets_lines[index].address, sets_lines[index].part, SetsBackId);
  end
  wait_idle();
  atomic_keep_reads = 1'b0;
  beats = atomic_read_beats[SetsBackId];
  if (beats.size() != 2 * sets_lines.size()) begin
    fail($sformatf("%s: %0d read beats for %0d lines", what, beats.size(), sets_lines.size()));
    summary();
  end

  drop_low = 1 << 30;
  drop_high = -(1 << 30);
  dropped = 0;
  waited = 0;
  written_back = 0;
  foreach (sets_lines[index]) begin
    set_line line;
    line_t value;
    beat_t old_half;
    bit has_old;
    bit allowed;
    int pass_cycle;
    line = sets_lines[index];
    value = {beats[2*index+1], beats[2*index]};
    has_old = 0;
    old_half = '0;
    foreach (atomic_log[entry]) begin
      if (line.atomic && key_of(atomic_log[entry].address) == line.key) begin
        has_old = 1;
        old_half = atomic_log[entry].r_data;
      end
    end
    if (line.written && line.atomic && !has_old) begin
      fail($sformatf("%s: no R beat for the atomic on %h", what, line.key));
    end
    line.outcome = sets_name(line, value);
    if (line.has_read) begin
      line.outcome = {line.outcome, " read ", sets_name(line, line.read_value)};
    end
    if (line.join_kind != SetsJoinNone) begin
      string order;
      order = sets_order(line);
      line.outcome = {line.outcome, " order ", order,
                      $sformatf(", %0d grants at T0", line.grants)};

      // The grants follow the accepted order. With one grant fewer than requests the full
      // write went to the compressor, and with a grant for each it joined the entry
      // through T0, where the window holds it as well.
      begin
        string granted;
        int write_index;
        granted = order;
        if (line.grants + 1 == order.len() && line.full_cycle >= 0) begin
          granted = "";
          for (int unsigned index = 0; index < order.len(); index++) begin
            if (order[index] != "F") begin
              granted = {granted, order.substr(index, index)};
            end
          end
        end
        write_index = -1;
        for (int unsigned index = 0; index < granted.len(); index++) begin
          if (granted[index] == "W") begin
            write_index = index;
          end
        end
        if (granted.len() != line.grants || write_index < 0) begin
          fail($sformatf("%s: %0d T0 grants of line %h for the requests %s", what, line.grants,
                         line.key, order));
        end else begin
          sets_note_grant(line, line.grant_counts[write_index], line.grant_cycles[write_index]);
          line.install_cycle = -1;
          foreach (line.install_cycles[index]) begin
            if (line.install_cycle < 0 && line.install_cycles[index] > line.grant_cycle) begin
              line.install_cycle = line.install_cycles[index];
            end
          end
        end
      end
      if (line.full_cycle >= 0 && line.grants == order.len()) begin
        for (int unsigned index = 0; index < order.len(); index++) begin
          if (order[index] == "F" && sets_held(line.set, line.grant_counts[index]) &&
              !sets_first_hold(line.set, line.grant_counts[index], line.grant_cycles[index]))
          begin
            sets_hold_errors++;
            sets_fail(sets_hold_errors, $sformatf(
                      "%s: full write to %h (set %0d) joined at T0 at %0d with set %0d of pass %0d next, %0d cycles after the set was held",
                      what, line.key, line.set, line.grant_cycles[index],
                      line.grant_counts[index] % TbSets, line.grant_counts[index],
                      sets_since_entry(line.set, line.grant_counts[index],
                                       line.grant_cycles[index])));
          end
        end
      end
    end
    if (has_old) begin
      int unsigned half;
      half = int'(line.target[5]);
      line.outcome = {line.outcome, old_half == line.dirty[half*BeatBits+:BeatBits] ? " old D" :
                      old_half == line.memory[half*BeatBits+:BeatBits] ? " old M" : " old other"};
    end
    counts[{line.in_scope ? "" : "out of scope ", line.written ? "" : "unwritten ",
            line.outcome}]++;

    // A write answered during a power sequence is ordered before the invalidate, and a
    // write-back of the power-down walk may stand in memory for the line.
    if (!power && sets_written_back(line)) begin
      written_back++;
      allowed = value == line.memory_done &&
          (!has_old || old_half == line.memory[int'(line.target[5])*BeatBits+:BeatBits]);
    end else if (line.late) begin
      allowed = sets_late_allowed(line, value, old_half, has_old);
    end else if (power) begin
      allowed = value == line.memory_done &&
          (!has_old || old_half == line.dirty[int'(line.target[5])*BeatBits+:BeatBits]);
    end else begin
      allowed = sets_allowed(line, value, old_half, has_old);
    end
    if (!allowed) begin
      sets_bad_lines++;
      sets_fail(sets_bad_lines, $sformatf(
           "%s: line %h (set %0d, pass %0d, %s scope, write issued %0d passes ahead, granted at %0d with %0d passes done) reads %s",
           what,
           line.key,
           line.set,
           line.pass,
           line.in_scope ? "in" : "out of",
           line.lead,
           line.grant_cycle,
           line.grant_passes,
           line.outcome
           ));
    end

    // The window is open at least two cycles before the first pass, and a write of sets 0 to 2
    // granted in the cycle just before that pass was granted inside it.
    if (line.written && line.grant_passes == 0 && line.set < SetsWindow &&
        sets_pass_cycle.size() != 0 && line.grant_cycle + 1 == int'(sets_pass_cycle[0])) begin
      sets_hold_errors++;
      sets_fail(sets_hold_errors, $sformatf(
                "%s: write to %h (set %0d) granted at %0d, in the cycle before the first pass", what,
                line.key, line.set, line.grant_cycle));
    end

    // an entry opened on the dirty copy ahead of the pass installs before it
    pass_cycle = line.pass < sets_pass_cycle.size() ? int'(sets_pass_cycle[line.pass]) : -1;
    if (line.in_scope && line.written && line.grant_cycle >= 0 && pass_cycle > line.grant_cycle)
    begin
      if (line.install_cycle < 0 || line.install_cycle > pass_cycle) begin
        sets_reached++;
        sets_fail(sets_reached, $sformatf(
             "%s: write to %h granted at %0d, %0d passes ahead of its pass at %0d, installed at %0d",
             what,
             line.key,
             line.grant_cycle,
             int'(line.pass) - line.grant_passes,
             pass_cycle,
             line.install_cycle
             ));
      end else if (line.pass != 0 && line.install_cycle > int'(sets_pass_cycle[line.pass-1])) begin
        waited++;
      end
    end
    if (line.in_scope && pass_cycle >= 0) begin
      if (line.drop_cycle < 0) begin
        fail($sformatf("%s: line %h still cached %0d cycles after its pass at %0d", what,
                       line.key, SetsDropLimit, pass_cycle));
      end else begin
        dropped++;
        drop_low  = line.drop_cycle - pass_cycle < drop_low ? line.drop_cycle - pass_cycle : drop_low;
        drop_high = line.drop_cycle - pass_cycle > drop_high ? line.drop_cycle - pass_cycle :
            drop_high;
      end
    end
  end
  sets_waited_passes += waited;

  // report
  $display("%s: %0d lines, %0d walk passes from cycle %0d to %0d", what, sets_lines.size(),
           sets_pass_cycle.size(), sets_pass_cycle.size() != 0 ? sets_pass_cycle[0] : 0,
           sets_pass_cycle.size() != 0 ? sets_pass_cycle[$] : 0);
  foreach (counts[name]) begin
    $display("%s: %s on %0d lines", what, name, counts[name]);
  end
  $display("%s: %0d passes waited for the install of an entry of their line", what, waited);
  if (written_back != 0) begin
    $display("%s: %0d lines written back after their pass, as the write brought them back", what,
             written_back);
  end
  if (dropped != 0) begin
    $display("%s: %0d lines left the tags %0d to %0d cycles after their pass", what, dropped,
             drop_low, drop_high);
  end

  // after the final clean, memory matches what was read
  flush_and_compare();
  foreach (sets_lines[index]) begin
    line_t value;
    value = {beats[2*index+1], beats[2*index]};
    if (memory_line(sets_lines[index].key) != value) begin
      fail($sformatf("%s: memory of line %h after the final clean differs from the read (%s)",
                     what, sets_lines[index].key, sets_lines[index].outcome));
    end
  end
endtask

// ONE WALK
task automatic sets_begin(input int unsigned trial, input sets_case_t setup);
  apply_reset();
  wait_init();
  atomic_clear();
  sets_knobs(setup.load, 1'b0);
  sets_prepare(trial, setup);
  sets_aim(setup);
  foreach (sets_lines[index]) begin
    if (sets_lines[index].in_scope) begin
      line_history entry;
      entry = history(sets_lines[index].key);
      entry.lost = 1'b1;
    end
  end
  for (int unsigned id = 0; id < UpIds; id++) begin
    sets_read_order[id].delete();
    sets_aw_cycles[id].delete();
  end
  sets_pass_cycle.delete();
  sets_pending.delete();
  sets_dropping.delete();
  sets_w_order.delete();
  sets_skip = 0;
  sets_skipped = 0;
  sets_go_cycle = -1;
  sets_power_armed = 1'b0;
  sets_power_done = -1;
  sets_free_check = setup.load == SetsLoadNone || setup.load == SetsLoadReads;
  atomic_keep_reads = 1'b1;
endtask

task automatic sets_go(input sets_case_t setup, input int unsigned trial);
  logic [63:0] first;
  logic [63:0] last;
  first = '0;
  last  = '0;
  // The range ends with the super-tags of the first half of the rounds.
  if (setup.scope == ScopeRange) begin
    first = 64'(line_at(0, SetsFirstTag + trial * SuperTags + SetsTrackedTags / 2 - SetsRangeTags,
                        0));
    last = 64'(line_at(TbSets - 1, SetsFirstTag + trial * SuperTags + SetsTrackedTags / 2 - 1, 3)) |
        64'h3F;
  end
  maint_setup(0, first, last);
  reg_write(0, RegMaintCmd,
            MaintGo | (32'(setup.part) << MaintPartShift) | (32'(setup.scope) << MaintScopeShift) |
                32'(MaintInvalidate));
endtask

task automatic sets_finish_walk(input string what);
  wait_maint_done(0);
  sets_load_on = 1'b0;
  sets_knobs(SetsLoadNone, 1'b0);
  wait_idle(100);
  sets_watch = 1'b0;
  if (sets_pass_cycle.size() != WalkPasses) begin
    fail($sformatf("%s: %0d walk passes, expected %0d", what, sets_pass_cycle.size(),
                   WalkPasses));
  end
endtask

task automatic sets_trial(input string what, input sets_case_t setup, input int unsigned trial);
  sets_begin(trial, setup);
  sets_watch = 1'b1;
  sets_load_on = setup.load != SetsLoadNone;
  sets_knobs(setup.load, 1'b1);
  if (setup.scrub) begin
    scrub_start(1);
  end
  fork
    if (setup.load != SetsLoadNone) begin
      sets_load(setup.load);
    end
  join_none
  sets_go(setup, trial);
  sets_issue_by_pass();
  sets_finish_walk(what);
  if (setup.scrub) begin
    scrub_stop();
  end
  sets_judge(what, 1'b0);
endtask

// TEST TOTALS
task automatic sets_clear_totals();
  sets_lead_hits.delete();
  sets_first_hold_hits = 0;
  sets_hold_errors = 0;
  sets_free_errors = 0;
  sets_free_longest = 0;
  sets_quiet_longest = 0;
  sets_bad_lines = 0;
  sets_waited_passes = 0;
  sets_reached = 0;
  sets_scrub_passes = 0;
endtask

function automatic string sets_lead_label(int lead);
  if (lead < SetsHistLow) begin
    return $sformatf("more than %0d passes after the line's pass", -SetsHistLow);
  end
  if (lead > SetsHistHigh) begin
    return $sformatf("more than %0d passes ahead of the line's pass", SetsHistHigh);
  end
  if (lead < 0) begin
    return $sformatf("%0d passes after the line's pass", -lead);
  end
  return $sformatf("%0d passes ahead of the line's pass", lead);
endfunction

// The lead is the number of passes still to be granted before the line's own pass, so a
// set is held from lead SetsWindow - 1 on, and lead SetsWindow is the last one outside.
task automatic sets_report(input string what, input bit edges);
  int edge_leads[6];
  edge_leads = '{SetsWindow + 3, SetsWindow + 2, SetsWindow + 1, SetsWindow, -1, -2};
  $display("%s: grant of each write against its line's pass", what);
  for (int lead = SetsHistHigh + 1; lead >= SetsHistLow - 1; lead--) begin
    if (lead == int'(SetsWindow) - 1) begin
      $display("%s:   %0d passes ahead of the line's pass, in the first hold cycles: %0d", what,
               lead, sets_first_hold_hits);
    end
    $display("%s:   %s: %0d", what, sets_lead_label(lead),
             sets_lead_hits.exists(lead) ? sets_lead_hits[lead] : 0);
  end
  $display("%s: %0d lines outside the allowed outcomes, %0d grants inside the window, %0d writes held outside it, %0d entries installed after their pass, %0d passes that waited for an install",
           what, sets_bad_lines, sets_hold_errors, sets_free_errors, sets_reached,
           sets_waited_passes);
  $display("%s: longest wait of a write with its data and its set not held: %0d cycles, %0d of them after the last ingress grant",
           what, sets_free_longest, sets_quiet_longest);
  if (edges) begin
    foreach (edge_leads[index]) begin
      int unsigned hits;
      hits = sets_lead_hits.exists(edge_leads[index]) ? sets_lead_hits[edge_leads[index]] : 0;
      if (hits < SetsEdgeHits) begin
        fail($sformatf("%s: %0d writes granted %s, %0d wanted", what, hits,
                       sets_lead_label(edge_leads[index]), SetsEdgeHits));
      end
    end
    if (sets_first_hold_hits < SetsEdgeHits) begin
      fail($sformatf("%s: %0d writes granted in the first hold cycles of their set, %0d wanted",
                     what, sets_first_hold_hits, SetsEdgeHits));
    end
  end
endtask

// WINDOW EDGE SWEEP
task automatic test_sets_edges(input sets_load_e load);
  sets_case_t setup;
  string what;
  sets_clear_totals();
  setup = sets_default();
  setup.load = load;
  setup.lead_low = SetsWindow;
  setup.lead_span = 10;
  for (int unsigned trial = 0; trial < SetsEdgeTrials; trial++) begin
    what = $sformatf("walk window %s trial %0d", load.name(), trial);
    sets_trial(what, setup, trial);
  end
  sets_report($sformatf("walk window sweep %s", load.name()), 1'b1);
endtask

// The last sets of one super-tag index and the first ones of the next. Scrub passes in the
// last two trials take T0 between walk passes and must not move the window.
task automatic test_sets_wrap();
  sets_case_t setup;
  sets_clear_totals();
  setup = sets_default();
  setup.set_first = TbSets - 3;
  setup.set_count = 6;
  for (int unsigned trial = 0; trial < 4; trial++) begin
    setup.load = trial % 2 == 0 ? SetsLoadNone : SetsLoadReads;
    setup.scrub = trial >= 2;
    sets_trial($sformatf("walk window wrap trial %0d", trial), setup, trial);
  end
  sets_report("walk window wrap", 1'b0);
  $display("walk window wrap: %0d scrub passes granted between walk passes", sets_scrub_passes);
  if (sets_scrub_passes == 0) begin
    fail("walk window wrap: no scrub pass was granted during the walks");
  end
endtask

// SLOW ENTRIES
// Writes granted just outside the window open entries that the loads keep from installing,
// so the pass of their set has to wait for them.
task automatic test_sets_slow();
  sets_case_t setup;
  sets_load_e loads[$];
  sets_clear_totals();
  loads = '{SetsLoadComp, SetsLoadFill, SetsLoadQueue, SetsLoadAll};
  setup = sets_default();
  setup.lead_low = SetsWindow - 1;
  setup.lead_span = 12;
  foreach (loads[index]) begin
    setup.load = loads[index];
    sets_trial($sformatf("walk window slow %s", loads[index].name()), setup, index);
  end
  sets_report("walk window slow entries", 1'b0);
  if (sets_waited_passes == 0) begin
    fail("walk window slow entries: no pass waited for an entry of its line");
  end
endtask

// RANGE AND PARTITION WALKS
// Half of the lines lie outside the scope. Their writes are held in the window as well, and
// they must keep their dirty data with the write merged.
task automatic test_sets_scopes();
  sets_case_t setup;
  sets_clear_totals();
  for (int unsigned trial = 0; trial < 4; trial++) begin
    setup = sets_default();
    setup.load = trial / 2 == 0 ? SetsLoadNone : SetsLoadReads;
    if (trial % 2 == 0) begin
      setup.scope = ScopeRange;
    end else begin
      setup.scope = ScopePartition;
      setup.part = 1;
    end
    sets_trial($sformatf("walk window %s %s", setup.scope.name(), setup.load.name()), setup,
               trial);
  end
  sets_report("walk window scopes", 1'b0);
endtask

// JOINING REQUESTS
task automatic test_sets_joins();
  sets_case_t setup;
  sets_clear_totals();
  setup = sets_default();
  setup.joins = 1;
  setup.atomic_pct = 0;
  for (int unsigned trial = 0; trial < 3; trial++) begin
    setup.load = trial == 1 ? SetsLoadReads : SetsLoadNone;
    sets_trial($sformatf("walk window joins trial %0d", trial), setup, trial);
  end
  sets_report("walk window joins", 1'b0);
endtask

// WRITES AROUND THE GO
// Writes to the first lines of sets 0 to 2 are issued from 15 cycles before the access
// phase of the GO to 15 after, and writes of other sets beside them. With a drain, misses
// to far sets are open at the GO, so the window opens and the first pass comes only after
// the memory answers, and the writes granted meanwhile open entries that the passes of sets
// 0 to 2 must wait for.
task automatic sets_go_trial(input string what, input int unsigned trial, input bit drain);
  sets_case_t setup;
  int unsigned start;
  int unsigned spread;
  set_line order[$];
  setup = sets_default();
  sets_begin(trial, setup);
  spread = drain ? 60 : 30;
  foreach (sets_lines[index]) begin
    set_line line;
    line = sets_lines[index];
    line.written = line.pass < 3 || (line.pass >= TbSets && line.pass < TbSets + 3) ||
        (line.pass < TbSets && $urandom_range(2) == 0);
    line.trigger = $urandom_range(spread);
    if (line.written) begin
      order.push_back(line);
    end
  end
  order.sort() with (item.trigger);

  if (drain) begin
    mem_latency[0] = SetsDrainLatency;
    for (int unsigned index = 0; index < 4; index++) begin
      u_master.read(SetsMissId + index, sets_miss_lines[sets_by_pass[TbSets / 2 + index]], 1,
                    BurstIncr);
    end
  end
  maint_setup(0, '0, '0);
  sets_watch = 1'b1;
  start = cycle;
  fork
    begin
      clocks(12);
      reg_write(0, RegMaintCmd, MaintGo | (32'(ScopeAll) << MaintScopeShift) |
                32'(MaintInvalidate));
    end
    begin
      int unsigned next;
      next = 0;
      while (next < order.size()) begin
        while (next < order.size() && order[next].trigger <= cycle - start) begin
          sets_issue_write(order[next], next);
          next++;
        end
        @(posedge clk);
      end
    end
  join
  sets_finish_walk(what);
  mem_latency[0] = 20;
  foreach (order[index]) begin
    if (order[index].grant_cycle >= 0) begin
      $display("%s: write to %h (set %0d, pass %0d) issued %0d and granted %0d cycles from the GO access phase, first pass at %0d",
               what, order[index].key, order[index].set, order[index].pass,
               int'(start + order[index].trigger) - sets_go_cycle,
               order[index].grant_cycle - sets_go_cycle,
               sets_pass_cycle.size() != 0 ? int'(sets_pass_cycle[0]) - sets_go_cycle : -1);
    end
  end
  sets_judge(what, 1'b0);
endtask

task automatic test_sets_go();
  sets_clear_totals();
  for (int unsigned trial = 0; trial < SetsGoTrials; trial++) begin
    sets_go_trial($sformatf("walk window GO trial %0d", trial), trial, trial == SetsGoTrials - 1);
  end
  sets_report("walk window GO", 1'b0);
endtask

// GO BEHIND A POWER SEQUENCE
// Region 1 goes down, and the GO of a whole-slice invalidate is written while POWER_STATUS
// shows BUSY. Writes issued during the sequence must be answered within the bound, and the
// invalidate walk must start only after POWER_DONE. The first lines of sets 0 to 2 get their
// writes right at POWER_DONE, when the deferred walk starts.
task automatic test_sets_behind_power();
  sets_case_t setup;
  set_line during[$];
  set_line start[$];
  logic [31:0] status;
  string what;
  setup = sets_default();
  sets_clear_totals();
  for (int unsigned trial = 0; trial < 2; trial++) begin
    int unsigned issued;
    what = $sformatf("walk window behind power trial %0d", trial);
    sets_begin(trial, setup);
    during.delete();
    start.delete();
    foreach (sets_lines[index]) begin
      set_line line;
      line = sets_lines[index];
      line.written = 0;
      if (line.pass < 3) begin
        start.push_back(line);
      end else if ($urandom_range(3) == 0) begin
        during.push_back(line);
      end
    end
    during.shuffle();
    sets_skip = WalkPasses;
    sets_power_latency_max = 0;
    sets_power_writes_done = 0;
    reg_write(0, RegIrqStatus, 32'h1F);
    reg_write(0, RegIrqEnable, 32'(IrqPowerDone));
    maint_setup(0, '0, '0);
    sets_power_armed = 1'b1;
    sets_watch = 1'b1;
    reg_write(0, RegPowerCtrl, 32'(WalkDownRegion));
    reg_read(0, RegPowerStatus, status);
    if (status[4] !== 1'b1) begin
      fail($sformatf("%s: POWER_STATUS %h right after the POWER_CTRL write", what, status));
    end
    reg_write(0, RegMaintCmd, MaintGo | (32'(ScopeAll) << MaintScopeShift) |
              32'(MaintInvalidate));
    reg_read(0, RegMaintStatus, status);
    if (status[0] !== 1'b1) begin
      fail($sformatf("%s: MAINT_STATUS %h after a GO behind the power sequence", what, status));
    end

    // writes during the sequence, one every eight cycles
    issued = 0;
    while (sets_power_done < 0 && cycle - sets_go_cycle < 4 * WalkPasses + 2000) begin
      if (issued < during.size() && issued < SetsPowerWrites && cycle % 8 == 0) begin
        during[issued].written = 1;
        if (during[issued].atomic) begin
          u_master.atomic(SetsPowerId + issued % 16, during[issued].target, during[issued].atop,
                          3'd3, during[issued].operand);
        end else begin
          u_master.write(SetsPowerId + issued % 16, during[issued].target, during[issued].data,
                         during[issued].strb, 0, BurstIncr);
        end
        issued++;
      end
      @(posedge clk);
    end
    if (sets_power_done < 0) begin
      fail($sformatf("%s: no POWER_DONE", what));
      summary();
    end
    if (sets_skipped != WalkPasses) begin
      fail($sformatf("%s: %0d walk passes before POWER_DONE, expected the %0d of the power-down",
                     what, sets_skipped, WalkPasses));
    end
    if (sets_pass_cycle.size() != 0) begin
      fail($sformatf("%s: invalidate pass granted at %0d, before POWER_DONE at %0d", what,
                     sets_pass_cycle[0], sets_power_done));
    end
    foreach (start[index]) begin
      start[index].written = 1;
      start[index].late = 1;
      sets_issue_write(start[index], index);
      if ($urandom_range(1)) begin
        @(posedge clk);
      end
    end
    sets_finish_walk(what);
    if (sets_pass_cycle.size() != 0 && int'(sets_pass_cycle[0]) <= sets_power_done) begin
      fail($sformatf("%s: first invalidate pass at %0d, POWER_DONE at %0d", what,
                     sets_pass_cycle[0], sets_power_done));
    end
    $display("%s: GO at %0d, POWER_DONE at %0d, invalidate passes from %0d, %0d writes during the sequence answered within %0d cycles of their AW",
             what, sets_go_cycle, sets_power_done,
             sets_pass_cycle.size() != 0 ? sets_pass_cycle[0] : 0, sets_power_writes_done,
             sets_power_latency_max);
    if (sets_power_writes_done != issued) begin
      fail($sformatf("%s: %0d of %0d writes during the sequence answered", what,
                     sets_power_writes_done, issued));
    end
    if (sets_power_latency_max > SetsPowerWriteBound) begin
      fail($sformatf("%s: a write during the power sequence took %0d cycles to its B, bound %0d",
                     what, sets_power_latency_max, SetsPowerWriteBound));
    end
    sets_judge(what, 1'b1);
    reg_write(0, RegIrqStatus, 32'h1F);
    reg_write(0, RegIrqEnable, 32'h0);
    reg_write(0, RegPowerCtrl, 32'h0);
    do begin
      reg_read(0, RegPowerStatus, status);
    end while (status[4] !== 1'b0);
  end
  sets_report("walk window behind power", 1'b0);
endtask

`CF_TB_TEST_SEEDS("test_walk_sets_edges_idle", test_sets_edges(SetsLoadNone))
`CF_TB_TEST_SEEDS("test_walk_sets_edges_reads", test_sets_edges(SetsLoadReads))
`CF_TB_TEST_SEEDS("test_walk_sets_wrap", test_sets_wrap())
`CF_TB_TEST_SEEDS("test_walk_sets_slow", test_sets_slow())
`CF_TB_TEST_SEEDS("test_walk_sets_scopes", test_sets_scopes())
`CF_TB_TEST_SEEDS("test_walk_sets_joins", test_sets_joins())
`CF_TB_TEST_SEEDS("test_walk_sets_go", test_sets_go())
`CF_TB_COVER_TEST_SEEDS("test_walk_sets_behind_power", test_sets_behind_power())

// run with dv/top/tb_cf_top_64.f
`CF_TB_TEST_SEEDS("test_walk_sets_edges_idle_64sets", test_sets_edges(SetsLoadNone))
`CF_TB_TEST_SEEDS("test_walk_sets_edges_reads_64sets", test_sets_edges(SetsLoadReads))
`CF_TB_TEST_SEEDS("test_walk_sets_wrap_64sets", test_sets_wrap())
`CF_TB_TEST_SEEDS("test_walk_sets_slow_64sets", test_sets_slow())
`CF_TB_TEST_SEEDS("test_walk_sets_scopes_64sets", test_sets_scopes())
`CF_TB_TEST_SEEDS("test_walk_sets_joins_64sets", test_sets_joins())
`CF_TB_TEST_SEEDS("test_walk_sets_go_64sets", test_sets_go())
`CF_TB_TEST_SEEDS("test_walk_sets_behind_power_64sets", test_sets_behind_power())
