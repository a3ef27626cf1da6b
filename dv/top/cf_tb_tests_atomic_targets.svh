// ATOMIC TARGETS
localparam int unsigned AtomicRawLatency = 20;
localparam int unsigned AtomicCompressedLatency = 24;
localparam int unsigned TargetAtomicIds = 16;
localparam int unsigned AtomicWindow = 4000;
localparam int unsigned AtomicWarmup = 200;
localparam int unsigned AtomicCyclesPerRandom = 4;
localparam int unsigned CounterPerId = 8;
localparam int unsigned CyclesPerCounterAtomic = 16;
localparam int unsigned AtomicRunLimit = 10000;  // below the watchdog

// AT5: IDLE LATENCY
// Each type on its own cached line, one at a time. The cycles run from the AW handshake to
// the B handshake and to the R handshake, with B and R always ready.
task automatic test_atomic_target_idle_latency();
  int unsigned sizes[3] = '{RawSize, 0, 2};
  atomic_kind_e kinds[4] = '{AtomicStore, AtomicLoad, AtomicSwap, AtomicCompare};
  int unsigned reads_before;
  int unsigned worst[3];
  for (int unsigned kind_index = 0; kind_index < 3; kind_index++) begin
    for (int unsigned type_index = 0; type_index < 4; type_index++) begin
      write_line(line_at(11, 1 + kind_index, type_index), make_line(sizes[kind_index]),
                 1 + type_index);
    end
  end
  wait_idle();
  reads_before = mem_reads[0];
  for (int unsigned kind_index = 0; kind_index < 3; kind_index++) begin
    int unsigned target;
    string what;
    target = sizes[kind_index] == 2 ? AtomicCompressedLatency : AtomicRawLatency;
    what = sizes[kind_index] == RawSize ? "raw" : (sizes[kind_index] == 0 ? "zero" : "compressed");
    worst[kind_index] = 0;
    for (int unsigned type_index = 0; type_index < 4; type_index++) begin
      addr_t address;
      atomic_txn txn;
      address = line_at(11, 1 + kind_index, type_index);
      wait_idle(30);
      atomic_clear();
      if (kinds[type_index] == AtomicCompare) begin
        compare_issue(address, 3, 8, 1, {8{$urandom}}, 5);
      end else begin
        atomic_issue(address | 40'h08, kinds[type_index], 3, atomic_beat(), 5, AtomicAdd);
      end
      wait_idle();
      if (atomic_log.size() != 1) begin
        fail($sformatf("%s line: %0d atomics seen", what, atomic_log.size()));
        continue;
      end
      txn = atomic_log[0];
      if (txn.w_offer_cycle != txn.aw_cycle + 1) begin
        fail($sformatf("%s line: W beat offered %0d cycles after the AW handshake, 1 intended",
                       what, txn.w_offer_cycle - txn.aw_cycle));
      end
      $display("%s line, %s: B after %0d cycles%s (target %0d)", what, kinds[type_index].name(),
               txn.b_latency, txn.r_beats == 0 ? "" : (txn.r_done ? $sformatf(
               ", R after %0d", txn.r_latency) : ", no R"), target);
      if (!txn.b_done || txn.b_latency > target) begin
        fail($sformatf("%s line, %s: B after %0d cycles, target %0d", what,
                       kinds[type_index].name(), txn.b_latency, target));
      end
      if (txn.r_beats != 0 && !txn.r_done) begin
        fail($sformatf("%s line, %s: no R", what, kinds[type_index].name()));
      end else if (txn.r_beats != 0 && txn.r_latency > target) begin
        fail($sformatf("%s line, %s: R after %0d cycles, target %0d", what,
                       kinds[type_index].name(), txn.r_latency, target));
      end
      worst[kind_index] = txn.b_latency > worst[kind_index] ? txn.b_latency : worst[kind_index];
      worst[kind_index] = txn.r_latency > worst[kind_index] ? txn.r_latency : worst[kind_index];
    end
  end
  $display("idle atomic latency, worst of B and R: raw %0d, zero %0d, compressed %0d", worst[0],
           worst[1], worst[2]);
  expect_no_fill("idle atomics", reads_before);
  expect_reg(0, RegCntAtomic, 12, "CNT_ATOMIC");
  flush_and_compare();
endtask

// AT1: RANDOM THROUGHPUT
// Sixteen IDs keep one atomic each in flight on 64 cached lines, four in every set.
task automatic test_atomic_target_random_throughput();
  int unsigned issued[TargetAtomicIds];
  int unsigned reads_before;
  int unsigned start_cycle;
  int unsigned start_done;
  int unsigned done;
  for (int unsigned line = 0; line < 64; line++) begin
    write_line(line_at(line % TbSets, 300 + line / TbSets), make_line($urandom_range(RawSize)),
               1 + line % 8);
  end
  wait_idle();
  atomic_clear();
  reads_before = mem_reads[0];
  for (int unsigned id = 0; id < TargetAtomicIds; id++) begin
    issued[id] = 0;
  end
  start_cycle = cycle + AtomicWarmup;
  start_done = 0;
  while (cycle < start_cycle + AtomicWindow) begin
    if (cycle == start_cycle) begin
      start_done = atomic_done_total;
    end
    for (int unsigned id = 0; id < TargetAtomicIds; id++) begin
      if (issued[id] == atomic_done[id]) begin
        int unsigned line;
        line = $urandom_range(63);
        any_atomic(line_at(line % TbSets, 300 + line / TbSets), id);
        issued[id]++;
      end
    end
    @(posedge clk);
  end
  done = atomic_done_total - start_done;
  wait_idle();
  $display("random atomics: %0d completed in %0d cycles, one per %0d.%0d cycles (target %0d)",
           done, AtomicWindow, done == 0 ? 0 : AtomicWindow / done,
           done == 0 ? 0 : (AtomicWindow * 10 / done) % 10, AtomicCyclesPerRandom);
  if (done * AtomicCyclesPerRandom < AtomicWindow) begin
    fail($sformatf("%0d random atomics completed in %0d cycles, target one per %0d", done,
                   AtomicWindow, AtomicCyclesPerRandom));
  end
  expect_atomic_responses("random atomics", RespOkay);
  expect_no_fill("random atomics on cached lines", reads_before);
  flush_and_compare();
endtask

// CONTENDED COUNTER
// Every ID adds 1 to one 8-byte location, one ADD in flight per ID. The old values returned
// must be every count from 0 once.
task automatic test_atomic_target_contended_counter();
  addr_t address;
  int unsigned issued[TargetAtomicIds];
  int unsigned total;
  int unsigned first_cycle;
  int unsigned last_cycle;
  int unsigned reads_before;
  bit seen[int unsigned];
  address = line_at(4, 77);
  write_line(address, '0);
  wait_idle();
  atomic_clear();
  reads_before = mem_reads[0];
  total = TargetAtomicIds * CounterPerId;
  for (int unsigned id = 0; id < TargetAtomicIds; id++) begin
    issued[id] = 0;
  end
  first_cycle = cycle;
  while (atomic_done_total < total && cycle < first_cycle + AtomicRunLimit) begin
    for (int unsigned id = 0; id < TargetAtomicIds; id++) begin
      if (issued[id] < CounterPerId && issued[id] == atomic_done[id]) begin
        atomic_issue(address | 40'h08, AtomicLoad, 3, put_lanes('0, 8, 8, 256'(1)), id,
                     AtomicAdd);
        issued[id]++;
      end
    end
    @(posedge clk);
  end
  last_cycle = cycle;
  wait_idle();
  $display("contended counter: %0d atomics from %0d IDs in %0d cycles (target %0d)",
           atomic_done_total, TargetAtomicIds, last_cycle - first_cycle,
           total * CyclesPerCounterAtomic);
  if (atomic_done_total != total || (last_cycle - first_cycle) > total * CyclesPerCounterAtomic)
  begin
    fail($sformatf("contended counter: %0d of %0d atomics in %0d cycles, target one per %0d",
                   atomic_done_total, total, last_cycle - first_cycle, CyclesPerCounterAtomic));
  end
  for (int unsigned id = 0; id < TargetAtomicIds; id++) begin
    if (atomic_done[id] != CounterPerId) begin
      fail($sformatf("ID %0d completed %0d of %0d counter atomics", id, atomic_done[id],
                     CounterPerId));
    end
  end
  foreach (atomic_log[index]) begin
    longint unsigned old_value;
    old_value = 64'(beat_bytes(atomic_log[index].r_data, 8, 8));
    if (old_value >= total || seen.exists(int'(old_value))) begin
      fail($sformatf("counter returned %0d, twice or out of range", old_value));
    end
    seen[int'(old_value)] = 1;
  end
  if (seen.num() != total) begin
    fail($sformatf("counter returned %0d distinct values of %0d", seen.num(), total));
  end
  expect_atomic_responses("contended counter", RespOkay);
  expect_no_fill("contended counter", reads_before);
  expect_reg(0, RegCntAtomic, total, "CNT_ATOMIC");
  flush_and_compare();
endtask

`CF_TB_TEST("test_atomic_target_idle_latency", test_atomic_target_idle_latency())
`CF_TB_TEST("test_atomic_target_random_throughput", test_atomic_target_random_throughput())
`CF_TB_TEST("test_atomic_target_contended_counter", test_atomic_target_contended_counter())
