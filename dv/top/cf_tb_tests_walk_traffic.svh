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
`CF_TB_TEST("test_walk_read_hit_slice_invalidate", test_walk_read_hit(WalkSliceInvalidate))
`CF_TB_TEST("test_walk_read_hit_slice_clean_invalidate",
            test_walk_read_hit(WalkSliceCleanInvalidate))
`CF_TB_TEST("test_walk_read_hit_power_down", test_walk_read_hit(WalkPowerDown))
`CF_TB_TEST("test_walk_read_miss_partition_clean", test_walk_read_miss(WalkPartitionClean))
`CF_TB_TEST("test_walk_read_miss_power_down", test_walk_read_miss(WalkPowerDown))
`CF_TB_TEST("test_walk_write_slice_clean", test_walk_write(WalkSliceClean))
`CF_TB_TEST("test_walk_write_power_down", test_walk_write(WalkPowerDown))
