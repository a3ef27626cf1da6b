// Write trackers: requests that meet a sent write, errors on B, all trackers busy and reset.

localparam int unsigned TrackerWaitLimit = 3000;
localparam int unsigned TrackerHold = 200;  // cycles a B stays held once its write was sent
localparam int unsigned SentWritebacks = TbCfg.WbufTrackers;
localparam int unsigned QueuedWritebacks = TbCfg.WbufEntries / 2;

// TRACKER OBSERVATION
// Lines allocated to and taken from the data entries of slice 0, from the wiring between its
// units. Without drops, allocations less takes are the entries that hold data.
int unsigned tracker_allocs;
int unsigned tracker_takes;
int unsigned tracker_allocs_full;  // allocations while every tracker is busy
int unsigned tracker_entries_max;  // entries holding data at once while every tracker is busy

`ifndef CF_NETLIST
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    tracker_allocs = 0;
    tracker_takes  = 0;
  end else begin
    int unsigned allocations;
    allocations = $countones(g_slice[0].u_slice.wb_alloc_valid);
    tracker_allocs += allocations;
    if (g_slice[0].u_slice.wb_req_valid === 1'b1 && g_slice[0].u_slice.wb_req_ready === 1'b1) begin
      tracker_takes++;
    end
    if (mem_writes_out[0] >= TbCfg.WbufTrackers) begin
      tracker_allocs_full += allocations;
      if (tracker_allocs - tracker_takes > tracker_entries_max) begin
        tracker_entries_max = tracker_allocs - tracker_takes;
      end
    end
  end
end
`endif

task automatic tracker_watch_clear();
  tracker_allocs_full = 0;
  tracker_entries_max = 0;
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_writes_out_max[slice] = 0;
  end
endtask

// HELPERS
function automatic bit line_sent_since(key_t key, int unsigned since);
  return mem_write_done.exists(key) && mem_write_done[key] >= since;
endfunction

function automatic bit line_b_since(key_t key, int unsigned since);
  return mem_b_cycle.exists(key) && mem_b_cycle[key] >= since;
endfunction

function automatic bit line_read_since(key_t key, int unsigned since);
  return mem_ar_cycle.exists(key) && mem_ar_cycle[key] >= since;
endfunction

// Waits until memory has the AW and both W beats of a write of the line.
task automatic wait_line_sent(input addr_t address, input int unsigned since);
  int unsigned waited;
  waited = 0;
  while (!line_sent_since(
      key_of(address), since
  ) && waited < TrackerWaitLimit) begin
    @(posedge clk);
    waited++;
  end
  if (!line_sent_since(key_of(address), since)) begin
    fail($sformatf("no downstream write of %h within %0d cycles", key_of(address), TrackerWaitLimit
         ));
  end
endtask

task automatic wait_writes_out(input int unsigned count);
  int unsigned waited;
  waited = 0;
  while (mem_writes_out[0] < count && waited < TrackerWaitLimit) begin
    @(posedge clk);
    waited++;
  end
  if (mem_writes_out[0] < count) begin
    fail($sformatf("%0d downstream writes outstanding, %0d expected", mem_writes_out[0], count));
  end
endtask

// A full write of partition 1 at a quota of zero is never placed, so it leaves through the
// write-back buffer at once, and its line stays absent from the cache.
task automatic write_past_quota(input addr_t address, input line_t data, input int unsigned id);
  write_line(address, data, id, 1);
endtask

task automatic hold_line_b(input addr_t address, input bit hold);
  if (hold) begin
    mem_hold_b_line[key_of(address)] = 1'b1;
  end else begin
    mem_hold_b_line.delete(key_of(address));
  end
endtask

// The line leaves the cache through a write-back whose B is held until released: written
// past the quota (how 0) or cleaned and invalidated by address (how 1).
task automatic send_line_held(input addr_t address, input int unsigned how,
                              output int unsigned since);
  hold_line_b(address, 1);
  if (how == 0) begin
    since = cycle;
    write_past_quota(address, make_line(2), 1);
  end else begin
    write_line(address, make_line(3), 1);
    wait_idle();
    since = cycle;
    maint_start(0, MaintCleanInvalidate, ScopeAddress, address, address);
  end
  wait_line_sent(address, since);
endtask

// The downstream read of the line comes after the B of its write.
task automatic expect_read_after_b(input addr_t address, input int unsigned since);
  key_t key;
  key = key_of(address);
  if (!line_read_since(key, since)) begin
    fail($sformatf("no downstream read of %h after its write-back", key));
  end else if (!line_b_since(key, since) || mem_ar_cycle[key] <= mem_b_cycle[key]) begin
    fail($sformatf(
         "downstream read of %h in cycle %0d, its write's B in cycle %0d",
         key,
         mem_ar_cycle[key],
         line_b_since(
             key, since
         ) ? mem_b_cycle[key] : 0
         ));
  end
endtask

// READ OF A SENT LINE
// The read waits for the B and reads memory, which already holds the written line. Nothing
// is forwarded, because the buffer no longer holds the data.
task automatic test_tracker_read_sent_line();
  int unsigned reached;
  int unsigned forwards_before;
  int unsigned forwards_after;
  reached = 0;
  set_quota(0, 1, 0);
  read_counter(0, RegCntForward, forwards_before);
  for (int unsigned round = 0; round < 4; round++) begin
    addr_t address;
    int unsigned since;
    address = line_at(2 + round, 10 + round, round % SuperLines);
    send_line_held(address, round % 2, since);
    clocks(round * 3);
    if (line_sent_since(key_of(address), since) && !line_b_since(key_of(address), since)) begin
      reached++;
    end
    read_line(address, 4 + round);
    clocks(TrackerHold);
    if (reads_open == 0) begin
      fail($sformatf("read of %h answered while its sent write had no B", key_of(address)));
    end
    if (line_read_since(key_of(address), since)) begin
      fail($sformatf("downstream read of %h while its write had no B", key_of(address)));
    end
    hold_line_b(address, 0);
    wait_idle();
    if (round % 2 == 1) begin
      wait_maint_done(0);
    end
    expect_read_after_b(address, since);
  end
  read_counter(0, RegCntForward, forwards_after);
  if (forwards_after != forwards_before) begin
    fail($sformatf("%0d forwards from writes already sent", forwards_after - forwards_before));
  end
  stall_expect("reads of a line whose write was sent without B", reached, 4);
  set_quota(0, 1, 64 * TbSets);
  flush_and_compare();
endtask

// PARTIAL WRITE OF A SENT LINE
// The write is acknowledged when it joins its miss, waits for the B, and merges onto the line
// read from memory. The merged line must reach memory.
task automatic test_tracker_partial_write_sent_line();
  int unsigned reached;
  reached = 0;
  set_quota(0, 1, 0);
  for (int unsigned round = 0; round < 4; round++) begin
    addr_t address;
    int unsigned since;
    address = line_at(6 + round, 20 + round, (round + 1) % SuperLines);
    send_line_held(address, round % 2, since);
    if (line_sent_since(key_of(address), since) && !line_b_since(key_of(address), since)) begin
      reached++;
    end
    poke_bytes(address, 4 + round);
    if (round >= 2) begin
      read_line(address, 8 + round);
    end
    clocks(TrackerHold);
    if (writes_open != 0) begin
      fail($sformatf(
           "partial write of %h not acknowledged while its line's write had no B", key_of(address)
           ));
    end
    if (line_read_since(key_of(address), since)) begin
      fail($sformatf("downstream read of %h while its write had no B", key_of(address)));
    end
    hold_line_b(address, 0);
    wait_idle();
    if (round % 2 == 1) begin
      wait_maint_done(0);
    end
    expect_read_after_b(address, since);
    clean_line(address);
    if (memory_line(key_of(address)) != current_line(key_of(address))) begin
      fail($sformatf("memory of %h after the clean lacks the merged partial write", key_of(address)
           ));
    end
  end
  stall_expect("partial writes of a line whose write was sent without B", reached, 4);
  set_quota(0, 1, 64 * TbSets);
  flush_and_compare();
endtask

// CLEAN OF A SENT LINE
// MAINT_STATUS.DONE stays low while the B is held: for a dirty cached line whose own
// write-back the clean sends, for a line already evicted whose write was sent before the
// clean started, and for an evicted line written again while its first write has no B, whose
// newer write-back must wait for that B and then reach memory before DONE.
task automatic test_tracker_clean_waits_for_b();
  int unsigned reached;
  int unsigned second_writes;
  reached = 0;
  second_writes = 0;
  set_quota(0, 1, 0);
  for (int unsigned round = 0; round < 6; round++) begin
    addr_t address;
    int unsigned since;
    int unsigned held_until;
    logic [31:0] status;
    address = line_at(10 + round, 30 + round, round % SuperLines);
    hold_line_b(address, 1);
    since = cycle;
    case (round % 3)
      0: begin
        write_line(address, make_line(1 + round % 3), 1);
        wait_idle();
        since = cycle;
        maint_start(0, MaintClean, ScopeAddress, address, address);
        wait_line_sent(address, since);
      end
      1: begin
        write_past_quota(address, make_line(1 + round % 3), 1);
        wait_line_sent(address, since);
        maint_start(0, MaintClean, ScopeAddress, address, address);
      end
      default: begin
        write_past_quota(address, make_line(2), 1);
        wait_line_sent(address, since);
        write_past_quota(address, make_line(RawSize), 2);
        wait_idle();
        maint_start(0, MaintClean, ScopeAddress, address, address);
      end
    endcase
    held_until = cycle + TrackerHold;
    while (cycle < held_until) begin
      reg_read(0, RegMaintStatus, status);
      if (line_b_since(key_of(address), since)) begin
        fail($sformatf("B of %h came while it was held", key_of(address)));
      end else if (status[1] === 1'b1) begin
        fail($sformatf("clean of %h reported DONE while its sent write had no B", key_of(address)));
      end else begin
        reached++;
      end
    end
    if (round % 3 == 2 && mem_line_writes[key_of(address)] != 1) begin
      fail($sformatf(
           "%0d writes of %h reached memory while the first had no B",
           mem_line_writes[key_of(
               address
           )],
           key_of(
               address
           )
           ));
    end
    hold_line_b(address, 0);
    wait_maint_done(0);
    if (!line_b_since(key_of(address), since)) begin
      fail($sformatf("clean of %h reported DONE before the B of its write", key_of(address)));
    end
    if (round % 3 == 2) begin
      second_writes += mem_line_writes[key_of(address)] - 1;
    end
    if (memory_line(key_of(address)) != current_line(key_of(address))) begin
      fail($sformatf("memory lacks %h after its clean", key_of(address)));
    end
  end
  stall_expect("polls of a clean waiting for a held B", reached, 6);
  stall_expect("newer write-backs sent after the held B", second_writes, 2);
  set_quota(0, 1, 64 * TbSets);
  flush_and_compare();
endtask

// ERROR ON THE B OF A SENT LINE
// Three other writes are outstanding with their B held, so that the tracker that answers
// with an error is not the only one busy. The error is counted, logged with the line's
// address and raises WB_ERROR. An evicted line then reads memory's old contents. A line
// that its clean left cached keeps its data as a clean line and is not written back again.
task automatic test_tracker_writeback_error();
  addr_t others[3];
  addr_t evicted;
  addr_t cleaned;
  line_t old_evicted;
  line_t old_cleaned;
  int unsigned errors_base;
  int unsigned since;
  int unsigned reached;
  logic [31:0] status;
  evicted = line_at(12, 40, 1);
  cleaned = line_at(13, 41, 2);
  old_evicted = memory_line(key_of(evicted));
  old_cleaned = memory_line(key_of(cleaned));
  reached = 0;
  clear_error_log(1);
  reg_write(0, RegIrqStatus, 32'h1F);
  reg_write(0, RegIrqEnable, 32'(IrqWbError));
  read_counter(0, RegCntDownWriteError, errors_base);
  set_quota(0, 1, 0);

  // evicted line, its B answered SLVERR after the others were sent
  for (int unsigned index = 0; index < 3; index++) begin
    others[index] = line_at(12 + index, 50 + index, index);
    hold_line_b(others[index], 1);
    since = cycle;
    write_past_quota(others[index], make_line(1 + index), 2 + index);
    wait_line_sent(others[index], since);
  end
  hold_line_b(evicted, 1);
  mem_write_errors[key_of(evicted)] = 1;
  since = cycle;
  write_past_quota(evicted, make_line(3), 5);
  wait_line_sent(evicted, since);
  if (mem_writes_out[0] >= 4 && !line_b_since(key_of(evicted), since)) begin
    reached++;
  end
  clocks(20);
  hold_line_b(evicted, 0);
  clocks(40);
  if (!line_b_since(key_of(evicted), since)) begin
    fail("the B with an error did not pass the held ones");
  end
  expect_reg(0, RegCntDownWriteError, errors_base + 1, "CNT_DOWN_WRITE_ERROR");
  expect_error_log(evicted, ErrWriteBack);
  reg_read(0, RegIrqStatus, status);
  if (status[4:0] !== IrqWbError) begin
    fail($sformatf(
         "IRQ_STATUS reads %h after the failed write-back, expected WB_ERROR alone", status & 32'h1F
         ));
  end
  if (irq[0] !== 1'b1) begin
    fail("irq_o low with WB_ERROR set and enabled");
  end
  for (int unsigned index = 0; index < 3; index++) begin
    hold_line_b(others[index], 0);
  end
  wait_idle();
  if (memory_line(key_of(evicted)) != old_evicted) begin
    fail("memory changed by a write answered SLVERR");
  end
  read_line(evicted, 6);
  wait_idle();
  reg_write(0, RegIrqStatus, 32'(IrqWbError));
  clear_error_log(1);

  // cached line, cleaned with a failing write-back
  write_line(cleaned, make_line(2), 7);
  wait_idle();
  mem_write_errors[key_of(cleaned)] = 1;
  mem_error_kept[key_of(cleaned)]   = 1'b1;
  hold_line_b(cleaned, 1);
  since = cycle;
  maint_start(0, MaintClean, ScopeAddress, cleaned, cleaned);
  wait_line_sent(cleaned, since);
  if (!line_b_since(key_of(cleaned), since)) begin
    reached++;
  end
  clocks(40);
  hold_line_b(cleaned, 0);
  wait_maint_done(0);
  expect_reg(0, RegCntDownWriteError, errors_base + 2, "CNT_DOWN_WRITE_ERROR");
  expect_error_log(cleaned, ErrWriteBack);
  if (irq[0] !== 1'b1) begin
    fail("irq_o low after the second failed write-back");
  end
  read_line(cleaned, 8);
  wait_idle();
  clean_line(cleaned);
  wait_idle();
  expect_line_writes(cleaned, 1, "clean of the line left clean by the failed write-back");
  if (memory_line(key_of(cleaned)) != old_cleaned) begin
    fail("a clean line was written back after its failed write-back");
  end

  // once written again, the line reaches memory whole
  poke_bytes(cleaned, 9);
  wait_idle();
  clean_line(cleaned);
  expect_line_writes(cleaned, 2, "clean after a new write");
  if (memory_line(key_of(cleaned)) != current_line(key_of(cleaned))) begin
    fail($sformatf("line %h not in memory after its clean", key_of(cleaned)));
  end
  reg_write(0, RegIrqStatus, 32'(IrqWbError));
  clocks(2);
  if (irq[0] !== 1'b0) begin
    fail("irq_o high after WB_ERROR was cleared");
  end
  reg_write(0, RegIrqEnable, 32'h0);
  clear_error_log(1);
  mem_error_kept.delete();
  stall_expect("errors on the B of a write whose data had left", reached, 2);
  set_quota(0, 1, 64 * TbSets);
  flush_and_compare();
endtask

// ALL TRACKERS BUSY
// With every B held, the first sixteen write-backs take every tracker and no seventeenth AW
// follows. Later write-backs wait in the data entries, and read hits still pass T3. Once
// the entries run out too, the rest wait, and everything drains when B resumes.
task automatic test_tracker_all_busy();
  int unsigned count;
  int unsigned reads_done;
  tracker_watch_clear();
  for (int unsigned line = 0; line < SuperLines; line++) begin
    read_line(line_at(1, 2, line), 1 + line);
    read_line(line_at(2, 2, line), 5 + line);
  end
  wait_idle();
  set_quota(0, 1, 0);
  mem_hold_b[0] = 1'b1;
  count = 0;

  // every tracker
  for (int unsigned index = 0; index < SentWritebacks; index++) begin
    write_past_quota(line_at(index % TbSets, 60 + index / TbSets, index % SuperLines), make_line(
                     1 + index % 3), 1 + index % 8);
    count++;
  end
  wait_writes_out(TbCfg.WbufTrackers);

  // data entries, while T3 still serves hits
  for (int unsigned index = 0; index < QueuedWritebacks; index++) begin
    write_past_quota(line_at(index % TbSets, 62, 1 + index % 3), make_line(2), 9 + index % 4);
    count++;
  end
  wait_idle();
  reads_done = up_reads_done;
  for (int unsigned line = 0; line < SuperLines; line++) begin
    read_line(line_at(1, 2, line), 1 + line);
    read_line(line_at(2, 2, line), 5 + line);
  end
  wait_idle();
  if (mem_writes_out[0] != TbCfg.WbufTrackers) begin
    fail($sformatf(
         "%0d downstream writes outstanding while B is held, %0d expected",
         mem_writes_out[0],
         TbCfg.WbufTrackers
         ));
  end
  stall_expect("read hits answered while every tracker was busy", up_reads_done - reads_done,
               2 * SuperLines);

  // entries run out
  for (int unsigned index = 0; index < TbCfg.WbufEntries; index++) begin
    write_past_quota(line_at(index % TbSets, 63, index % SuperLines), make_line(1), 13 + index % 2);
    count++;
  end
  clocks(TrackerHold);
  if (mem_writes_out_max[0] != TbCfg.WbufTrackers) begin
    fail($sformatf(
         "%0d downstream writes outstanding at most, %0d trackers",
         mem_writes_out_max[0],
         TbCfg.WbufTrackers
         ));
  end
`ifndef CF_NETLIST
  stall_expect("write-backs allocated while every tracker was busy", tracker_allocs_full,
               QueuedWritebacks);
  if (tracker_entries_max != TbCfg.WbufEntries) begin
    fail($sformatf(
         "%0d data entries held lines while every tracker was busy, %0d expected",
         tracker_entries_max,
         TbCfg.WbufEntries
         ));
  end else begin
    $display("data entries holding lines while every tracker was busy: %0d", tracker_entries_max);
  end
`endif

  // B resumes
  mem_hold_b[0] = 1'b0;
  wait_idle();
  clocks(100);
  if (mem_writes_out[0] != 0) begin
    fail($sformatf("%0d downstream writes still outstanding after the drain", mem_writes_out[0]));
  end
  $display("%0d write-backs sent, %0d outstanding at most", count, mem_writes_out_max[0]);
  set_quota(0, 1, 64 * TbSets);
  flush_and_compare();
endtask

// RESET WITH TRACKERS BUSY
// Traffic on dirty lines and write-backs with their B held keep trackers busy when reset
// falls. A read and a write wait at the port through the reset, so the first cycle after
// initialization accepts them, and the write-backs that follow start from fresh trackers.
task automatic test_tracker_reset_busy();
  int unsigned release_cycle;
  int unsigned busy;
  addr_t read_address;
  addr_t write_address;
  bit ar_taken;
  bit aw_taken;
  int unsigned ar_edge;
  int unsigned aw_edge;
  read_address  = line_at(3, 5);
  write_address = line_at(4, 6, 1);
  write_line(read_address, make_line(2), 1);
  wait_idle();
  set_quota(0, 1, 0);
  mem_hold_b[0] = 1'b1;
  for (int unsigned index = 0; index < 12; index++) begin
    write_past_quota(line_at(index % TbSets, 70, index % SuperLines), make_line(2), 1 + index % 8);
    write_line(line_at((index + 5) % TbSets, 71, index % SuperLines), make_line(RawSize),
               9 + index % 4);
    poke_bytes(line_at((index + 7) % TbSets, 72), 13);
  end
  wait_writes_out(8);
  clocks(20);
  busy = mem_writes_out[0];

  // reset with the requests waiting
  #(ClockPeriod / 3);
  rst_n = 1'b0;
  u_master.flush();
  reset_model();
  resets++;
  mem_hold_b[0] = 1'b0;
  mem_hold_b_line.delete();
  clocks(3);
  read_line(read_address, 2);
  write_line(write_address, make_line(1), 3);
  #(ClockPeriod / 3);
  rst_n = 1'b1;
  @(posedge clk);
  release_cycle = cycle;
  ar_taken = 1'b0;
  aw_taken = 1'b0;
  ar_edge = 0;
  aw_edge = 0;
  while (!(ar_taken && aw_taken) && cycle < release_cycle + 200) begin
    if (!ar_taken && s_arvalid[0] === 1'b1 && s_arready[0] === 1'b1) begin
      ar_taken = 1'b1;
      ar_edge  = cycle - release_cycle + 1;
    end
    if (!aw_taken && s_awvalid[0] === 1'b1 && s_awready[0] === 1'b1) begin
      aw_taken = 1'b1;
      aw_edge  = cycle - release_cycle + 1;
    end
    @(posedge clk);
  end
  $display("reset with %0d writes outstanding, first AR at edge %0d and AW at edge %0d", busy,
           ar_edge, aw_edge);
  if (!ar_taken || ar_edge < 2 + TbSets || ar_edge > 2 + TbSets + 5) begin
    fail($sformatf(
         "AR accepted at edge %0d after the reset release, expected %0d to %0d",
         ar_edge,
         2 + TbSets,
         2 + TbSets + 5
         ));
  end
  if (!aw_taken || aw_edge < 2 + TbSets || aw_edge > 2 + TbSets + 5) begin
    fail($sformatf(
         "AW accepted at edge %0d after the reset release, expected %0d to %0d",
         aw_edge,
         2 + TbSets,
         2 + TbSets + 5
         ));
  end
  stall_expect("downstream writes outstanding at the reset", busy, 8);
  wait_idle();

  // write-backs after the reset, some with their B held
  tracker_watch_clear();
  set_quota(0, 1, 0);
  for (int unsigned index = 0; index < 20; index++) begin
    if (index % 5 == 0) begin
      hold_line_b(line_at(index % TbSets, 73, index % SuperLines), 1);
    end
    write_past_quota(line_at(index % TbSets, 73, index % SuperLines), make_line(1 + index % 3),
                     1 + index % 8);
  end
  clocks(TrackerHold);
  mem_hold_b_line.delete();
  wait_idle();
  read_line(write_address, 4);
  read_line(line_at(0, 73), 5);
  wait_idle();
  set_quota(0, 1, 64 * TbSets);
  flush_and_compare();
endtask

`CF_TB_TEST("test_tracker_read_sent_line", test_tracker_read_sent_line())
`CF_TB_TEST("test_tracker_partial_write_sent_line", test_tracker_partial_write_sent_line())
`CF_TB_COVER_TEST("test_tracker_clean_waits_for_b", test_tracker_clean_waits_for_b())
`CF_TB_TEST("test_tracker_writeback_error", test_tracker_writeback_error())
`CF_TB_TEST("test_tracker_all_busy", test_tracker_all_busy())
`CF_TB_TEST("test_tracker_reset_busy", test_tracker_reset_busy())
