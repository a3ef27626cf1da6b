// PREFETCHER TARGETS
localparam int unsigned PfWaitLimit = 20000;
localparam int unsigned PfQuietCycles = 100;  // no downstream AR for this long ends a settle
localparam int unsigned StreamReads = 256;
localparam int unsigned StreamFoundPct = 70;
localparam int unsigned StreamLatencyCutPct = 40;
localparam int unsigned StreamOffTag = 300;
localparam int unsigned StreamOnTag = 310;
localparam int unsigned StreamOtherSlice = 3;  // both select bits set
localparam int unsigned SparseIds = 16;
localparam int unsigned SparseDepth = 4;  // reads in flight per ID
localparam int unsigned SparseBlocks = 16 * TbSets * SetSlots / RawSize;
localparam int unsigned SparseTag = 1000;
localparam int unsigned SparseWarmup = 2000;
localparam int unsigned SparseCycles = 12000;
localparam int unsigned SparseLimitPct = 10;
localparam int unsigned ThrottleSparseIds = 4;
localparam int unsigned ThrottleSparseDepth = 1;  // reads in flight per ID
localparam int unsigned ThrottleSparseCycles = 30000;
localparam int unsigned ThrottleDropTag = 400;
localparam int unsigned ThrottleWalkTag = 500;
localparam int unsigned WalkStreams = 16;
localparam int unsigned WalkFirstId = 16;
localparam int unsigned PfLow = 8;
localparam int unsigned PfHigh = 32;

// PORT VIEW OF ONE SLICE
// A downstream read of a line that no demand read has asked for yet is counted as a
// prefetch. A demand read finds its line when that line's last downstream AR came before the
// demand's own AR, which is decided when its last R beat is taken. The view watches slice 0
// unless a test selects another before its first read.
int unsigned pf_slice = 0;
logic [Slices-1:0] pf_down_ar;
key_t pf_down_key[Slices];

for (genvar slice = 0; slice < Slices; slice++) begin : g_pf_down
  assign pf_down_ar[slice] = g_slice[slice].m_arvalid === 1'b1 &&
      g_slice[slice].m_arready === 1'b1;
  assign pf_down_key[slice] = key_of(g_slice[slice].m_araddr);
end

int unsigned pf_first_demand[key_t];  // cycle of the first demand AR of a line
int unsigned pf_open_ar[UpIds][$];  // AR cycle of each open read, per ID
key_t pf_open_key[UpIds][$];
int unsigned pf_pushed[UpIds];
int unsigned pf_done[UpIds];
int unsigned pf_prefetch_reads;
int unsigned pf_demand_reads;
int unsigned pf_found;  // first demand reads of a line that found it
int unsigned pf_last_down_ar;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    for (int unsigned id = 0; id < UpIds; id++) begin
      pf_open_ar[id].delete();
      pf_open_key[id].delete();
      pf_pushed[id] = 0;
      pf_done[id]   = 0;
    end
  end else begin
    if (s_arvalid[pf_slice] === 1'b1 && s_arready[pf_slice] === 1'b1) begin
      key_t key;
      key = key_of(f_araddr);
      if (!pf_first_demand.exists(key)) begin
        pf_first_demand[key] = cycle;
      end
      pf_open_ar[f_arid].push_back(cycle);
      pf_open_key[f_arid].push_back(key);
    end

    if (pf_down_ar[pf_slice]) begin
      if (pf_first_demand.exists(pf_down_key[pf_slice])) begin
        pf_demand_reads++;
      end else begin
        pf_prefetch_reads++;
      end
      pf_last_down_ar = cycle;
    end

    if (s_rvalid[pf_slice] === 1'b1 && s_rready[pf_slice] === 1'b1 &&
        s_rlast[pf_slice] === 1'b1 && pf_open_key[s_rid[pf_slice]].size() != 0) begin
      key_t key;
      int unsigned ar_cycle;
      key = pf_open_key[s_rid[pf_slice]].pop_front();
      ar_cycle = pf_open_ar[s_rid[pf_slice]].pop_front();
      if (pf_first_demand[key] == ar_cycle && mem_ar_cycle.exists(
              key
          ) && mem_ar_cycle[key] < ar_cycle) begin
        pf_found++;
      end
      pf_done[s_rid[pf_slice]]++;
    end
  end
end

// HELPERS
task automatic pf_read(input addr_t address, input int unsigned id);
  read_line(address, id);
  pf_pushed[id]++;
endtask

function automatic int unsigned pf_in_flight(input int unsigned id);
  return pf_pushed[id] - pf_done[id];
endfunction

task automatic pf_wait_reads(input int unsigned id);
  int unsigned waited;
  waited = 0;
  while (pf_in_flight(
      id
  ) != 0 && waited < PfWaitLimit) begin
    @(posedge clk);
    waited++;
  end
  if (pf_in_flight(id) != 0) begin
    report_open();
    fail($sformatf("%0d reads of ID %0d not answered", pf_in_flight(id), id));
    summary();
  end
endtask

// Waits until upstream traffic has drained and the watched slice has no downstream read left.
task automatic pf_settle();
  int unsigned waited;
  wait_idle(0);
  waited = 0;
  while ((cycle - pf_last_down_ar < PfQuietCycles ||
          mem_r_beats[pf_slice] != 2 * mem_reads[pf_slice]) && waited < PfWaitLimit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= PfWaitLimit) begin
    fail($sformatf("downstream reads of slice %0d did not settle", pf_slice));
    summary();
  end
endtask

function automatic int unsigned percent_of(input int unsigned part, input int unsigned whole);
  return whole == 0 ? 0 : part * 100 / whole;
endfunction

task automatic read_degree(output int unsigned degree);
  logic [31:0] value;
  reg_read(pf_slice, RegPfStatus, value);
  degree = int'(value[1:0]);
endtask

task automatic expect_degree(input int unsigned expected, input string when);
  int unsigned degree;
  read_degree(degree);
  if (degree != expected) begin
    fail($sformatf("PF_STATUS.DEGREE reads %0d %s, expected %0d", degree, when, expected));
  end else begin
    $display("PF_STATUS.DEGREE %0d %s", degree, when);
  end
endtask

// SEQUENTIAL STREAM
// The lines of the watched slice in order of their line address, so that every fourth read
// opens a new super-block. Returns the reads that found their line and the summed latency.
task automatic sequential_stream(input int unsigned first_tag, output int unsigned found,
                                 output longint unsigned latency_sum);
  int unsigned found_before;
  found_before = pf_found;
  latency_sum  = 0;
  for (int unsigned index = 0; index < StreamReads; index++) begin
    addr_t address;
    address = line_at((index / SuperLines) % TbSets, first_tag + index / (SuperLines * TbSets),
                      index % SuperLines, pf_slice);
    pf_read(address, 3);
    pf_wait_reads(3);
    latency_sum += last_read_latency;
  end
  found = pf_found - found_before;
endtask

task automatic test_pf_sequential_stream(input int unsigned slice = 0);
  int unsigned off_found;
  int unsigned on_found;
  longint unsigned off_sum;
  longint unsigned on_sum;
  real off_mean;
  real on_mean;
  real cut_pct;

  active[slice] = 1'b1;
  pf_slice = slice;
  set_memory(60);
  sequential_stream(StreamOffTag, off_found, off_sum);
  pf_settle();
  if (off_found != 0) begin
    fail($sformatf("%0d reads found their line with the prefetcher off", off_found));
  end

  // Both runs start from an empty slice.
  maint_start(slice, MaintCleanInvalidate, ScopeAll);
  wait_maint_done(slice);
  prefetch_setup(1, 2);
  sequential_stream(StreamOnTag, on_found, on_sum);
  pf_settle();

  off_mean = real'(off_sum) / real'(StreamReads);
  on_mean  = real'(on_sum) / real'(StreamReads);
  cut_pct  = off_mean > 0.0 ? 100.0 * (off_mean - on_mean) / off_mean : 0.0;
  $display("%s",
           $sformatf(
               {"sequential stream on slice %0d: %0d of %0d reads found their line (%0d%%, ",
                "target %0d%%), mean AR to first R %0.1f cycles at degree 2 against %0.1f off, ",
                "%0.1f%% lower (target %0d%%)"}, slice, on_found, StreamReads,
                 percent_of(on_found, StreamReads), StreamFoundPct, on_mean, off_mean, cut_pct,
                 StreamLatencyCutPct));
  if (on_found * 100 < StreamFoundPct * StreamReads) begin
    fail($sformatf("only %0d of %0d stream reads found their line", on_found, StreamReads));
  end
  if (cut_pct < real'(StreamLatencyCutPct)) begin
    fail($sformatf("mean stream latency falls by %0.1f%% only", cut_pct));
  end
  flush_and_compare();
endtask

// RANDOM SPARSE TRAFFIC
// Every super-block of the footprint is only ever read at one line, so each prefetch is
// useless and every downstream read of another line is a prefetch.
function automatic int unsigned sparse_line(input int unsigned block);
  return hash32(longint'(block) + 64'h5EED) % SuperLines;
endfunction

task automatic test_pf_random_sparse_traffic();
  int unsigned start_cycle;
  int unsigned prefetch_start;
  int unsigned demand_start;
  int unsigned prefetches;
  int unsigned misses;
  int unsigned reads;
  int unsigned degree;
  bit warm;

  set_memory(60);
  prefetch_setup(1, 2);
  start_cycle = cycle;
  reads = 0;
  warm = 0;
  while (cycle - start_cycle < SparseCycles) begin
    if (!warm && cycle - start_cycle >= SparseWarmup) begin
      warm = 1;
      prefetch_start = pf_prefetch_reads;
      demand_start = pf_demand_reads;
    end
    for (int unsigned id = 0; id < SparseIds; id++) begin
      while (pf_in_flight(
          id
      ) < SparseDepth) begin
        int unsigned block;
        block = $urandom_range(SparseBlocks - 1);
        pf_read(line_at(block % TbSets, SparseTag + block / TbSets, sparse_line(block)), id);
        reads++;
      end
    end
    @(posedge clk);
  end
  pf_settle();

  prefetches = pf_prefetch_reads - prefetch_start;
  misses = pf_demand_reads - demand_start;
  read_degree(degree);
  $display("%s",
           $sformatf(
               {"random sparse traffic: %0d reads, after cycle %0d %0d prefetch reads against ",
                "%0d demand misses (%0.1f%%, limit %0d%%), %0d prefetch reads before, degree %0d ",
                "at the end"}, reads, SparseWarmup, prefetches, misses,
                 misses == 0 ? 0.0 : 100.0 * real'(prefetches) / real'(misses), SparseLimitPct,
                 prefetch_start, degree));
  if (misses == 0) begin
    fail("no demand misses after the warm-up");
  end else if (prefetches * 100 >= SparseLimitPct * misses) begin
    fail($sformatf(
         "%0d prefetch reads reach %0d%% of %0d demand misses",
         prefetches,
         percent_of(
             prefetches, misses
         ),
         misses
         ));
  end
  finish_test();
endtask

// SPARSE TRAFFIC WITH THE THROTTLE
// The same sparse reads, but only four in flight, so that the prefetches of every miss find
// their credits and the first window of 64 issued prefetches ends early. None of them can be
// used, so that window sets the degree to 0 and no later window raises it. A second process
// polls CNT_PF_ISSUED to find the end of the first window, and PF_STATUS from then on.
task automatic test_pf_sparse_throttle();
  logic [31:0] value;
  int unsigned issued_base;
  int unsigned issued;
  int unsigned window_cycle;
  int unsigned prefetch_start;
  int unsigned demand_start;
  int unsigned prefetches;
  int unsigned misses;
  int unsigned reads;
  int unsigned degree_reads;
  int unsigned degree_wrong;
  int unsigned degree;
  bit window_ended;
  bit traffic_done;

  set_memory(60);
  reg_read(0, RegCntPfIssued, value);
  issued_base = value;
  prefetch_setup(1, 2);
  expect_degree(2, "after ENABLE");
  reads = 0;
  degree_reads = 0;
  degree_wrong = 0;
  window_ended = 0;
  traffic_done = 0;

  fork
    begin
      int unsigned start_cycle;
      start_cycle = cycle;
      while (cycle - start_cycle < ThrottleSparseCycles) begin
        for (int unsigned id = 0; id < ThrottleSparseIds; id++) begin
          while (pf_in_flight(
              id
          ) < ThrottleSparseDepth) begin
            int unsigned block;
            block = $urandom_range(SparseBlocks - 1);
            pf_read(line_at(block % TbSets, SparseTag + block / TbSets, sparse_line(block)), id);
            reads++;
          end
        end
        @(posedge clk);
      end
      traffic_done = 1;
    end
    begin
      while (!traffic_done) begin
        if (!window_ended) begin
          reg_read(0, RegCntPfIssued, value);
          if (value - issued_base >= PrefetchWindow) begin
            window_ended   = 1;
            window_cycle   = cycle;
            prefetch_start = pf_prefetch_reads;
            demand_start   = pf_demand_reads;
          end
        end else begin
          read_degree(degree);
          degree_reads++;
          if (degree != 0) begin
            if (degree_wrong == 0) begin
              fail($sformatf(
                   "PF_STATUS.DEGREE reads %0d after the first window, expected 0", degree));
            end
            degree_wrong++;
          end
        end
      end
    end
  join
  pf_settle();

  reg_read(0, RegCntPfIssued, value);
  issued = value - issued_base;
  if (!window_ended) begin
    fail($sformatf(
         "the first throttle window never ended: %0d prefetches issued in %0d reads", issued, reads
         ));
    finish_test();
  end
  expect_degree(0, "at the end of the sparse traffic");
  prefetches = pf_prefetch_reads - prefetch_start;
  misses = pf_demand_reads - demand_start;
  $display("%s",
           $sformatf(
               {"sparse traffic with the throttle: %0d reads, first window ended in cycle %0d, ",
                "%0d prefetches issued (%0d windows), after the first window %0d prefetch reads ",
                "against %0d demand misses (%0.1f%%, limit %0d%%), degree read %0d times, %0d ",
                "of them not 0"}, reads, window_cycle, issued, issued / PrefetchWindow,
                 prefetches, misses,
                 misses == 0 ? 0.0 : 100.0 * real'(prefetches) / real'(misses), SparseLimitPct,
                 degree_reads, degree_wrong));
  if (degree_reads == 0) begin
    fail("PF_STATUS was never read after the first window");
  end
  if (misses == 0) begin
    fail("no demand misses after the first window");
  end else if (prefetches * 100 >= SparseLimitPct * misses) begin
    fail($sformatf(
         "%0d prefetch reads after the first window reach %0d%% of %0d demand misses",
         prefetches,
         percent_of(
             prefetches, misses
         ),
         misses
         ));
  end
  finish_test();
endtask

// THROTTLE
// Sixteen streams, one read in flight each, read the lines of their own super-blocks in
// order, so that every prefetch is read soon after it is issued. Runs until slice 0 has
// made the given number of prefetch reads.
int unsigned walk_block[WalkStreams];
int unsigned walk_line [WalkStreams];
int unsigned walk_next;

task automatic walk_start();
  for (int unsigned stream = 0; stream < WalkStreams; stream++) begin
    walk_block[stream] = stream;
    walk_line[stream]  = 0;
  end
  walk_next = WalkStreams;
endtask

task automatic walk_until(input int unsigned prefetch_reads);
  int unsigned waited;
  waited = 0;
  while (pf_prefetch_reads < prefetch_reads && waited < 2 * PfWaitLimit) begin
    for (int unsigned stream = 0; stream < WalkStreams; stream++) begin
      if (pf_in_flight(WalkFirstId + stream) == 0) begin
        pf_read(line_at(
                walk_block[stream] % TbSets,
                ThrottleWalkTag + walk_block[stream] / TbSets,
                walk_line[stream]
                ), WalkFirstId + stream);
        walk_line[stream]++;
        if (walk_line[stream] == SuperLines) begin
          walk_line[stream]  = 0;
          walk_block[stream] = walk_next;
          walk_next++;
        end
      end
    end
    @(posedge clk);
    waited++;
  end
  if (pf_prefetch_reads < prefetch_reads) begin
    fail($sformatf("the walk made %0d prefetch reads of %0d", pf_prefetch_reads, prefetch_reads));
    summary();
  end
  pf_settle();
endtask

// After the first window only windows of useful prefetches end, so the degree rises by one
// per window up to the cap.
function automatic int unsigned degree_after(input int unsigned windows, input int unsigned cap);
  if (windows == 0) begin
    return cap;
  end
  return windows - 1 < cap ? windows - 1 : cap;
endfunction

task automatic test_pf_throttle_window_drop();
  int unsigned base;
  int unsigned found_base;
  int unsigned issued;
  int unsigned windows;
  int unsigned misses;
  int unsigned degree;
  bit short_seen;

  set_memory(60);
  walk_start();
  prefetch_setup(1, 2, 'hF, PfLow, PfHigh);
  expect_degree(2, "after ENABLE");
  base = pf_prefetch_reads;

  // Misses to line 0 of cold super-blocks each issue three useless prefetches.
  misses = 0;
  issued = 0;
  short_seen = 0;
  while (issued < PrefetchWindow && misses < PrefetchWindow) begin
    pf_read(line_at(misses % TbSets, ThrottleDropTag + misses / TbSets, 0), 1);
    misses++;
    pf_settle();
    issued = pf_prefetch_reads - base;
    if (issued != (SuperLines - 1) * misses && !short_seen) begin
      short_seen = 1;
      fail($sformatf(
           "%0d prefetch reads after %0d misses to cold super-blocks at degree 2", issued, misses));
    end
    if (issued < PrefetchWindow) begin
      read_degree(degree);
      if (degree != 2) begin
        fail($sformatf(
             "PF_STATUS.DEGREE reads %0d with %0d prefetches issued, expected 2", degree, issued));
        break;
      end
    end
  end
  expect_degree(0, $sformatf(
                "after %0d misses and %0d prefetches issued, none of them read", misses, issued));

  // Windows of useful prefetches then raise the degree one step each, up to MAX_DEGREE.
  for (int unsigned window = 2; window <= 4; window++) begin
    found_base = pf_found;
    walk_until(base + window * PrefetchWindow);
    issued  = pf_prefetch_reads - base;
    windows = issued / PrefetchWindow;
    $display("throttle walk: %0d prefetches issued, %0d stream reads found a prefetched line",
             issued, pf_found - found_base);
    if (pf_found - found_base < PfHigh * (windows - window + 1)) begin
      $display("fewer found lines than HIGH, so the window may not have been a useful one");
    end
    expect_degree(degree_after(windows, 2), $sformatf("after %0d windows", windows));
  end

  // A new ENABLE at MAX_DEGREE 1 starts at 1, and a useful window keeps it there.
  prefetch_setup(0, 2, 'hF, PfLow, PfHigh);
  pf_settle();
  prefetch_setup(1, 1, 'hF, PfLow, PfHigh);
  expect_degree(1, "after ENABLE at MAX_DEGREE 1");
  base = pf_prefetch_reads;
  found_base = pf_found;
  walk_until(base + PrefetchWindow);
  issued = pf_prefetch_reads - base;
  $display("throttle walk at MAX_DEGREE 1: %0d prefetches issued, %0d found", issued,
           pf_found - found_base);
  expect_degree(1, $sformatf("after a useful window at MAX_DEGREE 1 (%0d issued)", issued));
  flush_and_compare();
endtask

// RELEASE TARGETS AT DEGREE 2
task automatic test_dr9_idle_hit_latency_pf();
  prefetch_setup(1, 2);
  test_dr9_idle_hit_latency();
endtask

task automatic test_dr12_line_read_utilization_pf();
  prefetch_setup(1, 2);
  test_dr12_line_read_utilization();
endtask

task automatic test_dr11_streaming_miss_utilization_pf();
  prefetch_setup(1, 2);
  test_dr11_streaming_miss_utilization();
endtask

task automatic test_dr11_streaming_dirty_utilization_pf();
  prefetch_setup(1, 2);
  test_dr11_streaming_dirty_utilization();
endtask

task automatic test_capacity_dense_super_blocks_pf();
  prefetch_setup(1, 2);
  capacity_run(1'b0, 1'b0);
endtask

`CF_TB_TEST("test_pf_sequential_stream", test_pf_sequential_stream())
`CF_TB_TEST("test_pf_sequential_stream_slice3", test_pf_sequential_stream(StreamOtherSlice))
`CF_TB_TEST("test_pf_random_sparse_traffic", test_pf_random_sparse_traffic())
`CF_TB_TEST_SEEDS("test_pf_sparse_throttle", test_pf_sparse_throttle())
`CF_TB_COVER_TEST("test_pf_throttle_window_drop", test_pf_throttle_window_drop())
`CF_TB_TEST("test_dr9_idle_hit_latency_pf", test_dr9_idle_hit_latency_pf())
`CF_TB_TEST("test_dr12_line_read_utilization_pf", test_dr12_line_read_utilization_pf())
`CF_TB_TEST("test_dr11_streaming_miss_utilization_pf", test_dr11_streaming_miss_utilization_pf())
`CF_TB_TEST("test_dr11_streaming_dirty_utilization_pf", test_dr11_streaming_dirty_utilization_pf())
`CF_TB_TEST("test_capacity_dense_super_blocks_pf", test_capacity_dense_super_blocks_pf())
