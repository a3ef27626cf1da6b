// Tag pipeline stall and protocol-model tests.

// STALL OBSERVATION
// Everything below watches slice 0 from its ports and from the wiring between its units.
localparam int unsigned StallRunMin = 3;
localparam int unsigned StallWaitLimit = 4000;
localparam int unsigned PassesBehindStall = 3;  // T2 and both holding entries
localparam int SweepEarliest = -6;  // second AR against the first fill beat
localparam int SweepLatest = 3;

int unsigned stall_refused_run;  // cycles in a row that T0 left an offered request waiting
int unsigned stall_longest_run;
int unsigned stall_runs;  // refused runs of at least StallRunMin cycles
int unsigned stall_full_refused;  // refused cycles with every write tracker downstream
int unsigned stall_cmdq_refused;  // refused cycles with T3 waiting for command queue room
int unsigned stall_dcmd_held;  // data command offered and not taken
int unsigned stall_wb_allocs;  // lines sent to the write-back buffer
int unsigned stall_victim_streak;  // victim reads since the last other command
int unsigned stall_victims_max;  // victim reads issued right before one install
int unsigned stall_aw_held;  // downstream AW offered and not taken
int unsigned stall_w_held;
int unsigned stall_writes_out;  // downstream writes without B
int unsigned stall_writes_out_max;
int unsigned stall_up_ar_held;  // upstream AR waiting at slice 0
int unsigned stall_request_grants;
int unsigned stall_install_grants;
int unsigned stall_other_grants;  // maintenance and scrub
int unsigned stall_set_streak;  // data commands in a row on one set
int unsigned stall_set_streak_max[int unsigned];
int unsigned stall_streak_set;

int unsigned down_reads_of[key_t];  // downstream reads per line
int unsigned down_read_key[int unsigned];  // line of each outstanding ARID
int unsigned first_beat_cycle[key_t];  // first R beat of the latest fill
int unsigned up_ar_cycle[key_t];  // latest upstream AR handshake
int unsigned beat_cycle_dispatches;  // dispatch of a line in the cycle of its first beat

function automatic int unsigned stall_grants();
  return stall_request_grants + stall_install_grants + stall_other_grants;
endfunction

function automatic int unsigned set_streak(int unsigned set);
  return stall_set_streak_max.exists(set) ? stall_set_streak_max[set] : 0;
endfunction

task automatic stall_watch_clear();
  stall_refused_run = 0;
  stall_longest_run = 0;
  stall_runs = 0;
  stall_full_refused = 0;
  stall_cmdq_refused = 0;
  stall_dcmd_held = 0;
  stall_wb_allocs = 0;
  stall_victim_streak = 0;
  stall_victims_max = 0;
  stall_aw_held = 0;
  stall_w_held = 0;
  stall_writes_out_max = stall_writes_out;
  stall_up_ar_held = 0;
  stall_request_grants = 0;
  stall_install_grants = 0;
  stall_other_grants = 0;
  stall_set_streak = 0;
  stall_set_streak_max.delete();
endtask

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    stall_refused_run = 0;
    stall_writes_out = 0;
    stall_victim_streak = 0;
    stall_set_streak = 0;
    down_read_key.delete();
  end else begin
    logic granted;
    logic offered;

    // T0 GRANTS
    granted = 1'b0;
    if (g_slice[0].u_slice.tp_req_valid === 1'b1 && g_slice[0].u_slice.tp_req_ready === 1'b1) begin
      stall_request_grants++;
      granted = 1'b1;
    end
    if (g_slice[0].u_slice.install_valid === 1'b1 && g_slice[0].u_slice.install_ready === 1'b1)
    begin
      stall_install_grants++;
      granted = 1'b1;
    end
    if ((g_slice[0].u_slice.maint_op_valid === 1'b1 &&
         g_slice[0].u_slice.maint_op_ready === 1'b1) ||
        (g_slice[0].u_slice.scrub_valid === 1'b1 && g_slice[0].u_slice.scrub_ready === 1'b1))
    begin
      stall_other_grants++;
      granted = 1'b1;
    end
    offered = g_slice[0].u_slice.tp_req_valid === 1'b1 || g_slice[0].u_slice.install_valid === 1'b1;
    if (offered && !granted && g_slice[0].u_slice.init_done === 1'b1) begin
      stall_refused_run++;
      if (stall_refused_run == StallRunMin) begin
        stall_runs++;
      end
      if (stall_refused_run > stall_longest_run) begin
        stall_longest_run = stall_refused_run;
      end
      if (stall_writes_out == TbCfg.WbufTrackers) begin
        stall_full_refused++;
      end
      if (g_slice[0].u_slice.u_tagpipe.t3_valid === 1'b1 &&
          g_slice[0].u_slice.u_tagpipe.cmd_room === 1'b0) begin
        stall_cmdq_refused++;
      end
    end else begin
      stall_refused_run = 0;
    end

    // DATA COMMANDS
    if (g_slice[0].u_slice.dcmd_valid === 1'b1 && g_slice[0].u_slice.dcmd_ready !== 1'b1) begin
      stall_dcmd_held++;
    end
    if (g_slice[0].u_slice.dcmd_valid === 1'b1 && g_slice[0].u_slice.dcmd_ready === 1'b1) begin
      int unsigned set;
      set = int'(g_slice[0].u_slice.dcmd.set);
      if (g_slice[0].u_slice.dcmd.kind == DcRead && g_slice[0].u_slice.dcmd.sink == SinkWbuf) begin
        stall_wb_allocs++;
        stall_victim_streak++;
      end else begin
        if (g_slice[0].u_slice.dcmd.kind == DcWbFromComp) begin
          stall_wb_allocs++;
        end
        if (g_slice[0].u_slice.dcmd.kind == DcWrite && stall_victim_streak > stall_victims_max)
        begin
          stall_victims_max = stall_victim_streak;
        end
        stall_victim_streak = 0;
      end
      if (g_slice[0].u_slice.dcmd.kind != DcScrub) begin
        stall_set_streak = (stall_set_streak != 0 && set == stall_streak_set) ?
            stall_set_streak + 1 : 1;
        stall_streak_set = set;
        if (!stall_set_streak_max.exists(set) || stall_set_streak_max[set] < stall_set_streak) begin
          stall_set_streak_max[set] = stall_set_streak;
        end
      end
    end

    // DOWNSTREAM PORT
    if (g_slice[0].m_awvalid === 1'b1 && g_slice[0].m_awready !== 1'b1) begin
      stall_aw_held++;
    end
    if (g_slice[0].m_wvalid === 1'b1 && g_slice[0].m_wready !== 1'b1) begin
      stall_w_held++;
    end
    if (g_slice[0].m_awvalid === 1'b1 && g_slice[0].m_awready === 1'b1) begin
      stall_writes_out++;
      if (stall_writes_out > stall_writes_out_max) begin
        stall_writes_out_max = stall_writes_out;
      end
    end
    if (g_slice[0].m_bvalid === 1'b1 && g_slice[0].m_bready === 1'b1 && stall_writes_out != 0) begin
      stall_writes_out--;
    end
    if (g_slice[0].m_arvalid === 1'b1 && g_slice[0].m_arready === 1'b1) begin
      key_t key;
      key = key_of(g_slice[0].m_araddr);
      down_reads_of[key] = down_reads_of.exists(key) ? down_reads_of[key] + 1 : 1;
      down_read_key[int'(g_slice[0].m_arid)] = int'(key);
      first_beat_cycle.delete(key);
    end
    if (g_slice[0].m_rvalid === 1'b1 && g_slice[0].m_rready === 1'b1 &&
        g_slice[0].m_rlast !== 1'b1 && down_read_key.exists(
            int'(g_slice[0].m_rid)
        )) begin
      key_t key;
      key = key_t'(down_read_key[int'(g_slice[0].m_rid)]);
      first_beat_cycle[key] = cycle;
    end

    // DISPATCH IN THE FIRST BEAT CYCLE
    if (g_slice[0].u_slice.tp_req_valid === 1'b1 && g_slice[0].u_slice.tp_req_ready === 1'b1) begin
      key_t key;
      key = key_of_laddr(0, tb_laddr_t'(g_slice[0].u_slice.tp_req.laddr));
      if (first_beat_cycle.exists(key) && first_beat_cycle[key] == cycle) begin
        beat_cycle_dispatches++;
      end
    end

    // UPSTREAM PORT
    if (s_arvalid[0] === 1'b1 && s_arready[0] !== 1'b1) begin
      stall_up_ar_held++;
    end
    if (s_arvalid[0] === 1'b1 && s_arready[0] === 1'b1) begin
      up_ar_cycle[key_of(f_araddr)] = cycle;
    end
  end
end

// HELPERS
task automatic stall_expect(input string what, input int unsigned value,
                            input int unsigned minimum);
  if (value < minimum) begin
    fail($sformatf("%s: %0d, at least %0d needed", what, value, minimum));
  end else begin
    $display("%s: %0d", what, value);
  end
endtask

task automatic set_write_stalls(input int unsigned aw, input int unsigned w);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_aw_stall_pct[slice] = aw;
    mem_w_stall_pct[slice]  = w;
  end
endtask

task automatic wait_wb_allocs(input int unsigned target, input string what);
  int unsigned waited;
  waited = 0;
  while (stall_wb_allocs < target && waited < StallWaitLimit) begin
    @(posedge clk);
    waited++;
  end
  if (stall_wb_allocs < target) begin
    fail($sformatf(
         "%s: %0d lines reached the write-back buffer, %0d expected", what, stall_wb_allocs, target
         ));
  end
endtask

// Waits until T0 has refused an offered pass for the given number of cycles in a row.
task automatic wait_refusal(input int unsigned run, input string what);
  int unsigned waited;
  waited = 0;
  while (stall_refused_run < run && waited < StallWaitLimit) begin
    @(posedge clk);
    waited++;
  end
  if (stall_refused_run < run) begin
    fail($sformatf(
         "%s: T0 never refused a pass for %0d cycles (longest %0d)", what, run, stall_longest_run));
  end else begin
    $display("%s: T0 refused passes for %0d cycles", what, stall_refused_run);
  end
endtask

// A set filled with dirty raw lines, so that every further line of the set evicts a dirty line.
task automatic fill_dirty_raw(input int unsigned set, input int unsigned first_tag);
  install_lines(set, first_tag, SetSlots / Regions, RawSize);
endtask

// Dirty raw lines are written one at a time into a set full of them while AW is stalled, until
// every buffer entry holds a line. The master's write queue takes two lines before AW stalls
// it, and their entries are freed, so that takes two lines more than the buffer has entries.
// Every install has then passed T3, so no filler install can be the pass that waits later.
localparam int unsigned MasterWriteQueue = 2;

task automatic fill_write_back_buffer(input int unsigned set, inout int unsigned next_tag,
                                      input string what);
  int unsigned target;
  target = stall_wb_allocs + TbCfg.WbufEntries + MasterWriteQueue;
  for (
      int unsigned index = 0; index < 2 * TbCfg.WbufEntries && stall_wb_allocs < target; index++
  ) begin
    int unsigned waited;
    write_line(line_at(set, next_tag + index / SuperLines, index % SuperLines), make_line(RawSize),
               1 + index % 8);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(u_master.idle() && writes_open == 0) && waited < StallWaitLimit);
  end
  next_tag += 2 * TbCfg.WbufEntries / SuperLines;
  if (writes_open != 0 || stall_wb_allocs != target) begin
    fail($sformatf(
         "%s: %0d writes open and %0d new buffer entries, %0d expected",
         what,
         writes_open,
         stall_wb_allocs - target + TbCfg.WbufEntries + MasterWriteQueue,
         TbCfg.WbufEntries + MasterWriteQueue
         ));
  end
  clocks(20);
endtask

// STALLED BY THE DATA PATH
// A raw line placed in a set full of dirty lines of size two evicts compressed lines, whose
// victim reads take the decompressor every other cycle. Compressed read hits, a size change and
// a partial write of the same set follow, so the command queue fills behind the victim reads.
task automatic test_stall_data_queue_full();
  addr_t installed;
  addr_t poked;
  install_lines(5, 1, SetSlots / 2, 2);
  stall_watch_clear();

  for (int unsigned round = 0; round < 4; round++) begin
    installed = line_at(5, 20 + round, round % SuperLines);
    poked = line_at(5, 1 + (round * 3 + 1) % 8, (round + 2) % SuperLines);
    write_line(installed, make_line(RawSize), 9);
    for (int unsigned index = 0; index < 24; index++) begin
      read_line(line_at(5, 1 + (round * 2 + index / SuperLines) % 8, index % SuperLines),
                16 + index);
      if (index == 10) begin
        write_line(line_at(5, 1 + (round * 3 + 4) % 8, round % SuperLines), make_line(1), 10);
        write_bytes(poked, '0, 64'hFFFF_0000_0000_FFFF, 11);
        read_line(poked, 60);
        read_line(installed, 61);
      end
    end
    wait_idle();
  end

  stall_expect("cycles a data command waited for the data path", stall_dcmd_held, 1);
  stall_expect("refused runs", stall_runs, 1);
  flush_and_compare();
endtask

// New raw super-blocks in a set of sixteen super-blocks with four dirty lines of size one
// each evict a whole super-block and more lines for the other regions. Three such passes
// back to back queue their compressed victim reads ahead of same-set reads, so the command
// queue fills, T3 waits for the data path, and same-line requests wait behind it.
task automatic test_stall_victim_reads();
  addr_t installed;
  install_lines(6, 1, SetSlots, 1);
  stall_watch_clear();

  for (int unsigned round = 0; round < 4; round++) begin
    installed = line_at(6, 20 + round * 4, round % SuperLines);
    for (int unsigned pass = 0; pass < 4; pass++) begin
      write_line(line_at(6, 20 + round * 4 + pass, round % SuperLines), make_line(RawSize),
                 9 + pass);
    end
    for (int unsigned index = 0; index < 14; index++) begin
      read_line(line_at(6, 1 + (round * 5 + index) % 16, index % SuperLines), 16 + index);
      if (index == 6) begin
        read_line(installed, 40);
        poke_bytes(installed, 41);
        read_line(installed, 42);
      end
    end
    wait_idle();
  end

  stall_expect("victim reads before one install", stall_victims_max, 4);
  stall_expect("refused runs", stall_runs, 1);
  stall_expect("refused cycles with T3 waiting for the command queue", stall_cmdq_refused, 1);
  $display("cycles a data command waited for the data path: %0d", stall_dcmd_held);
  flush_and_compare();
endtask

// STALLED BY THE WRITE-BACK BUFFER
// The buffer is first full of unissued entries with AW and W stalled, and then full of issued
// entries whose B is withheld. Each time a same-set pass and same-line passes queue behind.
task automatic test_stall_writeback_refused();
  addr_t stalled;
  int unsigned filler_tag;
  fill_dirty_raw(7, 1);
  stall_watch_clear();

  // UNISSUED ENTRIES
  set_write_stalls(100, 100);
  filler_tag = 5;
  fill_write_back_buffer(7, filler_tag, "buffer filled with AW stalled");
  stalled = line_at(7, 20, 0);
  write_line(stalled, make_line(RawSize), 9);
  clocks(40);
  read_line(line_at(7, 6, 1), 10);
  poke_bytes(line_at(7, 7, 2), 11);
  read_line(stalled, 12);
  poke_bytes(stalled, 13);
  read_line(line_at(7, 8, 3), 14);
  read_line(line_at(7, 5, 2), 15);
  wait_refusal(40, "buffer full of unissued entries");
  stall_expect("cycles of downstream AW held", stall_aw_held, 1);

  // ISSUED ENTRIES WITHOUT B
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_hold_b[slice] = 1'b1;
  end
  set_write_stalls(0, 0);
  // The sixteen trackers take the first sixteen write-backs, so the entries fill only
  // behind them.
  stalled = line_at(7, 21, 1);
  for (int unsigned index = 0; index < 6 + TbCfg.WbufEntries; index++) begin
    write_line(line_at(7, 21 + index / SuperLines, (index + 1) % SuperLines), make_line(RawSize),
               1 + index);
  end
  clocks(60);
  read_line(line_at(7, 8, 1), 16);
  read_line(stalled, 17);
  poke_bytes(stalled, 18);
  read_line(line_at(7, 20, 0), 19);
  read_line(line_at(7, 6, 3), 20);
  wait_refusal(40, "buffer full of issued entries");
  stall_expect("downstream writes outstanding at most", stall_writes_out_max, TbCfg.WbufTrackers);
  stall_expect("refused cycles with every tracker downstream", stall_full_refused, 1);
  clocks(100);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_hold_b[slice] = 1'b0;
  end
  wait_idle();

  for (int unsigned tag = 5; tag < 23; tag++) begin
    for (int unsigned line = 0; line < SuperLines; line++) begin
      read_line(line_at(7, tag, line), 1 + line);
    end
  end
  wait_idle();
  flush_and_compare();
endtask

// STALLED BY THE DOWNSTREAM WRITE PORT
// T3 waits for a buffer entry in set 8 while reads of other sets keep coming, so T2 and both
// holding entries fill and ingress then holds ARREADY low.
task automatic test_stall_write_port_other_sets();
  int unsigned grants_before;
  int unsigned grants_behind;
  int unsigned filler_tag;
  fill_dirty_raw(8, 1);
  for (int unsigned index = 0; index < 32; index++) begin
    read_line(line_at(index % 4, 30 + index / 16, (index / 4) % SuperLines), 1 + index % 8);
  end
  wait_idle();
  stall_watch_clear();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_b_delay[slice] = 200;
  end
  set_write_stalls(100, 100);
  filler_tag = 5;
  fill_write_back_buffer(8, filler_tag, "buffer filled with AW stalled");
  write_line(line_at(8, 20, 0), make_line(RawSize), 9);
  clocks(40);

  grants_before = stall_grants();
  for (int unsigned index = 0; index < 96; index++) begin
    read_line(line_at(index % 4, 30 + (index / 16) % 2, (index / 4) % SuperLines), 16 + index % 64);
  end
  wait_refusal(100, "write port stalled");
  grants_behind = stall_grants() - grants_before;
  if (grants_behind != PassesBehindStall) begin
    fail(
        $sformatf(
        "%0d passes granted behind the stalled pass, %0d expected", grants_behind, PassesBehindStall
        ));
  end
  clocks(200);
  stall_expect("cycles of upstream AR held", stall_up_ar_held, 1);
  stall_expect("cycles of downstream AW held", stall_aw_held, 1);

  // release AW and W in steps, B stays late
  set_write_stalls(90, 90);
  clocks(300);
  set_write_stalls(0, 0);
  wait_idle();
  stall_expect("cycles of downstream W held", stall_w_held, 1);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_b_delay[slice] = 4;
  end
  flush_and_compare();
endtask

// SAME-SET PASSES AFTER A STALL
// For each kind and depth, one stalled install and depth - 1 passes on its set are in T3, T2 and
// the holding queue when the buffer stall ends, and reads of set 14 fill the rest.
task automatic test_stall_same_set_after_stall();
  int unsigned filler_tag;
  filler_tag = 5;
  fill_dirty_raw(15, 1);
  for (int unsigned kind = 0; kind < 3; kind++) begin
    for (int unsigned depth = 2; depth <= 4; depth++) begin
      fill_dirty_raw(1 + kind * 3 + depth - 2, 1);
    end
  end
  for (int unsigned line = 0; line < 8; line++) begin
    read_line(line_at(14, 1 + line / SuperLines, line % SuperLines), 1 + line);
  end
  wait_idle();

  for (int unsigned kind = 0; kind < 3; kind++) begin
    for (int unsigned depth = 2; depth <= 4; depth++) begin
      int unsigned set;
      int unsigned grants_before;
      int unsigned same_set_grants;
      int unsigned grants_behind;
      string what;
      set = 1 + kind * 3 + depth - 2;
      what = $sformatf(
          "%0d %s in a row on set %0d",
          depth,
          kind == 0 ? "reads" : kind == 1 ? "size-changing writes" : "installs",
          set
      );
      stall_watch_clear();
      set_write_stalls(100, 100);
      fill_write_back_buffer(15, filler_tag, what);

      // STALLED INSTALL
      write_line(line_at(set, 5, 0), make_line(RawSize), 9);
      clocks(40);
      grants_before = stall_grants();
      for (int unsigned index = 0; index + 1 < depth; index++) begin
        addr_t address;
        address = line_at(set, 2 + index, (index + 1) % SuperLines);
        case (kind)
          0: read_line(address, 16 + index);
          1: write_bytes(address, '0, 64'hFFFF_FFFF_FFFF_0000 >> (index * 16), 20 + index);
          default: write_line(address, make_line(1 + index), 24 + index);
        endcase
      end
      clocks(40);
      same_set_grants = stall_grants() - grants_before;
      for (int unsigned index = 0; index < 6; index++) begin
        read_line(line_at(14, 1 + index / SuperLines, index % SuperLines), 32 + index);
      end
      wait_refusal(20, what);
      grants_behind = stall_grants() - grants_before;
      if (same_set_grants != depth - 1 || grants_behind != PassesBehindStall) begin
        fail($sformatf(
             "%s: %0d same-set and %0d passes in all granted behind the stall",
             what,
             same_set_grants,
             grants_behind
             ));
      end

      set_write_stalls(0, 0);
      wait_idle();
      $display("%s: %0d data commands in a row on the set", what, set_streak(set));
      for (int unsigned tag = 1; tag <= 5; tag++) begin
        read_line(line_at(set, tag, 0), 40);
        read_line(line_at(set, tag, 1), 41);
      end
      wait_idle();
    end
  end
  flush_and_compare();
endtask

// RESET IN A STALL
// The reset lands while T3 waits for a buffer entry. A read and a write are already waiting
// when initialization ends, so both are accepted in its first cycle.
task automatic test_stall_reset_mid_stall();
  addr_t read_address;
  addr_t write_address;
  int unsigned release_cycle;
  int unsigned ar_cycle;
  int unsigned aw_cycle;
  int unsigned ready_cycle;
  int unsigned waited;
  int unsigned filler_tag;
  fill_dirty_raw(10, 1);
  stall_watch_clear();
  set_write_stalls(100, 100);
  filler_tag = 5;
  fill_write_back_buffer(10, filler_tag, "buffer filled before the reset");
  write_line(line_at(10, 20, 0), make_line(RawSize), 9);
  clocks(40);
  for (int unsigned index = 0; index < 6; index++) begin
    read_line(line_at(10, 1 + index, index % SuperLines), 16 + index);
  end
  wait_refusal(20, "stall before the reset");

  // RESET
  #(ClockPeriod / 3);
  rst_n = 1'b0;
  u_master.flush();
  reset_model();
  resets++;
  set_write_stalls(0, 0);
  clocks(3);
  read_address  = line_at(10, 2, 1);
  write_address = line_at(10, 3, 2);
  read_line(read_address, 1);
  write_line(write_address, make_line(2), 2);
  #(ClockPeriod / 3);
  rst_n = 1'b1;

  // FIRST CYCLE AFTER INITIALIZATION
  release_cycle = cycle;
  ready_cycle = 0;
  ar_cycle = 0;
  aw_cycle = 0;
  waited = 0;
  while ((ar_cycle == 0 || aw_cycle == 0) && waited < 200) begin
    @(posedge clk);
    #1;
    waited++;
    if (ready_cycle == 0 && (s_arready[0] === 1'b1 || s_awready[0] === 1'b1)) begin
      ready_cycle = cycle;
    end
    if (ar_cycle == 0 && s_arvalid[0] === 1'b1 && s_arready[0] === 1'b1) begin
      ar_cycle = cycle;
    end
    if (aw_cycle == 0 && s_awvalid[0] === 1'b1 && s_awready[0] === 1'b1) begin
      aw_cycle = cycle;
    end
  end
  $display("after the reset: ready at %0d, AR at %0d, AW at %0d cycles",
           ready_cycle - release_cycle, ar_cycle - release_cycle, aw_cycle - release_cycle);
  if (ready_cycle == 0 || ar_cycle != ready_cycle || aw_cycle != ready_cycle) begin
    fail("the waiting read and write were not accepted in the first cycle after initialization");
  end
  // The internal reset ends after the second edge, and initialization takes Sets to Sets + 4
  // cycles after that.
  if (ready_cycle - release_cycle < TbSets + 2 || ready_cycle - release_cycle > TbSets + 6) begin
    fail($sformatf(
         "ready rose at edge %0d after the reset release, %0d sets",
         ready_cycle - release_cycle,
         TbSets
         ));
  end
  wait_idle();
  read_line(write_address, 3);
  read_line(line_at(10, 20, 0), 4);
  wait_idle();
  flush_and_compare();
endtask

// PROTOCOL-MODEL COUNTEREXAMPLES
// A second read of X is moved across the cycle in which the first beat of X's fill arrives,
// with the slice otherwise idle. X must be read from memory exactly once.
task automatic test_fast_path_same_cycle_dispatch();
  addr_t address;
  key_t key;
  int unsigned first_ar;
  int unsigned delay;
  int unsigned tag;
  int offset_seen[int];
  set_memory(40);

  // AR handshake to first fill beat
  address = line_at(11, 1);
  key = key_of(address);
  read_line(address, 1);
  wait_idle();
  if (!up_ar_cycle.exists(key) || !first_beat_cycle.exists(key)) begin
    fail("calibration read saw no fill");
    return;
  end
  delay = first_beat_cycle[key] - up_ar_cycle[key];
  $display("first fill beat %0d cycles after the AR handshake", delay);

  tag = 2;
  for (int lead = int'(delay) + SweepLatest; lead >= int'(delay) + SweepEarliest - 4; lead--) begin
    int offset;
    if (lead < 0) begin
      continue;
    end
    address = line_at(11, tag++, 1);
    key = key_of(address);
    read_line(address, 1);
    while (!up_ar_cycle.exists(
        key
    )) begin
      @(posedge clk);
    end
    first_ar = up_ar_cycle[key];
    while (cycle < first_ar + lead) begin
      @(posedge clk);
    end
    read_line(address, 2);
    wait_idle();
    offset = int'(up_ar_cycle[key]) - int'(first_beat_cycle[key]);
    offset_seen[offset] = 1;
    if (down_reads_of[key] != 1) begin
      fail($sformatf(
           "line %h read from memory %0d times, second AR %0d cycles from the first beat",
           key,
           down_reads_of[key],
           offset
           ));
    end
  end
  for (int offset = SweepEarliest; offset <= SweepLatest; offset++) begin
    if (!offset_seen.exists(offset)) begin
      fail($sformatf("no second AR %0d cycles from the first fill beat", offset));
    end
  end
  // Only the second fill is a failure. A dispatch in the beat cycle is reported, because the
  // slice may count the beat from its R register and then still refuse the fast path.
  $display("reads dispatched in the cycle of their line's first fill beat: %0d",
           beat_cycle_dispatches);
  flush_and_compare();
endtask

// A clean-and-invalidate of X is started while X's fill is outstanding in an open MSHR. It must
// act after the fill has installed, so X is gone when it completes.
task automatic test_clean_behind_open_mshr();
  set_memory(300);
  for (int unsigned round = 0; round < 2; round++) begin
    addr_t address;
    key_t key;
    int unsigned waited;
    int unsigned done_cycle;
    address = line_at(12, 3 + round);
    key = key_of(address);
    if (round == 0) begin
      read_line(address, 1);
    end else begin
      poke_bytes(address, 1);
    end
    waited = 0;
    while ((!down_reads_of.exists(
        key
    ) || writes_open != 0 || !u_master.idle()) && waited < StallWaitLimit) begin
      @(posedge clk);
      waited++;
    end
    clocks(5);
    maint_start(0, MaintCleanInvalidate, ScopeAddress, address, address);
    if (!down_reads_of.exists(key) || first_beat_cycle.exists(key)) begin
      fail($sformatf("round %0d: the clean-and-invalidate did not start during the fill", round));
    end
    wait_maint_done(0);
    done_cycle = cycle;
    if (!first_beat_cycle.exists(key) || first_beat_cycle[key] > done_cycle) begin
      fail($sformatf("round %0d: the clean-and-invalidate completed before the fill", round));
    end
    if (memory_line(key) != current_line(key)) begin
      fail($sformatf("round %0d: memory lacks the acknowledged write at completion", round));
    end
    wait_idle();
    read_line(address, 2);
    wait_idle();
    if (down_reads_of[key] != 2) begin
      fail($sformatf(
           "round %0d: line %h read from memory %0d times, the clean-and-invalidate %s",
           round,
           key,
           down_reads_of[key],
           "left it in the cache"
           ));
    end
  end
  flush_and_compare();
endtask
