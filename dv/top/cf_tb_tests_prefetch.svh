// Directed tests of the super-block prefetcher, judged at the ports and through the counters.

// CONSTANTS
localparam logic [31:0] PfCtrlReset = 32'h2008_0F20;
localparam int unsigned DirectedQuietCycles = 64;  // downstream channels idle before a count
localparam int unsigned DirectedWaitLimit = 20000;
localparam int unsigned DirectedSlowMemory = 400;
localparam int unsigned DirectedIngressPrefetches = 4;
localparam int unsigned DirectedPassSlack = 96;  // added to an idle miss in the PF1 bound
localparam int unsigned DirectedQuota = 48;  // sub-blocks of partition 0 in the quota test

typedef struct {
  int unsigned issued;
  int unsigned dropped;
  int unsigned useful;
  int unsigned late;
  int unsigned useless;
  int unsigned failed;
  int unsigned read_hit;
  int unsigned read_miss;
  int unsigned write_hit;
  int unsigned write_miss;
  int unsigned merge;
  int unsigned fill;
  int unsigned ecc_corr;
  int unsigned ecc_uncorr;
  int unsigned read_error;
} directed_counts_t;

typedef enum int {
  BesideRead,
  BesidePartial,
  BesideFull,
  BesideSize
} beside_e;

// PORT WATCH
// Downstream reads of slice 0 per line, and the lines and super-blocks that upstream
// requests named since the last mark. A read of a line that no request named is a prefetch.
int unsigned directed_reads_of[key_t];
int unsigned directed_reads_out;  // downstream reads without their last beat
int unsigned directed_reads_out_max;
int unsigned directed_down_last;  // last cycle with a valid on a downstream channel
bit directed_named[key_t];  // lines of upstream requests since the mark
bit directed_named_block[key_t];  // their super-blocks
int unsigned directed_prefetch_reads;  // downstream reads of lines not named
int unsigned directed_foreign_reads;  // downstream reads of super-blocks not named
int unsigned directed_ar_cycles[int unsigned][$];  // open upstream reads per ID
bit directed_r_started[int unsigned];
int unsigned directed_latency[int unsigned];  // AR to first R beat, last read of each ID
bit directed_error[int unsigned];  // the last read of each ID had an error beat
int unsigned directed_first_ar;  // first upstream AR handshake after a reset
int unsigned directed_irq_cycles;  // cycles with irq_o high on slice 0

function automatic key_t directed_block(key_t key);
  return {key[KeyWidth-1:LineIndexWidth], LineIndexWidth'(0)};
endfunction

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    directed_reads_out = 0;
    directed_ar_cycles.delete();
    directed_r_started.delete();
    directed_first_ar = 0;
  end else begin
    // UPSTREAM
    if (s_arvalid[0] === 1'b1 && s_arready[0] === 1'b1) begin
      directed_named[key_of(f_araddr)] = 1'b1;
      directed_named_block[directed_block(key_of(f_araddr))] = 1'b1;
      directed_ar_cycles[int'(f_arid)].push_back(cycle);
      if (directed_first_ar == 0) begin
        directed_first_ar = cycle;
      end
    end
    if (s_awvalid[0] === 1'b1 && s_awready[0] === 1'b1) begin
      directed_named[key_of(f_awaddr)] = 1'b1;
      directed_named_block[directed_block(key_of(f_awaddr))] = 1'b1;
    end
    if (s_rvalid[0] === 1'b1 && s_rready[0] === 1'b1) begin
      int unsigned id;
      id = int'(s_rid[0]);
      if (directed_ar_cycles.exists(id) && directed_ar_cycles[id].size() != 0) begin
        if (!directed_r_started.exists(id) || !directed_r_started[id]) begin
          directed_latency[id] = cycle - directed_ar_cycles[id][0];
          directed_error[id] = 1'b0;
          directed_r_started[id] = 1'b1;
        end
        if (s_rresp[0] !== RespOkay) begin
          directed_error[id] = 1'b1;
        end
        if (s_rlast[0] === 1'b1) begin
          void'(directed_ar_cycles[id].pop_front());
          directed_r_started[id] = 1'b0;
        end
      end
    end

    // DOWNSTREAM
    if (g_slice[0].m_arvalid === 1'b1 && g_slice[0].m_arready === 1'b1) begin
      key_t key;
      key = key_of(g_slice[0].m_araddr);
      directed_reads_of[key] = directed_reads_of.exists(key) ? directed_reads_of[key] + 1 : 1;
      if (!directed_named.exists(key)) begin
        directed_prefetch_reads++;
      end
      if (!directed_named_block.exists(directed_block(key))) begin
        directed_foreign_reads++;
      end
      directed_reads_out++;
      if (directed_reads_out > directed_reads_out_max) begin
        directed_reads_out_max = directed_reads_out;
      end
    end
    if (g_slice[0].m_rvalid === 1'b1 && g_slice[0].m_rready === 1'b1 &&
        g_slice[0].m_rlast === 1'b1 && directed_reads_out != 0) begin
      directed_reads_out--;
    end
    if (g_slice[0].m_arvalid === 1'b1 || g_slice[0].m_rvalid === 1'b1 ||
        g_slice[0].m_awvalid === 1'b1 || g_slice[0].m_wvalid === 1'b1 ||
        g_slice[0].m_bvalid === 1'b1) begin
      directed_down_last = cycle;
    end
    if (irq[0] === 1'b1) begin
      directed_irq_cycles++;
    end
  end
end

// HELPERS
// Forgets the lines named so far, so that later reads of them count as prefetches again.
task automatic directed_mark();
  directed_named.delete();
  directed_named_block.delete();
  directed_prefetch_reads = 0;
  directed_foreign_reads  = 0;
endtask

function automatic int unsigned directed_reads(addr_t address);
  return directed_reads_of.exists(key_of(address)) ? directed_reads_of[key_of(address)] : 0;
endfunction

// Upstream idle and no valid on a downstream channel for a while, so that every prefetch
// has been filled and installed and every event has reached its counter.
task automatic directed_settle();
  int unsigned waited;
  wait_idle(2);
  waited = 0;
  while (cycle < directed_down_last + DirectedQuietCycles && waited < DirectedWaitLimit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= DirectedWaitLimit) begin
    fail("downstream channels did not become idle");
    summary();
  end
endtask

task automatic directed_wait_reads(input addr_t address, input int unsigned count);
  int unsigned waited;
  waited = 0;
  while (directed_reads(
      address
  ) < count && waited < DirectedWaitLimit) begin
    @(posedge clk);
    waited++;
  end
  if (directed_reads(address) < count) begin
    fail($sformatf(
         "line %h was read downstream %0d times, waited for %0d",
         key_of(
             address
         ),
         directed_reads(
             address
         ),
         count
         ));
    summary();
  end
endtask

task automatic directed_expect_reads(input addr_t address, input int unsigned expected,
                                     input string what);
  if (directed_reads(address) != expected) begin
    fail($sformatf(
         "%s: line %h read downstream %0d times, expected %0d",
         what,
         key_of(
             address
         ),
         directed_reads(
             address
         ),
         expected
         ));
  end
endtask

// Every line of the super-block but the skipped one was read downstream exactly once.
task automatic directed_expect_block(input int unsigned set, input int unsigned tag, input int skip,
                                     input string what);
  for (int line = 0; line < SuperLines; line++) begin
    if (line != skip) begin
      directed_expect_reads(line_at(set, tag, line), 1, what);
    end
  end
endtask

task automatic directed_read_counts(output directed_counts_t counts);
  read_counter(0, RegCntPfIssued, counts.issued);
  read_counter(0, RegCntPfDropped, counts.dropped);
  read_counter(0, RegCntPfUseful, counts.useful);
  read_counter(0, RegCntPfLate, counts.late);
  read_counter(0, RegCntPfUseless, counts.useless);
  read_counter(0, RegCntPfFailed, counts.failed);
  read_counter(0, RegCntReadHit, counts.read_hit);
  read_counter(0, RegCntReadMiss, counts.read_miss);
  read_counter(0, RegCntWriteHit, counts.write_hit);
  read_counter(0, RegCntWriteMiss, counts.write_miss);
  read_counter(0, RegCntMshrMerge, counts.merge);
  read_counter(0, RegCntFill, counts.fill);
  read_counter(0, RegCntEccCorr, counts.ecc_corr);
  read_counter(0, RegCntEccUncorr, counts.ecc_uncorr);
  read_counter(0, RegCntDownReadError, counts.read_error);
endtask

task automatic directed_expect(input string what, input int unsigned seen,
                               input int unsigned expected);
  if (seen != expected) begin
    fail($sformatf("%s is %0d, expected %0d", what, seen, expected));
  end
endtask

task automatic directed_expect_pf(input int unsigned issued, input int unsigned dropped,
                                  input int unsigned useful, input int unsigned late,
                                  input int unsigned useless, input int unsigned failed,
                                  input string when);
  directed_counts_t counts;
  directed_read_counts(counts);
  directed_expect($sformatf("%s: PF_ISSUED", when), counts.issued, issued);
  directed_expect($sformatf("%s: PF_DROPPED", when), counts.dropped, dropped);
  directed_expect($sformatf("%s: PF_USEFUL", when), counts.useful, useful);
  directed_expect($sformatf("%s: PF_LATE", when), counts.late, late);
  directed_expect($sformatf("%s: PF_USELESS", when), counts.useless, useless);
  directed_expect($sformatf("%s: PF_FAILED", when), counts.failed, failed);
endtask

// Memory contents of a line that is not touched yet, so that its size is known.
task automatic directed_seed(input addr_t address, input int unsigned size);
  if (lines.exists(key_of(address))) begin
    fail($sformatf("line %h was touched before its memory contents were set", key_of(address)));
  end
  mem_store[key_of(address)] = make_line(size);
endtask

function automatic int unsigned directed_block_size(int unsigned set, int unsigned tag);
  int unsigned total;
  total = 0;
  for (int unsigned line = 0; line < SuperLines; line++) begin
    total += ref_size(current_line(key_of(line_at(set, tag, line))));
  end
  return total;
endfunction

// With the prefetcher off, 40 misses behind a slow memory must reach every MSHR, so no
// credit was lost on the way.
task automatic directed_expect_all_credits(input int unsigned first_tag);
  prefetch_setup(0);
  set_memory(300);
  wait_idle();
  directed_reads_out_max = 0;
  for (int unsigned index = 0; index < 40; index++) begin
    read_line(line_at(index % TbSets, first_tag + index / TbSets, 3), 20 + index % 8);
  end
  directed_settle();
  directed_expect("downstream reads in flight at most", directed_reads_out_max, TbCfg.Mshrs);
  set_memory(20);
endtask

// PF1
task automatic test_pf_demand_passes_queued_prefetch();
  int unsigned baseline;
  int unsigned bound;
  set_memory(DirectedSlowMemory);
  prefetch_setup(1, 2, 4'b0001, 0, 32);

  // idle miss in partition 1, which does not prefetch
  read_part(line_at(1, 40, 0), 1, 40);
  directed_settle();
  baseline = directed_latency[40];
  bound = baseline + DirectedPassSlack;
  $display("idle miss: first R beat %0d cycles after AR", baseline);

  // prefetches held in the unit by a stream of partition 1 misses
  for (int unsigned index = 0; index < 24; index++) begin
    read_part(line_at(index % TbSets, 50 + index / TbSets, 2), 1, 10 + index % 8);
  end
  clocks(60);
  read_line(line_at(3, 60, 0), 41);
  clocks(8);
  read_line(line_at(3, 60, 1), 42);
  directed_settle();
  $display("read behind a queued prefetch: first R beat %0d cycles after AR (bound %0d)",
           directed_latency[42], bound);
  if (directed_latency[42] > bound) begin
    fail($sformatf(
         "read of a line with a queued prefetch took %0d cycles, bound %0d",
         directed_latency[42],
         bound
         ));
  end
  directed_expect_block(3, 60, -1, "unit queue");

  // the same with the stream right behind the trigger
  read_line(line_at(4, 61, 0), 41);
  clocks(2);
  for (int unsigned index = 0; index < 24; index++) begin
    read_part(line_at(index % TbSets, 52 + index / TbSets, 2), 1, 10 + index % 8);
  end
  clocks(20);
  read_line(line_at(4, 61, 1), 43);
  directed_settle();
  $display("read behind a prefetch beside a stream: first R beat %0d cycles after AR (bound %0d)",
           directed_latency[43], bound);
  if (directed_latency[43] > bound) begin
    fail($sformatf(
         "read of a line with a prefetch beside a stream took %0d cycles, bound %0d",
         directed_latency[43],
         bound
         ));
  end
  directed_expect_block(4, 61, -1, "stream behind the trigger");
  flush_and_compare();
endtask

// PF2
task automatic directed_write_joins(input bit full);
  addr_t target;
  int unsigned since;
  target = line_at(5, 9, 1);
  set_memory(200);
  reg_write(0, RegWbAge, 64);
  prefetch_setup(1, 2);

  // the write joins the prefetch entry while its fill is out
  read_line(line_at(5, 9, 0), 1);
  directed_wait_reads(target, 1);
  if (full) begin
    write_line(target, make_line(3), 2);
  end else begin
    poke_bytes(target, 2);
  end
  directed_settle();
  directed_expect_pf(3, 0, 0, 1, 0, 0, "write joined the prefetch");
  directed_expect_block(5, 9, -1, "after the join");

  // eviction must write the line back
  since = cycle;
  evict_by_filling(5, 20, 17);
  directed_settle();
  if (line_cached(0, key_of(target))) begin
    fail("the joined line was not evicted by the fill");
  end
  if (!line_sent_since(key_of(target), since)) begin
    fail("the evicted line with the joined write was not written back");
  end
  if (memory_line(key_of(target)) != current_line(key_of(target))) begin
    fail("memory lacks the write that joined the prefetch");
  end
  directed_expect_pf(3, 0, 0, 1, 2, 0, "after the eviction");
  read_line(target, 3);
  directed_settle();
  flush_and_compare();
endtask

task automatic test_pf_partial_write_joins();
  directed_write_joins(0);
endtask

task automatic test_pf_full_write_joins();
  directed_write_joins(1);
endtask

// PF3
task automatic test_pf_line_in_write_back_buffer();
  addr_t sent_line;
  addr_t queued_line;
  int unsigned since;
  sent_line   = line_at(7, 3, 1);
  queued_line = line_at(8, 4, 2);
  set_quota(0, 1, 0);
  prefetch_setup(1, 2);

  // write sent, its B held
  hold_line_b(sent_line, 1);
  since = cycle;
  write_past_quota(sent_line, make_line(2), 1);
  wait_line_sent(sent_line, since);
  read_line(line_at(7, 3, 0), 2);
  clocks(300);
  directed_expect_reads(sent_line, 0, "prefetch while the write has no B");
  directed_expect_block(7, 3, 1, "beside a sent write");
  hold_line_b(sent_line, 0);
  directed_settle();
  directed_expect_reads(sent_line, 0, "after the B");
  directed_expect_pf(2, 1, 0, 0, 0, 0, "sent write");

  // write queued, AW refused
  mem_aw_stall_pct[0] = 100;
  write_past_quota(queued_line, make_line(3), 3);
  clocks(50);
  read_line(line_at(8, 4, 0), 4);
  clocks(300);
  directed_expect_reads(queued_line, 0, "prefetch while the write is queued");
  directed_expect_block(8, 4, 2, "beside a queued write");
  mem_aw_stall_pct[0] = 0;
  directed_settle();
  directed_expect_reads(queued_line, 0, "after the write left");
  directed_expect_pf(4, 2, 0, 0, 0, 0, "queued write");

  // both lines come from memory with the write
  read_line(sent_line, 5);
  read_line(queued_line, 6);
  directed_settle();
  directed_expect_reads(sent_line, 1, "read after the write");
  directed_expect_reads(queued_line, 1, "read after the write");
  directed_expect_all_credits(100);
  flush_and_compare();
endtask

// BESIDE A REQUEST
// The request meets the prefetch of its line before, during or after the prefetch pass.
// Whatever the order, each line is read downstream once and one outcome is counted.
task automatic directed_beside_case(input beside_e kind, input int unsigned delay,
                                    input int unsigned set, input int unsigned tag);
  addr_t target;
  directed_counts_t first;
  directed_counts_t last;
  int unsigned target_reads;
  int unsigned late;
  int unsigned useful;
  string what;
  target = line_at(set, tag, 1);
  what   = $sformatf("%s at delay %0d", kind.name(), delay);
  if (kind == BesideSize) begin
    directed_seed(target, 1);
  end
  directed_read_counts(first);

  read_line(line_at(set, tag, 0), 1);
  clocks(delay);
  case (kind)
    BesideRead: read_line(target, 2);
    BesidePartial: poke_bytes(target, 2);
    BesideFull: write_line(target, make_line(3), 2);
    default: begin
      if (delay % 2 == 0) begin
        write_line(target, make_line(RawSize), 2);
      end else begin
        write_bytes(target, make_line(RawSize), 64'hFFFF_FFFF_0000_0000, 2);
      end
    end
  endcase
  directed_settle();
  directed_read_counts(last);

  late = last.late - first.late;
  useful = last.useful - first.useful;
  target_reads = directed_reads(target);
  directed_expect_block(set, tag, 1, what);
  directed_expect($sformatf("%s: PF_USELESS change", what), last.useless - first.useless, 0);
  directed_expect($sformatf("%s: PF_FAILED change", what), last.failed - first.failed, 0);
  directed_expect($sformatf("%s: CNT_MSHR_MERGE change", what), last.merge - first.merge, late);
  if (kind == BesideRead || kind == BesidePartial || (kind == BesideSize && delay % 2 == 1)) begin
    int unsigned misses;
    int unsigned hits;
    directed_expect_reads(target, 1, what);
    if (kind == BesideRead) begin
      misses = last.read_miss - first.read_miss - 1;
      hits   = last.read_hit - first.read_hit;
    end else begin
      misses = last.write_miss - first.write_miss;
      hits   = last.write_hit - first.write_hit;
      directed_expect($sformatf("%s: CNT_READ_MISS change", what), last.read_miss - first.read_miss,
                      1);
    end
    directed_expect($sformatf("%s: late, useful and missed", what), late + useful + misses, 1);
    directed_expect($sformatf("%s: hits beside useful", what), hits, useful);
    directed_expect($sformatf("%s: PF_ISSUED change", what), last.issued - first.issued,
                    3 - misses);
    directed_expect($sformatf("%s: CNT_FILL change", what), last.fill - first.fill, 4);
  end else begin
    // A full write that installs before the prefetch pass leaves nothing to fetch.
    if (target_reads > 1) begin
      fail($sformatf("%s: line %h read downstream %0d times", what, key_of(target), target_reads));
    end
    directed_expect($sformatf("%s: late and useful against fetches", what), late + useful,
                    target_reads);
    directed_expect($sformatf("%s: one outcome of the write", what),
                    late + last.write_hit - first.write_hit + last.write_miss - first.write_miss,
                    1);
    directed_expect($sformatf("%s: hits beside useful", what), last.write_hit - first.write_hit,
                    useful);
    directed_expect($sformatf("%s: PF_ISSUED change", what), last.issued - first.issued,
                    2 + target_reads);
    directed_expect($sformatf("%s: CNT_READ_MISS change", what), last.read_miss - first.read_miss,
                    1);
  end
  $display("%s: late %0d useful %0d, line read %0d times", what, late, useful, target_reads);
endtask

task automatic directed_beside(input beside_e kind);
  prefetch_setup(1, 2, 4'hF, 0, 32);
  for (int unsigned index = 0; index < 16; index++) begin
    directed_beside_case(kind, 4 * index, index, 10 + index);
  end
  for (int unsigned index = 0; index < 16; index++) begin
    read_line(line_at(index, 10 + index, 1), 3);
  end
  directed_settle();
  flush_and_compare();
endtask

task automatic test_pf_beside_read();
  directed_beside(BesideRead);
endtask

task automatic test_pf_beside_partial_write();
  directed_beside(BesidePartial);
endtask

task automatic test_pf_beside_full_write();
  directed_beside(BesideFull);
endtask

task automatic test_pf_beside_size_change();
  directed_beside(BesideSize);
endtask

// A clean line of partition 1 with a double error is read, so it answers SLVERR and is
// invalidated, while a miss in partition 0 on its super-block may prefetch it again.
task automatic test_pf_beside_ecc_invalidation();
  prefetch_setup(1, 2, 4'b0001, 0, 32);
  for (int unsigned index = 0; index < 12; index++) begin
    int unsigned set;
    int unsigned tag;
    addr_t target;
    directed_counts_t first;
    directed_counts_t last;
    string what;
    set = index % TbSets;
    tag = 30 + index;
    target = line_at(set, tag, 1);
    what = $sformatf("invalidation at delay %0d", 3 * index);
    directed_seed(target, 2);
    read_part(target, 1, 3);
    directed_settle();
    flip_stored_bit(target, 0, 5);
    flip_stored_bit(target, 0, 9, flip_actor);
    set_mode(key_of(target), ModeSlvErr);
    directed_read_counts(first);

    read_line(target, 4);
    clocks(3 * index);
    read_line(line_at(set, tag, 0), 5);
    directed_settle();
    set_mode(key_of(target), ModeOkay);
    read_line(target, 6);
    directed_settle();
    directed_read_counts(last);

    directed_expect_reads(target, 2, what);
    directed_expect_block(set, tag, 1, what);
    directed_expect($sformatf("%s: CNT_ECC_UNCORR change", what),
                    last.ecc_uncorr - first.ecc_uncorr, 1);
    directed_expect($sformatf("%s: CNT_FILL change", what), last.fill - first.fill, 4);
    directed_expect($sformatf("%s: prefetches and misses", what),
                    last.issued - first.issued + last.read_miss - first.read_miss, 4);
    directed_expect($sformatf("%s: PF_USEFUL change", what), last.useful - first.useful,
                    last.issued - first.issued - 2);
    directed_expect($sformatf("%s: PF_USELESS change", what), last.useless - first.useless, 0);
    $display("%s: line prefetched again %0d", what, last.issued - first.issued - 2);
  end
  flush_and_compare();
endtask

// Scrub passes run while the prefetches install. A single error in a prefetched line is
// corrected and the line stays, a double error in a clean prefetched line removes it unused.
task automatic test_pf_beside_scrub();
  addr_t corrected;
  addr_t removed;
  corrected = line_at(5, 12, 2);
  removed   = line_at(6, 13, 3);
  for (int unsigned line = 1; line < SuperLines; line++) begin
    directed_seed(line_at(5, 12, line), 2);
    directed_seed(line_at(6, 13, line), 2);
  end
  prefetch_setup(1, 2);
  scrub_start(1);
  read_line(line_at(5, 12, 0), 1);
  read_line(line_at(6, 13, 0), 2);
  directed_settle();
  directed_expect_block(5, 12, -1, "prefetch under scrub");
  directed_expect_block(6, 13, -1, "prefetch under scrub");
  directed_expect_pf(6, 0, 0, 0, 0, 0, "prefetch under scrub");

  flip_stored_bit(corrected, 0, 7);
  flip_stored_bit(removed, 0, 7);
  flip_stored_bit(removed, 0, 8, flip_actor);
  scrub_wait_sweep();
  scrub_wait_sweep();
  scrub_stop();
  directed_settle();
  expect_reg(0, RegCntEccCorr, 1, "CNT_ECC_CORR");
  expect_reg(0, RegCntEccUncorr, 1, "CNT_ECC_UNCORR");
  directed_expect_pf(6, 0, 0, 0, 1, 0, "after the scrub");

  read_line(corrected, 3);
  read_line(removed, 4);
  directed_settle();
  directed_expect_reads(corrected, 1, "corrected line read");
  directed_expect_reads(removed, 2, "removed line read");
  directed_expect_pf(6, 0, 1, 0, 1, 0, "after the reads");
  flush_and_compare();
endtask

// CREDITS
// Partition 1 misses hold credits, then a partition 0 miss triggers. Its prefetches may be
// inserted only while nine credits are free, and must all go once the misses return.
task automatic directed_credit_case(input int unsigned held, input int unsigned set,
                                    input int unsigned tag, input bit insert);
  int unsigned early;
  for (int unsigned index = 0; index < held; index++) begin
    read_part(line_at(index % TbSets, tag + 1 + index / TbSets, 2), 1, 10 + index % 8);
  end
  clocks(80);
  read_line(line_at(set, tag, 0), 30);
  clocks(250);
  early = 0;
  for (int unsigned line = 1; line < SuperLines; line++) begin
    early += directed_reads(line_at(set, tag, line));
  end
  $display("%0d credits free after the trigger: %0d prefetch reads before the misses returned",
           TbCfg.Mshrs - held - 1, early);
  if (insert && early == 0) begin
    fail($sformatf("no prefetch inserted with %0d credits free", TbCfg.Mshrs - held - 1));
  end
  if (!insert && early != 0) begin
    fail($sformatf("%0d prefetches inserted with %0d credits free", early, TbCfg.Mshrs - held - 1));
  end
  directed_settle();
  directed_expect_block(set, tag, -1, "after the misses returned");
endtask

task automatic test_pf_credits_short();
  set_memory(500);
  prefetch_setup(1, 2, 4'b0001, 0, 32);
  directed_credit_case(TbCfg.Mshrs - PrefetchMinCredits, 2, 40, 0);
  directed_credit_case(TbCfg.Mshrs - PrefetchMinCredits - 1, 3, 50, 1);
  directed_credit_case(TbCfg.Mshrs - PrefetchMinCredits, 4, 60, 0);
  directed_expect_pf(9, 0, 0, 0, 0, 0, "after three triggers");
  directed_expect_all_credits(100);
  flush_and_compare();
endtask

// FAILED FILLS
task automatic test_pf_failed_fill_alone();
  addr_t target;
  directed_counts_t first;
  directed_counts_t last;
  int unsigned reads_before;
  target = line_at(9, 6, 2);
  set_memory(100);
  reg_write(0, RegIrqEnable, 32'h1F);
  prefetch_setup(1, 2);
  mem_read_errors[key_of(target)] = 1;
  directed_irq_cycles = 0;
  reads_before = up_reads_done;
  read_line(line_at(9, 6, 0), 1);
  directed_settle();
  directed_expect_block(9, 6, -1, "failed prefetch");
  directed_expect("upstream reads answered", up_reads_done - reads_before, 1);
  directed_expect_pf(3, 0, 0, 0, 0, 1, "failed prefetch");
  expect_bits(0, RegErrInfo, 32'h1, 32'h0, "ERR_INFO.VALID after a failed prefetch");
  expect_bits(0, RegIrqStatus, 32'h1F, 32'h0, "IRQ_STATUS after a failed prefetch");
  directed_expect("cycles with irq_o high", directed_irq_cycles, 0);

  // the line was not installed
  directed_read_counts(first);
  read_line(target, 2);
  directed_settle();
  directed_read_counts(last);
  directed_expect_reads(target, 2, "read after the failed prefetch");
  directed_expect("CNT_READ_MISS change", last.read_miss - first.read_miss, 1);
  if (directed_error[2]) begin
    fail("the read after a failed prefetch was answered with an error");
  end
  reg_write(0, RegIrqEnable, 32'h0);
  flush_and_compare();
endtask

task automatic test_pf_failed_fill_joined();
  addr_t target;
  target = line_at(10, 6, 1);
  set_memory(200);
  prefetch_setup(1, 2);
  mem_read_errors[key_of(target)] = 1;
  set_mode(key_of(target), ModeSlvErr);
  read_line(line_at(10, 6, 0), 1);
  directed_wait_reads(target, 1);
  read_line(target, 2);
  directed_settle();
  if (!directed_error[2]) begin
    fail("the read that joined a failed prefetch fill was answered OKAY");
  end
  directed_expect_pf(3, 0, 0, 1, 0, 0, "failed fill with a target");
  expect_reg(0, RegCntDownReadError, 1, "CNT_DOWN_READ_ERROR");
  expect_bits(0, RegIrqStatus, 32'(IrqFillError), 32'(IrqFillError), "IRQ_STATUS.FILL_ERROR");
  expect_error_log(target, ErrFill);
  clear_error_log();
  reg_write(0, RegIrqStatus, 32'h1F);

  set_mode(key_of(target), ModeOkay);
  read_line(target, 3);
  directed_settle();
  directed_expect_reads(target, 2, "read after the failed fill");
  if (directed_error[3]) begin
    fail("the read after the failed fill was answered with an error");
  end
  flush_and_compare();
endtask

// FLUSH AND POWER-DOWN
// Misses behind a slow memory leave prefetches in flight and, once credits are short, in the
// unit's queue. The operation starts when nothing could be inserted for a while, so only the
// prefetches already waiting in the ingress queue may still read memory.
task automatic directed_quiet_case(input bit power);
  int unsigned earlier;
  int unsigned later;
  for (int unsigned index = 0; index < 16; index++) begin
    write_line(line_at(index % 8, 70 + index / 8, index % SuperLines), make_line(1 + index % 4),
               1 + index % 8);
  end
  wait_idle();
  set_memory(DirectedSlowMemory);
  prefetch_setup(1, 2, 4'hF, 0, 32);
  if (power) begin
    reg_write(0, RegIrqEnable, 32'(IrqPowerDone));
  end
  directed_mark();
  for (int unsigned index = 0; index < 24; index++) begin
    read_line(line_at(index % TbSets, 40 + index / TbSets, 0), 1 + index % 8);
    clocks(3);
  end
  clocks(150);
  earlier = directed_prefetch_reads;
  $display("%0d prefetch reads before the operation", earlier);
  if (earlier == 0) begin
    fail("no prefetch was in flight when the operation started");
  end

  if (power) begin
    power_request(4'b1000);
    power_wait_done(4'b1000);
  end else begin
    maint_start(0, MaintCleanInvalidate, ScopeAll);
    wait_maint_done(0);
  end
  directed_settle();
  later = directed_prefetch_reads - earlier;
  $display("%0d prefetch reads after the operation started", later);
  if (later > DirectedIngressPrefetches) begin
    fail($sformatf(
         "%0d prefetch reads after the operation started, at most %0d may wait in ingress",
         later,
         DirectedIngressPrefetches
         ));
  end

  // the unit starts again
  set_memory(20);
  read_line(line_at(12, 90, 0), 9);
  directed_settle();
  directed_expect_block(12, 90, -1, "first trigger after the operation");
  if (power) begin
    power_request(4'b0000);
    power_wait_done(4'b0000);
    reg_write(0, RegIrqEnable, 32'h0);
  end
  flush_and_compare();
endtask

task automatic test_pf_flush_in_flight();
  directed_quiet_case(0);
endtask

task automatic test_pf_power_down_in_flight();
  directed_quiet_case(1);
endtask

// QUOTA
task automatic test_pf_quota();
  int unsigned kept;
  int unsigned highest;
  bit traffic_done;
  prefetch_setup(1, 2, 4'hF, 0, 32);

  // prefetch installs belong to the partition of their trigger
  read_part(line_at(0, 70, 0), 2, 1);
  directed_settle();
  directed_expect_block(0, 70, -1, "trigger in partition 2");
  expect_occupancy(0, 2, directed_block_size(0, 70), "super-block prefetched for partition 2");

  // lines of partition 1 that partition 0 must not replace
  for (int unsigned index = 0; index < 8; index++) begin
    write_part(line_at(index, 80, index % SuperLines), make_line(2), 1, 1 + index);
  end
  directed_settle();
  read_occupancy(0, 1, kept);

  // partition 0 runs into its quota with prefetches on
  set_quota(0, 0, DirectedQuota);
  highest = 0;
  traffic_done = 0;
  fork
    begin
      // At most eight super-blocks per set, so that no super-tag of another partition is taken.
      for (int unsigned index = 0; index < 192; index++) begin
        read_part(line_at(index % 8, 90 + (index / 8) % 6, (index / 48) % SuperLines), 0,
                  1 + index % 8);
        if (index % 4 == 3) begin
          clocks(10);
        end
      end
      directed_settle();
      traffic_done = 1;
    end
    begin
      while (!traffic_done) begin
        int unsigned occupancy;
        read_occupancy(0, 0, occupancy);
        if (occupancy > highest) begin
          highest = occupancy;
        end
        clocks(8);
      end
    end
  join
  $display("partition 0 held at most %0d sub-blocks under a quota of %0d", highest, DirectedQuota);
  if (highest > DirectedQuota) begin
    fail($sformatf(
         "partition 0 grew to %0d sub-blocks over its quota of %0d", highest, DirectedQuota));
  end
  if (highest < DirectedQuota / 2) begin
    fail($sformatf("partition 0 reached only %0d sub-blocks, the quota was not tested", highest));
  end
  expect_occupancy(0, 1, kept, "partition 1 beside partition 0 at quota");
  begin
    directed_counts_t counts;
    directed_read_counts(counts);
    if (counts.issued <= 3) begin
      fail("no prefetch issued for partition 0");
    end
  end
  set_quota(0, 0, 64 * TbSets);
  flush_and_compare();
endtask

// RESET
task automatic test_pf_reset_queued();
  set_memory(300);
  prefetch_setup(1, 2, 4'hF, 0, 32);
  directed_mark();
  for (int unsigned index = 0; index < 20; index++) begin
    read_line(line_at(index % TbSets, 30 + index / TbSets, 0), 1 + index % 8);
    clocks(2);
  end
  clocks(100);
  if (directed_prefetch_reads == 0) begin
    fail("no prefetch was in flight at the reset");
  end
  apply_reset();
  wait_init();

  // registers and counters are back at reset
  expect_reg(0, RegPfCtrl, PfCtrlReset, "PF_CTRL after reset");
  expect_reg(0, RegPfStatus, 0, "PF_STATUS after reset");
  directed_expect_pf(0, 0, 0, 0, 0, 0, "after reset");

  // nothing from before the reset is fetched, with the unit off
  directed_mark();
  for (int unsigned index = 0; index < 20; index++) begin
    read_line(line_at(index % TbSets, 50 + index / TbSets, 0), 1 + index % 8);
  end
  directed_settle();
  directed_expect("prefetch reads with the unit off", directed_prefetch_reads, 0);

  // nor once it is on again
  prefetch_setup(1, 2, 4'hF, 0, 32);
  expect_reg(0, RegPfStatus, 2, "PF_STATUS after enable");
  for (int unsigned index = 0; index < 20; index++) begin
    read_line(line_at(index % TbSets, 70 + index / TbSets, index % 2), 1 + index % 8);
    if (index % 3 == 0) begin
      poke_bytes(line_at(index % TbSets, 75 + index / TbSets, 2), 9);
    end
  end
  directed_settle();
  if (directed_prefetch_reads == 0) begin
    fail("no prefetch after the unit was enabled again");
  end
  directed_expect("downstream reads of super-blocks not requested since the reset",
                  directed_foreign_reads, 0);
  flush_and_compare();
endtask

// The read is presented through the reset and PF_CTRL is written in the first cycle that the
// APB port serves, so the first miss after initialization must be prefetched around.
task automatic test_pf_trigger_after_reset();
  logic [31:0] value;
  int unsigned release_cycle;
  int unsigned enabled_cycle;
  prefetch_setup(1, 2);
  read_line(line_at(3, 8, 0), 1);
  directed_settle();
  directed_expect_block(3, 8, -1, "before the reset");

  #(ClockPeriod / 3);
  rst_n = 1'b0;
  u_master.flush();
  reset_model();
  resets++;
  clocks(3);
  read_line(line_at(4, 9, 0), 1);
  #(ClockPeriod / 3);
  rst_n = 1'b1;
  release_cycle = cycle;
  value = (32'(1) << PfEnableShift) | (32'(2) << PfMaxDegreeShift) |
      (32'('hF) << PfPartMaskShift) | (32'(8) << PfLowShift) | (32'(32) << PfHighShift);
  reg_write(0, RegPfCtrl, value);
  enabled_cycle = cycle;
  wait_init();
  while (directed_first_ar == 0 && cycle < release_cycle + 200) begin
    @(posedge clk);
  end
  $display("PF_CTRL written at edge %0d, first AR at edge %0d after the reset release",
           enabled_cycle - release_cycle, directed_first_ar - release_cycle);
  if (directed_first_ar == 0 || directed_first_ar < enabled_cycle) begin
    fail("the first AR after the reset came before PF_CTRL was written");
  end
  directed_settle();
  directed_expect_block(4, 9, -1, "first miss after the reset");
  directed_expect_pf(3, 0, 0, 0, 0, 0, "first miss after the reset");
  flush_and_compare();
endtask

// COUNTERS
task automatic test_pf_useful_and_useless();
  prefetch_setup(1, 2);
  expect_reg(0, RegPfStatus, 2, "PF_STATUS after enable");
  read_line(line_at(2, 5, 0), 1);
  directed_settle();
  directed_expect_block(2, 5, -1, "prefetched super-block");
  directed_expect_pf(3, 0, 0, 0, 0, 0, "prefetch");

  // first and second demand hits
  read_line(line_at(2, 5, 1), 2);
  directed_settle();
  directed_expect_pf(3, 0, 1, 0, 0, 0, "first read hit");
  read_line(line_at(2, 5, 1), 3);
  directed_settle();
  directed_expect_pf(3, 0, 1, 0, 0, 0, "second read hit");
  poke_bytes(line_at(2, 5, 2), 4);
  directed_settle();
  poke_bytes(line_at(2, 5, 2), 4);
  directed_settle();
  directed_expect_pf(3, 0, 2, 0, 0, 0, "partial write hits");
  write_line(line_at(2, 5, 3), make_line(1), 5);
  directed_settle();
  read_line(line_at(2, 5, 3), 6);
  directed_settle();
  directed_expect_pf(3, 0, 3, 0, 0, 0, "full write and read hit");
  directed_expect_block(2, 5, -1, "after the hits");

  // unused lines leave by invalidation and by eviction
  read_line(line_at(6, 7, 0), 7);
  directed_settle();
  directed_expect_block(6, 7, -1, "second prefetched super-block");
  maint_start(0, MaintInvalidate, ScopeAddress, line_at(6, 7, 1), line_at(6, 7, 1));
  wait_maint_done(0);
  directed_settle();
  directed_expect_pf(6, 0, 3, 0, 1, 0, "invalidation of an unused line");
  evict_by_filling(6, 20, 17);
  directed_settle();
  directed_expect_pf(6, 0, 3, 0, 3, 0, "eviction of unused lines");
  for (int unsigned line = 1; line < SuperLines; line++) begin
    read_line(line_at(6, 7, line), 8);
  end
  directed_settle();
  for (int unsigned line = 1; line < SuperLines; line++) begin
    directed_expect_reads(line_at(6, 7, line), 2, "read after the unused line left");
  end
  flush_and_compare();
endtask

task automatic test_pf_partition_mask();
  prefetch_setup(1, 2, 4'b0101);
  for (int unsigned part = 0; part < Partitions; part++) begin
    read_part(line_at(3, 10 + part, 0), part, 1 + part);
    directed_settle();
    for (int unsigned line = 1; line < SuperLines; line++) begin
      directed_expect_reads(line_at(3, 10 + part, line), part % 2 == 0 ? 1 : 0, $sformatf(
                            "miss in partition %0d", part));
    end
  end
  directed_expect_pf(6, 0, 0, 0, 0, 0, "misses in four partitions");
  expect_occupancy(0, 2, directed_block_size(3, 12), "partition 2 with its prefetches");
  expect_occupancy(0, 1, ref_size(current_line(key_of(line_at(3, 11, 0)))),
                   "partition 1 without prefetches");

  // the unit off
  prefetch_setup(0, 2, 4'hF);
  read_line(line_at(4, 30, 0), 5);
  directed_settle();
  for (int unsigned line = 1; line < SuperLines; line++) begin
    directed_expect_reads(line_at(4, 30, line), 0, "miss with the unit off");
  end
  directed_expect_pf(6, 0, 0, 0, 0, 0, "miss with the unit off");
  flush_and_compare();
endtask

`CF_TB_TEST("test_pf_demand_passes_queued_prefetch", test_pf_demand_passes_queued_prefetch())
`CF_TB_TEST("test_pf_partial_write_joins", test_pf_partial_write_joins())
`CF_TB_TEST("test_pf_full_write_joins", test_pf_full_write_joins())
`CF_TB_TEST("test_pf_line_in_write_back_buffer", test_pf_line_in_write_back_buffer())
`CF_TB_TEST("test_pf_beside_read", test_pf_beside_read())
`CF_TB_TEST("test_pf_beside_partial_write", test_pf_beside_partial_write())
`CF_TB_TEST("test_pf_beside_full_write", test_pf_beside_full_write())
`CF_TB_TEST("test_pf_beside_size_change", test_pf_beside_size_change())
`CF_TB_TEST("test_pf_beside_ecc_invalidation", test_pf_beside_ecc_invalidation())
`CF_TB_TEST("test_pf_beside_scrub", test_pf_beside_scrub())
`CF_TB_TEST("test_pf_credits_short", test_pf_credits_short())
`CF_TB_TEST("test_pf_failed_fill_alone", test_pf_failed_fill_alone())
`CF_TB_TEST("test_pf_failed_fill_joined", test_pf_failed_fill_joined())
`CF_TB_TEST("test_pf_flush_in_flight", test_pf_flush_in_flight())
`CF_TB_TEST("test_pf_power_down_in_flight", test_pf_power_down_in_flight())
`CF_TB_TEST("test_pf_quota", test_pf_quota())
`CF_TB_TEST("test_pf_reset_queued", test_pf_reset_queued())
`CF_TB_TEST("test_pf_trigger_after_reset", test_pf_trigger_after_reset())
`CF_TB_TEST("test_pf_useful_and_useless", test_pf_useful_and_useless())
`CF_TB_TEST("test_pf_partition_mask", test_pf_partition_mask())
