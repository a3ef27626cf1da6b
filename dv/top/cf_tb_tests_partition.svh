// Partition, quota, range and partition maintenance and capacity tests.

// CONSTANTS
localparam int unsigned SliceSubBlocks = SetSlots * TbSets;
localparam int unsigned WalkPasses = TbSets * SuperTags;
localparam int unsigned PartPollLimit = 20000;
localparam int unsigned CapacityTags = 24;  // super-blocks per set in the footprint
localparam int unsigned CapacityRounds = 4;
localparam logic [11:0] RegOccupancy0 = 12'h030;
localparam logic [31:0] MaintDoneIrqBit = 32'h8;
localparam logic [63:0] LargestRangeEnd = 64'hFFFF_FFFF_FFFF_FFC0;

// Completion bound of an operation on an idle slice: 2 x (passes + write-backs) + 64 cycles
// from the access phase of the GO write, with AWREADY and WREADY high and every B within 16
// cycles of its last W beat.
localparam int unsigned BoundCyclesPerStep = 2;
localparam int unsigned BoundFixedCycles = 64;
localparam int unsigned BoundBDelay = 16;
localparam int unsigned BoundTimeout = 20000;

// TRACKED LINES
typedef struct {
  addr_t address;
  int unsigned part;
  bit dirty;
  bit in_scope;
  line_t memory_before;
} tracked_line_t;

tracked_line_t tracked_lines[$];
int unsigned maint_cycles;  // cycles from GO to DONE of the last operation
int unsigned maint_passes;  // tag pipeline passes of the operation's slice meanwhile

// REGISTER HELPERS
task automatic set_quota(input int unsigned slice, input int unsigned part,
                         input int unsigned value);
  reg_write(slice, RegQuota0 + 12'(4 * part), value);
endtask

task automatic read_occupancy(input int unsigned slice, input int unsigned part,
                              output int unsigned value);
  logic [31:0] data;
  reg_read(slice, RegOccupancy0 + 12'(4 * part), data);
  value = int'(data);
endtask

task automatic read_counter(input int unsigned slice, input logic [11:0] offset,
                            output int unsigned value);
  logic [31:0] data;
  reg_read(slice, offset, data);
  value = int'(data);
endtask

task automatic expect_occupancy(input int unsigned slice, input int unsigned part,
                                input int unsigned expected, input string what);
  int unsigned value;
  read_occupancy(slice, part, value);
  if (value != expected) begin
    fail($sformatf(
         "%s: OCCUPANCY%0d of slice %0d is %0d, expected %0d", what, part, slice, value, expected));
  end
endtask

// Operations are set up first and started later, so that GO can follow the last write of a
// case as closely as the APB allows.
task automatic maint_setup(input int unsigned slice, input logic [63:0] first,
                           input logic [63:0] last);
  reg_write(slice, RegIrqStatus, MaintDoneIrqBit);
  reg_write(slice, RegMaintStartLo, first[31:0]);
  reg_write(slice, RegMaintStartHi, first[63:32]);
  reg_write(slice, RegMaintEndLo, last[31:0]);
  reg_write(slice, RegMaintEndHi, last[63:32]);
endtask

task automatic run_maint(input int unsigned slice, input maint_op_e op, input maint_scope_e scope,
                         input logic [63:0] first, input logic [63:0] last,
                         input int unsigned part = 0, input int unsigned cycle_limit = 0);
  maint_setup(slice, first, last);
  maint_go_wait(slice, op, scope, first, last, part, cycle_limit);
endtask

// Sets GO and waits for DONE, BUSY low and the MAINT_DONE interrupt status. A limit of zero
// uses the poll limit alone.
task automatic maint_go_wait(input int unsigned slice, input maint_op_e op,
                             input maint_scope_e scope, input logic [63:0] first,
                             input logic [63:0] last, input int unsigned part = 0,
                             input int unsigned cycle_limit = 0);
  logic [31:0] status;
  logic [31:0] irq_status;
  int unsigned start_cycle;
  int unsigned start_passes;
  int unsigned polls;

  start_passes = tagpipe_passes[slice];
  start_cycle  = cycle;
  reg_write(slice, RegMaintCmd,
            MaintGo | (32'(part) << MaintPartShift) | (32'(scope) << MaintScopeShift) | 32'(op));

  polls = 0;
  do begin
    reg_read(slice, RegMaintStatus, status);
    polls++;
  end while (status[1] !== 1'b1 && polls < PartPollLimit &&
             (cycle_limit == 0 || cycle - start_cycle <= cycle_limit));
  maint_cycles = cycle - start_cycle;
  maint_passes = tagpipe_passes[slice] - start_passes;
  if (status[1] !== 1'b1) begin
    fail($sformatf(
         "slice %0d op %0d scope %0d from %h to %h not done after %0d cycles, %0d passes",
         slice,
         op,
         scope,
         first,
         last,
         maint_cycles,
         maint_passes
         ));
    summary();
  end
  if (status[0] !== 1'b0) begin
    fail($sformatf("slice %0d MAINT_STATUS is %h, DONE with BUSY still set", slice, status));
  end
  reg_read(slice, RegIrqStatus, irq_status);
  if (irq_status[3] !== 1'b1) begin
    fail($sformatf("slice %0d DONE without IRQ_STATUS.MAINT_DONE", slice));
  end
  reg_write(slice, RegMaintStatus, 32'h2);
  reg_write(slice, RegIrqStatus, MaintDoneIrqBit);
endtask

// Clean-and-invalidate of every active slice, so that the next case starts empty.
task automatic empty_slices();
  wait_idle();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    if (active[slice]) begin
      run_maint(slice, MaintCleanInvalidate, ScopeAll, '0, '0);
    end
  end
endtask

// REQUESTS WITH A PARTITION
task automatic write_part(input addr_t address, input line_t data, input int unsigned part,
                          input int unsigned id = 1);
  u_master.write(id, address, data, '1, 1, BurstIncr, SizeBeat, part);
endtask

task automatic read_part(input addr_t address, input int unsigned part, input int unsigned id = 3);
  u_master.read(id, address, 1, BurstIncr, SizeBeat, part);
endtask

// A line of the given size that differs from what memory holds, so a write-back shows.
function automatic line_t fresh_line(addr_t address, int unsigned size);
  line_t data;
  do begin
    data = make_line(size);
    if (data == memory_line(key_of(address))) begin
      size = 1 + size % RawSize;
    end
  end while (data == memory_line(
      key_of(address)
  ));
  return data;
endfunction

// Reads the line alone and tells from CNT_READ_HIT whether it was present.
task automatic probe_line(input addr_t address, input int unsigned part, output bit present);
  int unsigned slice;
  int unsigned hits_before;
  int unsigned hits_after;
  slice = slice_of(address);
  wait_idle(2);
  read_counter(slice, RegCntReadHit, hits_before);
  read_part(address, part, 4);
  wait_idle(2);
  read_counter(slice, RegCntReadHit, hits_after);
  present = hits_after != hits_before;
endtask

task automatic wait_writes_acknowledged();
  while (!u_master.idle() || writes_open != 0) begin
    @(posedge clk);
  end
endtask

function automatic bit is_tracked(addr_t address);
  foreach (tracked_lines[index]) begin
    if (key_of(tracked_lines[index].address) == key_of(address)) begin
      return 1;
    end
  end
  return 0;
endfunction

// Installs a line for the case, dirty from a full write or clean from a read.
task automatic track_line(input addr_t address, input int unsigned part, input bit dirty,
                          input bit in_scope);
  tracked_line_t tracked;
  tracked.address = address;
  tracked.part = part;
  tracked.dirty = dirty;
  tracked.in_scope = in_scope;
  tracked.memory_before = '0;
  tracked_lines.push_back(tracked);
  if (dirty) begin
    write_part(address, fresh_line(address, 1 + $urandom_range(RawSize - 1)), part,
               1 + tracked_lines.size() % 7);
  end else begin
    read_part(address, part, 1 + tracked_lines.size() % 7);
  end
endtask

// TRAFFIC
// Random requests on the active slices, on lines of the given tags that no case tracks. Each
// request takes a partition from part_mask.
task automatic side_traffic(input int unsigned count, input int unsigned first_tag,
                            input int unsigned tags, input logic [3:0] part_mask);
  for (int unsigned index = 0; index < count; index++) begin
    int unsigned slice;
    int unsigned part;
    int unsigned id;
    addr_t address;
    do begin
      do begin
        slice = $urandom_range(Slices - 1);
      end while (!active[slice]);
      address = line_at(
          $urandom_range(
              TbSets - 1
          ),
          first_tag + $urandom_range(
              tags - 1
          ),
          $urandom_range(
              SuperLines - 1
          ),
          slice
      );
    end while (is_tracked(
        address
    ));
    do begin
      part = $urandom_range(Partitions - 1);
    end while (!part_mask[part]);
    id = 8 + $urandom_range(7);
    case ($urandom_range(
        5
    ))
      0: read_part(address, part, id);
      1: u_master.read(id, address | 40'h20, 0, BurstIncr, SizeBeat, part);
      2, 3: write_part(address, make_line($urandom_range(RawSize)), part, id);
      default:
      u_master.write(id, address, random_data(), random_strobes(), 1, BurstIncr, SizeBeat, part);
    endcase
    if ($urandom_range(3) == 0) begin
      clocks($urandom_range(3));
    end
  end
endtask

// MAINTENANCE OUTCOME
// Memory is checked first, before the probe reads bring lines back. An invalidated line then
// takes memory's contents in the model. Every tracked line is probed for presence, which is
// exact because the cases never fill a set far enough to evict.
task automatic check_maint_outcome(input string what, input maint_op_e op, input bit expect_none);
  int unsigned in_scope;
  int unsigned dirty_in_scope;
  int unsigned evictions;

  in_scope = 0;
  dirty_in_scope = 0;
  foreach (tracked_lines[index]) begin
    tracked_line_t tracked;
    key_t key;
    tracked = tracked_lines[index];
    key = key_of(tracked.address);
    if (tracked.in_scope) begin
      in_scope++;
      dirty_in_scope += int'(tracked.dirty);
    end
    if (tracked.in_scope && tracked.dirty && op == MaintInvalidate) begin
      if (memory_line(key) != tracked.memory_before) begin
        fail($sformatf("%s: invalidate wrote dirty line %h to memory", what, key));
      end
      forget_line(key);
    end else if (tracked.in_scope && tracked.dirty) begin
      if (memory_line(key) != current_line(key)) begin
        fail($sformatf("%s: dirty line %h in scope not in memory after DONE", what, key));
      end
    end else if (tracked.dirty && memory_line(key) == current_line(key)) begin
      fail($sformatf("%s: dirty line %h out of scope was written back", what, key));
    end
  end

  foreach (tracked_lines[index]) begin
    tracked_line_t tracked;
    bit present;
    bit expected;
    tracked  = tracked_lines[index];
    expected = !(tracked.in_scope && op != MaintClean);
    probe_line(tracked.address, tracked.part, present);
    if (present != expected) begin
      fail($sformatf(
           "%s: line %h (slice %0d, %s scope) %s after the operation",
           what,
           key_of(
               tracked.address
           ),
           slice_of(
               tracked.address
           ),
           tracked.in_scope ? "in" : "out of",
           present ? "present" : "absent"
           ));
    end
  end

  for (int unsigned slice = 0; slice < Slices; slice++) begin
    if (active[slice]) begin
      read_counter(slice, RegCntEviction, evictions);
      if (evictions != 0) begin
        fail($sformatf(
             "%s: slice %0d evicted %0d lines, so presence is not exact", what, slice, evictions));
      end
    end
  end
  if (expect_none && in_scope != 0) begin
    fail($sformatf("%s: case tracks %0d lines in an empty scope", what, in_scope));
  end
  if (!expect_none && (in_scope == 0 || dirty_in_scope == 0)) begin
    fail($sformatf("%s: %0d lines and %0d dirty lines in scope", what, in_scope, dirty_in_scope));
  end
  $display("%s: %0d lines in scope (%0d dirty), %0d out, %0d cycles, %0d passes", what, in_scope,
           dirty_in_scope, tracked_lines.size() - in_scope, maint_cycles, maint_passes);
  tracked_lines.delete();
endtask

function automatic bit range_covers(addr_t address, int unsigned slice, logic [63:0] first,
                                    logic [63:0] last);
  key_t line;
  line = key_of(address);
  return slice_of(
      address
  ) == slice && first[TbAddrWidth-1:LineOffsetWidth] <= line &&
      line <= last[TbAddrWidth-1:LineOffsetWidth];
endfunction

// Runs one range case on slice 0 under traffic. Lines are given as set, tag, line and slice.
task automatic range_case(input string what, input maint_op_e op, input maint_scope_e scope,
                          input logic [63:0] first, input logic [63:0] last,
                          input int unsigned traffic_tag, input int unsigned lines[$],
                          input bit no_line = 1'b0);
  // clean lines first, then dirty ones with GO right after their B
  for (int unsigned dirty = 0; dirty < 2; dirty++) begin
    for (int unsigned index = 0; index < lines.size() / 4; index++) begin
      addr_t address;
      bit in_scope;
      address = line_at(lines[4*index], lines[4*index+1], lines[4*index+2], lines[4*index+3]);
      in_scope = scope == ScopeAddress ? slice_of(address) == 0 && key_of(address) ==
          first[TbAddrWidth-1:LineOffsetWidth] : range_covers(address, 0, first, last);
      if ((index % 3 != 2) == (dirty == 1)) begin
        track_line(address, index % 4, dirty == 1, in_scope);
      end
    end
    if (dirty == 0) begin
      wait_idle();
      reg_write(0, RegCntClear, 1);
      maint_setup(0, first, last);
    end
  end
  wait_writes_acknowledged();
  foreach (tracked_lines[index]) begin
    tracked_lines[index].memory_before = memory_line(key_of(tracked_lines[index].address));
  end

  fork
    side_traffic(80, traffic_tag, 1, 4'hF);
    maint_go_wait(0, op, scope, first, last);
  join
  wait_idle();
  check_maint_outcome(what, op, no_line || (scope == ScopeAddress ? slice_of(addr_t'(first)
                      ) != 0 : first > last));
  empty_slices();
endtask

// RANGE TESTS
task automatic test_maint_range(input maint_op_e op);
  int unsigned lines[$];
  int unsigned base;
  int unsigned outside;
  active = '1;

  // unaligned ends inside one tag
  base = 100;
  outside = op == MaintInvalidate ? base + 5000 : base;
  lines = {
    3,
    base,
    0,
    0,
    3,
    base,
    1,
    0,
    3,
    base,
    1,
    1,
    4,
    base,
    2,
    0,
    5,
    base,
    0,
    3,
    6,
    base,
    2,
    0,
    6,
    base,
    3,
    0,
    2,
    base,
    3,
    0
  };
  range_case("unaligned ends", op, ScopeRange, 64'(line_at(3, base, 1)) | 64'h2A, 64'(line_at(
             6, base, 2)) | 64'h11, outside, lines);

  // ends in other slices
  base = 200;
  outside = op == MaintInvalidate ? base + 5000 : base;
  lines = {
    8,
    base,
    3,
    0,
    9,
    base,
    0,
    0,
    9,
    base,
    3,
    0,
    8,
    base,
    2,
    1,
    9,
    base,
    0,
    2,
    8,
    base,
    3,
    3,
    10,
    base,
    0,
    0,
    9,
    base,
    1,
    1
  };
  range_case("range crossing other slices", op, ScopeRange, 64'(line_at(8, base, 2, 1)),
             64'(line_at(9, base, 1, 2)), outside, lines);

  // one line
  base = 300;
  outside = op == MaintInvalidate ? base + 5000 : base;
  lines = {10, base, 2, 0, 10, base, 1, 0, 10, base, 3, 0, 10, base, 2, 3, 11, base, 2, 0};
  range_case("one-line range", op, ScopeRange, 64'(line_at(10, base, 2)), 64'(line_at(10, base, 2)),
             outside, lines);

  // end below start
  base = 400;
  outside = base;
  lines = {11, base, 0, 0, 12, base, 3, 0, 11, base, 2, 0, 12, base, 0, 0};
  range_case("empty range", op, ScopeRange, 64'(line_at(12, base, 3)), 64'(line_at(11, base, 0)),
             outside, lines);

  // an address of another slice
  base = 500;
  outside = base;
  lines = {7, base, 1, 1, 7, base, 1, 0};
  range_case("address of another slice", op, ScopeAddress, 64'(line_at(7, base, 1, 1)), '0, outside,
             lines);

  // the last super-block of the address space, which belongs to the last slice
  base = 550;
  outside = base;
  lines = {13, base, 0, 0, 13, base, 1, 0, 14, base, 3, 0};
  range_case("range above every line of this slice", op, ScopeRange,
             (64'(1) << TbAddrWidth) - 64'h100, (64'(1) << TbAddrWidth) - 64'h1, outside, lines,
             1'b1);

  // exactly sets x 16 lines of this slice, and one more
  base = 600;
  outside = op == MaintInvalidate ? base + 5000 : base + 1;
  lines = {
    0,
    base,
    0,
    0,
    15,
    base + 3,
    3,
    0,
    0,
    base + 4,
    0,
    0,
    7,
    base + 2,
    1,
    0,
    15,
    base - 1,
    3,
    0,
    3,
    base + 1,
    2,
    2
  };
  range_case("range of sets x 16 lines", op, ScopeRange, 64'(line_at(0, base, 0)), 64'(line_at(
             15, base + 3, 3)), outside, lines);

  base = 700;
  outside = op == MaintInvalidate ? base + 5000 : base + 1;
  lines = {
    0, base, 0, 0, 0, base + 4, 0, 0, 0, base + 4, 1, 0, 9, base + 3, 2, 0, 15, base - 1, 3, 0
  };
  range_case("range of sets x 16 + 1 lines", op, ScopeRange, 64'(line_at(0, base, 0)), 64'(line_at(
             0, base + 4, 0)), outside, lines);

  // more lines than the slice holds
  base = 800;
  outside = op == MaintInvalidate ? base + 5000 : base + 5;
  lines = {
    0,
    base,
    0,
    0,
    3,
    base + 10,
    1,
    0,
    7,
    base + 10,
    2,
    0,
    15,
    base + 20,
    3,
    0,
    0,
    base + 21,
    0,
    0,
    15,
    base - 1,
    3,
    0,
    3,
    base + 10,
    1,
    2,
    12,
    base + 17,
    0,
    0
  };
  range_case("range larger than the slice", op, ScopeRange, 64'(line_at(0, base, 0)), 64'(line_at(
             15, base + 20, 3)), outside, lines);

  flush_and_compare();
endtask

// A range holding more lines than a whole-slice walk has passes goes by walk, so it takes
// sets x 16 passes. DONE is timed from the MAINT_DONE interrupt, which rises in the cycle
// after the status bit, and the write-backs are the downstream AW handshakes meanwhile.
task automatic range_within_bound(input string what, input maint_op_e op, input logic [63:0] last);
  logic [31:0] status;
  int unsigned go_cycle;
  int unsigned done_cycle;
  int unsigned start_passes;
  int unsigned start_writes;
  int unsigned write_backs;
  int unsigned bound;
  bit done_seen;

  // idle slice and a memory inside the bound's conditions
  wait_idle(100);
  mem_aw_stall_pct[0] = 0;
  mem_w_stall_pct[0] = 0;
  mem_fixed_stalls[0] = 1'b0;
  mem_b_delay[0] = 4;
  if (mem_b_delay[0] + 1 > BoundBDelay) begin
    fail($sformatf("%s: memory B delay %0d is outside the bound's conditions", what, mem_b_delay[0]
         ));
  end
  maint_setup(0, '0, last);
  reg_write(0, RegIrqEnable, MaintDoneIrqBit);

  start_passes = tagpipe_passes[0];
  start_writes = cf_tb_cover_pkg::events[0][cf_tb_cover_pkg::EvDownWrite];
  done_seen = 1'b0;
  reg_write(0, RegMaintCmd, MaintGo | (32'(ScopeRange) << MaintScopeShift) | 32'(op));
  go_cycle = cycle;
  while (!done_seen && cycle - go_cycle < BoundTimeout) begin
    @(posedge clk);
    if (irq[0] === 1'b1) begin
      done_seen  = 1'b1;
      done_cycle = cycle - 1;
    end
  end
  write_backs = cf_tb_cover_pkg::events[0][cf_tb_cover_pkg::EvDownWrite] - start_writes;
  maint_cycles = done_seen ? done_cycle - go_cycle : cycle - go_cycle;
  maint_passes = tagpipe_passes[0] - start_passes;
  bound = BoundCyclesPerStep * (WalkPasses + write_backs) + BoundFixedCycles;
  $display("%s: DONE %0d cycles after GO, %0d passes, %0d write-backs (bound %0d cycles)", what,
           maint_cycles, maint_passes, write_backs, bound);
  if (!done_seen) begin
    fail($sformatf("%s: no MAINT_DONE interrupt %0d cycles after GO", what, BoundTimeout));
    summary();
  end
  if (maint_cycles > bound) begin
    fail($sformatf("%s: DONE %0d cycles after GO, bound %0d", what, maint_cycles, bound));
  end
  if (maint_passes > WalkPasses) begin
    fail($sformatf("%s took %0d passes, a whole-slice walk has %0d", what, maint_passes, WalkPasses
         ));
  end

  reg_read(0, RegMaintStatus, status);
  if (status[1:0] !== 2'b10) begin
    fail($sformatf("%s: MAINT_STATUS %h after the interrupt", what, status));
  end
  reg_write(0, RegMaintStatus, 32'h2);
  reg_write(0, RegIrqStatus, MaintDoneIrqBit);
  reg_write(0, RegIrqEnable, 32'h0);
  check_maint_outcome(what, op, 1'b0);
endtask

task automatic test_maint_range_largest();
  // four times the lines of a walk, from address zero
  for (int unsigned index = 0; index < 64; index++) begin
    track_line(line_at(
               index % TbSets, 1 + index / (TbSets * SuperLines), (index / TbSets) % SuperLines),
               index % 4, index % 3 != 2, 1'b1);
  end
  track_line(line_at(0, SuperTags), 0, 1'b1, 1'b0);
  range_within_bound("range of sets x 64 lines", MaintClean, 64'(line_at(15, SuperTags - 1, 3)));

  // every address the registers can hold
  for (int unsigned index = 0; index < 96; index++) begin
    track_line(line_at(
               index % TbSets, 30 + index / (TbSets * SuperLines), (index / TbSets) % SuperLines),
               index % 4, index % 3 != 2, 1'b1);
  end
  range_within_bound("largest range", MaintCleanInvalidate, LargestRangeEnd);

  // The bound holds only on an idle slice, so under traffic the operation need only complete.
  for (int unsigned index = 0; index < 32; index++) begin
    track_line(line_at(index % TbSets, 40, index / TbSets), 1, 1'b1, 1'b1);
  end
  wait_idle();
  side_traffic(80, 41, 1, 4'hF);
  run_maint(0, MaintClean, ScopeRange, '0, LargestRangeEnd, 0);
  wait_idle();
  check_maint_outcome("largest range under traffic", MaintClean, 1'b0);
  flush_and_compare();
endtask

// PARTITION MAINTENANCE
task automatic test_maint_partition(input maint_op_e op);
  int unsigned target;
  int unsigned occupancy_before[Partitions];
  int unsigned occupancy_after;
  logic [3:0] traffic_parts;
  target = 2;
  // clean lines first, then dirty ones with GO right after their B
  for (int unsigned dirty = 0; dirty < 2; dirty++) begin
    for (int unsigned part = 0; part < Partitions; part++) begin
      for (int unsigned index = 0; index < 8; index++) begin
        if ((index % 4 != 3) == (dirty == 1)) begin
          track_line(line_at((part * 5 + index * 3) % TbSets, 20 + part, index % SuperLines), part,
                     dirty == 1, part == target);
        end
      end
    end
    if (dirty == 0) begin
      wait_idle();
      for (int unsigned part = 0; part < Partitions; part++) begin
        read_occupancy(0, part, occupancy_before[part]);
      end
      reg_write(0, RegCntClear, 1);
      maint_setup(0, '0, '0);
    end
  end
  wait_writes_acknowledged();
  foreach (tracked_lines[index]) begin
    tracked_lines[index].memory_before = memory_line(key_of(tracked_lines[index].address));
  end

  // Traffic of the target partition runs only beside a clean, because lines that it brings
  // in during an invalidate may fall on either side.
  traffic_parts = op == MaintClean ? 4'hF : 4'hF & ~(4'h1 << target);
  fork
    side_traffic(100, 40, 1, traffic_parts);
    maint_go_wait(0, op, ScopePartition, '0, '0, target);
  join
  wait_idle();
  if (op != MaintClean) begin
    expect_occupancy(0, target, 0, "partition walk");
  end else begin
    read_occupancy(0, target, occupancy_after);
    if (occupancy_after < occupancy_before[target]) begin
      fail($sformatf(
           "partition clean lowered OCCUPANCY%0d from %0d to %0d",
           target,
           occupancy_before[target],
           occupancy_after
           ));
    end
  end
  check_maint_outcome($sformatf("partition %0d", target), op, 1'b0);
  flush_and_compare();
endtask

// The four dirty raw lines of partition 2 fill the coldest super-tag of an otherwise sparse
// set, so the next new super-block evicts them. Their write-backs reach memory, but B is held,
// so an operation whose scope holds the entries must stay busy until B returns.
task automatic test_maint_waits_for_writeback();
  for (int unsigned round = 0; round < 2; round++) begin
    int unsigned set;
    logic [31:0] status;
    int unsigned written;
    set = 6 + round;
    for (int unsigned line = 0; line < SuperLines; line++) begin
      write_part(line_at(set, 1, line), fresh_line(line_at(set, 1, line), RawSize), 2, 1 + line);
    end
    wait_idle();
    for (int unsigned tag = 2; tag <= SuperTags; tag++) begin
      write_part(line_at(set, tag), make_line(1), 0, 1 + tag % 8);
    end
    wait_idle();

    mem_hold_b[0] = 1'b1;
    write_part(line_at(set, SuperTags + 1), make_line(1), 0, 5);
    wait_idle(100);
    written = 0;
    for (int unsigned line = 0; line < SuperLines; line++) begin
      key_t key;
      key = key_of(line_at(set, 1, line));
      written += int'(memory_line(key) == current_line(key));
    end
    if (written != SuperLines) begin
      fail($sformatf("%0d of the partition's lines written back by the super-block victim", written
           ));
    end

    if (round == 0) begin
      maint_setup(0, '0, '0);
      reg_write(0, RegMaintCmd,
                MaintGo | (32'(2) << MaintPartShift) |
                                (32'(ScopePartition) << MaintScopeShift) | 32'(MaintClean));
    end else begin
      maint_setup(0, 64'(line_at(set, 1, 0)), 64'(line_at(set, 1, 3)));
      reg_write(0, RegMaintCmd, MaintGo | (32'(ScopeRange) << MaintScopeShift) | 32'(MaintClean));
    end
    clocks(500);
    reg_read(0, RegMaintStatus, status);
    if (status !== 32'h1) begin
      fail($sformatf(
           "%s clean reads MAINT_STATUS %h while its write-backs wait for B",
           round == 0 ? "partition" : "range",
           status
           ));
    end
    mem_hold_b[0] = 1'b0;
    wait_maint_done(0);
  end
  flush_and_compare();
endtask

// STATUS, INTERRUPT AND A SECOND COMMAND
task automatic test_maint_status_irq();
  logic [31:0] value;
  addr_t kept;
  for (int unsigned index = 0; index < 8; index++) begin
    write_line(line_at(index, 9), make_line(1 + index % RawSize), 1 + index);
  end
  kept = line_at(3, 9);
  wait_idle();
  reg_write(0, RegIrqEnable, MaintDoneIrqBit);
  if (irq[0] !== 1'b0) begin
    fail("irq_o high before any event");
  end

  // write-backs cannot complete while B is held, so the clean stays busy
  mem_hold_b[0] = 1'b1;
  maint_start(0, MaintClean, ScopeAll);
  clocks(20);
  expect_reg(0, RegMaintStatus, 32'h1, "MAINT_STATUS while busy");
  reg_read(0, RegStatus, value);
  if (value[1] !== 1'b1) begin
    fail("STATUS.MAINT_BUSY low while the operation runs");
  end
  reg_read(0, RegMaintCmd, value);
  if (value[31] !== 1'b1) begin
    fail("MAINT_CMD.GO does not read busy");
  end

  // ignored completely, fields included
  reg_write(0, RegMaintStartLo, kept[31:0]);
  reg_write(0, RegMaintStartHi, 32'(kept[39:32]));
  reg_write(0, RegMaintCmd,
            MaintGo | (32'(ScopeAddress) << MaintScopeShift) |
                                      32'(MaintInvalidate) | (32'd1 << MaintPartShift));
  clocks(1000);
  expect_reg(0, RegMaintStatus, 32'h1, "MAINT_STATUS with write-backs held");
  expect_reg(0, RegIrqStatus, 32'h0, "IRQ_STATUS with write-backs held");
  mem_hold_b[0] = 1'b0;

  wait_maint_done(0);
  expect_reg(0, RegMaintStatus, 32'h0, "MAINT_STATUS after DONE was cleared");
  reg_read(0, RegMaintCmd, value);
  if (value[9:0] !== 10'(32'(ScopeAll) << MaintScopeShift | 32'(MaintClean)) ||
      value[31] !== 1'b0) begin
    fail($sformatf("MAINT_CMD reads %h after the second command, expected the first", value));
  end
  reg_read(0, RegIrqStatus, value);
  if (value[3] !== 1'b1 || irq[0] !== 1'b1) begin
    fail($sformatf("IRQ_STATUS %h and irq_o %b after DONE", value, irq[0]));
  end
  for (int unsigned index = 0; index < 8; index++) begin
    key_t key;
    key = key_of(line_at(index, 9));
    if (memory_line(key) != current_line(key)) begin
      fail($sformatf("clean done but line %h is not in memory", key));
    end
  end
  begin
    bit present;
    probe_line(kept, 0, present);
    if (!present) begin
      fail("the command written while busy invalidated its line");
    end
  end

  reg_write(0, RegIrqStatus, MaintDoneIrqBit);
  clocks(2);
  if (irq[0] !== 1'b0) begin
    fail("irq_o still high after MAINT_DONE was cleared");
  end

  // reserved operation
  reg_write(0, RegMaintCmd, MaintGo | (32'(ScopeAll) << MaintScopeShift) | 32'd3);
  clocks(50);
  expect_reg(0, RegMaintStatus, 32'h0, "MAINT_STATUS after a reserved operation");
  expect_reg(0, RegIrqStatus, 32'h0, "IRQ_STATUS after a reserved operation");

  // status without the enable
  reg_write(0, RegIrqEnable, 0);
  maint_start(0, MaintClean, ScopeAddress, kept, kept);
  clocks(100);
  reg_read(0, RegIrqStatus, value);
  if (value[3] !== 1'b1 || irq[0] !== 1'b0) begin
    fail($sformatf("IRQ_STATUS %h and irq_o %b with the enable clear", value, irq[0]));
  end
  wait_maint_done(0);
  reg_write(0, RegIrqStatus, MaintDoneIrqBit);
  flush_and_compare();
endtask

// QUOTAS
// One set filled exactly: partition 1 at quota holds four lines of two sub-blocks and
// partition 0 the other 56 sub-blocks.
task automatic test_part_quota_own_lines();
  int unsigned set;
  int unsigned occupancy[Partitions];
  int unsigned evictions;
  int unsigned hits;
  bit present;

  set = 5;
  set_quota(0, 1, 8);
  for (int unsigned line = 0; line < SuperLines; line++) begin
    write_part(line_at(set, 1, line), make_line(2), 1, 1 + line);
  end
  wait_idle();
  expect_occupancy(0, 1, 8, "partition 1 filled to its quota");
  for (int unsigned index = 0; index < 28; index++) begin
    write_part(line_at(set, 2 + index / SuperLines, index % SuperLines), make_line(2), 0,
               1 + index % 8);
  end
  wait_idle();
  expect_occupancy(0, 0, 56, "partition 0 fills the set");
  expect_reg(0, RegCntEviction, 0, "CNT_EVICTION once the set is full");

  // every new line of partition 1 must displace one of its own
  for (int unsigned line = 0; line < SuperLines; line++) begin
    write_part(line_at(set, 9, line), make_line(2), 1, 1 + line);
    wait_idle();
    for (int unsigned part = 0; part < Partitions; part++) begin
      read_occupancy(0, part, occupancy[part]);
    end
    if (occupancy[0] != 56 || occupancy[1] != 8) begin
      fail($sformatf(
           "install %0d at quota leaves occupancy %0d and %0d, expected 56 and 8",
           line,
           occupancy[0],
           occupancy[1]
           ));
    end
  end
  read_counter(0, RegCntEviction, evictions);
  if (evictions != SuperLines) begin
    fail($sformatf("%0d evictions for %0d installs at quota", evictions, SuperLines));
  end
  reg_write(0, RegCntClear, 1);
  for (int unsigned index = 0; index < 28; index++) begin
    read_part(line_at(set, 2 + index / SuperLines, index % SuperLines), 0, 1 + index % 8);
  end
  for (int unsigned line = 0; line < SuperLines; line++) begin
    read_part(line_at(set, 9, line), 1, 1 + line);
  end
  wait_idle();
  read_counter(0, RegCntReadHit, hits);
  if (hits != 28 + SuperLines) begin
    fail($sformatf("%0d of %0d lines present after the installs at quota", hits, 28 + SuperLines));
  end

  // at quota, the free slots of another set are not used
  write_part(line_at(set + 1, 1), make_line(1), 1, 5);
  wait_idle();
  expect_occupancy(0, 1, 8, "install at quota into a set without own lines");
  probe_line(line_at(set + 1, 1), 1, present);
  if (present) begin
    fail("a line at quota took a free slot");
  end

  // partition 2 has no quota and takes whatever replacement picks
  write_part(line_at(set, 10), make_line(2), 2, 6);
  wait_idle();
  read_occupancy(0, 0, occupancy[0]);
  read_occupancy(0, 1, occupancy[1]);
  read_occupancy(0, 2, occupancy[2]);
  if (occupancy[2] != 2 || occupancy[0] + occupancy[1] != 62) begin
    fail($sformatf(
         "install without quota leaves occupancy %0d, %0d and %0d",
         occupancy[0],
         occupancy[1],
         occupancy[2]
         ));
  end
  flush_and_compare();
endtask

// The quota drops below the occupancy while the partition writes, and later comes back.
task automatic test_part_quota_lowered();
  int unsigned part;
  int unsigned baseline;
  int unsigned value;
  int unsigned peak;
  int unsigned polls;
  bit present;
  bit traffic_done;

  part = 2;
  for (int unsigned index = 0; index < 8; index++) begin
    write_part(line_at(3, 1 + index / SuperLines, index % SuperLines), make_line(2), part,
               1 + index);
  end
  wait_idle();
  expect_occupancy(0, part, 16, "eight lines of two sub-blocks");

  set_quota(0, part, 4);
  expect_occupancy(0, part, 16, "quota lowered below the occupancy");
  expect_reg(0, RegCntEviction, 0, "CNT_EVICTION after the quota write");
  for (int unsigned index = 0; index < 8; index++) begin
    probe_line(line_at(3, 1 + index / SuperLines, index % SuperLines), part, present);
    if (!present) begin
      fail("lowering the quota evicted a line");
    end
  end

  // installs in the same set displace own lines only
  write_part(line_at(3, 5), make_line(2), part, 1);
  write_part(line_at(3, 5, 1), make_line(1), part, 2);
  wait_idle();
  read_occupancy(0, part, value);
  if (value > 16) begin
    fail($sformatf("OCCUPANCY%0d grew to %0d at quota", part, value));
  end
  probe_line(line_at(3, 5, 1), part, present);
  if (!present) begin
    fail("install at quota with an own victim in the set was not placed");
  end

  // a set without own lines takes nothing
  write_part(line_at(4, 1), make_line(2), part, 3);
  wait_idle();
  probe_line(line_at(4, 1), part, present);
  if (present) begin
    fail("install at quota took free slots of a set without own lines");
  end

  // Random writes of the partition while the quota is lowered again. Passes decided before
  // the write may still wait at T3 for write-back entries, so the baseline is read later.
  set_quota(0, part, 1024);
  traffic_done = 0;
  peak = 0;
  fork
    begin
      for (int unsigned index = 0; index < 300; index++) begin
        write_part(line_at($urandom_range(TbSets - 1), 10 + $urandom_range(3), $urandom_range(3)),
                   make_line($urandom_range(RawSize)), part, 1 + index % 8);
      end
      wait_idle();
      traffic_done = 1;
    end
    begin
      clocks(300);
      set_quota(0, part, 40);
      clocks(100);
      read_occupancy(0, part, baseline);
      polls = 0;
      while (!traffic_done) begin
        read_occupancy(0, part, value);
        polls++;
        if (value > baseline) begin
          fail(
              $sformatf(
              "OCCUPANCY%0d grew from %0d to %0d after the quota was lowered", part, baseline, value
              ));
        end
        peak = value > peak ? value : peak;
      end
    end
  join
  $display("lowered quota: occupancy %0d when settled, highest %0d over %0d polls", baseline, peak,
           polls);
  if (baseline <= 40 || polls == 0) begin
    fail($sformatf(
         "occupancy %0d over %0d polls never put the quota of 40 below it", baseline, polls));
  end

  // raised again, the partition grows
  set_quota(0, part, 64 * TbSets);
  read_occupancy(0, part, baseline);
  write_part(line_at(4, 2), make_line(3), part, 4);
  wait_idle();
  read_occupancy(0, part, value);
  probe_line(line_at(4, 2), part, present);
  if (!present || value <= baseline) begin
    fail($sformatf(
         "install after the quota was raised: present %0d, occupancy %0d to %0d",
         present,
         baseline,
         value
         ));
  end
  flush_and_compare();
endtask

// A quota of zero admits only zero lines, and lines of other partitions keep their own.
task automatic test_part_quota_zero();
  int unsigned part;
  int unsigned refused;
  bit present;
  addr_t address;

  part = 3;
  set_quota(0, part, 0);
  refused = 0;
  for (int unsigned index = 0; index < 6; index++) begin
    address = line_at(2 + index, 4);
    if (ref_size(memory_line(key_of(address))) != 0) begin
      read_part(address, part, 1);
      wait_idle();
      probe_line(address, part, present);
      refused += int'(!present);
      if (present) begin
        fail($sformatf(
             "line %h of size %0d installed at quota zero",
             key_of(
                 address
             ),
             ref_size(
                 memory_line(key_of(address))
             )
             ));
      end
    end
  end

  // dirty lines go to memory instead
  for (int unsigned index = 0; index < 6; index++) begin
    address = line_at(2 + index, 5);
    write_part(address, make_line(1 + index % RawSize), part, 2);
    wait_idle(200);
    if (memory_line(key_of(address)) != current_line(key_of(address))) begin
      fail($sformatf("write of %h at quota zero did not reach memory", key_of(address)));
    end
    probe_line(address, part, present);
    refused += int'(!present);
    if (present) begin
      fail($sformatf("dirty line %h installed at quota zero", key_of(address)));
    end
  end

  address = line_at(9, 5);
  write_part(address, '0, part, 3);
  probe_line(address, part, present);
  if (!present) begin
    fail("zero line not installed at quota zero");
  end
  expect_occupancy(0, part, 0, "quota zero");

  // a full write of partition 3 hitting a line of partition 0 keeps partition 0
  address = line_at(10, 5);
  write_part(address, make_line(1), 0, 4);
  wait_idle();
  write_part(address, make_line(3), part, 4);
  probe_line(address, part, present);
  if (!present) begin
    fail("full write hit on a line of partition 0 was refused by the quota of partition 3");
  end
  expect_occupancy(0, 0, 3, "line of partition 0 rewritten by partition 3");
  expect_occupancy(0, part, 0, "quota zero after the hit");
  if (refused == 0) begin
    fail("no line was refused at quota zero");
  end
  $display("quota zero: %0d lines refused", refused);
  flush_and_compare();
endtask

// Four partitions with quotas below their working sets, occupancy polled throughout.
task automatic test_part_four_partitions();
  int unsigned quota[Partitions];
  int unsigned peak[Partitions];
  int unsigned total;
  int unsigned polls;
  bit traffic_done;
  quota = '{96, 160, 64, 224};
  for (int unsigned part = 0; part < Partitions; part++) begin
    set_quota(0, part, quota[part]);
    peak[part] = 0;
  end
  traffic_done = 0;
  polls = 0;
  fork
    begin
      for (int unsigned index = 0; index < 1600; index++) begin
        int unsigned part;
        addr_t address;
        int unsigned id;
        part = $urandom_range(Partitions - 1);
        address = line_at(
            $urandom_range(
                TbSets - 1
            ),
            10 + part * 8 + $urandom_range(
                5
            ),
            $urandom_range(
                SuperLines - 1)
        );
        id = $urandom_range(15);
        case ($urandom_range(
            3
        ))
          0: read_part(address, part, id);
          1, 2: write_part(address, make_line($urandom_range(RawSize)), part, id);
          default:
          u_master.write(id, address, random_data(), random_strobes(), 1, BurstIncr, SizeBeat,
                         part);
        endcase
      end
      wait_idle();
      traffic_done = 1;
    end
    begin
      while (!traffic_done) begin
        total = 0;
        for (int unsigned part = 0; part < Partitions; part++) begin
          int unsigned value;
          read_occupancy(0, part, value);
          total += value;
          if (value > quota[part]) begin
            fail($sformatf("OCCUPANCY%0d is %0d above its quota %0d", part, value, quota[part]));
          end
          peak[part] = value > peak[part] ? value : peak[part];
        end
        if (total > SliceSubBlocks) begin
          fail($sformatf("occupancy sums to %0d sub-blocks", total));
        end
        polls++;
      end
    end
  join
  $display("four partitions: peaks %0d %0d %0d %0d for quotas %0d %0d %0d %0d over %0d polls",
           peak[0], peak[1], peak[2], peak[3], quota[0], quota[1], quota[2], quota[3], polls);
  for (int unsigned part = 0; part < Partitions; part++) begin
    if (peak[part] + RawSize <= quota[part]) begin
      fail($sformatf(
           "partition %0d peaked at %0d and never reached its quota %0d",
           part,
           peak[part],
           quota[part]
           ));
    end
  end
  flush_and_compare();
endtask

// OCCUPANCY
task automatic test_part_occupancy();
  int unsigned expected[Partitions];
  int unsigned owner[key_t];
  key_t key;

  // fills and full writes of every size, no more than twelve lines in a set
  for (int unsigned index = 0; index < 96; index++) begin
    addr_t address;
    int unsigned part;
    address =
        line_at(index % TbSets, 1 + index / (TbSets * SuperLines), (index / TbSets) % SuperLines);
    part = (index / 3) % Partitions;
    owner[key_of(address)] = part;
    if (index % 2 == 0) begin
      read_part(address, part, 1 + index % 8);
    end else begin
      write_part(address, make_line(index % (RawSize + 1)), part, 1 + index % 8);
    end
  end
  wait_idle();

  // size changes from other partitions keep the owner
  for (int unsigned index = 0; index < 96; index += 5) begin
    addr_t address;
    address =
        line_at(index % TbSets, 1 + index / (TbSets * SuperLines), (index / TbSets) % SuperLines);
    if (index % 2 == 0) begin
      write_part(address, make_line((index + 2) % (RawSize + 1)), 3 - index % 4, 2);
    end else begin
      u_master.write(3, address, random_data(), random_strobes(), 1, BurstIncr, SizeBeat, 1);
    end
  end
  wait_idle();

  expected = '{0, 0, 0, 0};
  if (owner.first(key) != 0) begin
    do begin expected[owner[key]] += ref_size(current_line(key));
        end while (owner.next(key) != 0);
  end
  expect_reg(0, RegCntEviction, 0, "CNT_EVICTION while filling");
  for (int unsigned part = 0; part < Partitions; part++) begin
    expect_occupancy(0, part, expected[part], "reference sizes of the installed lines");
  end
  $display("occupancy: %0d %0d %0d %0d sub-blocks", expected[0], expected[1], expected[2],
           expected[3]);
  if (expected[0] == 0 || expected[1] == 0 || expected[2] == 0 || expected[3] == 0) begin
    fail("a partition installed no sub-block");
  end

  // whole-slice invalidate drops everything, dirty data included
  run_maint(0, MaintInvalidate, ScopeAll, '0, '0);
  for (int unsigned part = 0; part < Partitions; part++) begin
    expect_occupancy(0, part, 0, "after a whole-slice invalidate");
  end
  if (owner.first(key) != 0) begin
    do begin forget_line(key);
        end while (owner.next(key) != 0);
  end
  for (int unsigned index = 0; index < 8; index++) begin
    bit present;
    probe_line(line_at(index, 1, index % SuperLines), 0, present);
    if (present) begin
      fail("line present after a whole-slice invalidate");
    end
  end
  flush_and_compare();
endtask

// EFFECTIVE CAPACITY
// Each partition holds lines of one size (1 or 2), so OCCUPANCY1 + OCCUPANCY2 / 2 is the number
// of valid lines. The figure is then counted a second way: with QUOTA3 at zero and no line of
// partition 3 cached, a read of every footprint line from partition 3 hits exactly the lines
// present and installs nothing. With check_counters set, every round also holds misses less
// evictions to the same number, since reads alone install one line per miss.
// With the prefetcher on, a prefetched line is installed in the partition of its trigger, so
// the partitions no longer sort lines by size. The occupancy checks are then left out and
// only the count by hits is made.
task automatic capacity_run(input bit check_counters, input bit by_partition = 1'b1);
  int unsigned occupancy[Partitions];
  int unsigned misses;
  int unsigned evictions;
  int unsigned lines_held;
  int unsigned hits;
  int unsigned size_of[key_t];
  int unsigned order[$];

  for (int unsigned set = 0; set < TbSets; set++) begin
    for (int unsigned tag = 1; tag <= CapacityTags; tag++) begin
      int unsigned sizes[SuperLines];
      sizes = '{1, 1, 2, 2};
      sizes.shuffle();
      for (int unsigned line = 0; line < SuperLines; line++) begin
        key_t key;
        key = key_of(line_at(set, tag, line));
        mem_store[key] = make_line(sizes[line]);
        size_of[key] = sizes[line];
      end
    end
  end
  reg_write(0, RegCntClear, 1);

  for (int unsigned round = 0; round < CapacityRounds; round++) begin
    order.delete();
    for (int unsigned block = 0; block < TbSets * CapacityTags; block++) begin
      order.push_back(block);
    end
    order.shuffle();
    foreach (order[index]) begin
      for (int unsigned line = 0; line < SuperLines; line++) begin
        addr_t address;
        address = line_at(order[index] % TbSets, 1 + order[index] / TbSets, line);
        read_part(address, size_of[key_of(address)], line + SuperLines * (index % 4));
      end
    end
    wait_idle();

    for (int unsigned part = 0; part < Partitions; part++) begin
      read_occupancy(0, part, occupancy[part]);
    end
    read_counter(0, RegCntReadMiss, misses);
    read_counter(0, RegCntEviction, evictions);
    lines_held = occupancy[1] + occupancy[2] / 2;
    if (by_partition && (occupancy[0] != 0 || occupancy[3] != 0 || occupancy[2] % 2 != 0)) begin
      fail($sformatf(
           "occupancy %0d %0d %0d %0d does not fit the footprint",
           occupancy[0],
           occupancy[1],
           occupancy[2],
           occupancy[3]
           ));
    end
    if (by_partition && check_counters && misses - evictions != lines_held) begin
      fail($sformatf(
           "round %0d: %0d misses less %0d evictions is not the %0d lines held",
           round,
           misses,
           evictions,
           lines_held
           ));
    end
    $display("capacity round %0d: %0d valid lines, %0d sub-blocks, %0d misses, %0d evictions",
             round, lines_held, occupancy[1] + occupancy[2], misses, evictions);
  end
  if (evictions == 0) begin
    fail("the footprint never filled the slice");
  end

  // count by hits
  set_quota(0, 3, 0);
  reg_write(0, RegCntClear, 1);
  for (int unsigned block = 0; block < TbSets * CapacityTags; block++) begin
    for (int unsigned line = 0; line < SuperLines; line++) begin
      read_part(line_at(block % TbSets, 1 + block / TbSets, line), 3,
                line + SuperLines * (block % 4));
    end
  end
  wait_idle();
  read_counter(0, RegCntReadHit, hits);
  expect_reg(0, RegCntEviction, 0, "CNT_EVICTION while counting by hits");
  if (by_partition && hits != lines_held) begin
    fail($sformatf("%0d footprint lines hit, OCCUPANCY gives %0d", hits, lines_held));
  end

  if (!check_counters) begin
    $display("effective capacity: %0.2fx (%0.1f valid lines per set over %0d sets, target 2.2x)",
             real'(hits) / real'(TbSets * SuperTags), real'(hits) / real'(TbSets), TbSets);
    if (hits * 10 < 22 * TbSets * SuperTags) begin
      fail($sformatf("effective capacity of %0d lines over %0d sets is below 2.2x", hits, TbSets));
    end
  end
  flush_and_compare();
endtask
