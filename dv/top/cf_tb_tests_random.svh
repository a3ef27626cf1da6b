// Random profile tests.

import cf_tb_cover_pkg::*;

// PROFILE SETTINGS
localparam int unsigned CounterCount = 14;
localparam int unsigned PfCounterCount = 6;
localparam int unsigned BypassCounterCount = 2;
localparam int unsigned CapacitySets = 3;
localparam int unsigned CapacityBlocks = 48;  // three times the super-tags of a set
localparam int unsigned HotSet = 5;
localparam int unsigned HotLines = 6;
localparam int unsigned HotIds = 16;
localparam int unsigned FillerBlocks = 40;
localparam int unsigned StreamLines = 1600;
localparam int unsigned FreshTag = 4000;  // tags above every footprint, never cached before
localparam int unsigned QuotaReset = 64 * TbSets;
localparam int unsigned QuietCycles = 64;
localparam int unsigned QuietTimeout = 20000;
localparam int unsigned ProfileRounds = 5;

typedef enum int {
  ProfileCapacity,
  ProfileHot,
  ProfileStream
} profile_e;

typedef enum int {
  EpisodeClean,
  EpisodeCleanInvalidate,
  EpisodeInvalidate,
  EpisodePower,
  EpisodeScrub,
  EpisodeQuota,
  EpisodeReadError,
  EpisodeWriteError,
  EpisodeEccSingle,
  EpisodeEccDouble,
  EpisodeReset,
  EpisodeCount
} episode_e;

// PROFILE STATE
longint unsigned counter_totals[CounterCount];
longint unsigned pf_counter_totals[PfCounterCount];
longint unsigned bypass_counter_totals[BypassCounterCount];
int unsigned bypass_checks_done;
bit profile_prefetch;  // the even seeds run with the prefetcher on
int unsigned counter_base[Slices][EvCount];
int unsigned seen_base[Slices][SeenCount];
int unsigned ecc_base[Slices][2];
int unsigned atomic_base[Slices][4];  // performed, failed, legal and illegal as plain writes
longint unsigned atomic_counter_totals[2];
int unsigned checkpoints_done;
int unsigned stream_next;
int unsigned fresh_next;
int unsigned power_mask;
int unsigned scope_next;  // maintenance scopes are taken in turn
bit stall_toggle;
bit stall_toggle_running;
int unsigned episodes_done[EpisodeCount];

function automatic string counter_name(int unsigned index);
  case (index)
    0: return "CNT_READ_HIT";
    1: return "CNT_READ_MISS";
    2: return "CNT_WRITE_HIT";
    3: return "CNT_WRITE_MISS";
    4: return "CNT_FILL";
    5: return "CNT_EVICTION";
    6: return "CNT_WRITE_BACK";
    7: return "CNT_FORWARD";
    8: return "CNT_MSHR_MERGE";
    9: return "CNT_ECC_CORR";
    10: return "CNT_ECC_UNCORR";
    11: return "CNT_DOWN_READ_ERROR";
    12: return "CNT_DOWN_WRITE_ERROR";
    default: return "CNT_ILLEGAL";
  endcase
endfunction

function automatic string pf_counter_name(int unsigned index);
  case (index)
    0: return "PF_ISSUED";
    1: return "PF_DROPPED";
    2: return "PF_USEFUL";
    3: return "PF_LATE";
    4: return "PF_USELESS";
    default: return "PF_FAILED";
  endcase
endfunction

function automatic addr_t address_of_key(key_t key);
  return {key, 6'b0};
endfunction

// COUNTERS
// The counters are compared over a window that no reset has cut, at points where the
// downstream port has been quiet for a while. Port events come from the port monitors. Hits,
// misses, merges, forwards and evictions come from the slice wiring, where the monitor checks
// each against the model's view of the line, and ECC counts follow the planted bit flips
// through the data commands.
task automatic mark_counter_base();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    for (int unsigned kind = 0; kind < EvCount; kind++) begin
      counter_base[slice][kind] = events[slice][kind];
    end
    for (int unsigned kind = 0; kind < SeenCount; kind++) begin
      seen_base[slice][kind] = seen[slice][kind];
    end
    ecc_base[slice] = ecc_expected[slice];
    atomic_base[slice] = '{
        atomics_performed[slice],
        atomics_failed[slice],
        atomics_plain_illegal[slice],
        atomics_plain_legal[slice]
    };
  end
endtask

function automatic int unsigned window_events(int unsigned slice, event_e kind);
  return events[slice][kind] - counter_base[slice][kind];
endfunction

function automatic int unsigned window_seen(int unsigned slice, seen_e kind);
  return seen[slice][kind] - seen_base[slice][kind];
endfunction

task automatic expect_count(input int unsigned slice, input int unsigned index,
                            input int unsigned value, input int unsigned expected,
                            input string source);
  if (value != expected) begin
    fail($sformatf("slice %0d %s reads %0d, %s gives %0d", slice, counter_name(index), value,
                   source, expected));
  end
endtask

task automatic expect_total(input int unsigned slice, input string what, input int unsigned seen,
                            input int unsigned expected, input string source);
  if (seen != expected) begin
    fail($sformatf("slice %0d has %0d %s, %s gives %0d", slice, seen, what, source, expected));
  end
endtask

task automatic compare_counters(input int unsigned slice, input int unsigned values[CounterCount]);
  int unsigned reads;
  int unsigned writes;
  int unsigned read_outcomes;
  int unsigned write_outcomes;
  int unsigned merges;
  int unsigned illegal;
  int unsigned plain_illegal;
  int unsigned plain_legal;

  // The cover module judges an AW by its plain-write fields, so atomics that the model judges
  // otherwise move between the illegal and the write events.
  plain_illegal = atomics_plain_illegal[slice] - atomic_base[slice][2];
  plain_legal = atomics_plain_legal[slice] - atomic_base[slice][3];
  reads = window_events(slice, EvRead);
  writes = window_events(slice, EvWrite) + plain_illegal - plain_legal;
  illegal = window_events(slice, EvIllegal) - plain_illegal + plain_legal;
  read_outcomes = window_seen(slice, SeenReadHit) + window_seen(slice, SeenReadMiss) +
      window_seen(slice, SeenReadMerge);
  write_outcomes = window_seen(slice, SeenWriteHit) + window_seen(slice, SeenWriteMiss) +
      window_seen(slice, SeenWriteMerge);
  merges = window_seen(slice, SeenReadMerge) + window_seen(slice, SeenWriteMerge);

  // port events
  expect_count(slice, 4, values[4], window_events(slice, EvDownRead), "the downstream port");
  expect_count(slice, 6, values[6], window_events(slice, EvDownWrite), "the downstream port");
  expect_count(slice, 11, values[11], window_events(slice, EvDownReadError),
               "the downstream port");
  expect_count(slice, 12, values[12], window_events(slice, EvDownWriteError),
               "the downstream port");
  expect_count(slice, 13, values[13], illegal, "the upstream port");

  // pass outcomes from the wiring
  expect_count(slice, 0, values[0], window_seen(slice, SeenReadHit), "the read commands");
  expect_count(slice, 1, values[1], window_seen(slice, SeenReadMiss), "the MSHR allocations");
  expect_count(slice, 2, values[2], window_seen(slice, SeenWriteHit), "the writes at T3");
  expect_count(slice, 3, values[3], window_seen(slice, SeenWriteMiss), "the writes at T3");
  expect_count(slice, 5, values[5], window_seen(slice, SeenEviction), "the install row writes");
  expect_count(slice, 7, values[7], window_seen(slice, SeenForward), "the MSHR allocations");
  expect_count(slice, 8, values[8], merges, "the MSHR requests");

  // one outcome per request
  expect_total(slice, "read outcomes", read_outcomes, reads, "the upstream port");
  expect_total(slice, "write outcomes", write_outcomes, writes, "the upstream port");
  expect_total(slice, "full-write installs", window_seen(slice, SeenFullInstall),
               window_seen(slice, SeenFullWrite), "the compressor input");
  expect_total(slice, "forwarded lines", window_seen(slice, SeenForwardData),
               window_seen(slice, SeenForward), "the forwarding allocations");

  // ECC from the planted flips
  expect_count(slice, 9, values[9], ecc_expected[slice][0] - ecc_base[slice][0],
               "the stored bit flips");
  expect_count(slice, 10, values[10], ecc_expected[slice][1] - ecc_base[slice][1],
               "the stored bit flips");
  $display("[%0d] slice %0d: %0d reads, %0d writes, %0d evictions, %0d other removals", cycle,
           slice, reads, writes, values[5], window_seen(slice, SeenRemoval));
endtask

task automatic expect_pf_count(input int unsigned slice, input int unsigned index,
                               input int unsigned value, input int unsigned low,
                               input int unsigned high, input string source);
  if (value < low || value > high) begin
    if (low == high) begin
      fail($sformatf("slice %0d %s reads %0d, %s gives %0d", slice, pf_counter_name(index), value,
                     source, low));
    end else begin
      fail($sformatf("slice %0d %s reads %0d, %s gives %0d to %0d", slice, pf_counter_name(index),
                     value, source, low, high));
    end
  end
endtask

// Issued, useful and late prefetches are exact. Drops inside the prefetcher are not on the
// wiring, so dropped lies between the T3 drops and the T3 drops plus one per possible
// trigger. Useless and failed are exact but for two cases that the wiring cannot tell apart.
task automatic compare_prefetch_counters(input int unsigned slice,
                                         input int unsigned values[PfCounterCount]);
  int unsigned issued;
  int unsigned t3_drops;
  logic [31:0] status;
  issued = window_seen(slice, SeenPfIssued);
  t3_drops = window_seen(slice, SeenPfPass) - issued;
  void'(prefetch_unsettled(slice, 0));
  expect_pf_count(slice, 0, values[0], issued, issued, "the prefetch MSHR allocations");
  expect_pf_count(slice, 1, values[1], t3_drops, t3_drops + window_seen(slice, SeenPfTrigger),
                  "the prefetch passes and triggers");
  expect_pf_count(slice, 2, values[2], window_seen(slice, SeenPfUseful),
                  window_seen(slice, SeenPfUseful), "the first hits on prefetched lines");
  expect_pf_count(slice, 3, values[3], window_seen(slice, SeenPfLate),
                  window_seen(slice, SeenPfLate), "the first joins of prefetch entries");
  expect_pf_count(slice, 4, values[4], window_seen(slice, SeenPfUseless),
                  window_seen(slice, SeenPfUseless) + window_seen(slice, SeenPfUselessOpen),
                  "the prefetched lines removed");
  expect_pf_count(slice, 5, values[5],
                  window_seen(slice, SeenPfFailed) - window_seen(slice, SeenPfFailedOpen),
                  window_seen(slice, SeenPfFailed), "the failed prefetch fills");
  reg_read(slice, RegPfStatus, status);
  if (status > 32'd2) begin
    fail($sformatf("slice %0d PF_STATUS reads %h with a maximum degree of 2", slice, status));
  end
  $display("[%0d] slice %0d: %0d prefetch passes, %0d issued, %0d useful, %0d late, %0d useless, degree %0d",
           cycle, slice, window_seen(slice, SeenPfPass), issued, values[2], values[3], values[4],
           status);
endtask

// BYPASS
// Both counters count decisions that the monitor takes from the bypass unit at T2 and checks
// against its own rules, at the leave of their installs.
task automatic compare_atomic_counters(input int unsigned slice, input logic [31:0] performed,
                                       input logic [31:0] failed);
  int unsigned expected_performed;
  int unsigned expected_failed;
  expected_performed = atomics_performed[slice] - atomic_base[slice][0];
  expected_failed = atomics_failed[slice] - atomic_base[slice][1];
  if (performed !== 32'(expected_performed)) begin
    fail($sformatf("slice %0d CNT_ATOMIC reads %0d, the atomics answered OKAY give %0d", slice,
                   performed, expected_performed));
  end
  if (failed !== 32'(expected_failed)) begin
    fail($sformatf("slice %0d CNT_ATOMIC_ERROR reads %0d, the legal atomics answered SLVERR give %0d",
                   slice, failed, expected_failed));
  end
endtask

task automatic compare_bypass_counters(input int unsigned slice,
                                       input int unsigned values[BypassCounterCount]);
  if (values[0] != window_seen(slice, SeenBypass)) begin
    fail($sformatf("slice %0d CNT_BYPASS reads %0d, the bypassed installs give %0d", slice,
                   values[0], window_seen(slice, SeenBypass)));
  end
  if (values[1] != window_seen(slice, SeenLowPriority)) begin
    fail($sformatf("slice %0d CNT_LOW_PRIORITY reads %0d, the placed low-priority installs give %0d",
                   slice, values[1], window_seen(slice, SeenLowPriority)));
  end
endtask

// BYPASS_STATUS of every active slice against the testbench's selector, at a point where no
// transaction is open. The prediction is one value unless a read was reported next to a mode
// write. Then it is the range that those reads allow, and AWARE is checked only where the whole
// range gives one answer.
task automatic check_bypass_status();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    logic [31:0] status;
    logic [31:0] control;
    int aware;
    if (!active[slice]) begin
      continue;
    end
    reg_read(slice, RegBypassCtrl, control);
    if (control !== (32'(bypass_mode[slice]) << BypassModeShift |
                     32'(bypass_min_size[slice]) << BypassMinSizeShift)) begin
      fail($sformatf("slice %0d BYPASS_CTRL reads %h, mode %0d and minimum size %0d written",
                     slice, control, bypass_mode[slice], bypass_min_size[slice]));
    end
    reg_read(slice, RegBypassStatus, status);
    aware = follower_aware(bypass_mode[slice], selector_low[slice], selector_high[slice]);
    if (int'(status[11:0]) < selector_low[slice] || int'(status[11:0]) > selector_high[slice] ||
        (status & ~32'h0001_0FFF) != '0 || (aware >= 0 && status[BypassAwareBit] != aware[0])) begin
      fail($sformatf(
           "slice %0d BYPASS_STATUS reads selector %0d aware %0d (%h) in mode %s, the reads give %0d to %0d and aware %0d",
           slice,
           status[11:0],
           status[BypassAwareBit],
           status,
           bypass_mode[slice].name(),
           selector_low[slice],
           selector_high[slice],
           aware
           ));
    end
    if (selector_unsure[slice] == 0 && selector_low[slice] != selector_high[slice]) begin
      fail($sformatf("slice %0d selector prediction %0d to %0d with no uncertain read", slice,
                     selector_low[slice], selector_high[slice]));
    end
    bypass_checks_done++;
  end
endtask

// The mode of a profile follows its seed and its kind, so that each of the three modes meets
// the prefetcher both on and off. The minimum size goes below 4 in most seeds, so that
// compressed lines become candidates too.
function automatic int unsigned profile_kind();
  case (seed_stem(test_name))
    "test_rand_capacity": return 0;
    "test_rand_hot_lines": return 1;
    "test_rand_streaming": return 2;
    "test_rand_everything": return 3;
    default: return 4;
  endcase
endfunction

function automatic int unsigned profile_seed();
  if (seed_stem(test_name) == test_name) begin
    return 0;
  end
  return int'(test_name[test_name.len()-1]) - int'("0");
endfunction

function automatic tb_bypass_mode_e seed_bypass_mode();
  if (profile_kind() == 4 || profile_seed() == 0) begin
    return ModeOff;
  end
  return tb_bypass_mode_e'((profile_seed() + profile_kind()) % 3);
endfunction

function automatic int unsigned seed_min_size();
  int unsigned sizes[7] = '{4, 4, 2, 1, 3, 2, 1};
  return sizes[profile_seed()%7];
endfunction

task automatic bypass_setup(input tb_bypass_mode_e mode, input int unsigned min_size);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    reg_write(slice, RegBypassCtrl, 32'(mode) << BypassModeShift |
              32'(min_size) << BypassMinSizeShift);
  end
  $display("[%0d] bypass mode %s, minimum size %0d", cycle, mode.name(), min_size);
endtask

task automatic profile_bypass_setup();
  bypass_setup(seed_bypass_mode(), seed_min_size());
endtask

// The next mode in turn, written at a point where no transaction is open.
task automatic profile_bypass_rotate();
  bypass_setup(tb_bypass_mode_e'((bypass_mode[0] + 1) % 3), seed_min_size());
endtask

task automatic report_bypass_totals();
  $display("counter CNT_BYPASS: %0d", bypass_counter_totals[0]);
  $display("counter CNT_LOW_PRIORITY: %0d", bypass_counter_totals[1]);
  $display("bypass status checked %0d times", bypass_checks_done);
endtask

// Waits until no downstream channel of any slice has had a valid for a while, so that no
// event is on its way to a counter.
task automatic wait_downstream_quiet();
  int unsigned waited;
  waited = 0;
  while (cycle < downstream_busy + QuietCycles && waited < QuietTimeout) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= QuietTimeout) begin
    fail("the downstream ports did not go quiet");
  end
endtask

// Compares the counters inside a profile. Traffic stops and the write-back buffer drains
// first, and the comparison leaves the totals alone.
task automatic counter_checkpoint(input bit power = 1'b0);
  stop_stall_toggle();
  wait_idle();
  if (power) begin
    profile_wait_power();
  end
  gather_counters(1'b1, 1'b0);
  checkpoints_done++;
endtask

task automatic gather_counters(input bit compare, input bit total = 1'b1);
  int unsigned values[CounterCount];
  if (compare && profile_prefetch) begin
    wait_prefetch_quiet();
  end
  if (compare) begin
    wait_downstream_quiet();
  end
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    if (!active[slice]) begin
      continue;
    end
    for (int unsigned index = 0; index < CounterCount; index++) begin
      logic [31:0] value;
      reg_read(slice, RegCntReadHit + 12'(4 * index), value);
      values[index] = int'(value);
      if (total) begin
        counter_totals[index] += value;
      end
    end
    if (compare) begin
      compare_counters(slice, values);
    end
    begin
      logic [31:0] performed;
      logic [31:0] failed;
      reg_read(slice, RegCntAtomic, performed);
      reg_read(slice, RegCntAtomicError, failed);
      if (total) begin
        atomic_counter_totals[0] += performed;
        atomic_counter_totals[1] += failed;
      end
      if (compare) begin
        compare_atomic_counters(slice, performed, failed);
      end
    end
    begin
      int unsigned bypass_values[BypassCounterCount];
      for (int unsigned index = 0; index < BypassCounterCount; index++) begin
        logic [31:0] value;
        reg_read(slice, RegCntBypass + 12'(4 * index), value);
        bypass_values[index] = int'(value);
        if (total) begin
          bypass_counter_totals[index] += value;
        end
      end
      if (compare) begin
        compare_bypass_counters(slice, bypass_values);
      end
    end
    if (profile_prefetch) begin
      int unsigned pf_values[PfCounterCount];
      for (int unsigned index = 0; index < PfCounterCount; index++) begin
        logic [31:0] value;
        reg_read(slice, RegCntPfIssued + 12'(4 * index), value);
        pf_values[index] = int'(value);
        if (total) begin
          pf_counter_totals[index] += value;
        end
      end
      if (compare) begin
        compare_prefetch_counters(slice, pf_values);
      end
    end
  end
  if (compare) begin
    check_bypass_status();
  end
endtask

task automatic report_events();
  for (int unsigned kind = 0; kind < EvCount; kind++) begin
    $display("event %s: %0d", event_name(event_e'(kind)), event_total(event_e'(kind)));
  end
  for (int unsigned index = 0; index < CounterCount; index++) begin
    $display("counter %s: %0d", counter_name(index), counter_totals[index]);
  end
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    $display("slice %0d write-back buffer peak %0d unissued entries", slice, wb_peak[slice]);
  end
  $display("counter CNT_ATOMIC: %0d", atomic_counter_totals[0]);
  $display("counter CNT_ATOMIC_ERROR: %0d", atomic_counter_totals[1]);
  $display("counters compared at %0d points inside the profile and at its end", checkpoints_done);
  report_prefetch_totals();
  report_bypass_totals();
endtask

task automatic report_prefetch_totals();
  int unsigned issued;
  if (!profile_prefetch) begin
    return;
  end
  for (int unsigned index = 0; index < PfCounterCount; index++) begin
    $display("counter %s: %0d", pf_counter_name(index), pf_counter_totals[index]);
  end
  issued = 0;
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    issued += seen[slice][SeenPfIssued];
  end
  if (issued == 0) begin
    fail("the prefetcher is on and issued no prefetch");
  end
endtask

// The even seeds of a profile turn the prefetcher on at degree 2 for every partition. The
// fourth seed also sets both thresholds to zero, so that the degree never drops.
function automatic bit prefetch_seed();
  int unsigned length;
  length = test_name.len();
  return seed_stem(test_name) != test_name && (int'(test_name[length-1]) - int'("0")) % 2 == 0;
endfunction

task automatic profile_prefetch_setup();
  if (!profile_prefetch) begin
    return;
  end
  if (test_name[test_name.len()-1] == "4") begin
    prefetch_setup(1'b1, 2, 'hF, 0, 0);
  end else begin
    prefetch_setup(1'b1, 2, 'hF);
  end
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    if (active[slice]) begin
      expect_reg(slice, RegPfStatus, 2, "PF_STATUS after the enable");
    end
  end
endtask

task automatic expect_event(input event_e kind, input string what);
  if (event_total(kind) == 0) begin
    fail($sformatf("no %s seen (%s)", what, event_name(kind)));
  end
endtask

task automatic expect_counter(input int unsigned index, input string what);
  if (counter_totals[index] == 0) begin
    fail($sformatf("no %s counted (%s)", what, counter_name(index)));
  end
endtask

// KNOBS
task automatic profile_start();
  active = '1;
  wait_init();
  clear_events();
  for (int unsigned index = 0; index < CounterCount; index++) begin
    counter_totals[index] = 0;
  end
  for (int unsigned index = 0; index < PfCounterCount; index++) begin
    pf_counter_totals[index] = 0;
  end
  for (int unsigned index = 0; index < BypassCounterCount; index++) begin
    bypass_counter_totals[index] = 0;
  end
  atomic_counter_totals = '{0, 0};
  bypass_checks_done = 0;
  profile_prefetch = prefetch_seed();
  profile_prefetch_setup();
  profile_bypass_setup();
  for (int unsigned episode = 0; episode < EpisodeCount; episode++) begin
    episodes_done[episode] = 0;
  end
  rready_pct = 70;
  bready_pct = 70;
  request_gap_pct = 15;
  wvalid_gap_pct = 20;
  set_memory(30);
  set_stalls(20, 20, 20, 20, 40);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_b_delay[slice] = 2 + $urandom_range(20);
  end
  stream_next = 0;
  fresh_next = 0;
  checkpoints_done = 0;
  scope_next = $urandom_range(3);
  power_mask = 0;
  mark_counter_base();
endtask

// Bursts of downstream AW stalls so that write-backs queue up behind them.
task automatic start_stall_toggle(input int unsigned period);
  stall_toggle = 1'b1;
  stall_toggle_running = 1'b1;
  fork
    begin
      while (stall_toggle) begin
        for (int unsigned slice = 0; slice < Slices; slice++) begin
          mem_aw_stall_pct[slice] = 95;
        end
        clocks(period);
        for (int unsigned slice = 0; slice < Slices; slice++) begin
          mem_aw_stall_pct[slice] = 20;
        end
        clocks(period);
      end
      stall_toggle_running = 1'b0;
    end
  join_none
endtask

task automatic stop_stall_toggle();
  stall_toggle = 1'b0;
  while (stall_toggle_running) begin
    @(posedge clk);
  end
endtask

// Requests are queued far ahead of the bus, so the stalls run until the master has sent them.
task automatic profile_drain();
  while (!u_master.idle()) begin
    @(posedge clk);
  end
  stop_stall_toggle();
  rready_pct = 100;
  bready_pct = 100;
  wait_idle();
endtask

// REQUESTS
task automatic profile_read(input addr_t line, input int unsigned id, input int unsigned user = 0);
  case ($urandom_range(3))
    0: u_master.read(id, line | addr_t'($urandom_range(63)), 0, BurstIncr, SizeBeat, user);
    1: u_master.read(id, line | 40'h20, 1, BurstWrap, SizeBeat, user);
    2: u_master.read(id, line | addr_t'($urandom_range(63)), 0, BurstFixed, SizeBeat, user);
    default: u_master.read(id, line, 1, BurstIncr, SizeBeat, user);
  endcase
endtask

task automatic profile_partial(input addr_t line, input int unsigned id,
                              input int unsigned user = 0);
  strb_t strb;
  strb = random_strobes();
  case ($urandom_range(7))
    0: strb = '0;
    1: strb = strb & {$urandom, $urandom};
    default: begin
    end
  endcase
  case ($urandom_range(3))
    0: u_master.write(id, line | addr_t'($urandom_range(1) * 32), random_data(), strb, 0, BurstIncr,
                      SizeBeat, user);
    1: u_master.write(id, line | 40'h20, random_data(), strb, 1, BurstWrap, SizeBeat, user);
    2: u_master.write(id, line | addr_t'($urandom_range(63)), random_data(), strb, 0, BurstFixed,
                      SizeBeat, user);
    default: u_master.write(id, line, random_data(), strb, 1, BurstIncr, SizeBeat, user);
  endcase
endtask

task automatic profile_access(input addr_t line, input int unsigned id, input int unsigned read_pct,
                             input int unsigned full_pct, input int unsigned user = 0);
  int unsigned choice;
  choice = $urandom_range(99);
  if (choice < read_pct) begin
    profile_read(line, id, user);
  end else if (choice < read_pct + full_pct) begin
    u_master.write(id, line, make_line($urandom_range(RawSize)), '1, 1, BurstIncr, SizeBeat,
                   user);
  end else begin
    profile_partial(line, id, user);
  end
endtask

function automatic int unsigned profile_slice();
  return $urandom_range(Slices - 1);
endfunction

// A few sets per slice that hold three times as many super-blocks as they have super-tags.
function automatic addr_t capacity_line(input int unsigned set_base);
  return line_at((set_base + $urandom_range(CapacitySets - 1)) % TbSets,
                 1 + $urandom_range(CapacityBlocks - 1), $urandom_range(SuperLines - 1),
                 profile_slice());
endfunction

// Six hot lines per slice, and raw lines of other super-blocks that push them out.
function automatic addr_t hot_line(input int unsigned slice);
  int unsigned index;
  index = $urandom_range(HotLines - 1);
  return line_at(HotSet, 1 + index / SuperLines, index % SuperLines, slice);
endfunction

function automatic addr_t filler_line(input int unsigned slice);
  return line_at(HotSet, 10 + $urandom_range(FillerBlocks - 1), $urandom_range(SuperLines - 1),
                 slice);
endfunction

function automatic addr_t stream_line(input int unsigned base, input int unsigned index);
  return (addr_t'(base) << 24) + addr_t'(index) * LineBytes;
endfunction

task automatic profile_pace();
  if ($urandom_range(3) == 0) begin
    clocks($urandom_range(4));
  end
endtask

task automatic capacity_traffic(input int unsigned count, input int unsigned set_base,
                                input bit partitions = 0);
  for (int unsigned index = 0; index < count; index++) begin
    profile_access(capacity_line(set_base), $urandom_range(15), 30, 45,
                  partitions ? $urandom_range(Partitions - 1) : 0);
    profile_pace();
  end
endtask

task automatic hot_traffic(input int unsigned count, input bit partitions = 0);
  for (int unsigned index = 0; index < count; index++) begin
    int unsigned slice;
    int unsigned user;
    slice = profile_slice();
    user  = partitions ? $urandom_range(Partitions - 1) : 0;
    if ($urandom_range(99) < 20) begin
      write_line(filler_line(slice), make_line(RawSize), $urandom_range(HotIds - 1), user);
    end else begin
      profile_access(hot_line(slice), $urandom_range(HotIds - 1), 40, 15, user);
    end
    profile_pace();
  end
endtask

// Sequential raw writes ahead of sequential reads, so that the reads miss and evict dirty
// lines.
task automatic stream_traffic(input int unsigned count, input int unsigned user = 0);
  for (int unsigned index = 0; index < count; index++) begin
    addr_t line;
    stream_next++;
    if (index % 2 == 0) begin
      line = stream_line(100, stream_next % (2 * StreamLines));
      write_line(line, make_line(RawSize), index % 16, user);
    end else begin
      line = stream_line(300, stream_next % (2 * StreamLines));
      read_line(line, index % 16);
    end
    if ($urandom_range(7) == 0) begin
      clocks(1);
    end
  end
endtask

// EPISODES
function automatic addr_t profile_fresh_line(input int unsigned slice);
  fresh_next++;
  return line_at(fresh_next % TbSets, FreshTag + fresh_next, 0, slice);
endfunction

// Waits until no power sequence runs on any active slice.
task automatic profile_wait_power();
  logic [31:0] status;
  int unsigned polls;
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    if (!active[slice]) begin
      continue;
    end
    polls = 0;
    do begin
      reg_read(slice, RegPowerStatus, status);
      polls++;
    end while (status[4] !== 1'b0 && polls < 4000);
    if (status[4] !== 1'b0) begin
      fail($sformatf("slice %0d power sequence did not end", slice));
    end
  end
endtask

task automatic maintenance_episode(input maint_op_e op, input bit quiet);
  maint_scope_e scope;
  addr_t first;
  addr_t last;
  int unsigned part;
  int unsigned slice;
  slice = profile_slice();
  scope = maint_scope_e'(scope_next++ % 4);
  part  = $urandom_range(Partitions - 1);
  first = capacity_line(0);
  first[9:8] = 2'(slice);
  last = first;
  if (scope == ScopeRange) begin
    // The large range stays bounded, because a range over the whole address space does not
    // complete in the current design (test_rand_everything_range_walk).
    if ($urandom_range(1) == 0) begin
      last = first + addr_t'($urandom_range(64) * LineBytes);
    end else begin
      first = first & ~addr_t'(20'hF_FFFF);
      last  = first + addr_t'(20'hF_FFFF);
    end
  end
  if (quiet) begin
    wait_idle();
  end
  $display("[%0d] slice %0d maintenance %s %s from %h to %h partition %0d", cycle, slice, op.name(),
           scope.name(), first, last, part);
  maint_start(slice, op, scope, first, last, part);
  profile_wait_maint(slice);
endtask

// A maintenance operation that does not complete is reported with the power state, because
// an operation waits for a running power sequence.
task automatic profile_wait_maint(input int unsigned slice);
  logic [31:0] status;
  logic [31:0] power;
  logic [31:0] slice_status;
  int unsigned polls;
  polls = 0;
  do begin
    reg_read(slice, RegMaintStatus, status);
    polls++;
  end while (status[1] !== 1'b1 && polls < 20000 / 4);
  if (status[1] !== 1'b1) begin
    reg_read(slice, RegPowerStatus, power);
    reg_read(slice, RegStatus, slice_status);
    fail($sformatf(
         "slice %0d maintenance did not complete: MAINT_STATUS %h STATUS %h POWER_STATUS %h, %0d reads and %0d writes open",
         slice,
         status,
         slice_status,
         power,
         reads_open,
         writes_open
         ));
    report_open();
    summary();
  end
  reg_write(slice, RegMaintStatus, 32'h2);
endtask

// Invalidate discards dirty data, so the scope is cleaned first and no write runs meanwhile.
task automatic invalidate_episode();
  maint_scope_e scope;
  addr_t first;
  addr_t last;
  int unsigned part;
  int unsigned slice;
  slice = profile_slice();
  scope = maint_scope_e'(scope_next++ % 4);
  part  = $urandom_range(Partitions - 1);
  first = capacity_line(0);
  first[9:8] = 2'(slice);
  last = scope == ScopeRange ? first + addr_t'(256 * LineBytes) : first;
  wait_idle();
  maint_start(slice, MaintClean, scope, first, last, part);
  profile_wait_maint(slice);
  maint_start(slice, MaintInvalidate, scope, first, last, part);
  profile_wait_maint(slice);
  for (int unsigned index = 0; index < 8; index++) begin
    profile_read(first + addr_t'(index * 1024), 1 + index);
  end
  wait_idle();
endtask

task automatic power_episode();
  int unsigned mask;
  mask = $urandom_range(7) << 1;
  if (mask == power_mask) begin
    mask = 0;
  end
  $display("[%0d] regions %b requested off", cycle, mask);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    reg_write(slice, RegPowerCtrl, 32'(mask));
  end
  power_mask = mask;
endtask

task automatic scrub_episode();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    reg_write(slice, RegScrubInterval, 32'(1 + $urandom_range(6)));
    reg_write(slice, RegCtrl, 32'h1);
  end
endtask

task automatic quota_episode();
  int unsigned part;
  int unsigned quota;
  part  = $urandom_range(Partitions - 1);
  quota = $urandom_range(1) == 0 ? 8 + $urandom_range(120) : QuotaReset;
  $display("[%0d] quota of partition %0d set to %0d", cycle, part, quota);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    reg_write(slice, RegQuota0 + 12'(4 * part), 32'(quota));
  end
endtask

// Fresh lines miss, so their fills meet the planted errors. The waiting reads may answer
// SLVERR, and the merged partial writes reach memory as strobed writes. With the prefetcher on,
// the other lines of each fresh super-block fail too, so that their prefetches fail with no
// target.
task automatic read_error_episode(input int unsigned count);
  key_t keys[$];
  key_t neighbours[$];
  for (int unsigned index = 0; index < 3; index++) begin
    addr_t line;
    line = profile_fresh_line(profile_slice());
    keys.push_back(key_of(line));
    mem_read_errors[key_of(line)] = 1;
    set_mode(key_of(line), ModeEither);
    if (profile_prefetch) begin
      for (int unsigned other = 1; other < SuperLines; other++) begin
        neighbours.push_back(key_of(line + addr_t'(other * LineBytes)));
        mem_read_errors[neighbours[$]] = 1;
        set_mode(neighbours[$], ModeEither);
      end
    end
    read_line(line, 1 + index);
    profile_partial(line, 4 + index);
    profile_read(line, 7 + index);
  end
  hot_traffic(count);
  wait_idle();
  if (profile_prefetch) begin
    wait_prefetch_quiet();
  end
  foreach (neighbours[index]) begin
    mem_read_errors.delete(neighbours[index]);
    set_mode(neighbours[index], ModeOkay);
  end
  foreach (keys[index]) begin
    mem_read_errors.delete(keys[index]);
    set_mode(keys[index], ModeOkay);
    read_line(address_of_key(keys[index]), 1);
  end
  wait_idle();
endtask

// A dirty line is cleaned out by address while its write-back is answered with an error, so
// memory keeps its old contents and the line is gone from the cache.
task automatic write_error_episode();
  addr_t line;
  line = profile_fresh_line(profile_slice());
  wait_idle();
  write_line(line, make_line(1), 1);
  wait_idle();
  mem_write_errors[key_of(line)] = 1;
  maint_start(slice_of(line), MaintCleanInvalidate, ScopeAddress, line, line);
  profile_wait_maint(slice_of(line));
  mem_write_errors.delete(key_of(line));
  read_line(line, 2);
  wait_idle();
endtask

// Picks a line whose placement the shadow and the monitor agree on, in regions that are on.
task automatic pick_ecc_line(output bit found, output addr_t line, output int unsigned size);
  found = 1'b0;
  for (int unsigned attempt = 0; attempt < 200 && !found; attempt++) begin
    int unsigned slice;
    key_t key;
    slice = profile_slice();
    if (resident[slice].num() == 0) begin
      continue;
    end
    void'(resident[slice].first(key));
    repeat ($urandom_range(resident[slice].num() - 1)) begin
      void'(resident[slice].next(key));
    end
    if (resident[slice][key].size != 0 && placements[slice].exists(key) &&
        placements[slice][key].mask == resident[slice][key].mask &&
        placements[slice][key].slots == resident[slice][key].slots &&
        (resident[slice][key].mask & region_mask_t'(power_mask)) == '0) begin
      found = 1'b1;
      line = address_of_key(key);
      size = resident[slice][key].size;
    end
  end
endtask

// The flipped line is read and then rewritten whole, so that no flip stays in the array.
task automatic ecc_episode(input bit double_error);
  bit found;
  addr_t line;
  int unsigned size;
  int unsigned sub_block;
  int unsigned first_bit;
  wait_idle();
  pick_ecc_line(found, line, size);
  if (!found) begin
    return;
  end
  sub_block = $urandom_range(size - 1);
  first_bit = $urandom_range(CodeWordBits - 1);
  flip_stored_bit(line, sub_block, first_bit);
  if (double_error) begin
    flip_stored_bit(line, sub_block, (first_bit + 1 + $urandom_range(CodeWordBits - 2)) %
                    CodeWordBits, flip_actor);
    set_mode(key_of(line), ModeEither);
  end
  read_line(line, 1);
  wait_idle();
  write_line(line, make_line(size), 2);
  wait_idle();
  set_mode(key_of(line), ModeOkay);
  read_line(line, 3);
  wait_idle();
  episodes_done[double_error ? EpisodeEccDouble : EpisodeEccSingle]++;
endtask

task automatic reset_episode();
  gather_counters(1'b0);
  hot_traffic(100, 1'b1);
  // The hundred requests take longer than this to issue, so the reset always meets open traffic.
  clocks($urandom_range(2, 20));
  apply_reset();
  wait_init();
  power_mask = 0;
  profile_prefetch_setup();
  profile_bypass_setup();
  mark_counter_base();
endtask

task automatic run_episode(input episode_e episode);
  $display("[%0d] episode %s", cycle, episode.name());
  case (episode)
    EpisodeClean: maintenance_episode(MaintClean, 1'b0);
    EpisodeCleanInvalidate: maintenance_episode(MaintCleanInvalidate, 1'b0);
    EpisodeInvalidate: invalidate_episode();
    EpisodePower: power_episode();
    EpisodeScrub: scrub_episode();
    EpisodeQuota: quota_episode();
    EpisodeReadError: read_error_episode(100);
    EpisodeWriteError: write_error_episode();
    EpisodeEccSingle: ecc_episode(1'b0);
    EpisodeEccDouble: ecc_episode(1'b1);
    default: reset_episode();
  endcase
  if (episode != EpisodeEccSingle && episode != EpisodeEccDouble) begin
    episodes_done[episode]++;
  end
endtask

// ENDING
task automatic profile_finish();
  profile_drain();
  flush_and_compare();
  gather_counters(1'b1);
  report_events();
endtask

// PROFILES
// The first set of a capacity window that holds an aware leader and no normal one, so that
// the selector of a dueling run falls to 0.
function automatic int unsigned aware_window();
  int unsigned bases[$];
  for (int unsigned base = 0; base < TbSets; base++) begin
    int unsigned aware;
    int unsigned normal;
    aware  = 0;
    normal = 0;
    for (int unsigned offset = 0; offset < CapacitySets; offset++) begin
      aware  += int'(set_kind((base + offset) % TbSets) == SetAwareLeader);
      normal += int'(set_kind((base + offset) % TbSets) == SetNormalLeader);
    end
    if (aware != 0 && normal == 0) begin
      bases.push_back(base);
    end
  end
  return bases.size() == 0 ? 0 : bases[$urandom_range(bases.size() - 1)];
endfunction

task automatic test_rand_capacity();
  int unsigned set_base;
  profile_start();
  set_base = $urandom_range(TbSets - 1);
  if (seed_bypass_mode() == ModeDueling) begin
    set_base = aware_window();
  end
  for (int unsigned round = 0; round < ProfileRounds; round++) begin
    capacity_traffic(1000, set_base);
    if (round % 2 == 1) begin
      counter_checkpoint();
    end
  end
  profile_drain();
  expect_event(EvLineVictim, "line victim");
  expect_event(EvBlockVictim, "super-block victim");
  expect_event(EvResizeVictim, "size-changing write hit that took a victim");
  expect_event(EvFullRegion, "allocation into a set with a full region");
  expect_event(EvFullTags, "allocation into a set with every super-tag in use");
  flush_and_compare();
  gather_counters(1'b1);
  report_events();
  expect_counter(5, "eviction");
endtask

task automatic test_rand_hot_lines();
  profile_start();
  set_memory(60);
  set_stalls(20, 20, 20, 20, 40);
  start_stall_toggle(300);
  for (int unsigned round = 0; round < ProfileRounds; round++) begin
    hot_traffic(1000);
    if (round % 2 == 1) begin
      counter_checkpoint();
      start_stall_toggle(300);
    end
  end
  profile_finish();
  expect_event(EvSameLine, "request to a line with another open");
  expect_event(EvFetchMerge, "fill for a partial write miss");
  expect_counter(8, "secondary-miss merge");
  expect_counter(7, "forward from the write-back buffer");
endtask

task automatic test_rand_streaming();
  profile_start();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    reg_write(slice, RegWbHigh, $urandom_range(1) == 0 ? 32'd8 : 32'd12);
    reg_write(slice, RegWbLow, 32'd4);
  end
  start_stall_toggle(400);
  stream_traffic(2 * StreamLines);
  counter_checkpoint();
  start_stall_toggle(400);
  stream_traffic(2 * StreamLines);
  profile_finish();
  expect_event(EvDirtyVictim, "dirty eviction");
  expect_event(EvWbHigh, "write-back buffer at its high watermark");
  if (event_total(EvDownRead) < StreamLines) begin
    fail($sformatf("only %0d downstream reads for %0d streamed reads", event_total(EvDownRead),
                   2 * StreamLines));
  end
endtask

// Every episode kind runs at least once, in a random order, between rounds of mixed traffic.
task automatic test_rand_everything();
  episode_e order[$];
  profile_start();
  start_stall_toggle(500);
  for (int unsigned episode = 0; episode < EpisodeCount; episode++) begin
    order.push_back(episode_e'(episode));
    order.push_back(episode_e'($urandom_range(EpisodeCount - 1)));
  end
  order.push_back(EpisodeClean);
  order.push_back(EpisodeCleanInvalidate);
  order.shuffle();
  foreach (order[index]) begin
    case ($urandom_range(3))
      0: capacity_traffic(150, 2, 1'b1);
      1: hot_traffic(150, 1'b1);
      2: stream_traffic(150, $urandom_range(Partitions - 1));
      default: random_traffic(150, 4, 8, 1);
    endcase
    run_episode(order[index]);
    if (index % 8 == 7) begin
      counter_checkpoint(1'b1);
      profile_bypass_rotate();
      start_stall_toggle(500);
    end
  end
  capacity_traffic(200, 2, 1'b1);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    reg_write(slice, RegPowerCtrl, 32'h0);
  end
  power_mask = 0;
  profile_drain();
  profile_wait_power();
  flush_and_compare();
  gather_counters(1'b1);
  report_events();
  for (int unsigned episode = 0; episode < EpisodeCount; episode++) begin
    if (episodes_done[episode] == 0) begin
      fail($sformatf("episode %s never ran", episode_e'(episode)));
    end
  end
  for (int unsigned scope = 0; scope < 4; scope++) begin
    int unsigned total;
    total = 0;
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      total += maint_scopes[slice][scope];
    end
    if (total == 0) begin
      maint_scope_e named;
      named = maint_scope_e'(scope);
      fail($sformatf("no maintenance of scope %s", named.name()));
    end
  end
  expect_event(EvMaint, "maintenance operation");
  expect_event(EvPower, "region power change");
  expect_event(EvScrub, "scrub command");
  expect_event(EvQuota, "quota change");
  expect_event(EvDownReadError, "downstream read error");
  expect_event(EvDownWriteError, "downstream write error");
  expect_event(EvResetBusy, "reset with traffic open");
  expect_event(EvLineVictim, "line victim");
  expect_event(EvSameLine, "request to a line with another open");
  expect_counter(9, "corrected ECC error");
  expect_counter(10, "uncorrectable ECC error");
  expect_counter(8, "secondary-miss merge");
endtask

// REDUCED CASES
// A maintenance GO written while a power sequence runs must wait for it, show BUSY at once and
// complete afterwards. Every scope is tried, each behind its own power-down sequence.
task automatic test_rand_everything_maint_behind_power();
  logic [31:0] status;
  int unsigned busy_seen;
  int unsigned completed;
  busy_seen = 0;
  completed = 0;
  for (int unsigned scope = 0; scope < 4; scope++) begin
    addr_t first;
    first = line_at(3, 7);
    install_lines(3, 20 + scope * 8, 24, 3);
    write_line(first, make_line(3));
    wait_idle();
    reg_write(0, RegPowerCtrl, scope % 2 == 0 ? 32'h4 : 32'h0);
    reg_read(0, RegPowerStatus, status);
    $display("[%0d] POWER_STATUS %h before the GO of scope %0d", cycle, status, scope);
    if (status[4] === 1'b1) begin
      busy_seen++;
    end
    maint_start(0, MaintCleanInvalidate, maint_scope_e'(scope), first, first + 40'h1000, 1);
    reg_read(0, RegMaintStatus, status);
    if (status[0] !== 1'b1) begin
      fail($sformatf("maintenance of scope %0d behind a power sequence: MAINT_STATUS %h after GO",
                     scope, status));
    end
    profile_wait_maint(0);
    completed++;
    profile_wait_power();
  end
  if (busy_seen == 0) begin
    fail("no GO was written while a power sequence ran");
  end
  $display("%0d of 4 operations were started behind a running power sequence", busy_seen);
  flush_and_compare();
endtask

// A range that holds more lines of the slice than a whole-slice walk has passes is walked, so
// it takes no more passes than the walk. The first round measures a bounded range on quiet
// slices, and the second covers the whole address space with traffic running.
task automatic test_rand_everything_range_walk();
  active = '1;
  wait_init();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    install_lines(2, 30, 12, 2, slice);
  end
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    int unsigned passes;
    passes = tagpipe_passes[slice];
    maint_start(slice, MaintClean, ScopeRange, '0, 40'h10_0000);
    profile_wait_maint(slice);
    passes = tagpipe_passes[slice] - passes;
    $display("[%0d] slice %0d range walk took %0d tagpipe passes", cycle, slice, passes);
    if (passes > TbSets * SuperTags + 16) begin
      fail($sformatf("slice %0d range walk took %0d passes, a whole-slice walk has %0d", slice,
                     passes, TbSets * SuperTags));
    end
  end
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    hot_traffic(100);
    $display("[%0d] slice %0d walk of the whole address range", cycle, slice);
    maint_start(slice, MaintClean, ScopeRange, '0, '1);
    profile_wait_maint(slice);
  end
  wait_idle();
  flush_and_compare();
endtask

// ATOMIC PROFILES
// Atomics use IDs of their own, one atomic at most on each, so the manager keeps the AXI5
// rule that an atomic's ID has nothing else outstanding. Plain traffic keeps IDs 0 to 15.
localparam int unsigned AtomicIdBase = 64;
localparam int unsigned AtomicIds = 16;
localparam int unsigned AtomicIllegalPct = 6;

int unsigned atomic_busy[AtomicIds];  // responses still due on each atomic ID
int unsigned atomics_issued;
int unsigned atomics_issued_illegal;
int unsigned atomic_kinds_issued[4];

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    atomic_busy = '{default: 0};
  end else begin
    if (f_bvalid === 1'b1 && f_bready === 1'b1 && int'(f_bid) >= AtomicIdBase &&
        int'(f_bid) < AtomicIdBase + AtomicIds && atomic_busy[int'(f_bid)-AtomicIdBase] != 0) begin
      atomic_busy[int'(f_bid)-AtomicIdBase]--;
    end
    if (f_rvalid === 1'b1 && f_rready === 1'b1 && f_rlast === 1'b1 && int'(f_rid) >= AtomicIdBase &&
        int'(f_rid) < AtomicIdBase + AtomicIds && atomic_busy[int'(f_rid)-AtomicIdBase] != 0) begin
      atomic_busy[int'(f_rid)-AtomicIdBase]--;
    end
  end
end

// Waits for an atomic ID with nothing outstanding and claims it.
task automatic claim_atomic_id(output int unsigned id, input int unsigned responses);
  int unsigned start;
  int unsigned waited;
  start  = $urandom_range(AtomicIds - 1);
  waited = 0;
  forever begin
    for (int unsigned offset = 0; offset < AtomicIds; offset++) begin
      int unsigned index;
      index = (start + offset) % AtomicIds;
      if (atomic_busy[index] == 0) begin
        atomic_busy[index] = responses;
        id = AtomicIdBase + index;
        return;
      end
    end
    @(posedge clk);
    waited++;
    if (waited > QuietTimeout) begin
      fail("no atomic ID became free");
      summary();
    end
  end
endtask

function automatic beat_t random_beat();
  beat_t data;
  for (int unsigned word = 0; word < BeatBits / 32; word++) begin
    case ($urandom_range(3))
      0: data[word*32+:32] = 32'($urandom_range(7)) - 32'd4;  // near zero, both signs
      1: data[word*32+:32] = $urandom_range(1) == 0 ? 32'h8000_0000 : 32'h7FFF_FFFF;
      default: data[word*32+:32] = $urandom;
    endcase
  end
  return data;
endfunction

// A legal atomic of any type, operation, byte order, size and offset. Half of the compares
// take their compare value from the line as the model last knew it, so that some match.
task automatic random_legal_atomic(input addr_t line, input int unsigned user);
  logic [AtopWidth-1:0] atop;
  logic [2:0] size;
  logic [1:0] burst;
  int unsigned kind;
  int unsigned outbound;
  int unsigned location;
  int unsigned offset;
  int unsigned id;
  beat_t data;
  logic [BeatBytes-1:0] strb;
  kind = $urandom_range(3);
  case (kind)
    0: atop = {2'b01, 1'($urandom_range(1)), 3'($urandom_range(7))};
    1: atop = {2'b10, 1'($urandom_range(1)), 3'($urandom_range(7))};
    2: atop = AtopSwap;
    default: atop = AtopCompare;
  endcase
  size = atop == AtopCompare ? 3'($urandom_range(1, 5)) : 3'($urandom_range(3));
  outbound = 1 << int'(size);
  location = atop == AtopCompare ? outbound / 2 : outbound;
  offset = location * $urandom_range(LineBytes / location - 1);
  burst = offset % outbound == 0 ? BurstIncr : BurstWrap;
  data = random_beat();
  strb = $urandom_range(3) == 0 ? BeatBytes'({$urandom, $urandom, $urandom, $urandom, $urandom,
                                              $urandom, $urandom, $urandom}) : '1;
  if (atop == AtopCompare && $urandom_range(1) == 0) begin
    line_t known;
    known = current_line(key_of(line));
    for (int unsigned index = 0; index < location; index++) begin
      data[((offset+index)%BeatBytes)*8+:8] = known[(offset+index)*8+:8];
    end
  end
  claim_atomic_id(id, atop[5] ? 2 : 1);
  u_master.atomic(id, line | addr_t'(offset), atop, size, data, burst, 0, user, 0, strb);
  atomics_issued++;
  atomic_kinds_issued[kind]++;
endtask

// A reserved AWATOP or a legal one with one field broken.
task automatic random_illegal_atomic(input addr_t line, input int unsigned user);
  logic [AtopWidth-1:0] atop;
  logic [2:0] size;
  logic [1:0] burst;
  int unsigned len;
  int unsigned offset;
  int unsigned id;
  bit lock;
  atop = {2'b10, 1'($urandom_range(1)), 3'($urandom_range(7))};
  size = 3'($urandom_range(3));
  burst = BurstIncr;
  len = 0;
  lock = 1'b0;
  offset = (1 << int'(size)) * $urandom_range(LineBytes / (1 << int'(size)) - 1);
  case ($urandom_range(7))
    0: begin
      atop = {2'b11, 4'($urandom_range(2, 15))};
    end
    1: begin
      atop = $urandom_range(1) == 0 ? AtopCompare : {2'b01, 4'($urandom_range(15))};
      len  = $urandom_range(1, 4);
    end
    2: lock = 1'b1;
    3: size = 3'($urandom_range(4, 5));
    4: offset = offset | 1 << $urandom_range(int'(size) == 0 ? 0 : int'(size) - 1);
    5: burst = $urandom_range(1) == 0 ? BurstFixed : BurstWrap;
    6: begin
      atop = AtopCompare;
      size = 3'($urandom_range(1, 5));
      offset = (1 << int'(size)) * $urandom_range(LineBytes / (1 << int'(size)) - 1);
      burst = $urandom_range(1) == 0 ? BurstWrap : BurstFixed;
    end
    default: begin
      atop = AtopCompare;
      size = $urandom_range(1) == 0 ? 3'd0 : 3'd6;
    end
  endcase
  if (size == 3'd0 && atop == AtopCompare) begin
    offset = 0;
  end
  offset = offset % LineBytes;
  claim_atomic_id(id, atop[5] ? 2 : 1);
  u_master.atomic(id, line | addr_t'(offset), atop, size, random_beat(), burst, len, user, lock,
                  {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
  atomics_issued++;
  atomics_issued_illegal++;
endtask

task automatic random_atomic(input addr_t line, input int unsigned user = 0);
  if ($urandom_range(99) < AtomicIllegalPct) begin
    random_illegal_atomic(line, user);
  end else begin
    random_legal_atomic(line, user);
  end
endtask

task automatic atomic_profile_start(input bit prefetch, input tb_bypass_mode_e mode);
  profile_start();
  atomics_issued = 0;
  atomics_issued_illegal = 0;
  atomic_kinds_issued = '{default: 0};
  if (prefetch) begin
    profile_prefetch = 1'b1;
    profile_prefetch_setup();
  end
  bypass_setup(mode, 2);
  mark_counter_base();
endtask

task automatic atomic_profile_finish();
  int unsigned performed;
  int unsigned failed;
  profile_finish();
  performed = 0;
  failed = 0;
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    performed += atomics_performed[slice];
    failed += atomics_failed[slice];
  end
  $display("atomics issued %0d (%0d illegal), store %0d load %0d swap %0d compare %0d",
           atomics_issued, atomics_issued_illegal, atomic_kinds_issued[0], atomic_kinds_issued[1],
           atomic_kinds_issued[2], atomic_kinds_issued[3]);
  $display("atomics answered OKAY %0d, SLVERR after dispatch %0d", performed, failed);
  if (atomics_issued == 0 || performed == 0) begin
    fail("no atomic was performed");
  end
endtask

// Atomics among reads and writes on lines spread over three sets of every slice.
task automatic test_random_atomics();
  int unsigned set_base;
  atomic_profile_start(1'b0, ModeOff);
  set_base = $urandom_range(TbSets - 1);
  for (int unsigned index = 0; index < 1500; index++) begin
    addr_t line;
    line = capacity_line(set_base);
    if ($urandom_range(99) < 40) begin
      random_atomic(line);
    end else begin
      profile_access(line, $urandom_range(15), 30, 30);
    end
    profile_pace();
    if (index == 750) begin
      counter_checkpoint();
    end
  end
  atomic_profile_finish();
endtask

// Six hot lines per slice hammered by every atomic ID, with raw fillers that push them out.
task automatic test_random_atomics_hot();
  atomic_profile_start(1'b0, ModeOff);
  set_memory(60);
  start_stall_toggle(300);
  for (int unsigned index = 0; index < 2000; index++) begin
    int unsigned slice;
    slice = profile_slice();
    case ($urandom_range(9))
      0, 1: write_line(filler_line(slice), make_line(RawSize), $urandom_range(HotIds - 1));
      2, 3, 4: profile_access(hot_line(slice), $urandom_range(HotIds - 1), 50, 10);
      default: random_atomic(hot_line(slice));
    endcase
    if ($urandom_range(3) == 0) begin
      clocks(1);
    end
  end
  atomic_profile_finish();
  expect_event(EvSameLine, "request to a line with another open");
  expect_counter(8, "secondary-miss merge");
endtask

// The prefetcher on and the bypass dueling, with atomics on fresh super-blocks, which trigger
// prefetches, and on a capacity window with an aware leader.
task automatic test_random_atomics_prefetch_bypass();
  int unsigned set_base;
  atomic_profile_start(1'b1, ModeDueling);
  set_base = aware_window();
  for (int unsigned index = 0; index < 1500; index++) begin
    addr_t line;
    case ($urandom_range(3))
      0: line = profile_fresh_line(profile_slice()) + addr_t'($urandom_range(SuperLines - 1) *
                                                             LineBytes);
      default: line = capacity_line(set_base);
    endcase
    if ($urandom_range(99) < 35) begin
      random_atomic(line, $urandom_range(Partitions - 1));
    end else begin
      profile_access(line, $urandom_range(15), 40, 30, $urandom_range(Partitions - 1));
    end
    profile_pace();
  end
  atomic_profile_finish();
endtask

// Atomics that meet failed fills and uncorrectable errors. The first atomic on a fresh line
// with a planted fill error must fail, since nothing fetches the line before it with the
// prefetcher off. The requests behind it may join the failed fill or refetch.
task automatic test_random_atomics_errors();
  atomic_profile_start(1'b0, ModeOff);
  for (int unsigned round = 0; round < 6; round++) begin
    for (int unsigned index = 0; index < 4; index++) begin
      addr_t line;
      key_t key;
      line = profile_fresh_line(profile_slice());
      key  = key_of(line);
      mem_read_errors[key] = 1;
      set_mode(key, ModeEither);
      set_atomic_mode(key, ModeSlvErr);
      random_legal_atomic(line, 0);
      while (!u_master.idle()) begin
        @(posedge clk);
      end
      set_atomic_mode(key, ModeEither);
      random_legal_atomic(line, 0);
      profile_partial(line, 4 + index);
      profile_read(line, 8 + index);
      random_legal_atomic(line, 0);
      wait_idle();
      mem_read_errors.delete(key);
      set_mode(key, ModeOkay);
      atomic_modes.delete(key);
      random_legal_atomic(line, 0);
      read_line(line, 1);
    end
    hot_traffic(150);
    for (int unsigned index = 0; index < 60; index++) begin
      random_atomic(hot_line(profile_slice()));
    end
    ecc_atomic_episode();
  end
  atomic_profile_finish();
  expect_event(EvDownReadError, "failed fill");
  if (episodes_done[EpisodeEccSingle] == 0 || episodes_done[EpisodeEccDouble] == 0) begin
    fail($sformatf("%0d refetch and %0d poison cases ran, both are needed",
                   episodes_done[EpisodeEccSingle], episodes_done[EpisodeEccDouble]));
  end
endtask

// Flips two bits of one sub-block of a line whose placement the shadow and the monitor agree
// on, so that the line reads with an uncorrectable error.
task automatic flip_two_bits(input addr_t line, output bit flipped);
  key_t key;
  int unsigned slice;
  int unsigned first_bit;
  key = key_of(line);
  slice = slice_of(line);
  flipped = resident[slice].exists(key) && resident[slice][key].size != 0 &&
      placements[slice].exists(key) && placements[slice][key].mask == resident[slice][key].mask &&
      placements[slice][key].slots == resident[slice][key].slots &&
      (resident[slice][key].mask & region_mask_t'(power_mask)) == '0;
  if (!flipped) begin
    return;
  end
  first_bit = $urandom_range(CodeWordBits - 1);
  flip_stored_bit(line, 0, first_bit);
  flip_stored_bit(line, 0, (first_bit + 1 + $urandom_range(CodeWordBits - 2)) % CodeWordBits,
                  flip_actor);
endtask

// A clean line with an uncorrectable error is fetched again and the atomic is performed on the
// new copy. A dirty one is poisoned, so the atomic fails and the line keeps its data until a
// full write replaces it.
task automatic ecc_atomic_episode();
  bit found;
  bit flipped;
  addr_t line;
  int unsigned size;
  key_t key;
  wait_idle();
  pick_ecc_line(found, line, size);
  if (!found) begin
    return;
  end
  key = key_of(line);
  clean_line(line);
  flip_two_bits(line, flipped);
  if (flipped) begin
    set_mode(key, ModeEither);
    set_atomic_mode(key, ModeOkay);
    random_legal_atomic(line, 0);
    read_line(line, 1);
    wait_idle();
    set_mode(key, ModeOkay);
    atomic_modes.delete(key);
    read_line(line, 2);
    wait_idle();
    episodes_done[EpisodeEccSingle]++;
  end

  // the poisoned case
  poke_bytes(line, 5);
  wait_idle(60);
  flip_two_bits(line, flipped);
  if (!flipped) begin
    return;
  end
  set_mode(key, ModeSlvErr);
  set_atomic_mode(key, ModeSlvErr);
  random_legal_atomic(line, 0);
  read_line(line, 1);
  random_legal_atomic(line, 0);
  wait_idle();
  write_line(line, make_line(size), 2);
  wait_idle();
  set_mode(key, ModeOkay);
  atomic_modes.delete(key);
  random_legal_atomic(line, 0);
  read_line(line, 3);
  wait_idle();
  episodes_done[EpisodeEccDouble]++;
endtask
