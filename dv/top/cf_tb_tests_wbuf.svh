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

// RESERVED ENTRY OBSERVATION
// A shadow of which data entries of slice 0 are held, built from the wiring between the units
// only: T3 allocations, partial lines taken by the buffer and the busy outputs. An entry is
// held from its allocation until the buffer reports it free. The partial-line port does not
// name its entry, so the entry it took is the one that turns busy with the line's address and
// that no allocation holds.
localparam int unsigned ReserveHangLimit = 3000;
localparam int unsigned ReserveResolveCycles = 4;

typedef struct {
  logic [63:0] laddr;
  int unsigned cycle;
  logic [TbCfg.WbufEntries-1:0] offered;  // entries listed in the offer in the take cycle
} reserve_take_t;

typedef struct {
  int unsigned index;
  logic [63:0] laddr;
  int unsigned cycle;
} reserve_alloc_t;

bit reserve_checks;  // shadow checks are on
bit reserve_return_checks;  // withheld entries must be offered again one cycle later
bit reserve_held[TbCfg.WbufEntries];
logic [63:0] reserve_laddr[TbCfg.WbufEntries];
int unsigned reserve_cycle[TbCfg.WbufEntries];
reserve_take_t reserve_part_due[$];  // partial lines taken whose entry is not found yet
reserve_alloc_t reserve_alloc_due[$];  // T3 allocations not yet seen busy
int unsigned reserve_withheld[int unsigned][$];  // entries withheld by a leave, per cycle
int unsigned reserve_withheld_cycle;
int unsigned reserve_last_withheld[$];  // entries withheld by the last leave with a spare limit
int unsigned reserve_part_run;  // cycles the partial line has waited
int unsigned reserve_t3_run;  // cycles T3 has waited for entries
bit reserve_part_prev;  // partial line presented and not taken in the last cycle
bit reserve_announced;  // partial line announced in the last cycle
logic [63:0] reserve_announced_laddr;

int unsigned resv_part_takes;  // partial lines taken, with their entry found
int unsigned resv_last_free;  // partial line arrives as T3 takes the last offered entries
int unsigned resv_announced_last_free;  // partial line announced as T3 takes them
int unsigned resv_one_free;  // partial line and waiting T3 with exactly one free entry
int unsigned resv_one_free_part;  // such a cycle followed by the partial line taking it
int unsigned resv_spare_leaves;  // leaves whose limit exceeds their allocations
int unsigned resv_returned;  // withheld entries taken by the next pass that needed them

task automatic reserve_watch_start();
  resv_part_takes = 0;
  resv_last_free = 0;
  resv_announced_last_free = 0;
  resv_one_free = 0;
  resv_one_free_part = 0;
  resv_spare_leaves = 0;
  resv_returned = 0;
  reserve_part_due.delete();
  reserve_alloc_due.delete();
  reserve_withheld.delete();
  reserve_withheld_cycle = 0;
  reserve_part_run = 0;
  reserve_t3_run = 0;
  reserve_part_prev = 1'b0;
  reserve_announced = 1'b0;
  @(posedge clk);
  for (int unsigned entry = 0; entry < TbCfg.WbufEntries; entry++) begin
    reserve_held[entry]  = g_slice[0].u_slice.wbuf_busy[entry] === 1'b1;
    reserve_laddr[entry] = 64'(g_slice[0].u_slice.wbuf_busy_laddr[entry]);
    reserve_cycle[entry] = cycle;
  end
  reserve_checks = 1'b1;
endtask

task automatic reserve_watch_stop();
  reserve_checks = 1'b0;
  reserve_return_checks = 1'b0;
  if (reserve_part_due.size() != 0 || reserve_alloc_due.size() != 0) begin
    fail($sformatf(
         "%0d partial lines and %0d allocations never seen in the buffer",
         reserve_part_due.size(),
         reserve_alloc_due.size()
         ));
  end
endtask

function automatic int unsigned reserve_free_entries();
  int unsigned count;
  count = 0;
  for (int unsigned entry = 0; entry < TbCfg.WbufEntries; entry++) begin
    if (!reserve_held[entry] && g_slice[0].u_slice.wbuf_busy[entry] !== 1'b1) count++;
  end
  return count;
endfunction

// True when the entry is in the offer: listed, or beyond a list that is full of lower entries.
function automatic bit reserve_offered(int unsigned entry);
  int unsigned count;
  int unsigned listed;
  count  = int'(g_slice[0].u_slice.tp_wbuf_free_count);
  listed = count < PassPorts - 1 ? count : PassPorts - 1;
  for (int unsigned slot = 0; slot < listed; slot++) begin
    if (int'(g_slice[0].u_slice.tp_wbuf_free_list[slot]) == entry) return 1'b1;
  end
  return count > listed && int'(g_slice[0].u_slice.tp_wbuf_free_list[listed-1]) < entry;
endfunction

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    reserve_checks = 1'b0;
    reserve_return_checks = 1'b0;
  end else if (reserve_checks) begin
    int unsigned count;
    int unsigned limit;
    int unsigned allocated[$];
    logic part_valid;
    logic part_take;
    logic [63:0] part_laddr;
    bit part_arrives;
    bit announce_starts;
    count = int'(g_slice[0].u_slice.tp_wbuf_free_count);
    limit = int'(g_slice[0].u_slice.tp_wbuf_alloc_limit);
    part_valid = g_slice[0].u_slice.wb_part_valid === 1'b1;
    part_take = part_valid && g_slice[0].u_slice.wb_part_ready === 1'b1;
    part_laddr = 64'(g_slice[0].u_slice.wb_part.laddr);
    part_arrives = part_valid && !reserve_part_prev;
    allocated.delete();

    // ANNOUNCEMENT
    // A partial line is announced with its line address in the cycle before it is presented.
    if (part_arrives && !(reserve_announced && reserve_announced_laddr == part_laddr)) begin
      fail($sformatf(
           "partial line %h presented without its announcement in the cycle before", part_laddr));
    end
    announce_starts = g_slice[0].u_slice.wb_part_next_valid === 1'b1 && !reserve_announced &&
        !part_valid;
    reserve_announced = g_slice[0].u_slice.wb_part_next_valid === 1'b1;
    reserve_announced_laddr = 64'(g_slice[0].u_slice.wb_part_next_laddr);

    // RELEASE
    for (int unsigned entry = 0; entry < TbCfg.WbufEntries; entry++) begin
      if (reserve_held[entry] && cycle >= reserve_cycle[entry] + ReserveResolveCycles &&
          g_slice[0].u_slice.wbuf_busy[entry] === 1'b0) begin
        reserve_held[entry] = 1'b0;
      end
    end

    // ENTRIES OF PARTIAL LINES
    for (int item = reserve_part_due.size() - 1; item >= 0; item--) begin
      bit found;
      found = 1'b0;
      for (int unsigned entry = 0; entry < TbCfg.WbufEntries && !found; entry++) begin
        if (!reserve_held[entry] && g_slice[0].u_slice.wbuf_busy[entry] === 1'b1 &&
            64'(g_slice[0].u_slice.wbuf_busy_laddr[entry]) == reserve_part_due[item].laddr) begin
          found = 1'b1;
          if (reserve_part_due[item].offered[entry]) begin
            fail($sformatf(
                 "partial line %h took entry %0d, which was offered to T3 in the take cycle",
                 reserve_part_due[item].laddr,
                 entry
                 ));
          end
          reserve_held[entry]  = 1'b1;
          reserve_laddr[entry] = reserve_part_due[item].laddr;
          reserve_cycle[entry] = cycle;
          resv_part_takes++;
        end
      end
      if (found) begin
        reserve_part_due.delete(item);
      end else if (cycle > reserve_part_due[item].cycle + ReserveResolveCycles) begin
        fail($sformatf(
             "partial line %h taken in cycle %0d holds no entry of its own",
             reserve_part_due[item].laddr,
             reserve_part_due[item].cycle
             ));
        reserve_part_due.delete(item);
      end
    end

    // T3 ALLOCATIONS
    for (int unsigned port = 0; port < PassPorts; port++) begin
      if (g_slice[0].u_slice.wb_alloc_valid[port] === 1'b1) begin
        reserve_alloc_t alloc;
        alloc.index = int'(g_slice[0].u_slice.wb_alloc[port].idx);
        alloc.laddr = 64'(g_slice[0].u_slice.wb_alloc[port].laddr);
        alloc.cycle = cycle;
        foreach (allocated[item]) begin
          if (allocated[item] == alloc.index) begin
            fail($sformatf("entry %0d taken twice by one leave", alloc.index));
          end
        end
        if (reserve_held[alloc.index]) begin
          fail($sformatf(
               "entry %0d taken by T3 for %h while held for %h since cycle %0d",
               alloc.index,
               alloc.laddr,
               reserve_laddr[alloc.index],
               reserve_cycle[alloc.index]
               ));
        end
        allocated.push_back(alloc.index);
        reserve_held[alloc.index]  = 1'b1;
        reserve_laddr[alloc.index] = alloc.laddr;
        reserve_cycle[alloc.index] = cycle;
        reserve_alloc_due.push_back(alloc);
      end
    end
    if (allocated.size() != 0) begin
      if (allocated.size() > count || allocated.size() > limit || limit > count) begin
        fail($sformatf(
             "leave takes %0d entries with a limit of %0d and %0d offered",
             allocated.size(),
             limit,
             count
             ));
      end
      if (allocated.size() < PassPorts) begin
        for (int unsigned slot = 0; slot < allocated.size(); slot++) begin
          bit listed;
          listed = 1'b0;
          foreach (allocated[item]) begin
            if (allocated[item] == int'(g_slice[0].u_slice.tp_wbuf_free_list[slot])) listed = 1'b1;
          end
          if (!listed) begin
            fail($sformatf(
                 "leave of %0d write-backs skips offered entry %0d",
                 allocated.size(),
                 g_slice[0].u_slice.tp_wbuf_free_list[slot]
                 ));
          end
        end
      end
    end

    // T3 ALLOCATIONS SEEN IN THE BUFFER
    for (int item = reserve_alloc_due.size() - 1; item >= 0; item--) begin
      int unsigned index;
      index = reserve_alloc_due[item].index;
      if (g_slice[0].u_slice.wbuf_busy[index] === 1'b1 &&
          64'(g_slice[0].u_slice.wbuf_busy_laddr[index]) == reserve_alloc_due[item].laddr) begin
        reserve_alloc_due.delete(item);
      end else if (cycle > reserve_alloc_due[item].cycle + ReserveResolveCycles) begin
        fail($sformatf(
             "entry %0d taken by T3 in cycle %0d for %h shows %s %h",
             index,
             reserve_alloc_due[item].cycle,
             reserve_alloc_due[item].laddr,
             g_slice[0].u_slice.wbuf_busy[index] === 1'b1 ? "line" : "free, last",
             g_slice[0].u_slice.wbuf_busy_laddr[index]
             ));
        reserve_alloc_due.delete(item);
      end
    end

    // WITHHELD ENTRIES
    if (reserve_withheld.exists(cycle - 2)) begin
      int unsigned withheld[$];
      withheld = reserve_withheld[cycle-2];
      if (reserve_return_checks) begin
        foreach (withheld[item]) begin
          if (!reserve_offered(withheld[item])) begin
            fail($sformatf(
                 "entry %0d withheld in cycle %0d is not offered two cycles later",
                 withheld[item],
                 cycle - 2
                 ));
          end
        end
      end
      reserve_withheld.delete(cycle - 2);
    end
    if (reserve_withheld_cycle != 0 && allocated.size() != 0 && cycle > reserve_withheld_cycle &&
        cycle <= reserve_withheld_cycle + 3) begin
      int unsigned returned;
      int unsigned taken_back;
      returned   = 0;
      taken_back = 0;
      foreach (reserve_last_withheld[slot]) begin
        if (reserve_offered(reserve_last_withheld[slot])) returned++;
        foreach (allocated[item]) begin
          if (allocated[item] == reserve_last_withheld[slot]) taken_back++;
        end
      end
      // the pass behind could not have left without the entries that came back
      if (taken_back != 0 && count - returned < limit) begin
        resv_returned++;
      end
      reserve_withheld_cycle = 0;
    end
    if (limit > allocated.size() && allocated.size() < PassPorts - 1) begin
      int unsigned last;
      resv_spare_leaves++;
      last = limit < PassPorts - 1 ? limit : PassPorts - 1;
      reserve_withheld[cycle] = {};
      for (int unsigned slot = allocated.size(); slot < last; slot++) begin
        reserve_withheld[cycle].push_back(int'(g_slice[0].u_slice.tp_wbuf_free_list[slot]));
      end
      reserve_withheld_cycle = cycle;
      reserve_last_withheld  = reserve_withheld[cycle];
    end

    // PARTIAL LINES AGAINST T3
    if (part_take) begin
      reserve_take_t take;
      take.laddr   = part_laddr;
      take.cycle   = cycle;
      take.offered = '0;
      for (int unsigned slot = 0; slot < count && slot < PassPorts - 1; slot++) begin
        take.offered[g_slice[0].u_slice.tp_wbuf_free_list[slot]] = 1'b1;
      end
      reserve_part_due.push_back(take);
    end
    if (allocated.size() != 0 && allocated.size() == count) begin
      if (part_arrives) resv_last_free++;
      if (announce_starts) resv_announced_last_free++;
    end
    if (part_valid && g_slice[0].u_slice.tp_wbuf_waiting === 1'b1 && reserve_free_entries() == 1)
    begin
      resv_one_free++;
      if (part_take) resv_one_free_part++;
    end

    // HANGS
    reserve_part_run = part_valid && !part_take ? reserve_part_run + 1 : 0;
    reserve_t3_run   = g_slice[0].u_slice.tp_wbuf_waiting === 1'b1 ? reserve_t3_run + 1 : 0;
    if (reserve_part_run == ReserveHangLimit) begin
      fail($sformatf("partial line %h waited %0d cycles", part_laddr, ReserveHangLimit));
    end
    if (reserve_t3_run == ReserveHangLimit) begin
      fail($sformatf("T3 waited %0d cycles for write-back entries", ReserveHangLimit));
    end
    reserve_part_prev = part_valid && !part_take;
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
// Misses in sets of dirty lines of size one install raw lines, so each evicts a super-block
// and carries victim reads. Read hits of lines of size two on other sets arrive one per cycle
// and take the decompressor two cycles each, so the command queue fills and an install whose
// bound fits the offer stays in T3 for lack of queue room. Such a pass leaves with its
// registered count as the limit, and the install behind it allocates from the offer of the
// next cycles. The hits start at a sweep of delays after the misses, so that the fills meet
// the hits in the queue at every phase.
localparam int unsigned StalledLeaveRounds = 28;
localparam int unsigned StalledLeaveHits = 16;

task automatic test_wb_offer_queue_stalled_leave();
  wb_offer_watch_clear();
  for (int unsigned set = 4; set < 8; set++) begin
    fill_dirty_small(set, 1);
  end
  for (int unsigned set = 8; set < 16; set++) begin
    fill_dirty_small(set, 1, 2);
  end
  for (int unsigned set = 0; set < 4; set++) begin
    install_lines(set, 1, SuperLines, 2);
  end
  set_memory(60, 1);
  for (int unsigned round = 0; round < StalledLeaveRounds; round++) begin
    for (int unsigned set = 4; set < 16; set += 4) begin
      addr_t address;
      address = line_at(set + round % 4, 40 + round, 0);
      mem_store[key_of(address)] = make_line(RawSize);
      read_line(address, 1 + set / 4);
    end
    clocks(30 + 2 * round);
    for (int unsigned index = 0; index < StalledLeaveHits; index++) begin
      read_line(line_at(index % 4, 1, (index / 4) % SuperLines), 4 + index % 4);
    end
    wait_idle();
  end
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

// RESERVED PARTIAL-LINE ENTRY
// The tests below take their write-backs from sets 1 to 12, one set after another, and their
// partial lines from failed fills with merged writes in sets 13 to 15.
localparam int unsigned ReserveFirstSet = 1;
localparam int unsigned ReserveSets = 12;
localparam int unsigned ReserveRounds = 20;
localparam int unsigned ReservePasses = 5;  // raw installs per round, more than the buffer holds
localparam int unsigned ReserveSweep = 40;  // fill latencies, one cycle apart
localparam int unsigned ReserveLatency = 100;
localparam int unsigned ReserveRelease = 120;  // cycles from the failed fill to the first B
localparam int unsigned ReserveRawPasses = 40;  // more than the buffer and the open writes hold

// Super-blocks of four dirty lines of size one, so that every raw line written into these
// sets evicts four lines.
task automatic reserve_fill_sets();
  for (int unsigned set = ReserveFirstSet; set < ReserveFirstSet + ReserveSets; set++) begin
    fill_dirty_small(set, 1);
  end
endtask

// The next raw line that evicts a super-block of dirty lines.
function automatic addr_t reserve_evicting_line(int unsigned index);
  return line_at(ReserveFirstSet + index % ReserveSets, 40 + index / ReserveSets, 0);
endfunction

task automatic reserve_hold_b(input bit hold);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_hold_b[slice] = hold;
  end
endtask

task automatic reserve_fail_fill(input addr_t address);
  mem_read_errors[key_of(address)] = 1;
  set_mode(key_of(address), ModeEither);
  read_line(address, 1);
  poke_bytes(address, 2);
endtask

// Raw lines written into sets of dirty raw lines evict one line each. With B held, the
// installs fill the buffer and its writes, and the last ones wait in T3. B is then let go, so
// entries come free one at a time and each waiting install takes the last one offered. The
// failed fill is read at the start of the round with a memory latency that grows by one
// cycle per round, so that its partial line arrives at every cycle of the drain.
task automatic test_wb_resv_part_last_free();
  int unsigned next;
  for (int unsigned set = ReserveFirstSet; set < ReserveFirstSet + ReserveSets; set++) begin
    fill_dirty_raw(set, 1);
  end
  reserve_watch_start();
  next = 0;
  for (int unsigned round = 0; round < ReserveSweep; round++) begin
    addr_t failing;
    failing = line_at(13 + round % 3, 60 + round / 3, round % SuperLines);
    set_memory(ReserveLatency + round, 1);
    reserve_hold_b(1'b1);
    reserve_fail_fill(failing);
    for (int unsigned pass = 0; pass < ReserveRawPasses; pass++) begin
      write_line(line_at(
                 ReserveFirstSet + next % ReserveSets, 40 + next / ReserveSets, next % SuperLines),
                 make_line(RawSize), 1 + pass % 8);
      next++;
    end
    clocks(ReserveRelease);
    reserve_hold_b(1'b0);
    wait_idle();
    set_mode(key_of(failing), ModeOkay);
  end
  reserve_watch_stop();
  stall_expect("partial lines taken", resv_part_takes, ReserveSweep);
  stall_expect("partial lines arriving as T3 takes the last offered entries", resv_last_free, 1);
  stall_expect("partial lines announced as T3 takes the last offered entries",
               resv_announced_last_free, 1);
  flush_and_compare();
endtask

// The buffer is full and T3 waits when the partial line arrives. AW is then let go at a rate
// that frees one entry every few cycles, so the partial line and the waiting installs want
// each entry that comes free.
task automatic test_wb_resv_part_same_entry();
  int unsigned next;
  reserve_fill_sets();
  set_memory(40, 0);
  reserve_watch_start();
  next = 0;
  for (int unsigned round = 0; round < ReserveRounds; round++) begin
    addr_t failing;
    failing = line_at(13 + round % 3, 80 + round / 3, (round + 1) % SuperLines);
    set_write_stalls(100, 100);
    for (int unsigned pass = 0; pass < ReservePasses; pass++) begin
      write_line(reserve_evicting_line(next), make_line(RawSize), 1 + pass);
      next++;
    end
    reserve_fail_fill(failing);
    clocks(100 + round);
    set_write_stalls(60 + round % 5 * 8, 0);
    wait_idle();
    set_write_stalls(0, 0);
    set_mode(key_of(failing), ModeOkay);
  end
  reserve_watch_stop();
  stall_expect("partial lines taken", resv_part_takes, ReserveRounds);
  stall_expect("cycles with one free entry, a partial line and T3 waiting", resv_one_free, 1);
  $display("such cycles in which the partial line took the entry: %0d", resv_one_free_part);
  flush_and_compare();
endtask

// Raw lines written into sets of dirty lines of size one carry a bound of eight write-backs
// and take four entries, so each leave withholds four entries for one cycle. Installs follow
// each other at a sweep of gaps while B comes back at a sweep of delays, so that a pass
// behind one that withheld entries finds the offer short without them. Every withheld entry
// must be offered again two cycles after the leave.
task automatic test_wb_resv_withheld_return();
  int unsigned next;
  reserve_fill_sets();
  reserve_watch_start();
  reserve_return_checks = 1'b1;
  next = 0;
  for (int unsigned round = 0; round < ReserveRounds; round++) begin
    set_memory(40, 1, 10 + round % 4 * 10);
    for (int unsigned pass = 0; pass < ReservePasses; pass++) begin
      write_line(reserve_evicting_line(next), make_line(RawSize), 1 + pass);
      next++;
      clocks(round % 5);
    end
    wait_idle();
  end
  reserve_watch_stop();
  set_memory(60);
  stall_expect("leaves whose limit exceeds their write-backs", resv_spare_leaves, 1);
  stall_expect("passes that needed the withheld entries and took them", resv_returned, 1);
  flush_and_compare();
endtask

// WATERMARK HOLD
// Below WB_HIGH, with free entries and a downstream read queued behind a stalled AR, no
// trigger of the drain holds, so the write-backs wait in the buffer until the read leaves.
task automatic test_wb_holds_below_high_mark();
  int unsigned writes_before;
  int unsigned writes_held;
  install_lines(12, 1, SetSlots / Regions, RawSize);
  writes_before = mem_writes[0];

  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_ar_stall_pct[slice] = 100;
  end
  read_line(line_at(13, 9, 0), 2);
  clocks(20);
  for (int unsigned index = 0; index < 4; index++) begin
    write_line(line_at(12, 9, index), make_line(RawSize), 1 + index);
  end
  clocks(400);
  writes_held = mem_writes[0] - writes_before;
  if (writes_held != 0) begin
    fail($sformatf("%0d write-backs left below WB_HIGH with a read queued", writes_held));
  end else begin
    $display("write-backs held below WB_HIGH with a read queued: 4 for 400 cycles");
  end

  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_ar_stall_pct[slice] = 0;
  end
  wait_idle();
  stall_expect("write-backs after the read left", mem_writes[0] - writes_before, 4);
  flush_and_compare();
endtask

`CF_TB_TEST("test_wb_offer_partial_lines", test_wb_offer_partial_lines())
`CF_TB_TEST("test_wb_offer_queue_stalled_leave", test_wb_offer_queue_stalled_leave())
`CF_TB_COVER_TEST("test_wb_offer_clean_own_writeback", test_wb_offer_clean_own_writeback())
`CF_TB_TEST("test_wb_offer_reset_waiting", test_wb_offer_reset_waiting())
`CF_TB_TEST("test_wb_resv_part_last_free", test_wb_resv_part_last_free())
`CF_TB_TEST("test_wb_resv_part_same_entry", test_wb_resv_part_same_entry())
`CF_TB_TEST("test_wb_resv_withheld_return", test_wb_resv_withheld_return())
`CF_TB_TEST("test_wb_holds_below_high_mark", test_wb_holds_below_high_mark())
`endif
