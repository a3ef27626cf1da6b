// CONSTANTS
localparam logic [11:0] BypassRegCtrl = 12'h098;
localparam logic [11:0] BypassRegStatus = 12'h09C;
localparam logic [11:0] BypassRegCount = 12'h150;
localparam logic [11:0] BypassRegLowPriority = 12'h154;
localparam int unsigned BypassModeOff = 0;
localparam int unsigned BypassModeDueling = 1;
localparam int unsigned BypassModeAware = 2;
localparam int unsigned BypassLeaderBits = $clog2(TbCfg.LeaderSets);
localparam int unsigned BypassOffsetBits = TbSetWidth - BypassLeaderBits;
localparam int unsigned BypassSelectorTop = 2 ** (BypassLeaderBits + 4) - 1;
localparam int unsigned BypassSelectorMid = 2 ** (BypassLeaderBits + 3);
localparam int unsigned BypassInstallPeriod = 32;
localparam int unsigned BypassOffsets = 15;  // second requests 0 to 14 cycles after the first R
localparam int unsigned BypassFollowOffsets = 21;
localparam int unsigned BypassWaitLimit = 5000;

typedef enum int {
  BypassFollower,
  BypassNormalLeader,
  BypassAwareLeader
} bypass_leader_e;

typedef struct {
  int unsigned bypass;
  int unsigned low_priority;
  int unsigned read_hit;
} bypass_counts_t;

// WIRING WATCH
// Slice 0 only. Cycles are kept per line, in order, so that a test can find the first
// install of a line and the request that came after it.
int unsigned bypass_install_t0[key_t][$];  // install handshakes
int unsigned bypass_leave[key_t][$];  // installs leaving T3
int unsigned bypass_request_t0[key_t][$];  // request passes at T0
int unsigned bypass_mshr_alloc[key_t][$];  // MSHR allocations
int unsigned bypass_arrival[key_t][$];  // upstream AR and AW handshakes
key_t bypass_entry_line[int unsigned];  // compressor entry of each install in flight
bit bypass_model_on;  // the selector model follows the downstream reads
int bypass_model;  // predicted SELECTOR

function automatic bypass_leader_e bypass_leader(int unsigned set);
  int unsigned constituency;
  int unsigned offset;
  constituency = set >> BypassOffsetBits;
  offset = set % (2 ** BypassOffsetBits);
  if (offset == constituency) begin
    return BypassNormalLeader;
  end
  if (offset == (~constituency) % (2 ** BypassOffsetBits)) begin
    return BypassAwareLeader;
  end
  return BypassFollower;
endfunction

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    bypass_entry_line.delete();
  end else begin
    key_t request_line;
    key_t alloc_line;
    key_t install_line;
    int unsigned install_entry;
    int unsigned done_entry;
    bypass_leader_e kind;
    request_line = key_of_laddr(0, tb_laddr_t'(g_slice[0].u_slice.tp_req.laddr));
    alloc_line = key_of_laddr(0, tb_laddr_t'(g_slice[0].u_slice.mshr_req.laddr));
    install_line = key_of_laddr(0, tb_laddr_t'(g_slice[0].u_slice.install.laddr));
    install_entry = int'(g_slice[0].u_slice.install.entry);
    done_entry = int'(g_slice[0].u_slice.install_done.entry);
    kind = bypass_leader(int'(g_slice[0].m_araddr[10+:TbSetWidth]));

    if (s_arvalid[0] === 1'b1 && s_arready[0] === 1'b1) begin
      bypass_arrival[key_of(f_araddr)].push_back(cycle);
    end
    if (s_awvalid[0] === 1'b1 && s_awready[0] === 1'b1) begin
      bypass_arrival[key_of(f_awaddr)].push_back(cycle);
    end
    if (g_slice[0].u_slice.tp_req_valid === 1'b1 && g_slice[0].u_slice.tp_req_ready === 1'b1) begin
      bypass_request_t0[request_line].push_back(cycle);
    end
    if (g_slice[0].u_slice.mshr_req_valid === 1'b1 && g_slice[0].u_slice.mshr_req.alloc) begin
      bypass_mshr_alloc[alloc_line].push_back(cycle);
    end
    if (g_slice[0].u_slice.install_valid === 1'b1 && g_slice[0].u_slice.install_ready) begin
      bypass_install_t0[install_line].push_back(cycle);
      bypass_entry_line[install_entry] = install_line;
    end
    if (g_slice[0].u_slice.install_done_valid === 1'b1) begin
      if (bypass_entry_line.exists(done_entry)) begin
        bypass_leave[bypass_entry_line[done_entry]].push_back(cycle);
      end
    end

    // selector model, saturating in AR order
    if (bypass_model_on && g_slice[0].m_arvalid === 1'b1 && g_slice[0].m_arready === 1'b1) begin
      if (kind == BypassNormalLeader && bypass_model < int'(BypassSelectorTop)) begin
        bypass_model++;
      end else if (kind == BypassAwareLeader && bypass_model > 0) begin
        bypass_model--;
      end
    end
  end
end

function automatic int first_cycle(ref int unsigned cycles[key_t][$], input key_t key,
                                   input int unsigned index = 0);
  if (!cycles.exists(key) || cycles[key].size() <= index) begin
    return -1;
  end
  return int'(cycles[key][index]);
endfunction

// REGISTERS
task automatic bypass_set_mode(input int unsigned mode, input int unsigned min_size = RawSize);
  reg_write(0, BypassRegCtrl, 32'(mode) | (32'(min_size) << BypassMinSizeShift));
endtask

// Off and back, so that the count of candidates that needed a victim starts from zero.
task automatic bypass_restart(input int unsigned mode = BypassModeAware);
  bypass_set_mode(BypassModeOff);
  bypass_set_mode(mode);
endtask

task automatic bypass_read_counts(output bypass_counts_t counts);
  read_counter(0, BypassRegCount, counts.bypass);
  read_counter(0, BypassRegLowPriority, counts.low_priority);
  read_counter(0, RegCntReadHit, counts.read_hit);
endtask

task automatic bypass_expect(input int unsigned bypassed, input int unsigned low_priority,
                             input string when);
  expect_reg(0, BypassRegCount, bypassed, {"CNT_BYPASS ", when});
  expect_reg(0, BypassRegLowPriority, low_priority, {"CNT_LOW_PRIORITY ", when});
endtask

task automatic bypass_expect_status(input int unsigned selector, input bit aware,
                                    input string when);
  logic [31:0] status;
  reg_read(0, BypassRegStatus, status);
  if (status[11:0] !== 12'(selector) || status[BypassAwareBit] !== aware) begin
    fail($sformatf(
         "%s: BYPASS_STATUS reads SELECTOR %0d AWARE %0d, expected %0d and %0d",
         when,
         status[11:0],
         status[BypassAwareBit],
         selector,
         aware
         ));
  end
endtask

// SET STATES
// A zero line in each of 16 super-blocks, so that every super-tag is valid and no slot owned.
// In order, super-tag t holds first_tag + t and the LRU bits follow the install order.
task automatic bypass_fill_super_tags(input int unsigned set, input int unsigned first_tag,
                                      input bit in_order = 0);
  for (int unsigned tag = 0; tag < SuperTags; tag++) begin
    write_line(line_at(set, first_tag + tag), '0, 1 + tag % 8);
    if (in_order) begin
      wait_idle(4);
    end
  end
  wait_idle();
endtask

// Four super-blocks of raw lines own all 64 slots.
task automatic bypass_fill_regions(input int unsigned set, input int unsigned first_tag,
                                   output addr_t residents[$]);
  residents.delete();
  for (int unsigned index = 0; index < SetSlots / RawSize; index++) begin
    residents.push_back(line_at(set, first_tag + index / SuperLines, index % SuperLines));
    write_line(residents[index], make_line(RawSize), 1 + index % 8);
  end
  wait_idle();
endtask

task automatic bypass_expect_cached(input addr_t address, input bit cached, input string what);
  if (line_cached(0, key_of(address)) != cached) begin
    fail($sformatf("%s: line %h is %0s", what, key_of(address), cached ? "not cached" : "cached"));
  end
endtask

// Waits for the first upstream R beat of an ID on slice 0.
task automatic bypass_wait_r(input int unsigned id);
  int unsigned waited;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
  end while (!(s_rvalid[0] === 1'b1 && s_rready[0] === 1'b1 && s_rid[0] === 8'(id)) &&
             waited < BypassWaitLimit);
  if (waited >= BypassWaitLimit) begin
    fail($sformatf("no R beat for ID %0d", id));
    summary();
  end
endtask

// Events that follow an upstream response, such as a refetch after the B of a partial
// write, are waited for before the downstream channels are taken as quiet.
task automatic bypass_settle();
  wait_idle(DirectedQuietCycles);
  directed_settle();
endtask

task automatic bypass_begin(input int unsigned mode = BypassModeAware);
  mark_counter_base();
  bypass_set_mode(mode);
endtask

task automatic bypass_end();
  flush_and_compare();
  gather_counters(1'b1, 1'b0);
endtask

// VICTIM CASES
// A raw candidate that needs a victim is read twice and both reads go downstream, while the
// residents of the set still hit.
task automatic bypass_victim_case(input string what, input addr_t candidate,
                                  input addr_t residents[$], input int unsigned part = 0);
  bypass_counts_t counts_before;
  bypass_counts_t counts_after;
  int unsigned reads_before[$];
  directed_seed(candidate, RawSize);
  bypass_settle();
  bypass_read_counts(counts_before);
  foreach (residents[index]) begin
    reads_before.push_back(directed_reads(residents[index]));
  end

  read_part(candidate, part, 3);
  bypass_settle();
  bypass_expect_cached(candidate, 0, {what, ", after its fill"});
  bypass_expect(counts_before.bypass + 1, counts_before.low_priority, {what, ", first read"});
  read_part(candidate, part, 4);
  bypass_settle();
  directed_expect_reads(candidate, 2, {what, ", candidate read twice"});
  bypass_expect(counts_before.bypass + 2, counts_before.low_priority, {what, ", second read"});

  foreach (residents[index]) begin
    read_part(residents[index], part, 8 + index % 8);
  end
  bypass_settle();
  bypass_read_counts(counts_after);
  if (counts_after.read_hit != counts_before.read_hit + residents.size()) begin
    fail($sformatf(
         "%s: %0d of %0d resident lines hit",
         what,
         counts_after.read_hit - counts_before.read_hit,
         residents.size()
         ));
  end
  foreach (residents[index]) begin
    directed_expect_reads(residents[index], reads_before[index], {what, ", resident"});
  end
endtask

task automatic test_bypass_line_victim();
  addr_t residents[$];
  bypass_begin();
  bypass_fill_regions(1, 1, residents);
  bypass_victim_case("full regions", line_at(1, 5, 2), residents);
  bypass_end();
endtask

task automatic test_bypass_super_block_victim();
  addr_t residents[$];
  bypass_begin();
  bypass_fill_super_tags(2, 1);
  for (int unsigned tag = 0; tag < SuperTags; tag++) begin
    residents.push_back(line_at(2, 1 + tag));
  end
  bypass_victim_case("all super-tags valid", line_at(2, 1 + SuperTags, 1), residents);
  bypass_end();
endtask

// Partition 1 holds two raw lines in the set and a quota of their 8 sub-blocks. The normal
// policy would replace them, because at quota only lines of the partition can be victims.
task automatic test_bypass_at_quota();
  addr_t residents[$];
  bypass_begin();
  set_quota(0, 1, 2 * RawSize);
  for (int unsigned line = 0; line < 2; line++) begin
    residents.push_back(line_at(7, 1, line));
    write_part(residents[line], make_line(RawSize), 1, 1 + line);
  end
  wait_idle();
  expect_occupancy(0, 1, 2 * RawSize, "two raw lines of partition 1");
  bypass_victim_case("partition at quota", line_at(7, 2, 0), residents, 1);
  expect_occupancy(0, 1, 2 * RawSize, "after the bypassed candidates");
  set_quota(0, 1, 64 * TbSets);
  bypass_end();
endtask

// INSERTION
// The low-priority insertion is seen through the replacement order. Sixteen super-blocks
// installed in order leave super-tag 0 in the cold group. A raw line added to that super-block
// in free space makes it the member that frees the most, so the next super-block victim is
// super-tag 0 when the LRU bits were left alone, and another one when the install touched
// them. The first round runs with the mode off as the control.
task automatic test_bypass_free_space_low_priority();
  addr_t candidate;
  bypass_begin(BypassModeOff);
  for (int unsigned round = 0; round < 2; round++) begin
    bit aware;
    int unsigned set;
    string what;
    aware = round == 1;
    set   = aware ? 11 : 8;
    what  = aware ? "aware" : "mode off";
    bypass_set_mode(aware ? BypassModeAware : BypassModeOff);
    bypass_fill_super_tags(set, 1, 1);
    candidate = line_at(set, 1, 1);
    directed_seed(candidate, RawSize);
    read_line(candidate, 3);
    bypass_settle();
    bypass_expect_cached(candidate, 1, {what, ", candidate in free space"});
    bypass_expect(0, round, {what, ", candidate in free space"});

    // the next super-block victim
    write_line(line_at(set, 1 + SuperTags), '0, 2);
    bypass_settle();
    if (aware && line_cached(0, key_of(candidate))) begin
      fail("the low-priority install moved its super-block out of the cold group");
    end
    if (!aware && !line_cached(0, key_of(candidate))) begin
      fail("with the mode off the install did not move its super-block out of the cold group");
    end
  end

  // a candidate in an empty set, then a hit
  candidate = line_at(13, 1, 3);
  directed_seed(candidate, RawSize);
  read_line(candidate, 3);
  bypass_settle();
  read_line(candidate, 4);
  bypass_settle();
  directed_expect_reads(candidate, 1, "candidate in an empty set, read twice");
  bypass_expect(0, 2, "after the candidate in an empty set");
  bypass_end();
endtask

// The mode is written from off to aware, so the 32nd candidate that needs a victim is the
// first one installed.
task automatic test_bypass_every_32nd();
  addr_t candidates[$];
  bypass_begin(BypassModeOff);
  bypass_fill_super_tags(4, 1);
  bypass_set_mode(BypassModeAware);
  for (int unsigned index = 0; index < BypassInstallPeriod; index++) begin
    candidates.push_back(line_at(4, 20 + index, index % SuperLines));
    directed_seed(candidates[index], RawSize);
    read_line(candidates[index], 1 + index % 8);
    wait_idle();
  end
  bypass_settle();
  bypass_expect(BypassInstallPeriod - 1, 1, "after 32 candidates that need a victim");
  foreach (candidates[index]) begin
    bypass_expect_cached(candidates[index], index == BypassInstallPeriod - 1, $sformatf(
                         "candidate %0d of 32", index + 1));
  end
  read_line(candidates[BypassInstallPeriod-1], 3);
  bypass_settle();
  directed_expect_reads(candidates[BypassInstallPeriod-1], 1, "the installed 32nd candidate");
  bypass_end();
endtask

// A partial write miss merges into its fill, so the line is no candidate. It is installed
// dirty though it needs a victim, and a clean writes the merged line back.
task automatic test_bypass_partial_write_miss();
  addr_t line;
  bypass_begin();
  bypass_fill_super_tags(13, 1);
  line = line_at(13, 30, 2);
  directed_seed(line, RawSize);
  poke_bytes(line, 2);
  bypass_settle();
  if (ref_size(current_line(key_of(line))) != RawSize) begin
    fail($sformatf("the merged line has size %0d, not raw", ref_size(current_line(key_of(line)))));
  end
  bypass_expect(0, 0, "after a partial write miss");
  bypass_expect_cached(line, 1, "partial write miss");
  read_line(line, 3);
  bypass_settle();
  directed_expect_reads(line, 1, "read after the partial write miss");
  expect_line_writes(line, 0, "merged line before its clean");
  clean_line(line);
  wait_idle();
  expect_line_writes(line, 1, "clean of the merged line");
  if (memory_line(key_of(line)) != current_line(key_of(line))) begin
    fail($sformatf("line %h not in memory with its merged data", key_of(line)));
  end
  bypass_end();
endtask

// BY3. A dirty raw line is evicted while downstream writes are held, read back by forwarding
// from its queued entry, and then its write-back fails. A forwarded fill is no candidate, so
// it is installed though its set needs a super-block victim, and it keeps the data.
task automatic test_bypass_forwarded_fill_write_back_error();
  addr_t line;
  line_t old_memory;
  int unsigned forwards;
  int unsigned errors_base;
  line = line_at(14, 1, 2);
  old_memory = memory_line(key_of(line));
  bypass_begin();
  read_counter(0, RegCntDownWriteError, errors_base);
  write_line(line, fresh_line(line, RawSize), 1);
  wait_idle();

  mem_aw_stall_pct[0] = 100;
  occupy_write_path(14);
  for (int unsigned tag = 2; tag <= SuperTags + 1; tag++) begin
    write_line(line_at(14, tag, 0), '0, 2 + tag % 6);
  end
  wait_idle();
  expect_line_writes(line, 0, "eviction with downstream writes held");
  bypass_expect_cached(line, 0, "evicted raw line");
  read_line(line, 3);
  wait_idle();
  clocks(40);
  read_counter(0, RegCntForward, forwards);
  if (forwards != 1) begin
    fail($sformatf("CNT_FORWARD reads %0d after a read of a queued line, expected 1", forwards));
  end
  bypass_expect(0, 0, "after the forwarded fill");
  bypass_expect_cached(line, 1, "forwarded fill");

  // the held write-back fails
  mem_write_errors[key_of(line)] = 1;
  mem_error_kept[key_of(line)] = 1'b1;
  mem_aw_stall_pct[0] = 0;
  traffic_beside_set(100, 14);
  wait_idle();
  expect_line_writes(line, 1, "failed write-back");
  expect_reg(0, RegCntDownWriteError, errors_base + 1, "CNT_DOWN_WRITE_ERROR");
  if (memory_line(key_of(line)) != old_memory) begin
    fail("memory changed by a write answered SLVERR");
  end
  read_line(line, 4);
  wait_idle();

  // a new write, and the clean then reaches memory
  poke_bytes(line, 5);
  wait_idle();
  clean_line(line);
  wait_idle();
  expect_line_writes(line, 2, "clean after a new write");
  if (memory_line(key_of(line)) != current_line(key_of(line))) begin
    fail($sformatf("line %h not in memory after its clean", key_of(line)));
  end
  mem_error_kept.delete();
  bypass_end();
endtask

// BY4. A partial write hit on a clean line whose old copy has an uncorrectable error
// refetches the line, and that read counts in the selector like any other.
task automatic bypass_refetch(input addr_t line, input string what);
  int unsigned reads_before;
  reads_before = directed_reads(line);
  flip_stored_bit(line, 0, 7);
  flip_stored_bit(line, 0, 8, flip_actor);
  poke_bytes(line, 2);
  bypass_settle();
  directed_expect_reads(line, reads_before + 1, {what, ", refetch"});
  bypass_expect_status(bypass_model, bypass_model > int'(BypassSelectorMid), what);
endtask

// The first leader set of a kind.
function automatic int unsigned bypass_first_leader(bypass_leader_e kind);
  for (int unsigned set = 0; set < TbSets; set++) begin
    if (bypass_leader(set) == kind) begin
      return set;
    end
  end
  return 0;
endfunction

task automatic test_bypass_refetch_counts_in_selector();
  addr_t normal;
  addr_t aware;
  normal = line_at(bypass_first_leader(BypassNormalLeader), 1, 1);
  aware  = line_at(bypass_first_leader(BypassAwareLeader), 1, 1);
  $display("leader sets: normal %0d, aware %0d", bypass_first_leader(BypassNormalLeader),
           bypass_first_leader(BypassAwareLeader));
  bypass_begin(BypassModeOff);
  directed_seed(normal, 2);
  directed_seed(aware, 2);
  read_line(normal, 3);
  read_line(aware, 4);
  bypass_settle();
  bypass_expect_status(BypassSelectorMid, 0, "mode off");

  bypass_set_mode(BypassModeDueling);
  bypass_model = BypassSelectorMid;
  bypass_model_on = 1'b1;
  bypass_refetch(normal, "refetch in a normal leader");
  if (bypass_model != BypassSelectorMid + 1) begin
    fail($sformatf("%0d reads counted for one refetch", bypass_model - BypassSelectorMid));
  end
  bypass_refetch(aware, "refetch in an aware leader");
  bypass_model_on = 1'b0;
  bypass_end();
endtask

// REQUESTS AROUND A BYPASSED INSTALL
// The second request of the line reaches the slice 0 to 14 cycles after the first R beat of
// the candidate, so around the bypassed install. Each arrival is placed against the first
// install of the line, from its handshake at T0 to its leave from T3.
task automatic bypass_around_install(input bit write, input int unsigned first_tag,
                                     output int unsigned during, output int unsigned after);
  during = 0;
  after  = 0;
  for (int unsigned offset = 0; offset < BypassOffsets; offset++) begin
    addr_t line;
    key_t key;
    int install_t0;
    int leave;
    int arrival;
    line = line_at(3, first_tag + offset, offset % SuperLines);
    key  = key_of(line);
    directed_seed(line, RawSize);
    bypass_restart();
    read_line(line, 3);
    bypass_wait_r(3);
    clocks(offset);
    if (write) begin
      write_bytes(line, random_data(), random_strobes(), 5);
    end else begin
      read_line(line, 4);
    end
    wait_idle();
    read_line(line, 6);
    bypass_settle();
    install_t0 = first_cycle(bypass_install_t0, key);
    leave = first_cycle(bypass_leave, key);
    arrival = first_cycle(bypass_arrival, key, 1);
    if (install_t0 >= 0 && leave >= 0 && arrival >= install_t0 && arrival <= leave) begin
      during++;
    end else if (leave >= 0 && arrival == leave + 1) begin
      after++;
    end
    $display("%0s %0d cycles after the first R: install at T0 %0d, leaves T3 %0d, request %0d",
             write ? "write" : "read", offset, install_t0, leave, arrival);
  end
endtask

task automatic test_bypass_request_during_install();
  int unsigned during[2];
  int unsigned following[2];
  bypass_begin();
  bypass_fill_super_tags(3, 1);
  bypass_around_install(0, 40, during[0], following[0]);
  bypass_around_install(1, 80, during[1], following[1]);
  for (int unsigned kind = 0; kind < 2; kind++) begin
    $display("%0s: %0d arrivals during the install, %0d in the cycle after",
             kind ? "writes" : "reads", during[kind], following[kind]);
    if (during[kind] == 0 || following[kind] == 0) begin
      fail($sformatf(
           "%0s did not reach both cases: %0d during the install, %0d in the cycle after",
           kind ? "writes" : "reads",
           during[kind],
           following[kind]
           ));
    end
  end
  bypass_end();
endtask

// PREFETCH
// A demand miss of a raw line in a set that needs a victim queues prefetches of the other raw
// lines of its super-block. Every fill is bypassed and every prefetch is useless.
task automatic test_bypass_prefetch_fill();
  int unsigned issued;
  int unsigned useless;
  bypass_begin();
  prefetch_setup(1'b1, 2);
  bypass_fill_super_tags(11, 1);
  for (int unsigned line = 0; line < SuperLines; line++) begin
    directed_seed(line_at(11, 40, line), RawSize);
  end
  read_line(line_at(11, 40, 0), 3);
  wait_idle();
  wait_prefetch_quiet();
  bypass_settle();
  read_counter(0, RegCntPfIssued, issued);
  read_counter(0, RegCntPfUseless, useless);
  $display("%0d prefetches issued", issued);
  if (issued == 0) begin
    fail("no prefetch was issued for the bypassed demand miss");
  end
  if (useless != issued) begin
    fail($sformatf("CNT_PF_USELESS reads %0d, expected %0d", useless, issued));
  end
  bypass_expect(1 + issued, 0, "after the demand miss and its prefetches");
  for (int unsigned line = 0; line < SuperLines; line++) begin
    bypass_expect_cached(line_at(11, 40, line), 0, "bypassed fill");
  end
  prefetch_setup(1'b0);
  bypass_end();
endtask

// SAME-SET PASS BEHIND AN INSTALL
// The read miss of a line of size one in the same set reaches T0 one to four cycles after
// the install. Its cycles from T0 to its MSHR allocation are compared with those of the same
// miss on an idle slice. Behind a bypassed install they must be equal at every distance.
// Behind an installed candidate, which writes its rows, the interlock must add one cycle at
// some distance and never more.
task automatic bypass_follow(input bit bypassed, input int unsigned baseline,
                             input int unsigned first_tag, output int unsigned cases,
                             output int unsigned bubbles);
  int unsigned sets[4] = '{1, 2, 4, 8};
  cases   = 0;
  bubbles = 0;
  for (int unsigned offset = 0; offset < BypassFollowOffsets; offset++) begin
    addr_t candidate;
    addr_t follower;
    int install_t0;
    int follower_t0;
    int alloc;
    int unsigned set;
    set = bypassed ? 12 : sets[offset/6];
    candidate = line_at(set, first_tag + 2 * offset, 0);
    follower = line_at(set, first_tag + 2 * offset + 1, 1);
    directed_seed(candidate, RawSize);
    directed_seed(follower, 1);
    bypass_restart();
    read_line(candidate, 3);
    bypass_wait_r(3);
    clocks(offset);
    read_line(follower, 4);
    bypass_settle();
    bypass_expect_cached(candidate, !bypassed, "candidate ahead of the follower");
    install_t0 = first_cycle(bypass_install_t0, key_of(candidate));
    follower_t0 = first_cycle(bypass_request_t0, key_of(follower));
    alloc = first_cycle(bypass_mshr_alloc, key_of(follower));
    $display(
        "%0s, %0d cycles after the first R: install at T0 %0d, follower at T0 %0d, allocated %0d",
        bypassed ? "bypassed" : "installed", offset, install_t0, follower_t0, alloc);
    if (install_t0 < 0 || follower_t0 < 0 || alloc < 0) begin
      fail($sformatf("no install, request or allocation seen at offset %0d", offset));
    end else if (follower_t0 > install_t0 && follower_t0 <= install_t0 + 4) begin
      int extra;
      extra = alloc - follower_t0 - int'(baseline);
      cases++;
      bubbles += int'(extra == 1);
      if (extra != 0 && (bypassed || extra != 1)) begin
        fail($sformatf(
             "read miss %0d cycles behind %0s install: %0d cycles more than idle to its allocation",
             follower_t0 - install_t0,
             bypassed ? "a bypassed" : "an installed",
             extra
             ));
      end
    end
  end
endtask

task automatic test_bypass_same_set_follows();
  addr_t line;
  int unsigned baseline;
  int unsigned cases[2];
  int unsigned bubbles[2];
  bypass_begin();
  line = line_at(12, 60, 2);
  directed_seed(line, 1);
  read_line(line, 3);
  bypass_settle();
  baseline = first_cycle(bypass_mshr_alloc, key_of(line)) -
      first_cycle(bypass_request_t0, key_of(line));
  $display("read miss on an idle slice: %0d cycles from T0 to its allocation", baseline);

  bypass_fill_super_tags(12, 1);
  bypass_follow(1, baseline, 100, cases[1], bubbles[1]);
  bypass_follow(0, baseline, 200, cases[0], bubbles[0]);
  $display("follower 1 to 4 cycles behind: %0d bypassed, %0d installed with %0d bubbles", cases[1],
           cases[0], bubbles[0]);
  if (cases[1] == 0) begin
    fail("the follower never reached T0 close behind a bypassed install");
  end
  if (bubbles[0] == 0) begin
    fail("no follower was held behind an installed candidate, so the interlock was not reached");
  end
  bypass_end();
endtask

// POWER
// A line larger than the allocatable regions is no candidate, so raw lines are never
// bypassed while a region is down. The minimum size is lowered to 2 to keep candidates.
task automatic test_bypass_power_down_under_traffic();
  int unsigned bypassed;
  mark_counter_base();
  bypass_set_mode(BypassModeAware, 2);
  power_warm_up();
  power_step(4'b0100, 200);
  power_step(4'b1110, 200);
  power_step(4'b0000, 200);
  power_step(4'b1000, 200);
  power_step(4'b0000, 200);
  for (int unsigned region = 1; region < Regions; region++) begin
    if (power_req_falls[0][region] != power_req_rises[0][region]) begin
      fail($sformatf(
           "region %0d requested down %0d and up %0d times",
           region,
           power_req_rises[0][region],
           power_req_falls[0][region]
           ));
    end
  end
  power_expect_blocked(4'b1110);
  bypass_settle();
  read_counter(0, BypassRegCount, bypassed);
  $display("%0d candidates bypassed", bypassed);
  if (bypassed == 0) begin
    fail("no candidate was bypassed under the power sequences");
  end
  bypass_end();
endtask

// MODE CHANGES
task automatic bypass_expect_ctrl(input logic [31:0] written, input logic [31:0] stored);
  reg_write(0, BypassRegCtrl, written);
  expect_reg(0, BypassRegCtrl, stored, $sformatf("BYPASS_CTRL after a write of %h", written));
endtask

task automatic bypass_status(output int unsigned selector, output bit aware);
  logic [31:0] status;
  reg_read(0, BypassRegStatus, status);
  selector = int'(status[11:0]);
  aware = status[BypassAwareBit];
  if (selector > BypassSelectorTop) begin
    fail($sformatf("SELECTOR reads %0d, above its top %0d", selector, BypassSelectorTop));
  end
endtask

// Read misses of fresh lines spread over the leader sets of one kind.
task automatic bypass_leader_reads(input bypass_leader_e kind, input int unsigned count,
                                   input int unsigned first_tag);
  int unsigned sets[$];
  for (int unsigned set = 0; set < TbSets; set++) begin
    if (bypass_leader(set) == kind) begin
      sets.push_back(set);
    end
  end
  for (int unsigned index = 0; index < count; index++) begin
    read_line(line_at(
              sets[index%sets.size()],
              first_tag + index / (sets.size() * SuperLines),
              (index / sets.size()) % SuperLines
              ), 16 + index % 16);
  end
  bypass_settle();
endtask

task automatic test_bypass_mode_changes_under_traffic();
  int unsigned selector;
  int unsigned held;
  bit aware;
  bypass_begin(BypassModeOff);
  expect_reg(0, BypassRegCtrl, BypassCtrlReset, "BYPASS_CTRL at reset");
  bypass_expect_status(BypassSelectorMid, 0, "reset");
  bypass_expect_ctrl(32'h0000_0003, 32'h0000_0010);
  bypass_expect_ctrl(32'hFFFF_FF72, 32'h0000_0042);
  bypass_expect_ctrl(32'h0000_0021, 32'h0000_0021);
  bypass_expect_ctrl(BypassCtrlReset, BypassCtrlReset);

  // off to dueling
  fork
    random_traffic(300, TbSets, 10);
    begin
      clocks(300);
      bypass_set_mode(BypassModeDueling);
      for (int unsigned reading = 0; reading < 8; reading++) begin
        clocks(40);
        bypass_status(selector, aware);
        if (aware != (selector > BypassSelectorMid)) begin
          fail($sformatf("dueling: AWARE %0d with SELECTOR %0d", aware, selector));
        end
      end
    end
  join
  wait_idle();
  bypass_settle();

  // dueling, predicted from a quiet start
  bypass_status(selector, aware);
  bypass_model = int'(selector);
  bypass_model_on = 1'b1;
  random_traffic(300, TbSets, 10);
  wait_idle();
  bypass_settle();
  bypass_model_on = 1'b0;
  $display("dueling: SELECTOR from %0d to %0d", selector, bypass_model);
  bypass_expect_status(bypass_model, bypass_model > int'(BypassSelectorMid),
                       "dueling, from the downstream reads");

  // both ends of the selector
  bypass_model_on = 1'b1;
  bypass_leader_reads(BypassNormalLeader, BypassSelectorTop + 8, 500);
  bypass_expect_status(bypass_model, 1, "dueling, after reads in normal leaders");
  bypass_leader_reads(BypassAwareLeader, BypassSelectorTop + 8, 600);
  bypass_expect_status(bypass_model, 0, "dueling, after reads in aware leaders");
  bypass_model_on = 1'b0;
  if (bypass_model != 0) begin
    fail($sformatf("the leader reads took the selector model to %0d, not 0", bypass_model));
  end

  // dueling to aware
  fork
    random_traffic(300, TbSets, 10);
    begin
      clocks(300);
      bypass_set_mode(BypassModeAware);
      bypass_status(held, aware);
      if (!aware) begin
        fail("AWARE reads 0 in mode 2");
      end
      for (int unsigned reading = 0; reading < 8; reading++) begin
        clocks(40);
        bypass_expect_status(held, 1, "aware, selector held");
      end
    end
  join

  // aware to off
  fork
    random_traffic(300, TbSets, 10);
    begin
      clocks(300);
      bypass_set_mode(BypassModeOff);
      for (int unsigned reading = 0; reading < 8; reading++) begin
        bypass_expect_status(BypassSelectorMid, 0, "off, selector at its midpoint");
        clocks(40);
      end
    end
  join
  wait_idle();
  bypass_end();
endtask

// RESET
// Candidates fill behind a slow memory and a reset meets them in flight. The registers come
// back at their reset values. A second reset has a read waiting through it, accepted in the
// first cycle that initialization allows, with the aware mode written right after the release.
task automatic bypass_candidates_in_flight(input int unsigned first_tag);
  int unsigned waited;
  addr_t first;
  bypass_set_mode(BypassModeAware);
  bypass_fill_super_tags(9, 1);
  set_memory(60);
  first = line_at(9, first_tag, 0);
  for (int unsigned index = 0; index < 8; index++) begin
    addr_t line;
    line = line_at(9, first_tag + index, index % SuperLines);
    directed_seed(line, RawSize);
    read_line(line, 1 + index);
  end
  waited = 0;
  while (first_cycle(
      bypass_install_t0, key_of(first)
  ) < 0 && waited < BypassWaitLimit) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= BypassWaitLimit) begin
    fail("no candidate reached its install before the reset");
  end
  clocks(2);
  set_memory(20);
endtask

task automatic test_bypass_reset_with_candidates();
  addr_t miss;
  int unsigned release_cycle;
  int accepted;
  bypass_begin();
  bypass_candidates_in_flight(20);
  apply_reset();
  wait_init();
  mark_counter_base();
  expect_reg(0, BypassRegCtrl, BypassCtrlReset, "BYPASS_CTRL after reset");
  bypass_expect_status(BypassSelectorMid, 0, "after reset");
  bypass_expect(0, 0, "after reset");

  bypass_candidates_in_flight(40);
  miss = line_at(10, 70, 1);
  directed_seed(miss, RawSize);
  #(ClockPeriod / 3);
  rst_n = 1'b0;
  u_master.flush();
  reset_model();
  resets++;
  clocks(3);
  read_line(miss, 1);
  #(ClockPeriod / 3);
  rst_n = 1'b1;
  @(posedge clk);
  release_cycle = cycle;
  mark_counter_base();
  bypass_set_mode(BypassModeAware);
  wait_idle();
  bypass_settle();
  accepted = first_cycle(bypass_arrival, key_of(miss));
  if (accepted < 0) begin
    fail("the read presented through the reset was never accepted");
    summary();
  end
  $display("read accepted at edge %0d after the reset release", accepted - int'(release_cycle) + 1);
  if (accepted - int'(release_cycle) + 1 > int'(2 + TbSets + 5)) begin
    fail("the read through the reset was not accepted when initialization ended");
  end
  bypass_expect_cached(miss, 1, "first miss after reset");
  bypass_expect(0, 1, "after the first miss after reset");
  read_line(miss, 2);
  bypass_settle();
  expect_reg(0, RegCntReadHit, 1, "CNT_READ_HIT after the first miss and its read");
  bypass_end();
endtask

`CF_TB_TEST("test_bypass_free_space_low_priority", test_bypass_free_space_low_priority())
`CF_TB_TEST("test_bypass_line_victim", test_bypass_line_victim())
`CF_TB_TEST("test_bypass_super_block_victim", test_bypass_super_block_victim())
`CF_TB_TEST("test_bypass_at_quota", test_bypass_at_quota())
`CF_TB_COVER_TEST("test_bypass_every_32nd", test_bypass_every_32nd())
`CF_TB_TEST("test_bypass_partial_write_miss", test_bypass_partial_write_miss())
`CF_TB_TEST("test_bypass_forwarded_fill_write_back_error",
            test_bypass_forwarded_fill_write_back_error())
`CF_TB_TEST("test_bypass_refetch_counts_in_selector", test_bypass_refetch_counts_in_selector())
`CF_TB_TEST("test_bypass_request_during_install", test_bypass_request_during_install())
`CF_TB_TEST("test_bypass_prefetch_fill", test_bypass_prefetch_fill())
`CF_TB_TEST("test_bypass_same_set_follows", test_bypass_same_set_follows())
`CF_TB_TEST("test_bypass_power_down_under_traffic", test_bypass_power_down_under_traffic())
`CF_TB_COVER_TEST("test_bypass_mode_changes_under_traffic", test_bypass_mode_changes_under_traffic())
`CF_TB_TEST("test_bypass_reset_with_candidates", test_bypass_reset_with_candidates())
