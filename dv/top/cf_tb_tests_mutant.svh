// Register, interrupt and maintenance tests that close gaps found by mutation.

// INTERRUPT STATUS AFTER RESET
// No event has happened before the first access, so every status bit must read zero and the
// interrupt must stay low once every source is enabled. The check is repeated after a reset
// taken in the middle of the test.
task automatic expect_quiet_interrupts(input string what);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    expect_reg(slice, RegIrqStatus, 32'h0, $sformatf("IRQ_STATUS %s", what));
    reg_write(slice, RegIrqEnable, 32'h1F);
  end
  clocks(4);
  if (irq !== '0) begin
    fail($sformatf("irq_o is %b %s with no event", irq, what));
  end
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    reg_write(slice, RegIrqEnable, 32'h0);
  end
endtask

task automatic test_irq_status_after_reset();
  active = '1;
  expect_quiet_interrupts("after the first reset");

  apply_reset();
  wait_init();
  expect_quiet_interrupts("after a second reset");
endtask

// MAINTENANCE ADDRESS REGISTERS
// Each register is written with its own pattern and every other register is written after
// it, so a write that lands in the wrong register shows in the readback. The patterns are
// then inverted and written in reverse order.
localparam int unsigned KeptRegisters = 6;

task automatic write_and_compare(input int unsigned slice,
                                 input logic [11:0] offsets[KeptRegisters],
                                 input logic [31:0] masks[KeptRegisters],
                                 input logic [31:0] values[KeptRegisters], input bit reverse);
  for (int unsigned step = 0; step < KeptRegisters; step++) begin
    int unsigned index;
    index = reverse ? KeptRegisters - 1 - step : step;
    reg_write(slice, offsets[index], values[index]);
  end
  for (int unsigned index = 0; index < KeptRegisters; index++) begin
    expect_bits(slice, offsets[index], '1, values[index] & masks[index], $sformatf(
                "register %h", offsets[index]));
  end
endtask

task automatic test_maint_address_registers_kept();
  logic [11:0] offsets[KeptRegisters];
  logic [31:0] masks  [KeptRegisters];
  logic [31:0] values [KeptRegisters];
  offsets = '{
      RegMaintStartLo,
      RegMaintStartHi,
      RegMaintEndLo,
      RegMaintEndHi,
      RegWbAge,
      RegIrqEnable
  };
  masks = '{
      32'hFFFF_FFC0,
      32'hFFFF_FFFF,
      32'hFFFF_FFC0,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h0000_001F
  };
  values = '{
      32'h1234_5678,
      32'h0000_00A5,
      32'h9ABC_DEFF,
      32'h0000_005A,
      32'h0000_0321,
      32'h0000_0000
  };

  for (int unsigned slice = 0; slice < Slices; slice++) begin
    write_and_compare(slice, offsets, masks, values, 1'b0);
    foreach (values[index]) values[index] = ~values[index];
    write_and_compare(slice, offsets, masks, values, 1'b1);
    foreach (values[index]) values[index] = ~values[index];

    reg_write(slice, RegWbAge, 4096);
    reg_write(slice, RegIrqEnable, 0);
  end
endtask

// RANGE STARTING IN ANOTHER SLICE
// Slice 0 is asked for a range whose start address belongs to slice 2 and whose end belongs
// to slice 1. Then it is asked for the address of a slice 2 line, and the dirty slice 0 line
// one set above that address must stay in the cache.
task automatic test_maint_range_from_other_slice();
  int unsigned lines[$];
  int unsigned base;
  active = '1;

  base = 700;
  lines = {
    6, base, 0, 0, 6, base, 3, 0, 5, base, 3, 0, 5, base, 2, 0, 5, base, 2, 3, 7, base, 0, 0
  };
  range_case("range from another slice", MaintClean, ScopeRange, 64'(line_at(5, base, 1, 2)),
             64'(line_at(6, base, 2, 1)), base, lines);

  base  = 800;
  lines = {8, base, 0, 0, 7, base, 1, 0, 7, base, 0, 2};
  range_case("address of slice 2 asked of slice 0", MaintClean, ScopeAddress, 64'(line_at(
             7, base, 1, 2)), '0, base, lines);
endtask

// VICTIMS ONLY FOR MISSING REGIONS
// Forty-eight one-sub-block lines fill regions 0 to 2 of one set and leave region 3 empty.
// A two-sub-block line then finds one region free and must evict exactly one line for the
// other, so the eviction counter and the occupancy each move by one line.
localparam int unsigned FillTags = 12;

task automatic test_victims_only_for_missing_regions();
  int unsigned evictions;
  int unsigned held_before;
  int unsigned held_after;
  int unsigned occupancy;
  addr_t wide_address;

  for (int unsigned tag = 1; tag <= FillTags; tag++) begin
    for (int unsigned line = 0; line < SuperLines; line++) begin
      mem_store[key_of(line_at(5, tag, line))] = make_line(1);
    end
  end
  wide_address = line_at(5, FillTags + 1);
  mem_store[key_of(wide_address)] = make_line(2);

  for (int unsigned tag = 1; tag <= FillTags; tag++) begin
    for (int unsigned line = 0; line < SuperLines; line++) begin
      read_line(line_at(5, tag, line));
      wait_idle();
    end
  end
  reg_write(0, RegCntClear, 1);
  held_before = 0;
  for (int unsigned part = 0; part < Partitions; part++) begin
    read_occupancy(0, part, occupancy);
    held_before += occupancy;
  end
  if (held_before != FillTags * SuperLines) begin
    fail($sformatf(
         "%0d sub-blocks held after the fill, expected %0d", held_before, FillTags * SuperLines));
  end

  read_line(wide_address);
  wait_idle();
  read_counter(0, RegCntEviction, evictions);
  if (evictions != 1) begin
    fail($sformatf("a two-sub-block line short of one region evicted %0d lines", evictions));
  end
  held_after = 0;
  for (int unsigned part = 0; part < Partitions; part++) begin
    read_occupancy(0, part, occupancy);
    held_after += occupancy;
  end
  if (held_after != held_before + 1) begin
    fail($sformatf(
         "%0d sub-blocks held after the install, expected %0d", held_after, held_before + 1));
  end
  flush_and_compare();
endtask

// WAITED-ON WRITE-BACK GOES FIRST
// A failed fill leaves a partial entry in the write-back buffer while AR backpressure keeps
// the downstream read queue full, so the buffer does not drain. A later read of the line
// must then get the entry written at once instead of after the read queue empties. The age
// bound is switched off to avoid issuing the entry by age.
localparam int unsigned BackgroundReads = 24;  // fewer than the MSHRs, so the read finds one
localparam int unsigned WaitedWriteBound = 100;

task automatic test_waited_writeback_first();
  addr_t address;
  int unsigned writes_before;
  address = line_at(7, 60);
  reg_write(0, RegWbAge, 0);
  set_memory(60);
  set_stalls(99, 0, 0, 0);
  mem_read_errors[key_of(address)] = 1;
  set_mode(key_of(address), ModeEither);
  read_line(address, 1);
  poke_bytes(address, 2);
  for (int unsigned index = 0; index < BackgroundReads; index++) begin
    read_line(line_at(index % 16, 70 + index / 16), 3 + index % 8);
  end
  clocks(600);

  writes_before = mem_writes[0];
  if (writes_before != 0) begin
    fail("the partial entry was written before the read queue emptied");
  end
  read_line(address, 12);
  clocks(WaitedWriteBound);
  if (mem_writes[0] == writes_before) begin
    fail($sformatf("no write-back within %0d cycles of a read waiting on it", WaitedWriteBound));
  end

  set_stalls(0, 0, 0, 0);
  wait_idle();
  set_mode(key_of(address), ModeOkay);
  read_line(address, 13);
  wait_idle();
  reg_write(0, RegWbAge, 4096);
  flush_and_compare();
endtask
