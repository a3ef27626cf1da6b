// WALK TRAFFIC SETTINGS
localparam int unsigned WalkProbeId = 96;
localparam int unsigned WalkProbeDelay = 20;  // cycles from the GO access phase to the request
localparam int unsigned WalkProbeSet = 1;  // walked about when the request comes
localparam int unsigned WalkLateSet = TbSets - 4;  // walked long after the request
localparam int unsigned WalkPart = 1;
localparam int unsigned WalkMemLatency = 20;
localparam int unsigned WalkTimeout = 20000;
localparam region_mask_t WalkDownRegion = 4'b0010;

// A read beside a walk waits at T0 for at most one walk pass, for one interlock bubble behind
// a walk pass of its set, and in the command queue for the victim reads of the four passes
// that can be ahead of it, four lines each at one per cycle. With the idle target of a
// compressed line that is 11 + 1 + 1 + 16 = 29 cycles to the first R beat.
localparam int unsigned WalkHitBound = 32;

// A partial write is acknowledged at T3, earlier than a read's first beat. A full write is
// offered two cycles after its last W beat, takes seven cycles in the compressor and goes to
// T0 as an install, which comes before walk passes, so it needs about 20 cycles.
localparam int unsigned WalkWriteBound = 32;

// A miss adds the memory latency, the downstream AR and the two beats of the fill.
localparam int unsigned WalkMissBound = WalkHitBound + WalkMemLatency + 16;

typedef enum int {
  WalkPartitionClean,
  WalkSliceClean,
  WalkSliceInvalidate,
  WalkSliceCleanInvalidate,
  WalkPowerDown
} walk_kind_e;

typedef enum int {
  ProbeReadHit,
  ProbeReadMiss,
  ProbePartialWrite,
  ProbeFullWrite
} walk_probe_e;

// PROBE REQUEST MONITOR
// The end of a walk is taken from irq_o, which rises in the cycle after the status bit.
bit walk_probe_open;
int unsigned walk_probe_start;  // AR or AW handshake
int unsigned walk_probe_answer;  // first R beat or B
int unsigned walk_probe_passes;  // maintenance passes of slice 0 granted before the answer
int unsigned walk_pass_base;
bit walk_watch;
bit walk_done_seen;
int unsigned walk_done_cycle;
int unsigned walk_done_requests;  // ingress passes of slice 0 granted by the end of the walk

always @(posedge clk) begin
  if (rst_n === 1'b1) begin
    if ((s_arvalid[0] === 1'b1 && s_arready[0] === 1'b1 && int'(f_arid) == WalkProbeId) ||
        (s_awvalid[0] === 1'b1 && s_awready[0] === 1'b1 && int'(f_awid) == WalkProbeId)) begin
      walk_probe_open  = 1'b1;
      walk_probe_start = cycle;
    end
    if (walk_probe_open &&
        ((s_rvalid[0] === 1'b1 && s_rready[0] === 1'b1 && int'(s_rid[0]) == WalkProbeId) ||
         (s_bvalid[0] === 1'b1 && s_bready[0] === 1'b1 && int'(s_bid[0]) == WalkProbeId))) begin
      walk_probe_open   = 1'b0;
      walk_probe_answer = cycle;
      walk_probe_passes = pass_kinds[0][2] - walk_pass_base;
    end
    if (walk_watch && !walk_done_seen && irq[0] === 1'b1) begin
      walk_done_seen = 1'b1;
      walk_done_cycle = cycle - 1;
      walk_done_requests = pass_kinds[0][0];
    end
  end
end

// HELPERS
function automatic bit walk_is_power(walk_kind_e kind);
  return kind == WalkPowerDown;
endfunction

function automatic maint_op_e walk_op(walk_kind_e kind);
  case (kind)
    WalkSliceInvalidate: return MaintInvalidate;
    WalkSliceCleanInvalidate: return MaintCleanInvalidate;
    default: return MaintClean;
  endcase
endfunction

function automatic maint_scope_e walk_scope(walk_kind_e kind);
  return kind == WalkPartitionClean ? ScopePartition : ScopeAll;
endfunction

// Dirty and clean lines in every set, in partition 0 and in the walked partition, so that
// the walk has lines to write back and lines to leave.
task automatic walk_fill();
  for (int unsigned set = 0; set < TbSets; set++) begin
    write_part(line_at(set, 20), make_line(1 + set % RawSize), WalkPart, 1);
    write_part(line_at(set, 21, 2), make_line(2), 0, 2);
    read_part(line_at(set, 22, 1), WalkPart, 3);
    read_part(line_at(set, 23, 3), 0, 4);
  end
  wait_idle();
endtask

// A clean line of the walked partition, outside the region that the power-down walk evicts.
task automatic walk_pick_hit_line(input int unsigned set, output addr_t line);
  for (int unsigned tag = 30; tag < 30 + SuperTags / 2; tag++) begin
    addr_t candidate;
    candidate = line_at(set, tag, 1);
    read_part(candidate, WalkPart, 5);
    wait_idle();
    if (placements[0].exists(key_of(candidate)) &&
        (placements[0][key_of(candidate)].mask & WalkDownRegion) == '0) begin
      line = candidate;
      return;
    end
  end
  fail("no cached line of the probe set stays outside the powered-down region");
  summary();
endtask

task automatic walk_arm(input walk_kind_e kind);
  reg_write(0, RegIrqStatus, 32'h1F);
  reg_write(0, RegIrqEnable, walk_is_power(kind) ? 32'(IrqPowerDone) : MaintDoneIrqBit);
  if (!walk_is_power(kind)) begin
    maint_setup(0, '0, '0);
  end
  walk_done_seen = 1'b0;
  walk_watch = 1'b1;
endtask

task automatic walk_go(input walk_kind_e kind);
  walk_pass_base = pass_kinds[0][2];
  if (walk_is_power(kind)) begin
    reg_write(0, RegPowerCtrl, 32'(WalkDownRegion));
  end else begin
    reg_write(0, RegMaintCmd,
              MaintGo | (32'(WalkPart) << MaintPartShift) |
                  (32'(walk_scope(kind)) << MaintScopeShift) | 32'(walk_op(kind)));
  end
endtask

task automatic walk_wait_done(input string what, input int unsigned go_cycle);
  while (!walk_done_seen && cycle - go_cycle < WalkTimeout) begin
    @(posedge clk);
    last_progress = cycle;
  end
  walk_watch = 1'b0;
  if (!walk_done_seen) begin
    fail($sformatf("%s: the walk did not end %0d cycles after GO", what, WalkTimeout));
    summary();
  end
endtask

// Checks the status of the ended walk and clears it. A power-down is undone again.
task automatic walk_close(input string what, input walk_kind_e kind);
  logic [31:0] status;
  if (walk_is_power(kind)) begin
    reg_read(0, RegPowerStatus, status);
    if (status[4:0] !== {1'b0, WalkDownRegion}) begin
      fail($sformatf("%s: POWER_STATUS %h after POWER_DONE", what, status));
    end
    reg_write(0, RegIrqStatus, 32'(IrqPowerDone));
    reg_write(0, RegPowerCtrl, 32'h0);
    power_wait_done(4'b0000);
  end else begin
    reg_read(0, RegMaintStatus, status);
    if (status[1:0] !== 2'b10) begin
      fail($sformatf("%s: MAINT_STATUS %h after MAINT_DONE", what, status));
    end
    reg_write(0, RegMaintStatus, 32'h2);
    reg_write(0, RegIrqStatus, MaintDoneIrqBit);
  end
  reg_write(0, RegIrqEnable, 32'h0);
endtask

task automatic walk_issue_probe(input walk_probe_e probe, input addr_t line);
  case (probe)
    ProbeReadHit, ProbeReadMiss: read_part(line, WalkPart, WalkProbeId);
    ProbePartialWrite:
    u_master.write(WalkProbeId, line, random_data(), 64'h0000_FFFF_0000_00FF, 1, BurstIncr,
                   SizeBeat, WalkPart);
    default: write_part(line, make_line(3), WalkPart, WalkProbeId);
  endcase
endtask

function automatic int unsigned walk_probe_bound(walk_probe_e probe);
  case (probe)
    ProbeReadHit: return WalkHitBound;
    ProbeReadMiss: return WalkMissBound;
    default: return WalkWriteBound;
  endcase
endfunction

// WALK WITH ONE REQUEST
// The first R beat or the B must come within the bound, before the walk has granted its last
// pass and before the walk ends.
task automatic walk_probe_case(input string what, input walk_kind_e kind, input walk_probe_e probe,
                               input addr_t line);
  int unsigned go_cycle;
  int unsigned latency;
  wait_idle(50);
  walk_arm(kind);
  walk_probe_open = 1'b0;
  walk_probe_answer = 0;
  walk_go(kind);
  go_cycle = cycle;
  clocks(WalkProbeDelay);
  walk_issue_probe(probe, line);
  walk_wait_done(what, go_cycle);
  wait_idle();
  latency = walk_probe_answer - walk_probe_start;
  $display("[%0d] %s: GO at %0d, request at %0d answered at %0d (%0d cycles, bound %0d) after %0d of %0d walk passes, walk ended at %0d",
           cycle, what, go_cycle, walk_probe_start, walk_probe_answer, latency,
           walk_probe_bound(probe), walk_probe_passes, WalkPasses, walk_done_cycle);
  if (walk_probe_open || walk_probe_answer == 0) begin
    fail($sformatf("%s: the request was not answered", what));
  end else begin
    if (walk_probe_start <= go_cycle || walk_probe_start >= walk_done_cycle) begin
      fail($sformatf("%s: request accepted at %0d, outside the walk from %0d to %0d", what,
                     walk_probe_start, go_cycle, walk_done_cycle));
    end
    if (latency > walk_probe_bound(probe)) begin
      fail($sformatf("%s: answered %0d cycles after its request, bound %0d", what, latency,
                     walk_probe_bound(probe)));
    end
    if (probe == ProbeReadHit && line_read_since(key_of(line), go_cycle)) begin
      fail($sformatf("%s: line %h was read from memory", what, key_of(line)));
    end
    if (walk_probe_passes >= WalkPasses || walk_probe_answer >= walk_done_cycle) begin
      fail($sformatf("%s: answered at %0d after %0d of %0d walk passes, the walk ended at %0d",
                     what, walk_probe_answer, walk_probe_passes, WalkPasses, walk_done_cycle));
    end
  end
  walk_close(what, kind);
endtask

// The same operation on an idle slice with new dirty lines must meet the completion bound.
task automatic walk_idle_bound(input string what, input walk_kind_e kind);
  int unsigned go_cycle;
  int unsigned start_writes;
  int unsigned write_backs;
  int unsigned taken;
  int unsigned bound;
  if (walk_op(kind) != MaintInvalidate) begin
    for (int unsigned set = 0; set < TbSets; set += 3) begin
      write_part(line_at(set, 24), make_line(RawSize), WalkPart, 1);
    end
  end
  wait_idle(100);
  mem_b_delay[0] = 4;
  walk_arm(kind);
  start_writes = cf_tb_cover_pkg::events[0][cf_tb_cover_pkg::EvDownWrite];
  walk_go(kind);
  go_cycle = cycle;
  walk_wait_done(what, go_cycle);
  write_backs = cf_tb_cover_pkg::events[0][cf_tb_cover_pkg::EvDownWrite] - start_writes;
  taken = walk_done_cycle - go_cycle;
  bound = BoundCyclesPerStep * (WalkPasses + write_backs) + BoundFixedCycles;
  $display("[%0d] %s on an idle slice: DONE %0d cycles after GO, %0d passes, %0d write-backs (bound %0d)",
           cycle, what, taken, pass_kinds[0][2] - walk_pass_base, write_backs, bound);
  if (taken > bound) begin
    fail($sformatf("%s on an idle slice: DONE %0d cycles after GO, bound %0d", what, taken, bound));
  end
  walk_close(what, kind);
endtask

// DIRECTED TESTS
task automatic test_walk_read_hit(input walk_kind_e kind);
  addr_t line;
  string what;
  what = $sformatf("read hit during %s", kind.name());
  set_memory(WalkMemLatency);
  walk_fill();
  // An invalidating walk must not reach the line before the read does.
  walk_pick_hit_line(walk_op(kind) == MaintClean ? WalkProbeSet : WalkLateSet, line);
  if (walk_op(kind) == MaintInvalidate) begin
    run_maint(0, MaintClean, ScopeAll, '0, '0);
  end
  walk_probe_case(what, kind, ProbeReadHit, line);
  if (!walk_is_power(kind)) begin
    walk_idle_bound(kind.name(), kind);
  end
  flush_and_compare();
endtask

task automatic test_walk_read_miss(input walk_kind_e kind);
  string what;
  what = $sformatf("read miss during %s", kind.name());
  set_memory(WalkMemLatency);
  walk_fill();
  walk_probe_case(what, kind, ProbeReadMiss, line_at(WalkProbeSet, 40, 2));
  if (!walk_is_power(kind)) begin
    walk_idle_bound(kind.name(), kind);
  end
  flush_and_compare();
endtask

// A partial write of a cached line is acknowledged when it allocates its MSHR entry at T3,
// and a full write of an absent line when its install passes T3.
task automatic test_walk_write(input walk_kind_e kind);
  addr_t line;
  set_memory(WalkMemLatency);
  walk_fill();
  walk_pick_hit_line(WalkProbeSet, line);
  walk_probe_case($sformatf("partial write hit during %s", kind.name()), kind, ProbePartialWrite,
                  line);
  walk_probe_case($sformatf("full write miss during %s", kind.name()), kind, ProbeFullWrite,
                  line_at(WalkProbeSet, 41, 0));
  read_line(line, 6);
  read_line(line_at(WalkProbeSet, 41, 0), 7);
  wait_idle();
  flush_and_compare();
endtask

`CF_TB_TEST("test_walk_read_hit_partition_clean", test_walk_read_hit(WalkPartitionClean))
`CF_TB_TEST("test_walk_read_hit_slice_clean", test_walk_read_hit(WalkSliceClean))
`CF_TB_COVER_TEST("test_walk_read_hit_slice_invalidate", test_walk_read_hit(WalkSliceInvalidate))
`CF_TB_TEST("test_walk_read_hit_slice_clean_invalidate",
            test_walk_read_hit(WalkSliceCleanInvalidate))
`CF_TB_TEST("test_walk_read_hit_power_down", test_walk_read_hit(WalkPowerDown))
`CF_TB_TEST("test_walk_read_miss_partition_clean", test_walk_read_miss(WalkPartitionClean))
`CF_TB_TEST("test_walk_read_miss_power_down", test_walk_read_miss(WalkPowerDown))
`CF_TB_TEST("test_walk_write_slice_clean", test_walk_write(WalkSliceClean))
`CF_TB_TEST("test_walk_write_power_down", test_walk_write(WalkPowerDown))

// RANDOM WALKS UNDER TRAFFIC
// Walks of every active slice follow each other while random traffic runs. A window opens
// when the first walk pass of a slice is granted and closes with its last pass. Reads
// accepted inside a window must be answered inside it too, which fails when the walk holds
// ingress. Where a maintenance operation waits behind a power-down, only the first walk is
// measured.
localparam int unsigned RandWalkRequests = 4000;
localparam int unsigned RandWalkMinReads = 8;  // reads in a window that make it count
localparam int unsigned RandWalkMinEpisodes = 8;

typedef enum int {
  RandPartitionClean,
  RandPartitionCleanInvalidate,
  RandSliceClean,
  RandSliceCleanInvalidate,
  RandRangeClean,
  RandPowerDown,
  RandMaintBehindPower,
  RandWalkKinds
} rand_walk_e;

bit rand_walk_armed[Slices];  // GO written, no walk pass granted yet
bit rand_walk_window[Slices];
int unsigned rand_walk_window_start[Slices];
int unsigned rand_walk_window_end[Slices];
bit rand_walk_walks[Slices];  // the write starts a walk
int unsigned rand_walk_pass_base[Slices];
int unsigned rand_walk_accepted[Slices];  // reads accepted inside the window
int unsigned rand_walk_served[Slices];  // of those, answered inside it
int unsigned rand_walk_ar_cycles[int][$];
bit rand_walk_in_burst[Slices];
bit rand_walk_traffic_on;
int unsigned rand_walk_kinds_done[RandWalkKinds];
int unsigned rand_walk_windows;
int unsigned rand_walk_windows_counted;
longint unsigned rand_walk_accepted_total;
longint unsigned rand_walk_served_total;
int unsigned rand_walk_longest;

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    rand_walk_ar_cycles.delete();
  end
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    if (rst_n !== 1'b1) begin
      rand_walk_in_burst[slice] = 1'b0;
      continue;
    end
    if (s_arvalid[slice] === 1'b1 && s_arready[slice] === 1'b1) begin
      rand_walk_ar_cycles[txn_tag(slice, int'(f_arid))].push_back(cycle);
      rand_walk_accepted[slice] += int'(rand_walk_window[slice]);
    end
    if (s_rvalid[slice] === 1'b1 && s_rready[slice] === 1'b1) begin
      int tag;
      tag = txn_tag(slice, int'(s_rid[slice]));
      if (rand_walk_ar_cycles.exists(tag) && rand_walk_ar_cycles[tag].size() != 0) begin
        if (!rand_walk_in_burst[slice] && rand_walk_window[slice] &&
            rand_walk_ar_cycles[tag][0] >= rand_walk_window_start[slice]) begin
          rand_walk_served[slice]++;
        end
        if (s_rlast[slice] === 1'b1) begin
          void'(rand_walk_ar_cycles[tag].pop_front());
        end
      end
      rand_walk_in_burst[slice] = s_rlast[slice] !== 1'b1;
    end
    if (rand_walk_armed[slice] && pass_kinds[slice][2] != rand_walk_pass_base[slice]) begin
      rand_walk_armed[slice] = 1'b0;
      rand_walk_window[slice] = 1'b1;
      rand_walk_window_start[slice] = cycle;
    end
    if (rand_walk_window[slice] &&
        pass_kinds[slice][2] - rand_walk_pass_base[slice] >= WalkPasses) begin
      rand_walk_window[slice] = 1'b0;
      rand_walk_window_end[slice] = cycle;
    end
  end
end

task automatic rand_walk_go(input int unsigned slice, input logic [11:0] offset,
                            input logic [31:0] data, input bit walks);
  rand_walk_accepted[slice] = 0;
  rand_walk_served[slice] = 0;
  rand_walk_window_end[slice] = 0;
  rand_walk_walks[slice] = walks;
  rand_walk_pass_base[slice] = pass_kinds[slice][2];
  rand_walk_armed[slice] = walks;
  reg_write(slice, offset, data);
endtask

// Waits for BUSY to fall in MAINT_STATUS and POWER_STATUS, then judges the window.
task automatic rand_walk_wait(input int unsigned slice, input string what);
  logic [31:0] maint;
  logic [31:0] power;
  int unsigned start;
  start = cycle;
  do begin
    reg_read(slice, RegMaintStatus, maint);
    reg_read(slice, RegPowerStatus, power);
  end while ((maint[0] !== 1'b0 || power[4] !== 1'b0) && cycle - start < WalkTimeout);
  if (maint[0] !== 1'b0 || power[4] !== 1'b0) begin
    fail($sformatf("slice %0d %s did not end in %0d cycles: MAINT_STATUS %h POWER_STATUS %h",
                   slice, what, WalkTimeout, maint, power));
    report_open();
    summary();
  end
  reg_write(slice, RegMaintStatus, 32'h2);
  reg_write(slice, RegIrqStatus, 32'h1F);
  if (!rand_walk_walks[slice]) begin
    return;
  end
  if (rand_walk_armed[slice] || rand_walk_window[slice]) begin
    fail($sformatf("slice %0d %s ended after %0d of %0d walk passes", slice, what,
                   pass_kinds[slice][2] - rand_walk_pass_base[slice], WalkPasses));
    rand_walk_armed[slice]  = 1'b0;
    rand_walk_window[slice] = 1'b0;
    return;
  end
  rand_walk_windows++;
  rand_walk_accepted_total += rand_walk_accepted[slice];
  rand_walk_served_total += rand_walk_served[slice];
  if (rand_walk_window_end[slice] - rand_walk_window_start[slice] > rand_walk_longest) begin
    rand_walk_longest = rand_walk_window_end[slice] - rand_walk_window_start[slice];
  end
  $display("[%0d] slice %0d %s: walk passes from %0d to %0d, %0d reads accepted and %0d of them answered meanwhile",
           cycle, slice, what, rand_walk_window_start[slice], rand_walk_window_end[slice],
           rand_walk_accepted[slice], rand_walk_served[slice]);
  if (rand_walk_accepted[slice] >= RandWalkMinReads) begin
    rand_walk_windows_counted++;
    if (rand_walk_served[slice] == 0) begin
      fail($sformatf("slice %0d %s: none of %0d reads accepted between %0d and %0d was answered before the last walk pass",
                     slice, what, rand_walk_accepted[slice], rand_walk_window_start[slice],
                     rand_walk_window_end[slice]));
    end
  end
endtask

// A power-down walks only when a region goes newly down.
function automatic int unsigned rand_power_mask(input int unsigned current);
  int unsigned mask;
  do begin
    mask = $urandom_range(7) << 1;
  end while (mask == current);
  return mask;
endfunction

task automatic rand_walk_episode(input rand_walk_e kind);
  int unsigned mask;
  bit power_walks;
  maint_op_e op;
  maint_scope_e scope;
  int unsigned part;
  mask = power_mask;
  power_walks = 1'b0;
  if (kind == RandPowerDown || kind == RandMaintBehindPower) begin
    mask = rand_power_mask(power_mask);
    power_walks = (mask & ~power_mask) != 0;
  end
  op = kind == RandPartitionCleanInvalidate || kind == RandSliceCleanInvalidate ?
      MaintCleanInvalidate : MaintClean;
  scope = kind == RandPartitionClean || kind == RandPartitionCleanInvalidate ? ScopePartition :
      kind == RandRangeClean ? ScopeRange : ScopeAll;
  part = $urandom_range(Partitions - 1);
  $display("[%0d] walk episode %s, regions %b off, partition %0d", cycle, kind.name(), 4'(mask),
           part);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    if (!active[slice]) begin
      continue;
    end
    if (kind == RandPowerDown) begin
      rand_walk_go(slice, RegPowerCtrl, 32'(mask), power_walks);
      continue;
    end
    reg_write(slice, RegMaintStartLo, 32'h0);
    reg_write(slice, RegMaintStartHi, 32'h0);
    reg_write(slice, RegMaintEndLo, 32'h000F_FFFF);
    reg_write(slice, RegMaintEndHi, 32'h0);
    if (kind == RandMaintBehindPower) begin
      rand_walk_go(slice, RegPowerCtrl, 32'(mask), 1'b1);
      reg_write(slice, RegMaintCmd,
                MaintGo | (32'(part) << MaintPartShift) | (32'(scope) << MaintScopeShift) |
                    32'(op));
    end else begin
      rand_walk_go(slice, RegMaintCmd,
                   MaintGo | (32'(part) << MaintPartShift) | (32'(scope) << MaintScopeShift) |
                       32'(op), 1'b1);
    end
  end
  power_mask = mask;
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    if (active[slice]) begin
      rand_walk_wait(slice, kind.name());
    end
  end
  rand_walk_kinds_done[kind]++;
endtask

task automatic rand_walk_traffic();
  int unsigned issued;
  issued = 0;
  while (issued < RandWalkRequests) begin
    case ($urandom_range(2))
      0: hot_traffic(200, 1'b1);
      1: capacity_traffic(200, $urandom_range(TbSets - 1), 1'b1);
      default: random_traffic(200, TbSets, 8);
    endcase
    issued += 200;
    while (u_master.ar_queue.size() + u_master.aw_queue.size() > 64) begin
      @(posedge clk);
    end
  end
  rand_walk_traffic_on = 1'b0;
endtask

task automatic test_rand_walks_under_traffic();
  int unsigned episodes;
  profile_start();
  rand_walk_kinds_done = '{default: 0};
  rand_walk_windows = 0;
  rand_walk_windows_counted = 0;
  rand_walk_accepted_total = 0;
  rand_walk_served_total = 0;
  rand_walk_longest = 0;
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    reg_write(slice, RegIrqEnable, 32'h0);
  end
  hot_traffic(300, 1'b1);
  rand_walk_traffic_on = 1'b1;
  episodes = 0;
  fork
    rand_walk_traffic();
    while (rand_walk_traffic_on || episodes < RandWalkMinEpisodes) begin
      rand_walk_e kind;
      kind = episodes < RandWalkKinds ? rand_walk_e'(episodes) :
          rand_walk_e'($urandom_range(RandWalkKinds - 1));
      rand_walk_episode(kind);
      episodes++;
    end
  join
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    reg_write(slice, RegPowerCtrl, 32'h0);
  end
  power_mask = 0;
  profile_drain();
  profile_wait_power();
  $display("%0d walk episodes, %0d windows (%0d with enough reads), %0d reads accepted in them and %0d answered inside, longest window %0d cycles",
           episodes, rand_walk_windows, rand_walk_windows_counted, rand_walk_accepted_total,
           rand_walk_served_total, rand_walk_longest);
  for (int unsigned index = 0; index < RandWalkKinds; index++) begin
    rand_walk_e kind;
    kind = rand_walk_e'(index);
    if (rand_walk_kinds_done[index] == 0) begin
      fail($sformatf("walk episode %s never ran", kind.name()));
    end
  end
  if (2 * rand_walk_served_total < rand_walk_accepted_total) begin
    fail($sformatf("only %0d of %0d reads accepted during walks were answered before the walk ended",
                   rand_walk_served_total, rand_walk_accepted_total));
  end
  if (rand_walk_windows_counted < RandWalkMinEpisodes) begin
    fail($sformatf("only %0d walk windows saw %0d reads or more", rand_walk_windows_counted,
                   RandWalkMinReads));
  end
  flush_and_compare();
  gather_counters(1'b1);
  report_events();
endtask

`CF_TB_COVER_TEST_SEEDS("test_rand_walks_under_traffic", test_rand_walks_under_traffic())

// SATURATING READ HITS
// Sixteen IDs keep one-beat reads of cached lines queued at the master, so that T0 takes a
// request in about two cycles of three. Two-beat reads fill the R channel at half that rate. The lines own no slot in the region that is powered
// down, so every read hits. Walk passes then take every second grant at T0, which
// doubles the pass term of the idle completion bound: 2 x (2P + W) + 64 cycles. A power-down
// also waits for the acknowledge of the switch model, at most 200 ns (64 cycles), and the
// two or three cycles of its synchronizer.
localparam int unsigned HitStreamIds = 16;
localparam int unsigned HitStreamDepth = 8;  // reads kept queued at the master
localparam int unsigned HitStreamWarmUp = 200;
localparam int unsigned HitStreamAckCycles = 64 + 3;
localparam int unsigned HitStreamSlack = 1000;  // cycles past the bound before the stream stops

addr_t hit_stream_lines[$];
bit hit_stream_on;
int unsigned hit_stream_issued;
int unsigned hit_stream_len;  // ARLEN of the streamed reads

task automatic hit_stream_run();
  int unsigned id;
  id = 0;
  while (hit_stream_on) begin
    while (u_master.ar_queue.size() < HitStreamDepth) begin
      addr_t line;
      line = hit_stream_lines[$urandom_range(hit_stream_lines.size() - 1)];
      if (hit_stream_len == 0) begin
        line |= addr_t'($urandom_range(1) * 32);
      end
      u_master.read(id, line, hit_stream_len, BurstIncr);
      id = (id + 1) % HitStreamIds;
      hit_stream_issued++;
    end
    @(posedge clk);
  end
endtask

// Zero lines, whose one-beat reads take the return port for one cycle, and lines of one
// sub-block, all cleaned, with dirty raw lines beside them that the walk writes back.
task automatic hit_stream_setup();
  set_memory(WalkMemLatency);
  for (int unsigned set = 0; set < TbSets; set++) begin
    for (int unsigned index = 0; index < 8; index++) begin
      write_line(line_at(set, 50 + index / SuperLines, index % SuperLines),
                 make_line(index % 4 == 3 ? 1 : 0), 1 + index);
    end
  end
  wait_idle();
  run_maint(0, MaintClean, ScopeAll, '0, '0);
  hit_stream_lines.delete();
  for (int unsigned set = 0; set < TbSets; set++) begin
    for (int unsigned index = 0; index < 8; index++) begin
      key_t key;
      key = key_of(line_at(set, 50 + index / SuperLines, index % SuperLines));
      if (line_cached(0, key) && (ref_size(current_line(key)) == 0 ||
                                  (placements[0].exists(key) &&
                                   (placements[0][key].mask & WalkDownRegion) == '0))) begin
        hit_stream_lines.push_back(line_at(set, 50 + index / SuperLines, index % SuperLines));
      end
    end
  end
  $display("%0d lines stay outside regions %b", hit_stream_lines.size(), WalkDownRegion);
  if (hit_stream_lines.size() < TbSets) begin
    fail($sformatf("only %0d lines to stream from", hit_stream_lines.size()));
    summary();
  end
  for (int unsigned set = 0; set < TbSets; set += 2) begin
    write_line(line_at(set, 60), make_line(RawSize), 9);
  end
  wait_idle(100);
  mem_b_delay[0] = 4;
endtask

task automatic hit_stream_probe(input walk_kind_e kind, input int unsigned len = 0);
  string what;
  int unsigned start_requests;
  int unsigned start_reads;
  int unsigned start_writes;
  int unsigned go_cycle;
  int unsigned go_requests;
  int unsigned write_backs;
  int unsigned misses;
  int unsigned taken;
  int unsigned bound;
  what = $sformatf("%s under saturating %s read hits", kind.name(),
                   len == 0 ? "one-beat" : "two-beat");
  hit_stream_len = len;
  hit_stream_setup();
  walk_arm(kind);
  start_reads = cf_tb_cover_pkg::events[0][cf_tb_cover_pkg::EvDownRead];
  hit_stream_issued = 0;
  hit_stream_on = 1'b1;
  fork
    hit_stream_run();
  join_none
  clocks(HitStreamWarmUp);
  start_requests = pass_kinds[0][0];
  clocks(HitStreamWarmUp);
  $display("[%0d] %0d requests granted at T0 in %0d cycles before the walk", cycle,
           pass_kinds[0][0] - start_requests, HitStreamWarmUp);

  // walk
  start_writes = cf_tb_cover_pkg::events[0][cf_tb_cover_pkg::EvDownWrite];
  if (walk_is_power(kind)) begin
    rand_walk_go(0, RegPowerCtrl, 32'(WalkDownRegion), 1'b1);
  end else begin
    rand_walk_go(0, RegMaintCmd, MaintGo | (32'(ScopeAll) << MaintScopeShift) | 32'(MaintClean),
                 1'b1);
  end
  go_cycle = cycle;
  go_requests = pass_kinds[0][0];
  do begin
    @(posedge clk);
    write_backs = cf_tb_cover_pkg::events[0][cf_tb_cover_pkg::EvDownWrite] - start_writes;
    bound = BoundCyclesPerStep * (2 * WalkPasses + write_backs) + BoundFixedCycles;
    if (walk_is_power(kind)) begin
      bound += HitStreamAckCycles;
    end
  end while (!walk_done_seen && cycle - go_cycle < bound + HitStreamSlack);

  // An operation still running past its bound is reported, and then the stream stops.
  if (!walk_done_seen) begin
    logic [31:0] maint;
    logic [31:0] power;
    int unsigned stop_cycle;
    reg_read(0, RegMaintStatus, maint);
    reg_read(0, RegPowerStatus, power);
    fail($sformatf("%s: not ended %0d cycles after the write (bound %0d), walk passes from %0d to %0d, %0d write-backs, pd_req %b, MAINT_STATUS %h, POWER_STATUS %h",
                   what, cycle - go_cycle, bound, rand_walk_window_start[0],
                   rand_walk_window_end[0], write_backs, pd_req[0], maint, power));
    hit_stream_on = 1'b0;
    stop_cycle = cycle;
    walk_wait_done(what, go_cycle);
    $display("[%0d] %s: ended %0d cycles after the stream stopped", cycle, what,
             walk_done_cycle - stop_cycle);
  end
  taken = walk_done_cycle - go_cycle;
  clocks(HitStreamWarmUp);
  hit_stream_on = 1'b0;
  wait_idle();
  misses = cf_tb_cover_pkg::events[0][cf_tb_cover_pkg::EvDownRead] - start_reads;

  $display("[%0d] %s: ended %0d cycles after the write (bound %0d), walk passes from %0d to %0d, %0d write-backs, %0d requests granted at T0 meanwhile, %0d reads accepted during the walk and %0d answered in it, %0d reads issued, %0d downstream reads",
           cycle, what, taken, bound, rand_walk_window_start[0], rand_walk_window_end[0],
           write_backs, walk_done_requests - go_requests, rand_walk_accepted[0],
           rand_walk_served[0], hit_stream_issued, misses);
  if (taken > bound) begin
    fail($sformatf("%s: ended %0d cycles after the write, bound %0d", what, taken, bound));
  end
  if (misses != 0) begin
    fail($sformatf("%s: %0d downstream reads, every streamed read must hit", what, misses));
  end
  if (rand_walk_served[0] == 0) begin
    fail($sformatf("%s: no read accepted during the walk was answered before its last pass",
                   what));
  end
  walk_close(what, kind);
  flush_and_compare();
endtask

`CF_TB_COVER_TEST("test_walk_power_down_saturating_hits", hit_stream_probe(WalkPowerDown))
`CF_TB_TEST("test_walk_power_down_saturating_line_reads", hit_stream_probe(WalkPowerDown, 1))
`CF_TB_TEST("test_walk_slice_clean_saturating_hits", hit_stream_probe(WalkSliceClean))

// run with dv/top/tb_cf_top_64.f
`CF_TB_TEST("test_walk_read_hit_partition_clean_64sets", test_walk_read_hit(WalkPartitionClean))
`CF_TB_TEST("test_walk_read_miss_power_down_64sets", test_walk_read_miss(WalkPowerDown))
`CF_TB_TEST("test_walk_slice_clean_saturating_hits_64sets", hit_stream_probe(WalkSliceClean))
