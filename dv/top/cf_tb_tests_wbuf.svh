// Write-back buffer offer against T3 leaves, partial lines, maintenance and reset.

// The netlist has none of the signals watched here.
`ifndef CF_NETLIST

// OFFER OBSERVATION
// Slice 0, from inside the write-back buffer and the T3 sequencer. The buffer's own
// assertions check every cycle that no entry is taken twice.
int unsigned wb_part_takes;  // partial lines taken
int unsigned wb_part_with_leave;  // taken in a cycle in which T3 allocates
int unsigned wb_part_after_leave;  // taken in the cycle after T3 allocated
int unsigned wb_part_wide;  // taken while nine or more entries are offered
int unsigned wb_part_at_zero;  // cycles a partial line waits with nothing offered
int unsigned wb_part_after_take;  // a request presented in the cycle after a take
int unsigned wb_limit_spare;  // leaves whose limit exceeds their allocations
int unsigned wb_late_leaves;  // leaves after a first cycle held by the command queue alone
int unsigned wb_late_followed;  // such a leave followed by allocations of the next pass
int unsigned wb_late_maint;  // maintenance passes that leave from their second cycle
bit wb_part_took_q;
bit wb_allocated_q;
bit wb_queue_held;  // the pass in T3 fitted the offer by its bound but had no queue room
int unsigned wb_late_cycle;

task automatic wb_offer_watch_clear();
  wb_part_takes = 0;
  wb_part_with_leave = 0;
  wb_part_after_leave = 0;
  wb_part_wide = 0;
  wb_part_at_zero = 0;
  wb_part_after_take = 0;
  wb_limit_spare = 0;
  wb_late_leaves = 0;
  wb_late_followed = 0;
  wb_late_maint = 0;
endtask

always @(posedge clk) begin
  if (rst_n === 1'b1) begin
    logic part_take;
    logic leave;
    logic first;
    int unsigned allocations;
    part_take = g_slice[0].u_slice.u_wbuf.part_take === 1'b1;
    leave = g_slice[0].u_slice.u_tagpipe.u_seq.leave_o === 1'b1;
    first = g_slice[0].u_slice.u_tagpipe.u_seq.first_q === 1'b1;
    allocations = $countones(g_slice[0].u_slice.wb_alloc_valid);
    if (part_take) begin
      wb_part_takes++;
      if (allocations != 0) wb_part_with_leave++;
      if (wb_allocated_q) wb_part_after_leave++;
      if ($countones(g_slice[0].u_slice.u_wbuf.free_q) >= 9) wb_part_wide++;
    end
    if (g_slice[0].u_slice.u_wbuf.part_waiting_q === 1'b1 &&
        g_slice[0].u_slice.u_wbuf.free_q == '0) begin
      wb_part_at_zero++;
    end
    if (wb_part_took_q && g_slice[0].u_slice.u_wbuf.part_valid_i === 1'b1) begin
      wb_part_after_take++;
    end
    wb_part_took_q = part_take;
    wb_allocated_q = allocations != 0;
    if (leave && int'(g_slice[0].u_slice.tp_wbuf_alloc_limit) > allocations) begin
      wb_limit_spare++;
    end
    if (leave && wb_late_cycle != 0 && cycle > wb_late_cycle &&
        cycle <= wb_late_cycle + 2 && allocations != 0) begin
      wb_late_followed++;
      wb_late_cycle = 0;
    end
    if (first && g_slice[0].u_slice.u_tagpipe.u_seq.t3_valid_i === 1'b1) begin
      wb_queue_held = g_slice[0].u_slice.u_tagpipe.u_seq.cmd_room_i !== 1'b1 &&
          g_slice[0].u_slice.u_tagpipe.u_seq.wbuf_room === 1'b1;
    end
    if (leave && !first && wb_queue_held && g_slice[0].u_slice.tp_wbuf_alloc_limit != '0) begin
      wb_late_leaves++;
      wb_late_cycle = cycle;
    end
    if (g_slice[0].u_slice.u_tagpipe.maint_done_o === 1'b1 && !first) begin
      wb_late_maint++;
    end
  end else begin
    wb_part_took_q = 1'b0;
    wb_allocated_q = 1'b0;
    wb_queue_held  = 1'b0;
    wb_late_cycle  = 0;
  end
end

// PARTIAL LINES AGAINST T3
// Raw lines placed into sets of dirty lines of size one each evict a super-block of four
// dirty lines, while fills that fail with merged partial writes send partial lines to the
// buffer. B is slow, so the buffer runs from empty to nearly full and back, and the
// partial lines meet leaving passes at every offered count. In every sixth round every B is
// held and full writes of partition 1 at a quota of zero take the trackers first, so that
// the entries run out.
task automatic test_wb_offer_partial_lines();
  wb_offer_watch_clear();
  for (int unsigned set = 1; set <= 4; set++) begin
    fill_dirty_small(set, 1);
  end
  for (int unsigned round = 0; round < 24; round++) begin
    addr_t failing[2];
    set_memory(40, 0, round % 2 == 0 ? 10 : 120);
    if (round % 6 == 5) begin
      mem_hold_b[0] = 1'b1;
      set_quota(0, 1, 0);
      for (int unsigned index = 0; index < TbCfg.WbufTrackers; index++) begin
        write_line(line_at(index % TbSets, 110 + round, index % SuperLines), make_line(1),
                   10 + index % 4, 1);
      end
      wait_writes_out(TbCfg.WbufTrackers);
      set_quota(0, 1, 64 * TbSets);
    end
    for (int unsigned index = 0; index < 2; index++) begin
      failing[index] = line_at(8 + index * 4 + round % 4, 60 + round, index);
      mem_read_errors[key_of(failing[index])] = 1;
      set_mode(key_of(failing[index]), ModeEither);
      read_line(failing[index], 1 + index);
      poke_bytes(failing[index], 3 + index);
    end
    clocks(round % 4 * 5);
    for (int unsigned pass = 0; pass < 10; pass++) begin
      write_line(line_at(1 + (round + pass) % 4, 20 + round, pass % SuperLines), make_line(RawSize),
                 5 + pass % 4);
      clocks(2 + round % 5);
    end
    if (round % 6 == 5) begin
      clocks(100);
      mem_hold_b[0] = 1'b0;
    end
    if (round % 3 == 2) begin
      wait_idle();
      for (int unsigned index = 0; index < 2; index++) begin
        set_mode(key_of(failing[index]), ModeOkay);
      end
    end
  end
  wait_idle();

  // Clean walks write back one or two lines per pass and leave nearly every cycle, while
  // partial lines arrive at a sweep of delays.
  for (int unsigned round = 0; round < 12; round++) begin
    addr_t failing;
    set_memory(120, 0, 10);
    for (int unsigned set = 0; set < TbSets; set++) begin
      write_line(line_at(set, 90 + round, round % SuperLines), make_line(1 + set % 2), 1 + set % 8);
    end
    wait_idle();
    failing = line_at(round % TbSets, 100 + round, 0);
    mem_read_errors[key_of(failing)] = 1;
    set_mode(key_of(failing), ModeEither);
    read_line(failing, 1);
    poke_bytes(failing, 2);
    clocks(round * 5);
    maint_start(0, MaintClean, ScopeAll);
    wait_maint_done(0);
    wait_idle();
    set_mode(key_of(failing), ModeOkay);
  end
  set_memory(60);
  stall_expect("partial lines taken", wb_part_takes, 24);
  stall_expect("partial lines taken in the cycle after T3 allocated", wb_part_after_leave, 1);
  $display("partial lines taken in a cycle in which T3 allocates: %0d", wb_part_with_leave);
  stall_expect("partial lines taken with nine or more entries offered", wb_part_wide, 1);
  stall_expect("cycles a partial line waits with nothing offered", wb_part_at_zero, 1);
  stall_expect("leaves whose limit exceeds their write-backs", wb_limit_spare, 1);
  $display("partial requests presented in the cycle after a take: %0d", wb_part_after_take);
  flush_and_compare();
endtask

// LEAVE AFTER A COMMAND QUEUE STALL
// Passes with victim reads fill the command queue, so installs whose bound fits the offer
// stay in T3 for lack of queue room. Such a pass leaves with its registered count as the
// limit, and the pass behind it allocates from the offer of the next cycles.
task automatic test_wb_offer_queue_stalled_leave();
  wb_offer_watch_clear();
  for (int unsigned set = 4; set < 4 + BurstSets; set++) begin
    fill_dirty_small(set, 1, 2);
  end
  set_memory(60, 0, 40);
  // Scrub rows hold the data path, so the passes with victim reads find the queue full.
  scrub_start(1);
  victim_burst(4, 40);
  wait_idle();
  victim_burst(4, 41);
  wait_idle();
  scrub_stop();
  set_memory(60);
  stall_expect("leaves with write-backs after a first cycle held by the queue", wb_late_leaves, 1);
  stall_expect("such leaves followed by allocations within two cycles", wb_late_followed, 1);
  flush_and_compare();
endtask

// CLEAN OF THE LAST PASS'S OWN WRITE-BACK
// A clean by address of one dirty line must not complete before its write-back has its B.
// The first round leaves T3 at once. In the second, every B is held, sixteen full writes of
// partition 1 at a quota of zero take the trackers and the evictions of four raw writes fill
// the entries, so the clean's pass waits in T3 and leaves from a later cycle.
task automatic test_wb_offer_clean_own_writeback();
  addr_t address;
  wb_offer_watch_clear();
  set_memory(40, 0, 20);
  address = line_at(9, 7, 1);
  write_line(address, make_line(2), 1);
  wait_idle();
  clean_line(address);
  if (memory_line(key_of(address)) != current_line(key_of(address))) begin
    fail("clean completed before its own write-back reached memory");
  end

  for (int unsigned set = 1; set <= 2; set++) begin
    fill_dirty_small(set, 1);
  end
  address = line_at(10, 7, 2);
  write_line(address, make_line(RawSize), 1);
  wait_idle();
  mem_hold_b[0] = 1'b1;
  set_quota(0, 1, 0);
  for (int unsigned index = 0; index < TbCfg.WbufTrackers; index++) begin
    write_line(line_at(index % TbSets, 80 + index / TbSets, index % SuperLines), make_line(1),
               6 + index % 4, 1);
  end
  wait_writes_out(TbCfg.WbufTrackers);
  set_quota(0, 1, 64 * TbSets);
  for (int unsigned pass = 0; pass < 4; pass++) begin
    write_line(line_at(1 + pass % 2, 30 + pass, pass), make_line(RawSize), 2 + pass);
  end
  clocks(30);
  fork
    clean_line(address);
    begin
      clocks(150);
      mem_hold_b[0] = 1'b0;
    end
  join
  if (memory_line(key_of(address)) != current_line(key_of(address))) begin
    fail("clean completed before its own write-back reached memory");
  end
  stall_expect("maintenance passes that left from their second cycle", wb_late_maint, 1);
  wait_idle();
  set_memory(60);
  flush_and_compare();
endtask

// RESET WITH PASSES WAITING
// A reset while T3 waits for entries and a partial line waits. Every B is held and sixteen
// full writes of partition 1 at a quota of zero take the trackers first, so that the
// evictions fill the entries. The offer must be every entry and known in the first cycle
// after reset, and a clean of a dirty line written right after initialization must complete
// with the line in memory.
task automatic test_wb_offer_reset_waiting();
  addr_t failing;
  addr_t address;
  int unsigned waited;
  for (int unsigned set = 1; set <= 2; set++) begin
    fill_dirty_small(set, 1);
  end
  set_memory(40, 0, 300);
  failing = line_at(12, 50, 0);
  mem_read_errors[key_of(failing)] = 1;
  set_mode(key_of(failing), ModeEither);
  mem_hold_b[0] = 1'b1;
  set_quota(0, 1, 0);
  for (int unsigned index = 0; index < TbCfg.WbufTrackers; index++) begin
    write_line(line_at(index % TbSets, 80 + index / TbSets, index % SuperLines), make_line(1),
               10 + index % 4, 1);
  end
  wait_writes_out(TbCfg.WbufTrackers);
  set_quota(0, 1, 64 * TbSets);
  for (int unsigned pass = 0; pass < 6; pass++) begin
    write_line(line_at(1 + pass % 2, 30 + pass, pass % SuperLines), make_line(RawSize), 2 + pass);
  end
  read_line(failing, 1);
  poke_bytes(failing, 9);
  waited = 0;
  while (!(g_slice[0].u_slice.u_wbuf.part_waiting_q === 1'b1 &&
           g_slice[0].u_slice.tp_wbuf_waiting === 1'b1) && waited < StallWaitLimit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= StallWaitLimit) begin
    fail("no cycle with T3 and a partial line both waiting before the reset");
  end else begin
    $display("reset with T3 and a partial line waiting, %0d cycles in", waited);
  end
  mem_hold_b[0] = 1'b0;
  apply_reset();
  @(posedge clk);
  if ($isunknown(
          g_slice[0].u_slice.tp_wbuf_free_count
      ) || int'(g_slice[0].u_slice.tp_wbuf_free_count) != TbCfg.WbufEntries) begin
    fail($sformatf(
         "offer after reset is %0d, not every entry", g_slice[0].u_slice.tp_wbuf_free_count));
  end
  set_mode(key_of(failing), ModeOkay);
  set_memory(40, 0, 20);
  wait_init();
  address = line_at(13, 4, 3);
  write_line(address, make_line(1), 3);
  wait_idle();
  clean_line(address);
  if (memory_line(key_of(address)) != current_line(key_of(address))) begin
    fail("clean after reset completed before its write-back reached memory");
  end
  set_memory(60);
  flush_and_compare();
endtask

`CF_TB_TEST("test_wb_offer_partial_lines", test_wb_offer_partial_lines())
`CF_TB_TEST("test_wb_offer_queue_stalled_leave", test_wb_offer_queue_stalled_leave())
`CF_TB_TEST("test_wb_offer_clean_own_writeback", test_wb_offer_clean_own_writeback())
`CF_TB_TEST("test_wb_offer_reset_waiting", test_wb_offer_reset_waiting())
`endif
