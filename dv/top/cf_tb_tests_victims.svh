// Victim reads queued with their pass, and streaming misses that evict dirty lines.

// WRITE-BACK OBSERVATION
// A shadow of the write-back buffer entries and trackers of slice 0, kept from the wiring
// between its units: allocations at the leave of T3, victim data, lines taken by the master
// and their B. An entry is free once the master has taken its line.
typedef enum int {
  ShadowFree,
  ShadowAwaiting,
  ShadowQueued,
  ShadowDropped
} shadow_state_e;

localparam int unsigned PassPorts = 2 * SuperLines + 1;  // victim items and the copy
localparam int unsigned CommandEntries = 4;

shadow_state_e shadow_state[TbCfg.WbufEntries];
logic [63:0] shadow_laddr[TbCfg.WbufEntries];
int unsigned shadow_pass[TbCfg.WbufEntries];  // cycle of the leave that allocated it
bit tracker_busy[TbCfg.WbufTrackers];
logic [63:0] tracker_laddr[TbCfg.WbufTrackers];
int unsigned reads_due[int unsigned];  // victim reads not yet taken, per pass
bit own_due;  // the pass whose last victim read was taken still waits for its own command
int unsigned victim_passes_max;  // passes with victim reads in the command queue at once
int unsigned drops_awaiting;  // unissued entry replaced before its victim data arrived
int unsigned drops_queued;  // unissued entry replaced with its data
int unsigned drops_behind_issued;  // replaced entry while an older write of the line was out
int unsigned misses_on_awaiting;  // MSHR allocated while the line's victim data was queued
int unsigned writes_out[logic [63:0]];  // downstream writes without B, per line
int unsigned writes_out_max;

task automatic victims_watch_clear();
  victim_passes_max = 0;
  drops_awaiting = 0;
  drops_queued = 0;
  drops_behind_issued = 0;
  misses_on_awaiting = 0;
  writes_out_max = 0;
endtask

function automatic bit line_issued(logic [63:0] laddr);
  for (int unsigned tracker = 0; tracker < TbCfg.WbufTrackers; tracker++) begin
    if (tracker_busy[tracker] && tracker_laddr[tracker] == laddr) return 1'b1;
  end
  return 1'b0;
endfunction

// The line taken is the queued entry's, or a dropped one's that had been picked already.
function automatic void shadow_take(logic [63:0] laddr);
  for (int unsigned entry = 0; entry < TbCfg.WbufEntries; entry++) begin
    if (shadow_state[entry] == ShadowQueued && shadow_laddr[entry] == laddr) begin
      shadow_state[entry] = ShadowFree;
      return;
    end
  end
  for (int unsigned entry = 0; entry < TbCfg.WbufEntries; entry++) begin
    if (shadow_state[entry] == ShadowDropped && shadow_laddr[entry] == laddr) begin
      shadow_state[entry] = ShadowFree;
    end
  end
endfunction

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    for (int unsigned entry = 0; entry < TbCfg.WbufEntries; entry++) begin
      shadow_state[entry] = ShadowFree;
    end
    for (int unsigned tracker = 0; tracker < TbCfg.WbufTrackers; tracker++) begin
      tracker_busy[tracker] = 1'b0;
    end
    reads_due.delete();
    writes_out.delete();
    own_due = 1'b0;
  end else begin
    // victim reads taken by the data path, then the command of their pass
    if (g_slice[0].u_slice.dcmd_valid === 1'b1 && g_slice[0].u_slice.dcmd_ready === 1'b1) begin
      if (g_slice[0].u_slice.dcmd.kind == DcRead && g_slice[0].u_slice.dcmd.sink == SinkWbuf) begin
        int unsigned pass;
        pass = shadow_pass[g_slice[0].u_slice.dcmd.wbuf];
        if (reads_due.exists(pass)) begin
          reads_due[pass]--;
          if (reads_due[pass] == 0) begin
            reads_due.delete(pass);
            own_due = 1'b1;
          end
        end
      end else begin
        own_due = 1'b0;
      end
    end

    // misses that meet queued victim data
    if (g_slice[0].u_slice.mshr_req_valid === 1'b1 && g_slice[0].u_slice.mshr_req.alloc) begin
      for (int unsigned entry = 0; entry < TbCfg.WbufEntries; entry++) begin
        if (shadow_state[entry] == ShadowAwaiting &&
            shadow_laddr[entry] == 64'(g_slice[0].u_slice.mshr_req.laddr)) begin
          misses_on_awaiting++;
        end
      end
    end

    // victim data, lines taken by the master and B
    if (g_slice[0].u_slice.data_wbuf_valid === 1'b1 &&
        shadow_state[g_slice[0].u_slice.data_wbuf.wbuf] == ShadowAwaiting) begin
      shadow_state[g_slice[0].u_slice.data_wbuf.wbuf] = ShadowQueued;
    end
    if (g_slice[0].u_slice.wb_rsp_valid === 1'b1) begin
      logic [63:0] laddr;
      int unsigned tracker;
      tracker = int'(g_slice[0].u_slice.wb_rsp.tracker);
      laddr = tracker_laddr[tracker];
      tracker_busy[tracker] = 1'b0;
      if (writes_out.exists(laddr) && writes_out[laddr] != 0) writes_out[laddr]--;
    end
    if (g_slice[0].u_slice.wb_req_valid === 1'b1 && g_slice[0].u_slice.wb_req_ready === 1'b1) begin
      logic [63:0] laddr;
      int unsigned tracker;
      laddr   = 64'(g_slice[0].u_slice.wb_req.laddr);
      tracker = int'(g_slice[0].u_slice.wb_req.tracker);
      shadow_take(laddr);
      tracker_busy[tracker] = 1'b1;
      tracker_laddr[tracker] = laddr;
      writes_out[laddr] = writes_out.exists(laddr) ? writes_out[laddr] + 1 : 1;
      if (writes_out[laddr] > writes_out_max) writes_out_max = writes_out[laddr];
    end

    // allocations at the leave of T3
    for (int unsigned port = 0; port < PassPorts; port++) begin
      if (g_slice[0].u_slice.wb_alloc_valid[port] === 1'b1) begin
        logic [63:0] laddr;
        int unsigned index;
        laddr = 64'(g_slice[0].u_slice.wb_alloc[port].laddr);
        index = g_slice[0].u_slice.wb_alloc[port].idx;
        for (int unsigned entry = 0; entry < TbCfg.WbufEntries; entry++) begin
          if (shadow_laddr[entry] == laddr && (shadow_state[entry] == ShadowAwaiting ||
                                               shadow_state[entry] == ShadowQueued)) begin
            if (shadow_state[entry] == ShadowAwaiting) drops_awaiting++;
            else drops_queued++;
            if (line_issued(laddr)) drops_behind_issued++;
            shadow_state[entry] = ShadowDropped;
          end
        end
        shadow_state[index] = ShadowAwaiting;
        shadow_laddr[index] = laddr;
        shadow_pass[index]  = cycle;
        if (port < PassPorts - 1) begin
          reads_due[cycle] = reads_due.exists(cycle) ? reads_due[cycle] + 1 : 1;
        end
      end
    end
    if (reads_due.num() + int'(own_due) > victim_passes_max) begin
      victim_passes_max = reads_due.num() + int'(own_due);
    end
  end
end

// A set full of lines of size one, sixteen super-blocks of four, of which the first
// dirty_lines of each super-block are written and the others read from memory. Line k of every
// super-block is placed before line k + 1 of any, so that each super-block has one line in
// each region and a raw line placed in its stead evicts exactly that super-block.
task automatic fill_dirty_small(input int unsigned set, input int unsigned first_tag,
                                input int unsigned dirty_lines = SuperLines);
  for (int unsigned line = 0; line < SuperLines; line++) begin
    for (int unsigned tag = 0; tag < SuperTags; tag++) begin
      if (line < dirty_lines) begin
        write_line(line_at(set, first_tag + tag, line), make_line(1), 1);
      end else begin
        mem_store[key_of(line_at(set, first_tag+tag, line))] = make_line(1);
        read_line(line_at(set, first_tag + tag, line), 1);
      end
    end
    wait_idle();
  end
endtask

// STREAMING MISSES THAT EVICT DIRTY LINES
// Sets 0 to 15 of slice 0 are filled with dirty lines of one size, and the stream brings lines
// of that size from four new super-blocks per set, so that every fill evicts dirty data and
// causes one write-back. Lines of size one fill all sixteen super-tags, four per super-tag, and
// each new super-block evicts a whole super-block.
// Raw lines fill the slots with four super-blocks, and each raw fill evicts one raw line of the
// LRU tree's cold group. To keep that group on the dirty lines, the dirty super-blocks are
// placed in super-tags 8 to 11, between zero lines in super-tags 0 to 7 and 12 to 15, and the
// zero lines of 0 to 7 are then invalidated. The stream takes super-tags 0 to 3, so the tree
// keeps pointing at 8 to 11, and the super-tags that the evictions free are never reused.
localparam int unsigned DirtyStreamSets = 16;
localparam int unsigned DirtyStreamBlocks = 4;  // new super-blocks per set
localparam int unsigned DirtyStreamWarmup = 150;
localparam int unsigned DirtyStreamWindow = 350;

// Consecutive lines of slice 0: the four lines of a super-block, then the next set.
function automatic addr_t dirty_stream_line(int unsigned first_tag, int unsigned index);
  return line_at(
      (index / SuperLines) % DirtyStreamSets,
      first_tag + index / (DirtyStreamSets * SuperLines),
      index % SuperLines
  );
endfunction

localparam int unsigned DirtyStreamDrain = 4096 + 400;  // WB_AGE at reset and a margin

task automatic measure_dirty_stream(input int unsigned size, input int unsigned first_tag,
                                    input string what);
  int unsigned blocks;  // super-blocks of dirty lines in each set
  int unsigned stream_tag;
  int unsigned count;
  int unsigned start_beats;
  int unsigned start_cycle;
  int unsigned beats;
  int unsigned cycles;
  logic [31:0] evictions;
  logic [31:0] writebacks;

  // DIRTY SETS
  blocks = SetSlots / (SuperLines * size);
  stream_tag = first_tag + 2 * SuperTags;
  count = DirtyStreamSets * DirtyStreamBlocks * SuperLines;
  for (int unsigned set = 0; set < DirtyStreamSets; set++) begin
    if (blocks < SuperTags) begin
      for (int unsigned block = 0; block < SuperTags / 2; block++) begin
        write_line(line_at(set, first_tag + block), '0, 9);
      end
      wait_idle();
    end
    for (int unsigned index = 0; index < blocks * SuperLines; index++) begin
      write_line(line_at(set, first_tag + SuperTags + index / SuperLines, index % SuperLines),
                 make_line(size), 1 + index % 8);
    end
    wait_idle();
    for (
        int unsigned block = SuperTags / 2 + blocks;
        block < SuperTags && blocks < SuperTags;
        block++
    ) begin
      write_line(line_at(set, first_tag + SuperTags + block), '0, 9);
    end
    wait_idle();
  end
  if (blocks < SuperTags) begin
    maint_start(0, MaintInvalidate, ScopeRange, line_at(0, first_tag), line_at(
                DirtyStreamSets - 1, first_tag + SuperTags / 2 - 1, SuperLines - 1));
    wait_maint_done(0);
    for (int unsigned set = 0; set < DirtyStreamSets; set++) begin
      for (int unsigned block = 0; block < SuperTags / 2; block++) begin
        forget_line(key_of(line_at(set, first_tag + block)));
      end
    end
  end
  for (int unsigned index = 0; index < count; index++) begin
    mem_store[key_of(dirty_stream_line(stream_tag, index))] = make_line(size);
  end
  reg_write(0, RegCntClear, 1);

  // STREAM
  for (int unsigned index = 0; index < count; index++) begin
    read_line(dirty_stream_line(stream_tag, index), index % 16);
  end
  clocks(DirtyStreamWarmup);
  start_beats = mem_r_beats[0];
  start_cycle = cycle;
  clocks(DirtyStreamWindow);
  beats  = mem_r_beats[0] - start_beats;
  cycles = cycle - start_cycle;
  $display("%s: %0d downstream R beats in %0d cycles, %0d%% (target %0d%%)", what, beats, cycles,
           beats * 100 / cycles, StreamingTargetPct);
  if (beats * 100 < StreamingTargetPct * cycles) begin
    fail($sformatf("%s reach %0d%% of downstream R beats", what, beats * 100 / cycles));
  end

  // EVERY FILL EVICTED DIRTY DATA
  // The last entries can wait below the high watermark until their age bound (WB_AGE).
  wait_idle();
  reg_read(0, RegCntEviction, evictions);
  reg_read(0, RegCntWriteBack, writebacks);
  for (int unsigned waited = 0; writebacks < evictions && waited < DirtyStreamDrain; waited += 100
       ) begin
    clocks(100);
    reg_read(0, RegCntWriteBack, writebacks);
  end
  $display("%s: %0d lines evicted, %0d written back", what, evictions, writebacks);
  if (evictions != count || writebacks != count) begin
    fail($sformatf(
         "%s: %0d evictions and %0d write-backs, %0d each expected",
         what,
         evictions,
         writebacks,
         count
         ));
  end
endtask

task automatic test_dr11_streaming_dirty_utilization();
  set_memory(60, 1, 20);
  measure_dirty_stream(1, 1, "streaming misses over dirty lines of size one");
  maint_start(0, MaintCleanInvalidate, ScopeAll);
  wait_maint_done(0);
  measure_dirty_stream(RawSize, 40, "streaming misses over dirty raw lines");
  flush_and_compare();
endtask

// QUEUED VICTIM READS
// A raw line placed in a set full of dirty lines of size one evicts a super-block, and its four
// victim reads take the decompressor every other cycle. Reads,
// partial writes and full writes of the set's lines follow the install at a sweep of delays,
// so that some of them reach T3 while the victim read of their line is still queued.
task automatic test_victims_read_while_queued();
  victims_watch_clear();
  for (int unsigned round = 0; round < 12; round++) begin
    int unsigned set;
    set = 1 + round % 4;
    if (round < 4) begin
      fill_dirty_small(set, 1);
    end
    write_line(line_at(set, 40 + round, 0), make_line(RawSize), 9);
    clocks(6 + round);
    for (int unsigned tag = 1; tag <= SuperTags; tag++) begin
      case (tag % 4)
        0: poke_bytes(line_at(set, tag, round % SuperLines), 20 + tag);
        1: write_line(line_at(set, tag, (round + 1) % SuperLines), make_line(2), 20 + tag);
        default: read_line(line_at(set, tag, round % SuperLines), 20 + tag);
      endcase
    end
    wait_idle();
  end
  stall_expect("misses that met queued victim data", misses_on_awaiting, 1);
  flush_and_compare();
endtask

// Raw lines filled back to back into twelve sets whose super-blocks hold two dirty lines of
// size one each, so that every install carries two victim reads and three data commands. The
// fills reach the compressor one per two cycles.
localparam int unsigned BurstSets = 12;

task automatic victim_burst(input int unsigned first_set, input int unsigned tag);
  for (int unsigned set = first_set; set < first_set + BurstSets; set++) begin
    mem_store[key_of(line_at(set, tag, 0))] = make_line(RawSize);
    read_line(line_at(set, tag, 0), 1 + set % 8);
  end
  for (int unsigned set = first_set; set < first_set + BurstSets; set++) begin
    read_line(line_at(set, 2, 1), 9 + set % 8);
  end
endtask

task automatic test_victims_queue_full_depth();
  victims_watch_clear();
  for (int unsigned set = 4; set < 4 + BurstSets; set++) begin
    fill_dirty_small(set, 1, 2);
  end
  // Each scrub row holds the data path until it is checked, so the installs queue up behind it
  // before the write-back buffer runs out of entries.
  scrub_start(1);
  victim_burst(4, 40);
  wait_idle();
  scrub_stop();
  stall_expect("passes with victim reads queued at once", victim_passes_max, CommandEntries);
  victim_burst(4, 41);
  for (int unsigned set = 4; set < 4 + BurstSets; set++) begin
    for (int unsigned line = 0; line < SuperLines; line++) begin
      read_line(line_at(set, 40, line), 1 + line);
    end
  end
  wait_idle();
  flush_and_compare();
endtask

// A reset while passes with victim reads wait in the command queue, then a read and a write
// in the first cycle after initialization and traffic on the same sets.
task automatic test_victims_reset_queued();
  int unsigned waited;
  victims_watch_clear();
  for (int unsigned set = 4; set < 4 + BurstSets; set++) begin
    fill_dirty_small(set, 1, 2);
  end
  victim_burst(4, 40);
  waited = 0;
  while (reads_due.num() < 3 && waited < StallWaitLimit) begin
    @(posedge clk);
    waited++;
  end
  if (reads_due.num() < 3) begin
    fail($sformatf("%0d passes with victim reads queued before the reset, 3 needed", reads_due.num()
         ));
  end else begin
    $display("reset with %0d passes of victim reads queued", reads_due.num());
  end
  apply_reset();
  read_line(line_at(5, 2, 1), 1);
  write_line(line_at(6, 3, 2), make_line(1), 2);
  wait_init();
  wait_idle();
  for (int unsigned set = 4; set < 4 + BurstSets; set++) begin
    fill_dirty_small(set, 60, 2);
  end
  victim_burst(4, 80);
  wait_idle();
  flush_and_compare();
endtask

// DROPPED ENTRIES
// A full write of X that cannot be placed, because partition 1 is at quota with no line of its
// own in the set, is written back from its compressor entry. Each such write-back replaces the
// unissued entry of X. With B withheld the first write stays outstanding, the second waits for
// its B and the third replaces the second, so the third must still wait for the first B.
task automatic test_victims_drop_behind_issued();
  addr_t address;
  address = line_at(13, 5, 2);
  victims_watch_clear();
  set_quota(0, 1, 0);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_hold_b[slice] = 1'b1;
  end
  write_line(address, make_line(RawSize), 1, 1);
  clocks(40);
  for (int unsigned version = 0; version < 3; version++) begin
    write_line(address, make_line(1 + version), 1, 1);
    clocks(30);
  end
  stall_expect("entries replaced behind an issued write", drops_behind_issued, 1);
  clocks(100);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_hold_b[slice] = 1'b0;
  end
  wait_idle();
  if (writes_out_max != 1) begin
    fail($sformatf("%0d downstream writes of one line outstanding at once", writes_out_max));
  end
  read_line(address, 2);
  wait_idle();

  // queued entries replaced while AW is stalled
  set_write_stalls(100, 100);
  for (int unsigned version = 0; version < 4; version++) begin
    write_line(address, make_line(RawSize), 1, 1);
    clocks(30);
  end
  stall_expect("entries replaced with their data", drops_queued, 1);
  set_write_stalls(0, 0);
  wait_idle();
  read_line(address, 3);
  wait_idle();
  set_quota(0, 1, 64 * TbSets);
  flush_and_compare();
endtask

// A clean of dirty X waits for its write-back, which stays unissued because writes of other
// lines, stalled at AW, fill the downstream write queue and the buffer's output register. A full write of X that cannot be placed then
// replaces the unissued entry. DONE must wait for the newer write's B, so that a reset after
// DONE loses nothing.
localparam int unsigned FillerWrites = 8;

task automatic test_victims_clean_waits_for_replacement();
  addr_t address;
  line_t newer;
  logic [31:0] status;
  address = line_at(14, 6, 1);
  newer   = make_line(RawSize);
  victims_watch_clear();
  write_line(address, make_line(2), 1, 1);
  wait_idle();
  set_write_stalls(100, 100);
  set_quota(0, 1, 0);
  for (int unsigned tag = 7; tag < 7 + FillerWrites; tag++) begin
    write_line(line_at(15, tag, 2), make_line(RawSize), 2, 1);
  end
  clocks(100);
  maint_start(0, MaintClean, ScopeAddress, address, address);
  clocks(60);
  write_line(address, newer, 3, 1);
  clocks(60);
  stall_expect("unissued entries replaced", drops_awaiting + drops_queued, 1);
  reg_read(0, RegMaintStatus, status);
  if (status[1] !== 1'b0) begin
    fail("the clean reported DONE while the newer write-back of its line was unissued");
  end
  set_write_stalls(0, 0);
  wait_maint_done(0);
  if (memory_line(key_of(address)) != newer) begin
    fail("DONE came before memory held the newer write of the cleaned line");
  end
  wait_idle();
  apply_reset();
  wait_init();
  read_line(address, 4);
  wait_idle();
  set_quota(0, 1, 64 * TbSets);
  flush_and_compare();
endtask

// DECOMPRESSOR OUTPUTS OF TWO LINES IN ONE CYCLE
// Compressed lines that enter the decompressor in consecutive cycles show the whole of the
// older line and the first half of the younger one together. A dirty line with an
// uncorrectable sub-block is read at a sweep of delays around partial writes of compressed
// lines, whose old lines go to their MSHRs, and around installs with compressed victim reads,
// so that the bad line meets a good one in both orders. The bad line answers SLVERR on both
// beats of every read, and the good lines and victims stay intact.
int unsigned dec_mixed[2];  // bad first half beside a good line, and the reverse

`ifndef CF_NETLIST
always @(posedge clk) begin
  if (rst_n && g_slice[0].u_slice.dec_out_valid === 1'b1 &&
      g_slice[0].u_slice.dec_line_valid === 1'b1) begin
    logic bad_first;
    logic bad_line;
    bad_first = g_slice[0].u_slice.dec_out_ctx.error || g_slice[0].u_slice.dec_out_malformed;
    bad_line  = g_slice[0].u_slice.dec_line_ctx.error || g_slice[0].u_slice.dec_line_malformed;
    if (bad_first && !bad_line) dec_mixed[0]++;
    if (!bad_first && bad_line) dec_mixed[1]++;
  end
end
`endif

task automatic test_victims_decomp_error_beside_line();
  addr_t bad;
  int unsigned bad_reads;
  bad = line_at(12, 5);
  write_line(bad, make_line(2), 3);
  for (int unsigned tag = 0; tag < 8; tag++) begin
    write_line(line_at(13, 20 + tag), make_line(1 + tag % 3), 4);
  end
  wait_idle();
  flip_stored_bit(bad, 0, 5);
  flip_stored_bit(bad, 0, 9, flip_actor);
  set_mode(key_of(bad), ModeSlvErr);
  reg_write(0, RegCntClear, 1);
  dec_mixed = '{0, 0};
  bad_reads = 0;

  // beside the old lines of partial writes
  for (int unsigned round = 0; round < 24; round++) begin
    if (round % 2 == 0) begin
      poke_bytes(line_at(13, 20 + round % 8), 5);
      clocks(round / 2);
      read_line(bad, 6);
    end else begin
      read_line(bad, 6);
      clocks(round / 2);
      poke_bytes(line_at(13, 20 + round % 8), 5);
    end
    bad_reads++;
    wait_idle();
  end

  // beside compressed victim reads
  for (int unsigned round = 0; round < 12; round++) begin
    int unsigned set;
    set = 1 + round % 4;
    if (round < 4) begin
      fill_dirty_small(set, 1);
    end
    write_line(line_at(set, 40 + round, 0), make_line(RawSize), 9);
    clocks(round);
    read_line(bad, 6);
    bad_reads++;
    wait_idle();
  end

  stall_expect("cycles with a bad first half beside a good line", dec_mixed[0], 1);
  stall_expect("cycles with a good first half beside a bad line", dec_mixed[1], 1);
  expect_reg(0, RegCntEccUncorr, bad_reads, "CNT_ECC_UNCORR");
  flush_and_compare();
endtask
