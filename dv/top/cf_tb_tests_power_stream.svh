// POWER STREAM SETTINGS
localparam int unsigned StreamSets = TbSets < 32 ? TbSets : 32;
localparam int unsigned StreamTag = 50;  // first of the four super-tags filled in each set
localparam int unsigned StreamLinesPerSet = 16;
localparam int unsigned StreamNewTag = 100;  // first super-tag of the lines that streams bring
localparam int unsigned StreamReadIds = 16;
localparam int unsigned StreamWriteId = 16;  // first of sixteen write IDs
localparam int unsigned StreamAtomicId = 32;  // first of sixteen atomic IDs
localparam int unsigned StreamWarmUp = 200;
localparam int unsigned StreamSlack = 1000;  // cycles past the bound before the stream stops
localparam int unsigned StreamEndTimeout = 20000;  // cycles allowed once the stream has stopped
localparam int unsigned StreamTail = 200;  // stream cycles kept after the end
localparam int unsigned StreamDirtyWarmUp = 20000;  // longest wait for the first write-backs
localparam int unsigned StreamDirtyWrites = 16;  // write-backs that show dirty evictions

// Under full traffic a walk takes up to about twice its idle time, so every bound here is
// twice the idle bound of 2 x (P + W) + 64 cycles. A power change adds the switch model, which
// acknowledges within 200 ns (64 cycles), and the three cycles of the synchronizer.
localparam int unsigned StreamTrafficFactor = 2;
localparam int unsigned StreamAckCycles = 64 + 3;

typedef enum int {
  StreamLineReads,  // two-beat reads, a new AR whenever fewer than four wait
  StreamDenseHits,  // one- and two-beat reads of lines outside the region, eight waiting
  StreamPartialWrites,
  StreamAtomics,
  StreamDirtyMisses,  // read misses of new lines, each line then made dirty by a partial write
  StreamFullWrites  // full writes of new lines, which evict older dirty lines
} stream_kind_e;

typedef enum int {
  StreamPowerDown,
  StreamPowerUp,
  StreamClean,
  StreamCleanInvalidate,
  StreamInvalidate,
  StreamPowerBehindClean  // region 1 off, written while a whole-slice clean runs
} stream_op_e;

// STREAM STATE
stream_kind_e stream_kind;
addr_t stream_lines[$];
bit stream_on;
bit stream_discards;  // an invalidate runs, so written lines leave the model's data checks
int unsigned stream_issued;
int unsigned stream_next_line;  // index of the next new line
int unsigned stream_next_id;
int unsigned stream_last_accept;  // last AR or AW handshake of slice 0
int unsigned stream_accepted;
bit stream_count_idle;
int unsigned stream_idle_cycles;  // cycles without a data command handshake

always @(posedge clk) begin
  if (rst_n === 1'b1) begin
    if ((s_arvalid[0] === 1'b1 && s_arready[0] === 1'b1) ||
        (s_awvalid[0] === 1'b1 && s_awready[0] === 1'b1)) begin
      stream_last_accept = cycle;
      stream_accepted++;
    end
    if (stream_count_idle &&
        !(g_slice[0].u_slice.dcmd_valid === 1'b1 && g_slice[0].u_slice.dcmd_ready === 1'b1)) begin
      stream_idle_cycles++;
    end
  end
end

// HELPERS
function automatic bit stream_op_is_power(stream_op_e op);
  return op == StreamPowerDown || op == StreamPowerUp || op == StreamPowerBehindClean;
endfunction

function automatic maint_op_e stream_maint_op(stream_op_e op);
  case (op)
    StreamCleanInvalidate: return MaintCleanInvalidate;
    StreamInvalidate: return MaintInvalidate;
    default: return MaintClean;
  endcase
endfunction

function automatic addr_t stream_new_line(int unsigned index);
  return line_at(index % TbSets, StreamNewTag + index / (TbSets * SuperLines),
                 (index / TbSets) % SuperLines);
endfunction

function automatic void stream_mark(addr_t line);
  line_history entry;
  if (stream_discards) begin
    entry = history(key_of(line));
    entry.lost = 1'b1;
  end
endfunction

// Sixteen lines of one or two sub-blocks in each of sets 0 to 31, written in full.
task automatic stream_fill();
  set_memory(WalkMemLatency);
  for (int unsigned set = 0; set < StreamSets; set++) begin
    for (int unsigned index = 0; index < StreamLinesPerSet; index++) begin
      write_line(line_at(set, StreamTag + index / SuperLines, index % SuperLines),
                 make_line(1 + index % 2), 1 + index % 8);
    end
  end
  wait_idle();
endtask

// The filled lines that are cached, all of them or only those outside the given regions.
task automatic stream_pick_lines(input region_mask_t outside);
  stream_lines.delete();
  for (int unsigned set = 0; set < StreamSets; set++) begin
    for (int unsigned index = 0; index < StreamLinesPerSet; index++) begin
      addr_t line;
      key_t key;
      line = line_at(set, StreamTag + index / SuperLines, index % SuperLines);
      key = key_of(line);
      if (outside == '0 || (line_cached(0, key) && placements[0].exists(key) &&
                            (placements[0][key].mask & outside) == '0)) begin
        stream_lines.push_back(line);
      end
    end
  end
  $display("[%0d] %0d lines to stream from%s", cycle, stream_lines.size(),
           outside == '0 ? "" : $sformatf(", none in regions %b", outside));
  if (stream_lines.size() < StreamSets) begin
    fail($sformatf("only %0d lines to stream from", stream_lines.size()));
    summary();
  end
endtask

// STREAM
task automatic stream_read(input int unsigned len);
  addr_t line;
  line = stream_lines[$urandom_range(stream_lines.size() - 1)];
  if (len == 0) begin
    line |= addr_t'($urandom_range(1) * 32);
  end
  u_master.read(stream_next_id, line, len, BurstIncr);
  stream_next_id = (stream_next_id + 1) % StreamReadIds;
  stream_issued++;
endtask

// Zero bytes mostly keep the line in its size class, so that it stays where it is.
task automatic stream_partial_write(input addr_t line, input int unsigned id);
  strb_t strb;
  strb = '0;
  for (int unsigned count = 0; count < 4; count++) begin
    strb[$urandom_range(LineBytes - 1)] = 1'b1;
  end
  stream_mark(line);
  write_bytes(line, '0, strb, id);
  stream_issued++;
endtask

// AtomicLoad with ADD of one on eight bytes.
task automatic stream_atomic(input addr_t line, input int unsigned id);
  beat_t operand;
  for (int unsigned lane = 0; lane < BeatBits / 64; lane++) begin
    operand[lane*64+:64] = 64'd1;
  end
  stream_mark(line);
  u_master.atomic(id, line | addr_t'($urandom_range(7) * 8), 6'b100000, 3'd3, operand);
  stream_issued++;
endtask

task automatic stream_run();
  while (stream_on) begin
    case (stream_kind)
      StreamLineReads: begin
        while (u_master.ar_queue.size() < 4) begin
          stream_read(1);
        end
      end
      StreamDenseHits: begin
        while (u_master.ar_queue.size() < 8) begin
          stream_read($urandom_range(1));
        end
      end
      StreamPartialWrites: begin
        while (u_master.aw_queue.size() < 8) begin
          stream_partial_write(stream_lines[$urandom_range(stream_lines.size() - 1)],
                               StreamWriteId + stream_issued % 16);
        end
      end
      StreamAtomics: begin
        while (u_master.aw_queue.size() < 8) begin
          stream_atomic(stream_lines[$urandom_range(stream_lines.size() - 1)],
                        StreamAtomicId + stream_issued % 16);
        end
      end
      StreamDirtyMisses: begin
        while (u_master.ar_queue.size() < 4) begin
          addr_t line;
          line = stream_new_line(stream_next_line++);
          u_master.read(stream_next_id, line, 1, BurstIncr);
          stream_next_id = (stream_next_id + 1) % StreamReadIds;
          stream_partial_write(line, StreamWriteId + stream_next_id);
        end
      end
      default: begin
        while (u_master.aw_queue.size() < 8) begin
          addr_t line;
          line = stream_new_line(stream_next_line++);
          stream_mark(line);
          write_line(line, make_line(1 + stream_next_line % 2), StreamWriteId + stream_issued % 16);
          stream_issued++;
        end
      end
    endcase
    @(posedge clk);
  end
endtask

// Starts the stream and lets it settle. Streams that bring new lines run until their fills
// have written dirty lines back.
task automatic stream_start(input stream_kind_e kind);
  int unsigned start_writes;
  int unsigned waited;
  stream_kind = kind;
  stream_issued = 0;
  stream_next_id = 0;
  stream_on = 1'b1;
  fork
    stream_run();
  join_none
  clocks(StreamWarmUp);
  if (kind != StreamDirtyMisses && kind != StreamFullWrites) begin
    return;
  end
  start_writes = cf_tb_cover_pkg::events[0][cf_tb_cover_pkg::EvDownWrite];
  waited = 0;
  while (cf_tb_cover_pkg::events[0][cf_tb_cover_pkg::EvDownWrite] - start_writes <
         StreamDirtyWrites && waited < StreamDirtyWarmUp) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= StreamDirtyWarmUp) begin
    fail($sformatf("%s: no dirty line written back in %0d cycles of the stream", kind.name(),
                   waited));
    summary();
  end
  $display("[%0d] %s: %0d write-backs after %0d more cycles", cycle, kind.name(),
           StreamDirtyWrites, waited);
endtask

task automatic stream_stop();
  stream_on = 1'b0;
  wait_idle();
endtask

// SETUP
// Line reads take every filled line, the other streams of filled lines only those outside
// region 1. An invalidate starts from clean lines, so that only the lines that the stream
// writes lose their data checks.
task automatic stream_setup(input stream_op_e op, input stream_kind_e kind);
  stream_discards = 1'b0;
  stream_next_line = 0;
  stream_fill();
  reg_write(0, RegIrqStatus, 32'h1F);
  if (op == StreamPowerUp) begin
    reg_write(0, RegIrqEnable, 32'(IrqPowerDone));
    power_request(WalkDownRegion);
    power_wait_done(WalkDownRegion);
  end
  if (op == StreamInvalidate || op == StreamCleanInvalidate) begin
    run_maint(0, MaintClean, ScopeAll, '0, '0);
  end
  stream_discards = op == StreamInvalidate;
  stream_pick_lines(kind == StreamLineReads ? region_mask_t'('0) : WalkDownRegion);
  wait_idle(100);
  mem_b_delay[0] = 4;
endtask

// Full-size builds clean the filled super-tags by range, which goes by line, because a
// whole-slice clean there takes about 65,600 cycles.
task automatic stream_flush();
  int unsigned compared;
  if (TbSets <= 64) begin
    flush_and_compare();
    return;
  end
  wait_idle();
  for (int unsigned tag = StreamTag; tag < StreamTag + StreamLinesPerSet / SuperLines; tag++) begin
    maint_start(0, MaintClean, ScopeRange, line_at(0, tag),
                line_at(StreamSets - 1, tag, SuperLines - 1));
    wait_maint_done(0);
  end
  compared = compare_memory();
  $display("memory compared on %0d lines", compared);
endtask

// BOUND
function automatic int unsigned stream_bound(input stream_op_e op, input int unsigned write_backs);
  int unsigned passes;
  int unsigned idle;
  passes = op == StreamPowerUp ? 0 : WalkPasses;
  if (op == StreamPowerBehindClean) begin
    passes = 2 * WalkPasses;
  end
  idle = BoundCyclesPerStep * (passes + write_backs) + BoundFixedCycles;
  if (op == StreamPowerBehindClean) begin
    idle += BoundFixedCycles;
  end
  return StreamTrafficFactor * idle + (stream_op_is_power(op) ? StreamAckCycles : 0);
endfunction

// END OF THE OPERATION
// The end is taken from irq_o, with IRQ_ENABLE holding the one cause of the operation.
task automatic stream_check_end(input string what, input stream_op_e op);
  logic [31:0] status;
  logic [31:0] irq_status;
  region_mask_t down;
  down = op == StreamPowerUp ? region_mask_t'('0) : WalkDownRegion;
  if (stream_op_is_power(op)) begin
    if (pd_req[0] !== down || pd_ack[0] !== down) begin
      fail($sformatf("%s: pd_req_o %b and pd_ack_i %b at POWER_DONE, expected %b", what,
                     pd_req[0], pd_ack[0], down));
    end
    reg_read(0, RegPowerStatus, status);
    if (status[4:0] !== {1'b0, down}) begin
      fail($sformatf("%s: POWER_STATUS %h at POWER_DONE", what, status));
    end
  end
  if (!stream_op_is_power(op) || op == StreamPowerBehindClean) begin
    reg_read(0, RegMaintStatus, status);
    if (status[1:0] !== 2'b10) begin
      fail($sformatf("%s: MAINT_STATUS %h at MAINT_DONE", what, status));
    end
  end
  reg_read(0, RegIrqStatus, irq_status);
  if ((irq_status & (stream_op_is_power(op) ? 32'(IrqPowerDone) : MaintDoneIrqBit)) == '0) begin
    fail($sformatf("%s: IRQ_STATUS %h at the end", what, irq_status));
  end
endtask

// Undoes a power change, clears the status and disables the interrupt.
task automatic stream_close(input stream_op_e op);
  if (stream_op_is_power(op)) begin
    reg_write(0, RegIrqStatus, 32'(IrqPowerDone));
    if (op != StreamPowerUp) begin
      power_request(4'b0000);
      power_wait_done(4'b0000);
    end
  end
  if (op != StreamPowerDown && op != StreamPowerUp) begin
    wait_maint_done(0);
    reg_write(0, RegIrqStatus, MaintDoneIrqBit);
  end
  reg_write(0, RegIrqEnable, 32'h0);
endtask

// The clean ahead of a power-down ends first and must meet its own bound. Its interrupt is
// cleared, the next one armed for POWER_DONE alone, and the pass window made ready for the
// walk of the power-down.
task automatic stream_clean_ended(input string what, input int unsigned go_cycle,
                                  input int unsigned start_writes,
                                  output int unsigned done_cycle);
  int unsigned write_backs;
  int unsigned bound;
  logic [31:0] status;
  done_cycle = walk_done_cycle;
  write_backs = cf_tb_cover_pkg::events[0][cf_tb_cover_pkg::EvDownWrite] - start_writes;
  bound = stream_bound(StreamClean, write_backs);
  reg_read(0, RegIrqStatus, status);
  $display("[%0d] %s: clean ended %0d cycles after its GO (bound %0d), walk passes from %0d to %0d, IRQ_STATUS %h, pd_req %b",
           cycle, what, done_cycle - go_cycle, bound, rand_walk_window_start[0],
           rand_walk_window_end[0], status, pd_req[0]);
  if (status[4:0] !== 5'(MaintDoneIrqBit)) begin
    fail($sformatf("%s: IRQ_STATUS %h at the end of the clean", what, status));
  end
  if (done_cycle - go_cycle > bound) begin
    fail($sformatf("%s: clean ended %0d cycles after its GO, bound %0d", what,
                   done_cycle - go_cycle, bound));
  end
  reg_write(0, RegIrqStatus, MaintDoneIrqBit);
  reg_write(0, RegIrqEnable, 32'(IrqPowerDone));
  clocks(2);
  walk_done_seen = 1'b0;
  stream_count_idle = 1'b0;
  stream_idle_cycles = 0;
  rand_walk_window_end[0] = 0;
  rand_walk_pass_base[0] += WalkPasses;
  rand_walk_armed[0] = 1'b1;
endtask

// OPERATION UNDER A STREAM
// The operation must end while the stream runs and within its bound.
task automatic stream_probe(input stream_op_e op, input stream_kind_e kind);
  string what;
  int unsigned start_writes;
  int unsigned start_reads;
  int unsigned go_cycle;
  int unsigned go_accepted;
  int unsigned write_backs;
  int unsigned bound;
  int unsigned taken;
  int unsigned maint_done_cycle;
  bit ended_in_stream;
  what = $sformatf("%s under %s", op.name(), kind.name());
  stream_setup(op, kind);

  // arm
  reg_write(0, RegIrqStatus, 32'h1F);
  if (op == StreamPowerBehindClean) begin
    reg_write(0, RegIrqEnable, 32'(IrqPowerDone) | MaintDoneIrqBit);
  end else begin
    reg_write(0, RegIrqEnable, stream_op_is_power(op) ? 32'(IrqPowerDone) : MaintDoneIrqBit);
  end
  if (!stream_op_is_power(op) || op == StreamPowerBehindClean) begin
    maint_setup(0, '0, '0);
  end
  stream_start(kind);
  walk_done_seen = 1'b0;
  walk_watch = 1'b1;
  start_reads = cf_tb_cover_pkg::events[0][cf_tb_cover_pkg::EvDownRead];
  start_writes = cf_tb_cover_pkg::events[0][cf_tb_cover_pkg::EvDownWrite];
  stream_idle_cycles = 0;
  stream_count_idle = 1'b0;
  maint_done_cycle = 0;

  // operation
  case (op)
    StreamPowerDown: rand_walk_go(0, RegPowerCtrl, 32'(WalkDownRegion), 1'b1);
    StreamPowerUp: rand_walk_go(0, RegPowerCtrl, 32'h0, 1'b0);
    default:
    rand_walk_go(0, RegMaintCmd,
                 MaintGo | (32'(ScopeAll) << MaintScopeShift) | 32'(stream_maint_op(op)), 1'b1);
  endcase
  go_cycle = cycle;
  go_accepted = stream_accepted;
  if (op == StreamPowerBehindClean) begin
    clocks(StreamWarmUp);
    power_request(WalkDownRegion);
  end

  // wait for the end, counting cycles without a data command once the walk has ended
  do begin
    @(posedge clk);
    last_progress = cycle;
    if (!stream_count_idle && rand_walk_window_end[0] != 0) begin
      stream_count_idle = 1'b1;
    end
    if (op == StreamPowerBehindClean && maint_done_cycle == 0 && walk_done_seen) begin
      stream_clean_ended(what, go_cycle, start_writes, maint_done_cycle);
    end
    write_backs = cf_tb_cover_pkg::events[0][cf_tb_cover_pkg::EvDownWrite] - start_writes;
    bound = stream_bound(op, write_backs);
  end while (!walk_done_seen && cycle - go_cycle < bound + StreamSlack);
  ended_in_stream = walk_done_seen;
  stream_count_idle = 1'b0;

  if (!walk_done_seen) begin
    logic [31:0] maint;
    logic [31:0] power;
    int unsigned stop_cycle;
    reg_read(0, RegMaintStatus, maint);
    reg_read(0, RegPowerStatus, power);
    fail($sformatf("%s: not ended %0d cycles after the write (bound %0d), walk passes from %0d to %0d, %0d of %0d passes granted, %0d write-backs, pd_req %b, pd_ack %b, MAINT_STATUS %h, POWER_STATUS %h, %0d requests accepted since the write, %0d cycles without a data command since the walk ended",
                   what, cycle - go_cycle, bound, rand_walk_window_start[0],
                   rand_walk_window_end[0], pass_kinds[0][2] - rand_walk_pass_base[0], WalkPasses,
                   write_backs, pd_req[0], pd_ack[0], maint, power,
                   stream_accepted - go_accepted, stream_idle_cycles));
    stream_on = 1'b0;
    stop_cycle = cycle;
    while (!walk_done_seen && cycle - stop_cycle < StreamEndTimeout) begin
      @(posedge clk);
      last_progress = cycle;
      if (op == StreamPowerBehindClean && maint_done_cycle == 0 && walk_done_seen) begin
        stream_clean_ended(what, go_cycle, start_writes, maint_done_cycle);
      end
    end
    if (!walk_done_seen) begin
      fail($sformatf("%s: not ended %0d cycles after the stream stopped", what,
                     StreamEndTimeout));
      summary();
    end
    $display("[%0d] %s: ended %0d cycles after the stream stopped", cycle, what,
             walk_done_cycle - stop_cycle);
  end
  walk_watch = 1'b0;
  taken = walk_done_cycle - go_cycle;
  stream_check_end(what, op);
  $display("[%0d] %s: ended %0d cycles after the write (bound %0d), walk passes from %0d to %0d, %0d write-backs, %0d downstream reads, %0d requests accepted meanwhile, the last at %0d, %0d stream requests issued, %0d cycles without a data command between the walk's end and the end",
           cycle, what, taken, bound, rand_walk_window_start[0], rand_walk_window_end[0],
           write_backs, cf_tb_cover_pkg::events[0][cf_tb_cover_pkg::EvDownRead] - start_reads,
           stream_accepted - go_accepted, stream_last_accept, stream_issued, stream_idle_cycles);
  if (ended_in_stream && taken > bound) begin
    fail($sformatf("%s: ended %0d cycles after the write, bound %0d", what, taken, bound));
  end
  if (ended_in_stream && stream_accepted == go_accepted) begin
    fail($sformatf("%s: no request accepted between the write and the end", what));
  end

  clocks(StreamTail);
  stream_stop();
  stream_close(op);
  stream_flush();
endtask

// A test named for a set count fails in a build of another size.
task automatic stream_probe_sized(input int unsigned sets, input stream_op_e op,
                                  input stream_kind_e kind);
  if (TbSets != sets) begin
    fail($sformatf("the testbench is built with %0d sets, the test needs %0d", TbSets, sets));
    summary();
  end
  stream_probe(op, kind);
endtask

// SETTLE WITH QUEUED COMMANDS
// Region 1 goes down and back up under dense hits, round after round, and new lines written
// after each power-up put dirty lines into it again. Memory answers their write-backs late,
// so ingress has T0 to itself while the walk waits for the last B, and the data command
// queue can still hold entries when the walk ends. The settle checks of cf_sva_walk time the
// request after each walk. The rounds end once enough walks have ended with between one
// entry and one less than a full queue left to count, because a count that wraps through
// zero after a full queue would not show a wrong step.
localparam int unsigned SettleRounds = 24;
localparam int unsigned SettleWanted = 3;  // walk ends with a part of the queue left to count
localparam int unsigned SettleBDelay = 300;
localparam int unsigned SettleNewLines = 32;

int unsigned settle_ends;
int unsigned settle_counted;  // walk ends with entries left to count
int unsigned settle_partial;  // those with fewer left than the queue holds

always @(posedge clk) begin
  if (rst_n === 1'b1 && g_slice[0].u_slice.u_maint.walk_done === 1'b1 &&
      g_slice[0].u_slice.u_maint.evict_request === 1'b1 &&
      g_slice[0].u_slice.status.maint_done !== 1'b1) begin
    int unsigned left;
    left = int'(g_slice[0].u_slice.dcmd_count) - int'(g_slice[0].u_slice.dcmd_pop);
    settle_ends++;
    if (left != 0) settle_counted++;
    if (left != 0 && left < DcmdDepth) settle_partial++;
    $display("[%0d] eviction walk ended with %0d data commands queued, %0d left to count",
             cycle, g_slice[0].u_slice.dcmd_count, left);
  end
end

task automatic test_power_stream_settle_queued();
  stream_setup(StreamPowerDown, StreamDenseHits);
  reg_write(0, RegIrqStatus, 32'h1F);
  reg_write(0, RegIrqEnable, 32'(IrqPowerDone));
  mem_b_delay[0] = SettleBDelay;
  settle_ends = 0;
  settle_counted = 0;
  settle_partial = 0;
  stream_start(StreamDenseHits);

  for (int unsigned round = 0; round < SettleRounds && settle_partial < SettleWanted; round++)
  begin
    power_request(WalkDownRegion);
    power_wait_done(WalkDownRegion);
    power_request(4'b0000);
    power_wait_done(4'b0000);
    for (int unsigned index = 0; index < SettleNewLines; index++) begin
      write_line(stream_new_line(stream_next_line++), make_line(1 + index % 2),
                 StreamWriteId + index % 16);
    end
    clocks(StreamWarmUp);
  end

  stream_stop();
  mem_b_delay[0] = 4;
  reg_write(0, RegIrqEnable, 32'h0);
  $display("[%0d] %0d eviction walks ended, %0d with commands left to count, %0d with part of a queue",
           cycle, settle_ends, settle_counted, settle_partial);
  if (settle_partial < SettleWanted) begin
    fail($sformatf("only %0d of %0d eviction walks ended with between 1 and %0d commands left to count, %0d wanted",
                   settle_partial, settle_ends, DcmdDepth - 1, SettleWanted));
  end
  stream_flush();
endtask

// DIRECTED TESTS
`CF_TB_COVER_TEST("test_power_stream_dense_hits",
            stream_probe_sized(16, StreamPowerDown, StreamDenseHits))
`CF_TB_TEST("test_power_stream_partial_writes",
            stream_probe(StreamPowerDown, StreamPartialWrites))
`CF_TB_TEST("test_power_stream_atomics", stream_probe(StreamPowerDown, StreamAtomics))
`CF_TB_TEST("test_power_stream_dirty_misses", stream_probe(StreamPowerDown, StreamDirtyMisses))
`CF_TB_TEST("test_power_stream_full_writes", stream_probe(StreamPowerDown, StreamFullWrites))
`CF_TB_TEST("test_power_up_stream_dense_hits", stream_probe(StreamPowerUp, StreamDenseHits))
`CF_TB_TEST("test_power_stream_settle_queued", test_power_stream_settle_queued())
`CF_TB_TEST("test_power_stream_behind_clean_line_reads",
            stream_probe(StreamPowerBehindClean, StreamLineReads))
`CF_TB_TEST("test_power_stream_behind_clean_dense_hits",
            stream_probe(StreamPowerBehindClean, StreamDenseHits))
`CF_TB_TEST("test_walk_stream_clean_dense_hits", stream_probe(StreamClean, StreamDenseHits))
`CF_TB_TEST("test_walk_stream_clean_partial_writes", stream_probe(StreamClean, StreamPartialWrites))
`CF_TB_TEST("test_walk_stream_clean_atomics", stream_probe(StreamClean, StreamAtomics))
`CF_TB_TEST("test_walk_stream_clean_dirty_misses", stream_probe(StreamClean, StreamDirtyMisses))
`CF_TB_TEST("test_walk_stream_clean_full_writes", stream_probe(StreamClean, StreamFullWrites))
`CF_TB_TEST("test_walk_stream_clean_invalidate_dense_hits",
            stream_probe(StreamCleanInvalidate, StreamDenseHits))
`CF_TB_TEST("test_walk_stream_clean_invalidate_partial_writes",
            stream_probe(StreamCleanInvalidate, StreamPartialWrites))
`CF_TB_TEST("test_walk_stream_clean_invalidate_atomics",
            stream_probe(StreamCleanInvalidate, StreamAtomics))
`CF_TB_TEST("test_walk_stream_clean_invalidate_dirty_misses",
            stream_probe(StreamCleanInvalidate, StreamDirtyMisses))
`CF_TB_TEST("test_walk_stream_clean_invalidate_full_writes",
            stream_probe(StreamCleanInvalidate, StreamFullWrites))
`CF_TB_TEST("test_walk_stream_invalidate_dense_hits",
            stream_probe(StreamInvalidate, StreamDenseHits))
`CF_TB_TEST("test_walk_stream_invalidate_partial_writes",
            stream_probe(StreamInvalidate, StreamPartialWrites))
`CF_TB_TEST("test_walk_stream_invalidate_atomics", stream_probe(StreamInvalidate, StreamAtomics))
`CF_TB_TEST("test_walk_stream_invalidate_dirty_misses",
            stream_probe(StreamInvalidate, StreamDirtyMisses))
`CF_TB_TEST("test_walk_stream_invalidate_full_writes",
            stream_probe(StreamInvalidate, StreamFullWrites))

// run with dv/top/tb_cf_top_64.f
`CF_TB_TEST("test_power_stream_dense_hits_64sets",
            stream_probe_sized(64, StreamPowerDown, StreamDenseHits))

// run with dv/top/tb_cf_top_full.f
`CF_TB_TEST("test_power_stream_line_reads_full",
            stream_probe_sized(2048, StreamPowerDown, StreamLineReads))
