// HELPERS
localparam int unsigned IdleTimeout = 20000;
localparam int unsigned MaintTimeout = 20000;
localparam int unsigned RawLatencyTarget = 8;
localparam int unsigned CompressedLatencyTarget = 11;
localparam int unsigned LineReadTargetPct = 90;
localparam int unsigned StreamingTargetPct = 85;
localparam strb_t AllStrobes = '1;

function automatic addr_t line_at(int unsigned set, int unsigned tag, int unsigned line = 0,
                                  int unsigned slice = 0);
  return line_address(slice, set, tag, line);
endfunction

task automatic clocks(input int unsigned count);
  repeat (count) @(posedge clk);
endtask

task automatic summary();
  $display("ownership invariant checked on %0d set writes", ownership_checks);
  $display("TEST %s %s: %0d errors, %0d cycles, %0d reads, %0d writes",
           errors == 0 ? "PASSED" : "FAILED", test_name, errors, cycle, up_reads_done,
           up_writes_done);
  $finish;
endtask

// Reset with the edges placed away from the clock, as an asynchronous source would.
task automatic apply_reset(input int unsigned hold_cycles = 4);
  #(ClockPeriod / 3);
  rst_n = 1'b0;
  u_master.flush();
  reset_model();
  resets++;
  clocks(hold_cycles);
  #(ClockPeriod / 3);
  rst_n = 1'b1;
endtask

task automatic wait_init();
  int unsigned waited;
  waited = 0;
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    while (active[slice] && s_arready[slice] !== 1'b1 && waited < IdleTimeout) begin
      @(posedge clk);
      waited++;
      last_progress = cycle;
    end
  end
  if (waited >= IdleTimeout) begin
    fail("initialization did not end");
  end
endtask

task automatic wait_idle(input int unsigned extra = 20);
  int unsigned waited;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
  end while (!(u_master.idle() && reads_open == 0 && writes_open == 0) && waited < IdleTimeout);
  if (waited >= IdleTimeout) begin
    report_open();
    fail($sformatf("traffic did not drain: %0d reads and %0d writes open", reads_open, writes_open
         ));
    summary();
  end
  clocks(extra);
endtask

task automatic write_line(input addr_t address, input line_t data, input int unsigned id = 1,
                          input int unsigned user = 0);
  u_master.write(id, address, data, AllStrobes, 1, BurstIncr, SizeBeat, user);
endtask

task automatic write_bytes(input addr_t address, input line_t data, input strb_t strb,
                           input int unsigned id = 2);
  u_master.write(id, address, data, strb, 1, BurstIncr);
endtask

task automatic read_line(input addr_t address, input int unsigned id = 3);
  u_master.read(id, address, 1, BurstIncr);
endtask

// A write of a few random bytes that leaves the rest of the line alone.
task automatic poke_bytes(input addr_t address, input int unsigned id = 2);
  line_t data;
  strb_t strb;
  for (int unsigned word = 0; word < LineWords; word++) begin
    data[word*32+:32] = $urandom;
  end
  strb = '0;
  strb[$urandom_range(LineBytes-1)] = 1'b1;
  strb[$urandom_range(LineBytes-1)] = 1'b1;
  write_bytes(address, data, strb, id);
endtask

task automatic reg_write(input int unsigned slice, input logic [11:0] offset,
                         input logic [31:0] data);
  u_apb.write(slice, offset, data);
endtask

task automatic reg_read(input int unsigned slice, input logic [11:0] offset,
                        output logic [31:0] data);
  u_apb.read(slice, offset, data);
endtask

// Programs PF_CTRL of every slice.
task automatic prefetch_setup(input bit enable, input int unsigned max_degree = 2,
                              input int unsigned part_mask = 'hF, input int unsigned low = 8,
                              input int unsigned high = 32);
  logic [31:0] value;
  value = (32'(enable) << PfEnableShift) | (32'(max_degree) << PfMaxDegreeShift) |
      (32'(part_mask) << PfPartMaskShift) | (32'(low) << PfLowShift) |
      (32'(high) << PfHighShift);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    reg_write(slice, RegPfCtrl, value);
  end
endtask

task automatic expect_reg(input int unsigned slice, input logic [11:0] offset,
                          input logic [31:0] expected, input string what);
  logic [31:0] value;
  reg_read(slice, offset, value);
  if (value !== expected) begin
    fail($sformatf("slice %0d %s reads %0d, expected %0d", slice, what, value, expected));
  end
endtask

task automatic wait_maint_done(input int unsigned slice);
  logic [31:0] status;
  int unsigned polls;
  polls = 0;
  do begin
    reg_read(slice, RegMaintStatus, status);
    polls++;
  end while (status[1] !== 1'b1 && polls < MaintTimeout / 4);
  if (status[1] !== 1'b1) begin
    fail($sformatf("slice %0d maintenance did not complete", slice));
    summary();
  end
  reg_write(slice, RegMaintStatus, 32'h2);
endtask

task automatic maint_start(input int unsigned slice, input maint_op_e op, input maint_scope_e scope,
                           input addr_t first = '0, input addr_t last = '0,
                           input int unsigned part = 0);
  reg_write(slice, RegMaintStartLo, first[31:0]);
  reg_write(slice, RegMaintStartHi, 32'(first[39:32]));
  reg_write(slice, RegMaintEndLo, last[31:0]);
  reg_write(slice, RegMaintEndHi, 32'(last[39:32]));
  reg_write(slice, RegMaintCmd,
            MaintGo | (32'(part) << MaintPartShift) | (32'(scope) << MaintScopeShift) | 32'(op));
endtask

task automatic clean_line(input addr_t address);
  maint_start(slice_of(address), MaintClean, ScopeAddress, address, address);
  wait_maint_done(slice_of(address));
endtask

// Whole-slice clean of every active slice, then every touched line must be in memory.
task automatic flush_and_compare();
  int unsigned compared;
  wait_idle();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    if (active[slice]) begin
      maint_start(slice, MaintClean, ScopeAll);
    end
  end
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    if (active[slice]) begin
      wait_maint_done(slice);
    end
  end
  compared = compare_memory();
  $display("memory compared on %0d lines", compared);
endtask

task automatic finish_test();
  wait_idle();
  wait_prefetch_quiet();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    if (active[slice]) begin
      check_activity(slice);
    end
  end
  summary();
endtask

task automatic set_memory(input int unsigned latency, input bit fixed_stalls = 0,
                          input int unsigned b_delay = 4);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_latency[slice] = latency;
    mem_fixed_stalls[slice] = fixed_stalls;
    mem_b_delay[slice] = b_delay;
  end
endtask

task automatic set_stalls(input int unsigned ar, input int unsigned aw, input int unsigned w,
                          input int unsigned r_gap, input int unsigned jitter = 0);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_ar_stall_pct[slice] = ar;
    mem_aw_stall_pct[slice] = aw;
    mem_w_stall_pct[slice] = w;
    mem_r_gap_pct[slice] = r_gap;
    mem_jitter[slice] = jitter;
    mem_in_order[slice] = jitter == 0;
  end
endtask

task automatic expect_latency(input string what, input int unsigned target);
  if (last_read_latency > target) begin
    fail($sformatf(
         "%s: first R beat %0d cycles after AR, target %0d", what, last_read_latency, target));
  end else begin
    $display("%s: first R beat %0d cycles after AR (target %0d)", what, last_read_latency, target);
  end
endtask

// Flips one stored bit of a line's sub-block k (k-th lowest region of its placement).
task automatic flip_stored_bit(input addr_t address, input int unsigned sub_block,
                               input int unsigned bit_index, input int probe = -1);
  placement_t placement;
  key_t key;
  int unsigned slice;
  int unsigned seen;
  int unsigned region;
  int unsigned waited;
  key   = key_of(address);
  slice = slice_of(address);
  if (!placements[slice].exists(key)) begin
    fail($sformatf("line %h has no placement to flip a bit in", key));
    return;
  end
  placement = placements[slice][key];
  seen = 0;
  region = Regions;
  for (int unsigned candidate = 0; candidate < Regions; candidate++) begin
    if (placement.mask[candidate]) begin
      if (seen == sub_block) begin
        region = candidate;
      end
      seen++;
    end
  end
  if (region == Regions) begin
    fail($sformatf("line %h has no sub-block %0d", key, sub_block));
    return;
  end
  flip_slice   = slice;
  flip_address = placement.set * RegionSlots + int'(placement.slots[region]);
  flip_regions = '0;
  for (int unsigned candidate = 0; candidate < Regions; candidate++) begin
    if (placement.mask[candidate] && placement.slots[candidate] == placement.slots[region]) begin
      flip_regions[candidate] = 1'b1;
    end
  end
  flip_bit = bit_index;
  flip_probe = probe;
  flip_done = 1'b0;
  flip_valid = 1'b1;
  waited = 0;
  while (!flip_done && waited < 4) begin
    @(posedge clk);
    waited++;
  end
  if (!flip_done) begin
    flip_valid = 1'b0;
    fail($sformatf("no data RAM of slice %0d identified for regions %b", slice, flip_regions));
  end
endtask

function automatic strb_t random_strobes();
  strb_t strb;
  strb = {$urandom, $urandom};
  return strb;
endfunction

function automatic line_t random_data();
  line_t data;
  for (int unsigned word = 0; word < LineWords; word++) begin
    data[word*32+:32] = $urandom;
  end
  return data;
endfunction

// Installs lines of the given size through full writes and waits for them.
task automatic install_lines(input int unsigned set, input int unsigned first_tag,
                             input int unsigned count, input int unsigned size,
                             input int unsigned slice = 0);
  for (int unsigned index = 0; index < count; index++) begin
    write_line(line_at(set, first_tag + index / SuperLines, index % SuperLines, slice), make_line(
               size), 1 + index % 8);
  end
  wait_idle();
endtask

// DIRECTED TESTS
task automatic test_read_hit(input int unsigned size, input int unsigned target);
  addr_t address;
  address = line_at(1, 5);
  write_line(address, make_line(size));
  wait_idle();
  read_line(address);
  wait_idle();
  expect_latency($sformatf("read hit of size %0d", size), target);
  expect_reg(0, RegCntReadHit, 1, "CNT_READ_HIT");
  flush_and_compare();
endtask

task automatic test_read_miss_fill();
  for (int unsigned tag = 1; tag <= 8; tag++) begin
    read_line(line_at(2, tag, tag % 4), tag);
  end
  wait_idle();
  for (int unsigned tag = 1; tag <= 8; tag++) begin
    read_line(line_at(2, tag, tag % 4), tag);
  end
  wait_idle();
  expect_reg(0, RegCntReadMiss, 8, "CNT_READ_MISS");
  expect_reg(0, RegCntFill, 8, "CNT_FILL");
  flush_and_compare();
endtask

task automatic test_full_write(input bit hit);
  addr_t address;
  for (int unsigned size = 0; size <= RawSize; size++) begin
    address = line_at(3, 10 + size);
    if (hit) begin
      read_line(address);
      wait_idle();
    end
    write_line(address, make_line(size));
    read_line(address);
    wait_idle();
  end
  flush_and_compare();
endtask

task automatic test_partial_write(input bit hit);
  addr_t address;
  for (int unsigned index = 0; index < 6; index++) begin
    address = line_at(4, 20 + index);
    if (hit) begin
      write_line(address, make_line(index % 5));
      wait_idle();
    end
    write_bytes(address, random_data(), random_strobes());
    read_line(address);
    wait_idle();
  end
  flush_and_compare();
endtask

task automatic test_secondary_miss_merge();
  addr_t address;
  set_memory(100);
  address = line_at(5, 7);
  read_line(address, 1);
  read_line(address, 2);
  poke_bytes(address, 3);
  read_line(address, 4);
  poke_bytes(address, 5);
  u_master.read(6, address | 40'h20, 0, BurstIncr);
  wait_idle();
  read_line(address, 7);
  wait_idle();
  flush_and_compare();
endtask

// Dirty raw lines in new super-blocks of one set, so that the oldest super-blocks are evicted.
task automatic evict_by_filling(input int unsigned set, input int unsigned first_tag,
                                input int unsigned super_blocks);
  for (int unsigned block = 0; block < super_blocks; block++) begin
    for (int unsigned line = 0; line < SuperLines; line++) begin
      write_line(line_at(set, first_tag + block, line), make_line(RawSize), 1 + line);
    end
  end
endtask

task automatic test_read_queued_writeback();
  addr_t address;
  address = line_at(6, 1);
  write_line(address, make_line(2));
  wait_idle();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_aw_stall_pct[slice] = 100;
  end
  evict_by_filling(6, 2, 17);
  clocks(400);
  read_line(address, 9);
  clocks(400);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_aw_stall_pct[slice] = 0;
  end
  wait_idle();
  flush_and_compare();
endtask

task automatic test_size_change(input int unsigned from_size, input int unsigned to_size);
  addr_t address;
  address = line_at(7, 3, 1);
  install_lines(7, 1, 8, 2);
  write_line(address, make_line(from_size));
  wait_idle();
  write_line(address, make_line(to_size));
  read_line(address);
  wait_idle();
  flush_and_compare();
endtask

// A write that keeps a line's size rewrites its slots in place, even when lower slots of the
// same regions have been freed in the meantime.
task automatic expect_same_placement(input addr_t address, input placement_t old_place,
                                     input string what);
  placement_t after;
  after = placements[0][key_of(address)];
  if (after.mask != old_place.mask || after.set != old_place.set || after.size != old_place.size) begin
    fail($sformatf("%s: line moved from regions %b to %b", what, old_place.mask, after.mask));
  end
  for (int unsigned region = 0; region < Regions; region++) begin
    if (old_place.mask[region] && after.slots[region] != old_place.slots[region]) begin
      fail($sformatf(
           "%s: region %0d slot %0d became %0d",
           what,
           region,
           old_place.slots[region],
           after.slots[region]
           ));
    end
  end
endtask

task automatic test_rewrite_in_place();
  addr_t address;
  placement_t old_place;
  int unsigned writes_before;
  address = line_at(7, 3, 1);
  install_lines(7, 1, 4, 2);
  write_line(address, make_line(2));
  wait_idle();
  for (int unsigned line = 0; line < 2; line++) begin
    maint_start(0, MaintCleanInvalidate, ScopeAddress, line_at(7, 1, line), line_at(7, 1, line));
    wait_maint_done(0);
  end
  old_place = placements[0][key_of(address)];

  // full write of the same size
  writes_before = installs_checked[0];
  write_line(address, make_line(2), 2);
  wait_idle();
  expect_same_placement(address, old_place, "full write of the same size");

  // partial write that leaves the line as it was
  write_bytes(address, current_line(key_of(address)), random_strobes(), 3);
  wait_idle();
  expect_same_placement(address, old_place, "partial write of the same size");
  read_line(address);
  wait_idle();
  if (installs_checked[0] == writes_before) begin
    fail("no install was checked for the rewrites");
  end
  flush_and_compare();
endtask

// Partial writes that change the size in both directions.
task automatic test_size_change_partial();
  addr_t address;
  line_t data;
  address = line_at(7, 9, 2);
  write_line(address, make_line(1));
  wait_idle();
  data = make_line(RawSize);
  write_bytes(address, data, 64'hFFFF_FFFF_0000_0000);
  read_line(address);
  wait_idle();
  write_bytes(address, '0, 64'hFFFF_FFFF_FFFF_0000);
  read_line(address);
  wait_idle();
  flush_and_compare();
endtask

// The set is filled to the last sub-block with lines of three, then a line of one grows to four.
task automatic test_grow_one_to_four_full_set();
  addr_t address;
  address = line_at(8, 1, 0);
  write_line(address, make_line(1));
  wait_idle();
  for (int unsigned index = 1; index < 22; index++) begin
    write_line(line_at(8, 1 + index / SuperLines, index % SuperLines), make_line(3), 1 + index % 8);
  end
  wait_idle();
  for (int unsigned index = 1; index < 4; index++) begin
    write_line(line_at(8, 1 + index / SuperLines, index % SuperLines), make_line(2), 1 + index % 8);
  end
  wait_idle();
  write_line(address, make_line(RawSize));
  read_line(address);
  wait_idle();
  for (int unsigned index = 0; index < 22; index++) begin
    read_line(line_at(8, 1 + index / SuperLines, index % SuperLines), 1 + index % 8);
  end
  wait_idle();
  flush_and_compare();
endtask

// Dirty super-blocks are evicted while write-backs cannot leave, so the buffer sits at its
// high watermark when a super-block with four dirty lines becomes the victim.
task automatic test_victims_at_high_watermark();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_aw_stall_pct[slice] = 100;
  end
  evict_by_filling(9, 1, 16);
  // With every AW stalled the set and the full buffer cannot take all of these lines,
  // so the writes complete only once the stall is lifted below.
  clocks(1500);
  evict_by_filling(9, 17, 3);
  clocks(1500);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_aw_stall_pct[slice] = 0;
  end
  wait_idle();
  for (int unsigned line = 0; line < SuperLines; line++) begin
    read_line(line_at(9, 1, line), 1 + line);
    read_line(line_at(9, 2, line), 1 + line);
  end
  wait_idle();
  flush_and_compare();
endtask

task automatic test_ecc_single_compressed();
  addr_t address;
  address = line_at(10, 3);
  write_line(address, make_line(2));
  wait_idle();
  flip_stored_bit(address, 1, 17);
  read_line(address);
  wait_idle();
  expect_reg(0, RegCntEccCorr, 1, "CNT_ECC_CORR");
  flush_and_compare();
endtask

task automatic test_ecc_double_slverr();
  addr_t clean_address;
  addr_t dirty_address;
  clean_address = line_at(11, 4);
  dirty_address = line_at(11, 5);
  read_line(clean_address);
  write_line(dirty_address, make_line(3));
  wait_idle();

  // clean line: SLVERR, then refetched
  flip_stored_bit(clean_address, 0, 5);
  flip_stored_bit(clean_address, 0, 9, flip_actor);
  set_mode(key_of(clean_address), ModeSlvErr);
  read_line(clean_address);
  wait_idle();
  set_mode(key_of(clean_address), ModeOkay);
  read_line(clean_address);
  wait_idle();

  // dirty line: SLVERR until a full write replaces it
  flip_stored_bit(dirty_address, 0, 3);
  flip_stored_bit(dirty_address, 0, 4, flip_actor);
  set_mode(key_of(dirty_address), ModeSlvErr);
  read_line(dirty_address);
  wait_idle();
  read_line(dirty_address);
  wait_idle();
  write_line(dirty_address, make_line(2));
  wait_idle();
  set_mode(key_of(dirty_address), ModeOkay);
  read_line(dirty_address);
  wait_idle();
  expect_reg(0, RegCntEccUncorr, 3, "CNT_ECC_UNCORR");
  flush_and_compare();
endtask

task automatic test_fill_error_merged_writes();
  addr_t address;
  set_memory(80);
  address = line_at(12, 6);
  mem_read_errors[key_of(address)] = 1;
  set_mode(key_of(address), ModeEither);
  read_line(address, 1);
  poke_bytes(address, 2);
  read_line(address, 3);
  poke_bytes(address, 4);
  wait_idle();
  set_mode(key_of(address), ModeOkay);
  read_line(address, 5);
  wait_idle();
  expect_reg(0, RegCntDownReadError, 1, "CNT_DOWN_READ_ERROR");
  flush_and_compare();
endtask

// Random traffic over a few lines of the active slices.
task automatic random_traffic(input int unsigned count, input int unsigned sets,
                              input int unsigned tags, input bit illegal = 0);
  for (int unsigned index = 0; index < count; index++) begin
    int unsigned slice;
    addr_t address;
    int unsigned id;
    int unsigned choice;
    do begin
      slice = $urandom_range(Slices - 1);
    end while (!active[slice]);
    address = line_at(
        $urandom_range(
            sets - 1
        ),
        1 + $urandom_range(
            tags - 1
        ),
        $urandom_range(
            SuperLines - 1
        ),
        slice
    );
    id = $urandom_range(15);
    choice = $urandom_range(99);
    if (choice < 40) begin
      case ($urandom_range(
          3
      ))
        0: u_master.read(id, address, 1, BurstIncr);
        1: u_master.read(id, address | 40'h20, 1, BurstWrap);
        2: u_master.read(id, address | addr_t'($urandom_range(63)), 0, BurstIncr);
        default: u_master.read(id, address | 40'h20, 0, BurstFixed);
      endcase
    end else if (choice < 65) begin
      write_line(address, make_line($urandom_range(RawSize)), id);
    end else if (choice < 95 || !illegal) begin
      case ($urandom_range(
          2
      ))
        0: write_bytes(address, random_data(), random_strobes(), id);
        1: u_master.write(id, address | 40'h20, random_data(), random_strobes(), 0, BurstFixed);
        default:
        u_master.write(id, address | 40'h20, random_data(), random_strobes(), 1, BurstWrap);
      endcase
    end else begin
      case ($urandom_range(
          2
      ))
        0: u_master.read(id, address | 40'h20, 1, BurstIncr);
        1: u_master.write(id, address, random_data(), AllStrobes, 3, BurstIncr);
        default: u_master.read(id, address, 0, BurstIncr, 3'd4);
      endcase
    end
    if ($urandom_range(3) == 0) begin
      clocks($urandom_range(4));
    end
  end
endtask

task automatic test_flush_under_traffic();
  random_traffic(150, 4, 6);
  clocks(50);
  maint_start(0, MaintCleanInvalidate, ScopeAll);
  random_traffic(150, 4, 6);
  wait_maint_done(0);
  wait_idle();
  flush_and_compare();
endtask

task automatic test_clean_by_address_under_traffic();
  addr_t address;
  address = line_at(13, 2);
  write_line(address, make_line(3));
  wait_idle();
  random_traffic(100, 2, 4);
  clean_line(address);
  if (memory_line(key_of(address)) != current_line(key_of(address))) begin
    fail("clean by address left memory without the acknowledged write");
  end
  wait_idle();
  flush_and_compare();
endtask

task automatic test_illegal_requests();
  addr_t address;
  address = line_at(1, 2);
  u_master.read(1, address, 0, BurstIncr, 3'd4);
  u_master.read(1, address, 2, BurstIncr);
  u_master.read(1, address | 40'h20, 1, BurstIncr);
  u_master.read(1, address | 40'h4, 1, BurstWrap);
  u_master.read(1, address, 1, BurstFixed);
  u_master.read(1, address, 0, 2'b11);
  read_line(address, 1);
  u_master.write(2, address, random_data(), AllStrobes, 3, BurstIncr);
  u_master.write(2, address | 40'h20, random_data(), AllStrobes, 1, BurstIncr);
  u_master.write(2, address, random_data(), AllStrobes, 0, BurstWrap);
  write_line(address, make_line(2), 2);
  read_line(address, 1);
  wait_idle();
  expect_reg(0, RegCntIllegal, 9, "CNT_ILLEGAL");
  flush_and_compare();
endtask

// DESIGN REVIEW CASES
task automatic test_dr1_partial_hit_then_read();
  for (int unsigned index = 0; index < 8; index++) begin
    addr_t address;
    address = line_at(2, 30 + index);
    write_line(address, make_line(index % 5));
    wait_idle();
    poke_bytes(address, 1);
    read_line(address, 2);
    read_line(address, 3);
    wait_idle();
  end
  flush_and_compare();
endtask

task automatic test_dr2_read_before_fill_close();
  set_memory(40);
  for (int unsigned offset = 30; offset < 50; offset += 2) begin
    addr_t address;
    address = line_at(3, offset);
    read_line(address, 1);
    clocks(offset);
    poke_bytes(address, 2);
    for (int unsigned index = 0; index < 6; index++) begin
      read_line(address, 3 + index);
      clocks(1);
    end
    wait_idle();
  end
  flush_and_compare();
endtask

task automatic test_dr3_partial_miss_queued_writeback();
  addr_t address;
  address = line_at(4, 1);
  write_line(address, make_line(3));
  wait_idle();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_aw_stall_pct[slice] = 100;
  end
  evict_by_filling(4, 2, 17);
  clocks(300);
  poke_bytes(address, 9);
  read_line(address, 10);
  clocks(300);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_aw_stall_pct[slice] = 0;
  end
  wait_idle();
  read_line(address, 10);
  wait_idle();
  flush_and_compare();
endtask

task automatic test_dr4_evict_rewrite_evict();
  addr_t address;
  address = line_at(5, 1);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_aw_stall_pct[slice] = 100;
  end
  write_line(address, make_line(2));
  evict_by_filling(5, 2, 17);
  clocks(200);
  write_line(address, make_line(3), 9);
  clocks(50);
  evict_by_filling(5, 20, 17);
  clocks(200);
  read_line(address, 10);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_aw_stall_pct[slice] = 0;
  end
  wait_idle();
  read_line(address, 10);
  wait_idle();
  flush_and_compare();
endtask

// The AW and the AR leave the master in the same cycle and the W beats trail behind.
task automatic test_dr5_aw_ar_same_cycle_late_w();
  wvalid_gap_pct = 90;
  for (int unsigned index = 0; index < 8; index++) begin
    addr_t address;
    address = line_at(6, 40 + index);
    if (index % 2 == 1) begin
      read_line(address, 1);
      wait_idle();
    end
    @(posedge clk);
    write_line(address, make_line(index % 5), 2);
    read_line(address, 3);
    wait_idle();
  end
  wvalid_gap_pct = 0;
  flush_and_compare();
endtask

task automatic test_dr5_credits_exhausted_random();
  set_memory(150);
  for (int unsigned index = 0; index < 48; index++) begin
    read_line(line_at(index % 16, 50 + index / 16), index % 16);
  end
  random_traffic(200, 16, 4);
  wait_idle();
  flush_and_compare();
endtask

task automatic test_dr6_fill_error_partial_entry();
  addr_t address;
  address = line_at(7, 60);
  set_memory(60);
  mem_read_errors[key_of(address)] = 1;
  set_mode(key_of(address), ModeEither);
  read_line(address, 1);
  poke_bytes(address, 2);
  clocks(70);

  // keep the downstream read queue busy while the line is read again
  for (int unsigned index = 0; index < 60; index++) begin
    read_line(line_at(index % 16, 70 + index / 16), 3 + index % 8);
    if (index == 4) begin
      read_line(address, 12);
    end
  end
  wait_idle();
  set_mode(key_of(address), ModeOkay);
  read_line(address, 13);
  wait_idle();
  flush_and_compare();
endtask

task automatic test_dr7_clean_after_partial_miss();
  addr_t address;
  address = line_at(8, 5);
  set_memory(100);
  poke_bytes(address, 1);
  // every write acknowledged, none still queued in the master
  while (!u_master.idle() || writes_open != 0) begin
    @(posedge clk);
  end
  clean_line(address);
  if (memory_line(key_of(address)) != current_line(key_of(address))) begin
    fail("clean completed before the acknowledged partial write reached memory");
  end
  flush_and_compare();
endtask

task automatic test_dr7_flush_under_writes();
  set_memory(100);
  for (int unsigned index = 0; index < 24; index++) begin
    poke_bytes(line_at(index % 16, 3 + index / 16), 1 + index % 8);
  end
  // every write acknowledged, none still queued in the master
  while (!u_master.idle() || writes_open != 0) begin
    @(posedge clk);
  end
  maint_start(0, MaintClean, ScopeAll);
  wait_maint_done(0);
  for (int unsigned index = 0; index < 24; index++) begin
    key_t key;
    key = key_of(line_at(index % 16, 3 + index / 16));
    if (memory_line(key) != current_line(key)) begin
      fail($sformatf("flush completed before line %h reached memory", key));
    end
  end
  wait_idle();
  flush_and_compare();
endtask

task automatic test_dr8_scrub_vs_same_size_write();
  addr_t address;
  address = line_at(9, 2);
  write_line(address, make_line(2));
  wait_idle();
  reg_write(0, RegScrubInterval, 1);
  reg_write(0, RegCtrl, 1);
  for (int unsigned index = 0; index < 20; index++) begin
    flip_stored_bit(address, index % 2, 11 + index);
    write_line(address, make_line(2));
    clocks(index % 5);
    read_line(address);
    wait_idle(2);
  end
  reg_write(0, RegCtrl, 0);
  flush_and_compare();
endtask

task automatic test_dr8_ecc_invalidate_vs_write();
  for (int unsigned index = 0; index < 6; index++) begin
    addr_t address;
    address = line_at(10, 10 + index);
    read_line(address);
    wait_idle();
    if (placements[0].exists(key_of(address)) && placements[0][key_of(address)].size != 0) begin
      flip_stored_bit(address, 0, 1);
      flip_stored_bit(address, 0, 2, flip_actor);
      set_mode(key_of(address), ModeEither);
      read_line(address, 1);
      clocks(index);
      write_line(address, make_line(index % 5), 2);
      wait_idle();
      set_mode(key_of(address), ModeOkay);
      read_line(address, 3);
      wait_idle();
    end
  end
  flush_and_compare();
endtask

task automatic test_dr9_idle_hit_latency();
  addr_t raw_address;
  addr_t zero_address;
  addr_t compressed_address;
  raw_address = line_at(11, 1);
  zero_address = line_at(11, 2);
  compressed_address = line_at(11, 3);
  write_line(raw_address, make_line(RawSize));
  write_line(zero_address, '0);
  write_line(compressed_address, make_line(3));
  wait_idle();
  read_line(raw_address);
  wait_idle();
  expect_latency("raw line", RawLatencyTarget);
  read_line(zero_address);
  wait_idle();
  expect_latency("zero line", RawLatencyTarget);
  read_line(compressed_address);
  wait_idle();
  expect_latency("compressed line, lower half first", CompressedLatencyTarget);
  u_master.read(4, compressed_address | 40'h20, 1, BurstWrap);
  wait_idle();
  expect_latency("compressed line, upper half first", CompressedLatencyTarget);
  u_master.read(4, compressed_address | 40'h20, 0, BurstIncr);
  wait_idle();
  expect_latency("compressed line, one upper beat", CompressedLatencyTarget);
  finish_test();
endtask

// Back-to-back passes on one set, so that every pass takes its set state by forwarding.
task automatic test_dr10_same_set_back_to_back();
  for (int unsigned round = 0; round < 4; round++) begin
    for (int unsigned index = 0; index < 24; index++) begin
      addr_t address;
      address = line_at(12, 1 + index % 20, index % SuperLines);
      case (index % 3)
        0: write_line(address, make_line((index + round) % 5), 1 + index % 4);
        1: read_line(address, 5 + index % 4);
        default: poke_bytes(address, 9 + index % 4);
      endcase
    end
  end
  wait_idle();
  flush_and_compare();
endtask

task automatic test_dr11_streaming_miss_utilization();
  int unsigned start_beats;
  int unsigned start_cycle;
  int unsigned beats;
  int unsigned cycles;
  set_memory(60, 1, 20);
  // A long window keeps the figure from depending on a short run of the random stream.
  for (int unsigned index = 0; index < 3000; index++) begin
    read_line(line_at(index % 16, 100 + index / 64, (index / 16) % SuperLines), index % 16);
  end
  clocks(300);
  start_beats = mem_r_beats[0];
  start_cycle = cycle;
  clocks(400);
  beats  = mem_r_beats[0] - start_beats;
  cycles = cycle - start_cycle;
  $display("streaming misses: %0d downstream R beats in %0d cycles, %0d%% (target %0d%%)", beats,
           cycles, beats * 100 / cycles, StreamingTargetPct);
  if (beats * 100 < StreamingTargetPct * cycles) begin
    fail($sformatf("streaming misses reach %0d%% of downstream R beats", beats * 100 / cycles));
  end
  finish_test();
endtask

task automatic measure_hit_stream(input int unsigned len, input string what,
                                  input int unsigned target_pct);
  int unsigned start_beats;
  int unsigned start_cycle;
  int unsigned beats;
  int unsigned cycles;
  // A long window keeps the figure from depending on a short run of the random stream.
  for (int unsigned index = 0; index < 3000; index++) begin
    int unsigned line;
    line = $urandom_range(63);
    u_master.read($urandom_range(15), line_at(line % 16, 200 + line / 16
                  ) | (len == 0 ? addr_t'($urandom_range(1) * 32) : '0), len, BurstIncr);
  end
  clocks(200);
  start_beats = up_r_beats[0];
  start_cycle = cycle;
  clocks(4000);
  beats  = up_r_beats[0] - start_beats;
  cycles = cycle - start_cycle;
  $display("%s: %0d upstream R beats in %0d cycles, %0d%%", what, beats, cycles,
           beats * 100 / cycles);
  if (target_pct != 0 && beats * 100 < target_pct * cycles) begin
    fail($sformatf(
         "%s reach %0d%% of upstream R beats, target %0d%%", what, beats * 100 / cycles, target_pct
         ));
  end
  wait_idle();
endtask

task automatic test_dr12_line_read_utilization();
  for (int unsigned line = 0; line < 64; line++) begin
    write_line(line_at(line % 16, 200 + line / 16), make_line(1 + line % 4), 1 + line % 8);
  end
  wait_idle();
  measure_hit_stream(1, "two-beat hit reads", LineReadTargetPct);
  measure_hit_stream(0, "one-beat hit reads", 0);
  finish_test();
endtask

task automatic test_sr1_fast_path_vs_late_write();
  set_memory(40);
  for (int unsigned offset = 34; offset < 48; offset++) begin
    addr_t address;
    address = line_at(13, offset);
    read_line(address, 1);
    clocks(offset);
    poke_bytes(address, 2);
    read_line(address, 3);
    wait_idle();
  end
  flush_and_compare();
endtask

// Region 3 is off, so the raw rewrite of a dirty compressed line is written back instead of
// installed while the line's own eviction still waits for its victim data.
task automatic test_sr2_victim_data_vs_newer_writeback();
  logic [31:0] status;
  int unsigned polls;
  reg_write(0, RegPowerCtrl, 32'h8);
  polls = 0;
  do begin
    reg_read(0, RegPowerStatus, status);
    polls++;
  end while (status[3] !== 1'b1 && polls < 2000);
  if (status[3] !== 1'b1) begin
    fail("region 3 did not power down");
  end
  for (int unsigned round = 0; round < 4; round++) begin
    addr_t address;
    address = line_at(14, 1 + round);
    write_line(address, make_line(2));
    wait_idle();
    for (int unsigned block = 0; block < 17; block++) begin
      for (int unsigned line = 0; line < SuperLines; line++) begin
        write_line(line_at(14, 10 + round * 20 + block, line), make_line(3), 1 + line);
      end
      if (block == 15) begin
        write_line(address, make_line(RawSize), 7);
      end
    end
    wait_idle();
    read_line(address, 8);
    wait_idle();
  end
  reg_write(0, RegPowerCtrl, 32'h0);
  flush_and_compare();
endtask

task automatic test_sr3_partial_write_double_error();
  addr_t dirty_address;
  addr_t clean_address;
  dirty_address = line_at(15, 2);
  clean_address = line_at(15, 3);
  write_line(dirty_address, make_line(2));
  read_line(clean_address);
  wait_idle();

  flip_stored_bit(dirty_address, 0, 7);
  flip_stored_bit(dirty_address, 0, 8, flip_actor);
  poke_bytes(dirty_address, 1);
  wait_idle();
  set_mode(key_of(dirty_address), ModeSlvErr);
  read_line(dirty_address, 2);
  wait_idle();
  write_line(dirty_address, make_line(1), 3);
  wait_idle();
  set_mode(key_of(dirty_address), ModeOkay);
  read_line(dirty_address, 2);
  wait_idle();

  if (placements[0].exists(
          key_of(clean_address)
      ) && placements[0][key_of(
          clean_address
      )].size != 0) begin
    flip_stored_bit(clean_address, 0, 7);
    flip_stored_bit(clean_address, 0, 8, flip_actor);
  end
  poke_bytes(clean_address, 4);
  read_line(clean_address, 5);
  wait_idle();
  flush_and_compare();
endtask

task automatic test_sr4_flush_waits_for_queued_writeback();
  addr_t address;
  address = line_at(1, 1);
  write_line(address, make_line(3));
  wait_idle();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_aw_stall_pct[slice] = 100;
  end
  evict_by_filling(1, 2, 17);
  clocks(300);
  maint_start(0, MaintClean, ScopeAll);
  clocks(300);
  begin
    logic [31:0] status;
    reg_read(0, RegMaintStatus, status);
    if (status[1] === 1'b1) begin
      fail("flush reported done while write-backs could not leave");
    end
  end
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_aw_stall_pct[slice] = 0;
  end
  wait_maint_done(0);
  if (memory_line(key_of(address)) != current_line(key_of(address))) begin
    fail("flush completed while an evicted line was not yet in memory");
  end
  wait_idle();
  flush_and_compare();
endtask

task automatic test_sr5_power_ack_sync();
  logic [31:0] status;
  int unsigned polls;
  random_traffic(60, 4, 6);
  for (int unsigned pattern = 1; pattern < 8; pattern++) begin
    reg_write(0, RegPowerCtrl, 32'(pattern) << 1);
    random_traffic(40, 4, 6);
    polls = 0;
    do begin
      reg_read(0, RegPowerStatus, status);
      polls++;
    end while (status[4] !== 1'b0 && polls < 4000);
    if (status[3:1] !== 3'(pattern) || status[0] !== 1'b0) begin
      fail($sformatf("POWER_STATUS.OFF is %b after requesting %b", status[3:0], pattern << 1));
    end
    if (pd_req[0] !== region_mask_t'(pattern << 1) || pd_ack[0] !== region_mask_t'(pattern << 1)) begin
      fail($sformatf(
           "power handshake req %b ack %b after requesting %b", pd_req[0], pd_ack[0], pattern << 1
           ));
    end
    wait_idle();
  end
  reg_write(0, RegPowerCtrl, 0);
  random_traffic(60, 4, 6);
  flush_and_compare();
endtask

// RANDOM AND RESET
task automatic test_random();
  active = '1;
  rready_pct = 70;
  bready_pct = 70;
  request_gap_pct = 20;
  wvalid_gap_pct = 20;
  set_memory(30);
  set_stalls(20, 20, 20, 20, 40);
  random_traffic(1500, 2, 3, 1);
  wait_idle();
  rready_pct = 100;
  bready_pct = 100;
  flush_and_compare();
endtask

task automatic test_four_slice_interleave();
  active = '1;
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    for (int unsigned line = 0; line < SuperLines; line++) begin
      write_line(line_at(3, 7, line, slice), make_line(1 + (slice + line) % 4), 1 + slice);
    end
  end
  wait_idle();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    for (int unsigned line = 0; line < SuperLines; line++) begin
      read_line(line_at(3, 7, line, slice), 5 + line);
    end
  end
  wait_idle();
  flush_and_compare();
endtask

task automatic test_reset_mid_traffic();
  active = '1;
  set_memory(30);
  random_traffic(300, 2, 4);
  clocks(150);
  apply_reset();
  wait_init();
  random_traffic(300, 2, 4);
  wait_idle();
  flush_and_compare();
endtask

// ARVALID is held from before the reset so that the first cycle after initialization
// accepts it.
task automatic test_first_access_after_init();
  int unsigned release_cycle;
  int unsigned ready_cycle;
  addr_t address;
  address = line_at(2, 3);
  write_line(address, make_line(2));
  wait_idle();
  #(ClockPeriod / 3);
  rst_n = 1'b0;
  u_master.flush();
  reset_model();
  resets++;
  clocks(3);
  read_line(address, 1);
  #(ClockPeriod / 3);
  rst_n = 1'b1;
  @(posedge clk);
  release_cycle = cycle;
  while (!(s_arvalid[0] === 1'b1 && s_arready[0] === 1'b1) && cycle < release_cycle + 200) begin
    if (s_arready[0] === 1'b1 || s_awready[0] === 1'b1) begin
      break;
    end
    @(posedge clk);
  end
  ready_cycle = cycle;
  $display("first AR accepted at edge %0d after the reset release",
           ready_cycle - release_cycle + 1);
  if (ready_cycle - release_cycle + 1 < 2 + TbSets || ready_cycle - release_cycle + 1 > 2 + TbSets + 5)
  begin
    fail($sformatf(
         "ARREADY rose %0d edges after the reset release, expected %0d to %0d",
         ready_cycle - release_cycle + 1,
         2 + TbSets,
         2 + TbSets + 5
         ));
  end
  expect_reg(0, RegStatus, 1, "STATUS");
  wait_idle();
  flush_and_compare();
endtask

task automatic test_registers();
  logic [31:0] pf_reset;
  pf_reset = (32'd32 << PfHighShift) | (32'd8 << PfLowShift) | (32'hF << PfPartMaskShift) |
      (32'd2 << PfMaxDegreeShift);
  expect_reg(0, RegId, 32'h4346534C, "ID");
  expect_reg(0, RegVersion, 32'h103, "VERSION");
  expect_reg(0, RegWbHigh, 12, "WB_HIGH");
  expect_reg(0, RegWbLow, 4, "WB_LOW");
  expect_reg(0, RegWbAge, 4096, "WB_AGE");
  expect_reg(0, RegQuota0, 64 * TbSets, "QUOTA0");
  expect_reg(0, RegStatus, 1, "STATUS");
  expect_reg(0, RegPfCtrl, pf_reset, "PF_CTRL");
  expect_reg(0, RegPfStatus, 0, "PF_STATUS");
  for (int unsigned index = 0; index < 6; index++) begin
    expect_reg(0, RegCntPfIssued + 12'(4 * index), 0, $sformatf("prefetch counter %0d", index));
  end

  // MAX_DEGREE stores 3 as 2, and the bits between the fields read 0
  reg_write(0, RegPfCtrl, 32'hFFFF_FFFE);
  expect_reg(0, RegPfCtrl, 32'h7F7F_0F20, "PF_CTRL after ones");
  reg_write(0, RegPfCtrl, 32'd1 << PfMaxDegreeShift);
  expect_reg(0, RegPfCtrl, 32'd1 << PfMaxDegreeShift, "PF_CTRL with MAX_DEGREE 1");
  reg_write(0, RegPfCtrl, pf_reset);
  expect_reg(0, RegPfCtrl, pf_reset, "PF_CTRL restored");
  test_bypass_registers();
  finish_test();
endtask

// MODE 3 is stored as 0, MIN_SIZE 0 as 1 and above 4 as 4, and the selector rests at its
// midpoint with no traffic.
task automatic test_bypass_registers();
  expect_reg(0, RegBypassCtrl, BypassCtrlReset, "BYPASS_CTRL");
  expect_reg(0, RegBypassStatus, SelectorMid, "BYPASS_STATUS");
  expect_reg(0, RegCntBypass, 0, "CNT_BYPASS");
  expect_reg(0, RegCntLowPriority, 0, "CNT_LOW_PRIORITY");
  expect_reg(0, RegCntAtomic, 0, "CNT_ATOMIC");
  expect_reg(0, RegCntAtomicError, 0, "CNT_ATOMIC_ERROR");
  reg_write(0, RegBypassCtrl, 32'hFFFF_FFFF);
  expect_reg(0, RegBypassCtrl, 32'h40, "BYPASS_CTRL after ones");
  reg_write(0, RegBypassCtrl, 32'h23);
  expect_reg(0, RegBypassCtrl, 32'h20, "BYPASS_CTRL with MODE 3");
  reg_write(0, RegBypassCtrl, 32'h01);
  expect_reg(0, RegBypassCtrl, 32'h11, "BYPASS_CTRL with MIN_SIZE 0");
  reg_write(0, RegBypassCtrl, 32'h52);
  expect_reg(0, RegBypassCtrl, 32'h42, "BYPASS_CTRL with MIN_SIZE 5");
  expect_reg(0, RegBypassStatus, SelectorMid | 32'h1_0000, "BYPASS_STATUS in aware mode");
  reg_write(0, RegBypassCtrl, 32'h31);
  expect_reg(0, RegBypassCtrl, 32'h31, "BYPASS_CTRL with MODE 1 and MIN_SIZE 3");
  expect_reg(0, RegBypassStatus, SelectorMid, "BYPASS_STATUS in dueling mode");
  reg_write(0, RegBypassStatus, 32'hFFFF_FFFF);
  expect_reg(0, RegBypassStatus, SelectorMid, "BYPASS_STATUS after a write");
  reg_write(0, RegBypassCtrl, BypassCtrlReset);
  expect_reg(0, RegBypassCtrl, BypassCtrlReset, "BYPASS_CTRL restored");
  expect_reg(0, RegBypassStatus, SelectorMid, "BYPASS_STATUS in mode 0");
  check_bypass_status();
endtask

// DISPATCH
// Every test runs in a process of its own. Verilator inlines every task into the process
// that calls it, and one process holding all the tests became a single C++ function that
// took the compiler many minutes.
bit test_started = 1'b0;  // set once reset and initialization are done
int unsigned tests_claimed = 0;  // processes that run the selected test

// A test run at several seeds is listed as STEM_s1, STEM_s2 and so on.
function automatic string seed_stem(string name);
  int unsigned length;
  length = name.len();
  if (length > 3 && name[length-3] == "_" && name[length-2] == "s" && name[length-1] >= "0" &&
      name[length-1] <= "9") begin
    return name.substr(0, length - 4);
  end
  return name;
endfunction

`define CF_TB_TEST_PROCESS(MATCH, CALL) \
  initial begin \
    wait (test_started); \
    if (MATCH) begin \
      tests_claimed++; \
      CALL; \
      finish_test(); \
    end \
  end

// The inlined tests make the C++ of a build grow with every test it holds, so the coverage
// build (tb_cf_top_cover.f), which Verilator compiles, holds only the tests registered with
// CF_TB_COVER_TEST. Every other build holds them all.
`define CF_TB_COVER_TEST(NAME, CALL) `CF_TB_TEST_PROCESS(test_name == NAME, CALL)
`define CF_TB_COVER_TEST_SEEDS(STEM, CALL) \
  `CF_TB_TEST_PROCESS(seed_stem(test_name) == STEM && test_name != STEM, CALL)
`ifdef CF_TB_COVERAGE_BUILD
`define CF_TB_TEST(NAME, CALL)
`define CF_TB_TEST_SEEDS(STEM, CALL)
`else
`define CF_TB_TEST(NAME, CALL) `CF_TB_COVER_TEST(NAME, CALL)
`define CF_TB_TEST_SEEDS(STEM, CALL) `CF_TB_COVER_TEST_SEEDS(STEM, CALL)
`endif

// Reset falls after time 0 and before the first clock edge. From a random start a reset
// that is low from time 0 makes no edge, so the asynchronous resets would not act before
// that clock edge, where hardware held in reset from power-up is already cleared.
initial begin
  rst_n  = 1'b1;
  active = 4'b0001;
  #(ClockPeriod / 4);
  rst_n = 1'b0;
  if (!$value$plusargs("test=%s", test_name)) begin
    test_name = "";
  end
  clocks(3);
  #(ClockPeriod / 3);
  rst_n = 1'b1;
  wait_init();
  if (test_name == "test_random" || test_name == "test_reset_mid_traffic" ||
      test_name == "test_four_slice_interleave")
  begin
    active = '1;
  end
  test_started = 1'b1;

  // unknown test name
  clocks(1);
  if (tests_claimed == 0) begin
    fail($sformatf("no test named \"%s\" (select one with +test=NAME)", test_name));
    finish_test();
  end
end

`CF_TB_COVER_TEST("test_registers", test_registers())
`CF_TB_COVER_TEST("test_read_hit_raw", test_read_hit(RawSize, RawLatencyTarget))
`CF_TB_TEST("test_read_hit_zero", test_read_hit(0, RawLatencyTarget))
`CF_TB_TEST("test_read_hit_compressed", test_read_hit(2, CompressedLatencyTarget))
`CF_TB_COVER_TEST("test_read_miss_fill", test_read_miss_fill())
`CF_TB_TEST("test_full_write_hit", test_full_write(1))
`CF_TB_TEST("test_full_write_miss", test_full_write(0))
`CF_TB_TEST("test_partial_write_hit", test_partial_write(1))
`CF_TB_COVER_TEST("test_partial_write_miss", test_partial_write(0))
`CF_TB_TEST("test_secondary_miss_merge", test_secondary_miss_merge())
`CF_TB_TEST("test_read_queued_writeback", test_read_queued_writeback())
`CF_TB_COVER_TEST("test_size_grow", test_size_change(1, 3))
`CF_TB_TEST("test_size_shrink", test_size_change(RawSize, 1))
`CF_TB_TEST("test_size_change_partial", test_size_change_partial())
`CF_TB_TEST("test_rewrite_in_place", test_rewrite_in_place())
`CF_TB_TEST("test_grow_one_to_four_full_set", test_grow_one_to_four_full_set())
`CF_TB_TEST("test_victims_at_high_watermark", test_victims_at_high_watermark())
`CF_TB_TEST("test_ecc_single_compressed", test_ecc_single_compressed())
`CF_TB_TEST("test_ecc_double_slverr", test_ecc_double_slverr())
`CF_TB_TEST("test_fill_error_merged_writes", test_fill_error_merged_writes())
`CF_TB_COVER_TEST("test_flush_under_traffic", test_flush_under_traffic())
`CF_TB_TEST("test_clean_by_address_under_traffic", test_clean_by_address_under_traffic())
`CF_TB_TEST("test_illegal_requests", test_illegal_requests())
`CF_TB_TEST("test_dr1_partial_hit_then_read", test_dr1_partial_hit_then_read())
`CF_TB_TEST("test_dr2_read_before_fill_close", test_dr2_read_before_fill_close())
`CF_TB_TEST("test_dr3_partial_miss_queued_writeback", test_dr3_partial_miss_queued_writeback())
`CF_TB_TEST("test_dr4_evict_rewrite_evict", test_dr4_evict_rewrite_evict())
`CF_TB_TEST("test_dr5_aw_ar_same_cycle_late_w", test_dr5_aw_ar_same_cycle_late_w())
`CF_TB_TEST("test_dr5_credits_exhausted_random", test_dr5_credits_exhausted_random())
`CF_TB_TEST("test_dr6_fill_error_partial_entry", test_dr6_fill_error_partial_entry())
`CF_TB_TEST("test_dr7_clean_after_partial_miss", test_dr7_clean_after_partial_miss())
`CF_TB_TEST("test_dr7_flush_under_writes", test_dr7_flush_under_writes())
`CF_TB_TEST("test_dr8_scrub_vs_same_size_write", test_dr8_scrub_vs_same_size_write())
`CF_TB_TEST("test_dr8_ecc_invalidate_vs_write", test_dr8_ecc_invalidate_vs_write())
`CF_TB_COVER_TEST("test_dr9_idle_hit_latency", test_dr9_idle_hit_latency())
`CF_TB_TEST("test_dr10_same_set_back_to_back", test_dr10_same_set_back_to_back())
`CF_TB_COVER_TEST("test_dr11_streaming_miss_utilization", test_dr11_streaming_miss_utilization())
`CF_TB_TEST("test_dr11_streaming_dirty_utilization", test_dr11_streaming_dirty_utilization())
`CF_TB_COVER_TEST("test_victims_read_while_queued", test_victims_read_while_queued())
`CF_TB_TEST("test_victims_queue_full_depth", test_victims_queue_full_depth())
`CF_TB_TEST("test_victims_reset_queued", test_victims_reset_queued())
`CF_TB_COVER_TEST("test_victims_drop_behind_issued", test_victims_drop_behind_issued())
`CF_TB_TEST("test_victims_clean_waits_for_replacement", test_victims_clean_waits_for_replacement())
`CF_TB_TEST("test_victims_decomp_error_beside_line", test_victims_decomp_error_beside_line())
`CF_TB_COVER_TEST("test_dr12_line_read_utilization", test_dr12_line_read_utilization())
`CF_TB_TEST("test_sr1_fast_path_vs_late_write", test_sr1_fast_path_vs_late_write())
`CF_TB_TEST("test_sr2_victim_data_vs_newer_writeback", test_sr2_victim_data_vs_newer_writeback())
`CF_TB_TEST("test_sr3_partial_write_double_error", test_sr3_partial_write_double_error())
`CF_TB_TEST("test_sr4_flush_waits_for_queued_writeback",
            test_sr4_flush_waits_for_queued_writeback())
`CF_TB_COVER_TEST("test_sr5_power_ack_sync", test_sr5_power_ack_sync())
`CF_TB_COVER_TEST("test_random", test_random())
`CF_TB_COVER_TEST("test_four_slice_interleave", test_four_slice_interleave())
`CF_TB_COVER_TEST("test_reset_mid_traffic", test_reset_mid_traffic())
`CF_TB_TEST("test_first_access_after_init", test_first_access_after_init())

// power tests
`CF_TB_COVER_TEST("test_power_down_under_traffic", test_power_down_under_traffic())
`CF_TB_TEST("test_power_request_while_busy", test_power_request_while_busy())
`CF_TB_TEST("test_power_one_region_on", test_power_one_region_on())
`CF_TB_TEST("test_power_late_ack", test_power_late_ack())
`CF_TB_TEST("test_power_request_during_power_up", test_power_request_during_power_up())
`CF_TB_COVER_TEST("test_power_random_sequences", test_power_random_sequences())
`CF_TB_TEST("test_power_status_follows_handshake", test_power_status_follows_handshake())
`CF_TB_TEST("test_power_reset_mid_sequence", test_power_reset_mid_sequence())
`CF_TB_TEST("test_scrub_single_error_idle_line", test_scrub_single_error_idle_line())
`CF_TB_COVER_TEST("test_scrub_double_error_clean", test_scrub_double_error_clean())
`CF_TB_TEST("test_scrub_double_error_dirty", test_scrub_double_error_dirty())
`CF_TB_TEST("test_scrub_starvation_under_traffic", test_scrub_starvation_under_traffic())
`CF_TB_COVER_TEST("test_ecc_invalidation_burst", test_ecc_invalidation_burst())
`CF_TB_TEST("test_scrub_double_error_cleaned", test_scrub_double_error_cleaned())
`CF_TB_TEST("test_scrub_shortest_spacing", test_scrub_shortest_spacing())
`CF_TB_COVER_TEST("test_counter_events", test_counter_events())
`CF_TB_TEST("test_counter_power_down", test_counter_power_down())
`CF_TB_TEST("test_counter_ecc_per_line", test_counter_ecc_per_line())
`CF_TB_TEST("test_counter_error_log", test_counter_error_log())
`CF_TB_TEST("test_counter_irq_clear_meets_event", test_counter_irq_clear_meets_event())
`CF_TB_TEST("test_writeback_error_line_stays_cached", test_writeback_error_line_stays_cached())
`CF_TB_TEST("test_writeback_error_forwarded_line", test_writeback_error_forwarded_line())

// partition tests
`CF_TB_TEST("test_part_quota_own_lines", test_part_quota_own_lines())
`CF_TB_TEST("test_part_quota_lowered", test_part_quota_lowered())
`CF_TB_TEST("test_part_quota_zero", test_part_quota_zero())
`CF_TB_TEST("test_part_four_partitions", test_part_four_partitions())
`CF_TB_COVER_TEST("test_part_occupancy", test_part_occupancy())
`CF_TB_TEST("test_maint_range_clean", test_maint_range(MaintClean))
`CF_TB_COVER_TEST("test_maint_range_invalidate", test_maint_range(MaintInvalidate))
`CF_TB_TEST("test_maint_range_clean_invalidate", test_maint_range(MaintCleanInvalidate))
`CF_TB_TEST("test_maint_range_largest", test_maint_range_largest())
`CF_TB_TEST("test_maint_partition_clean", test_maint_partition(MaintClean))
`CF_TB_TEST("test_maint_partition_invalidate", test_maint_partition(MaintInvalidate))
`CF_TB_TEST("test_maint_partition_clean_invalidate", test_maint_partition(MaintCleanInvalidate))
`CF_TB_TEST("test_maint_status_irq", test_maint_status_irq())
`CF_TB_TEST("test_maint_waits_for_writeback", test_maint_waits_for_writeback())
`CF_TB_COVER_TEST("test_capacity_dense_super_blocks", capacity_run(1'b0))
`CF_TB_TEST("test_capacity_eviction_count", capacity_run(1'b1))

// random tests
`CF_TB_COVER_TEST_SEEDS("test_rand_capacity", test_rand_capacity())
`CF_TB_COVER_TEST_SEEDS("test_rand_hot_lines", test_rand_hot_lines())
`CF_TB_COVER_TEST_SEEDS("test_rand_streaming", test_rand_streaming())
`CF_TB_COVER_TEST_SEEDS("test_rand_everything", test_rand_everything())
`CF_TB_TEST("test_rand_everything_maint_behind_power", test_rand_everything_maint_behind_power())
`CF_TB_TEST("test_rand_everything_range_walk", test_rand_everything_range_walk())

// stall tests
`CF_TB_TEST("test_stall_data_queue_full", test_stall_data_queue_full())
`CF_TB_TEST("test_stall_victim_reads", test_stall_victim_reads())
`CF_TB_TEST("test_stall_writeback_refused", test_stall_writeback_refused())
`CF_TB_TEST("test_stall_write_port_other_sets", test_stall_write_port_other_sets())
`CF_TB_TEST("test_stall_same_set_after_stall", test_stall_same_set_after_stall())
`CF_TB_TEST("test_stall_reset_mid_stall", test_stall_reset_mid_stall())
`CF_TB_TEST("test_fast_path_same_cycle_dispatch", test_fast_path_same_cycle_dispatch())
`CF_TB_TEST("test_clean_behind_open_mshr", test_clean_behind_open_mshr())

// offer register tests
`CF_TB_TEST("test_offer_withdrawn_by_closing", test_offer_withdrawn_by_closing())
`CF_TB_TEST("test_offer_bypass_idle", test_offer_bypass_idle())
`CF_TB_TEST("test_offer_full_queue_stalled_t3", test_offer_full_queue_stalled_t3())
`CF_TB_TEST("test_offer_reset_pending", test_offer_reset_pending())
// registered pick tests
`CF_TB_TEST("test_rbuf_pick_waits", test_rbuf_pick_waits())
`CF_TB_TEST("test_rbuf_pick_reset_pending", test_rbuf_pick_reset_pending())
`CF_TB_TEST("test_rbuf_pick_unwritten_slots", test_rbuf_pick_unwritten_slots())
`CF_TB_TEST("test_mshr_pick_dropped_lookup", test_mshr_pick_dropped_lookup())
`CF_TB_TEST("test_mshr_pick_reset_pending", test_mshr_pick_reset_pending())

// tests added for mutants
`CF_TB_TEST("test_irq_status_after_reset", test_irq_status_after_reset())
`CF_TB_TEST("test_maint_address_registers_kept", test_maint_address_registers_kept())
`CF_TB_TEST("test_maint_range_from_other_slice", test_maint_range_from_other_slice())
`CF_TB_TEST("test_victims_only_for_missing_regions", test_victims_only_for_missing_regions())
`CF_TB_TEST("test_waited_writeback_first", test_waited_writeback_first())
