// BUSY BIT STATE
// The expected busy bits follow from the test's own writes. A change of DOWN makes the power
// busy bits 1 until the handshake has reached it, and a GO makes the maintenance busy bits 1
// until the operation completes. Neither may fall and rise again without a new write.
localparam logic [31:0] MaintGoCleanAll = 32'h8000_0030;

region_mask_t status_down;  // DOWN as last written
bit status_power_ended;  // a power busy bit read 0 since DOWN last changed
bit status_maint_go;  // a GO was written and its DONE not yet cleared
bit status_maint_ended;  // a maintenance busy bit read 0 since that GO
bit status_init_seen;  // STATUS.INIT_DONE read 1 since the last reset
int unsigned status_held_reads;  // busy reads of 1 taken before STATUS.INIT_DONE read 1
bit status_watch_stop;
string status_power_low;  // the power busy read that ended the sequence, with its cycle
string status_maint_low;  // the maintenance busy read that ended the operation
logic [31:0] status_last_power;  // last POWER_STATUS read

task automatic status_clear_rules();
  status_down = '0;
  status_power_ended = 1'b1;
  status_maint_go = 1'b0;
  status_maint_ended = 1'b0;
  status_init_seen = 1'b0;
  status_held_reads = 0;
endtask

function automatic void status_check_power_busy(input logic busy, input string what);
  if (busy === 1'b1) begin
    if (!status_init_seen) begin
      status_held_reads++;
    end
    if (status_power_ended) begin
      fail($sformatf("%s reads 1 after %s, with DOWN %b written before both", what,
                     status_power_low, status_down));
      status_power_ended = 1'b0;
    end
  end else if (busy === 1'b0) begin
    // A low read before the handshake has reached DOWN is reported and does not end the
    // sequence, so that the poll goes on to its real end.
    if (pd_req[0][Regions-1:1] !== status_down[Regions-1:1] ||
        pd_ack[0][Regions-1:1] !== status_down[Regions-1:1]) begin
      fail($sformatf("%s reads 0 with pd_req_o %b and pd_ack_i %b while DOWN is %b", what,
                     pd_req[0], pd_ack[0], status_down));
    end else begin
      if (!status_power_ended) begin
        status_power_low = $sformatf("%s read 0 at cycle %0d", what, cycle);
      end
      status_power_ended = 1'b1;
    end
  end else begin
    fail($sformatf("%s reads %b", what, busy));
  end
endfunction

function automatic void status_check_maint_busy(input logic busy, input string what);
  if (busy === 1'b1) begin
    if (!status_init_seen) begin
      status_held_reads++;
    end
    if (!status_maint_go) begin
      fail($sformatf("%s reads 1 with no GO written", what));
    end else if (status_maint_ended) begin
      fail($sformatf("%s reads 1 after %s, with the GO written before both", what,
                     status_maint_low));
      status_maint_ended = 1'b0;
    end
  end else if (busy === 1'b0) begin
    if (status_maint_go && !status_maint_ended) begin
      status_maint_low = $sformatf("%s read 0 at cycle %0d", what, cycle);
      status_maint_ended = 1'b1;
    end
  end else begin
    fail($sformatf("%s reads %b", what, busy));
  end
endfunction

// Reads one register of slice 0 and checks every busy bit in it.
task automatic status_read(input logic [11:0] offset, output logic [31:0] value,
                           input bit chained = 1'b0);
  u_apb.read(0, offset, value, chained);
  case (offset)
    RegStatus: begin
      if (value[31:3] !== '0) begin
        fail($sformatf("STATUS reads %h, bits above 2 must be zero", value));
      end
      if (value[0] === 1'b1) begin
        status_init_seen = 1'b1;
      end else if (status_init_seen) begin
        fail("STATUS.INIT_DONE fell without a reset");
      end
      status_check_maint_busy(value[1], "STATUS.MAINT_BUSY");
      status_check_power_busy(value[2], "STATUS.POWER_BUSY");
    end
    RegMaintStatus: begin
      if (value[31:2] !== '0) begin
        fail($sformatf("MAINT_STATUS reads %h, bits above 1 must be zero", value));
      end
      if (value[0] === 1'b0 && status_maint_go && value[1] !== 1'b1) begin
        fail("MAINT_STATUS reads neither BUSY nor DONE after a GO");
      end
      if (value[1] === 1'b1 && value[0] !== 1'b0) begin
        fail("MAINT_STATUS reads BUSY and DONE together");
      end
      status_check_maint_busy(value[0], "MAINT_STATUS.BUSY");
    end
    RegMaintCmd: begin
      status_check_maint_busy(value[31], "MAINT_CMD.GO");
    end
    RegPowerStatus: begin
      if (value[31:5] !== '0 || value[0] !== 1'b0) begin
        fail($sformatf("POWER_STATUS reads %h, bit 0 and bits above 4 must be zero", value));
      end
      if (value[4] === 1'b0 && value[3:0] !== status_down) begin
        fail($sformatf("POWER_STATUS.BUSY reads 0 with OFF %b while DOWN is %b", value[3:0],
                       status_down));
      end else begin
        status_check_power_busy(value[4], "POWER_STATUS.BUSY");
      end
      status_last_power = value;
    end
    default: begin
    end
  endcase
endtask

task automatic status_power_write(input region_mask_t down);
  reg_write(0, RegPowerCtrl, 32'(down));
  if ((down & 4'hE) != status_down) begin
    status_down = down & 4'hE;
    status_power_ended = 1'b0;
  end
endtask

task automatic status_maint_go_write(input logic [31:0] command);
  reg_write(0, RegMaintCmd, command);
  status_maint_go = 1'b1;
  status_maint_ended = 1'b0;
endtask

// Reads POWER_STATUS back to back, with STATUS between when asked, for at least the given
// cycles and, when asked, until the sequence has ended.
task automatic status_poll_power(input int unsigned min_cycles, input bit until_end,
                                 input bit with_status = 1'b0);
  logic [31:0] value;
  int unsigned start;
  bit chained;
  start   = cycle;
  chained = 1'b0;
  while ((cycle < start + min_cycles || (until_end && !status_power_ended)) &&
         cycle < start + PowerTimeout) begin
    status_read(RegPowerStatus, value, chained);
    chained = 1'b1;
    if (with_status) begin
      status_read(RegStatus, value, 1'b1);
    end
  end
  if (until_end && !status_power_ended) begin
    fail($sformatf("the power sequence to %b did not end", status_down));
    summary();
  end
endtask

// Resets the slice alone and returns with the release placed a third of a period after an
// edge, so that the caller's next APB access starts its setup phase at edge 1.
task automatic status_reset(output int unsigned release_cycle, input bit ack_region0 = 1'b0);
  #(ClockPeriod / 3);
  rst_n = 1'b0;
  u_master.flush();
  reset_model();
  resets++;
  clocks(2);
  power_ack_region0 = ack_region0;
  clocks(2);
  #(ClockPeriod / 3);
  rst_n = 1'b1;
  release_cycle = cycle;
  status_clear_rules();
endtask

// REGION 0 ACKNOWLEDGE HELPERS
// Writes one line of every size into a set that the other traffic leaves alone and reads each
// three times. With DOWN at 0 every size fits, so every read must hit.
task automatic status_expect_hits(input int unsigned set, input int unsigned first_tag);
  logic [31:0] hits_before;
  logic [31:0] misses_before;
  logic [31:0] hits_after;
  logic [31:0] misses_after;
  wait_idle();
  reg_read(0, RegCntReadHit, hits_before);
  reg_read(0, RegCntReadMiss, misses_before);
  for (int unsigned size = 0; size <= RawSize; size++) begin
    write_line(line_at(set, first_tag + size), make_line(size), 1);
    wait_idle();
    for (int unsigned repeat_index = 0; repeat_index < 3; repeat_index++) begin
      read_line(line_at(set, first_tag + size), 2);
      wait_idle();
    end
  end
  reg_read(0, RegCntReadHit, hits_after);
  reg_read(0, RegCntReadMiss, misses_after);
  if (hits_after - hits_before != 3 * (RawSize + 1) || misses_after != misses_before) begin
    fail($sformatf(
         "lines of every size read back with %0d hits and %0d misses, expected %0d and 0",
         hits_after - hits_before,
         misses_after - misses_before,
         3 * (RawSize + 1)
         ));
  end
endtask

// Lines of mixed sizes over eight sets, more than a set holds, with partial writes between.
task automatic status_fill_sets(input int unsigned round);
  for (int unsigned index = 0; index < 8 * 6 * SuperLines; index++) begin
    write_line(line_at(index % 8, 1 + (index / 8) % 6, (index / 48 + round) % SuperLines),
               make_line(index % 3 == 0 ? RawSize : 1 + (index + round) % RawSize),
               1 + index % 8);
    if (index % 5 == 0) begin
      poke_bytes(line_at((index + 3) % 8, 1 + (index / 8) % 6, index % SuperLines), 9);
    end
  end
  wait_idle();
endtask

task automatic status_expect_idle_power();
  expect_bits(0, RegPowerStatus, 32'hFFFF_FFFF, 32'h0, "POWER_STATUS");
  expect_bits(0, RegStatus, 32'hFFFF_FFFF, 32'h1, "STATUS");
endtask

// Reads POWER_STATUS and STATUS every few cycles until stopped.
task automatic status_watch_idle_power();
  while (!status_watch_stop) begin
    status_expect_idle_power();
    clocks($urandom_range(20));
  end
endtask

// REGION 0 ACKNOWLEDGE TESTS
// The acknowledge of region 0 is high from before the release of reset and POWER_CTRL is left
// at 0, so region 0 must allocate and answer like the others.
task automatic test_power_ack_region0_high();
  int unsigned release_cycle;
  int unsigned region0_before;
  int unsigned slverr_before;
  status_reset(release_cycle, 1'b1);
  wait_init();
  if (pd_ack[0] !== 4'b0001) begin
    fail($sformatf("pd_ack_i is %b, expected 0001", pd_ack[0]));
  end
  status_expect_idle_power();
  region0_before = power_region_installs[0];
  slverr_before = up_slverr_beats;

  status_expect_hits(9, 1);
  status_watch_stop = 1'b0;
  fork
    begin
      for (int unsigned round = 0; round < 3; round++) begin
        status_fill_sets(round);
        random_traffic(300, 8, 6);
        wait_idle();
      end
      power_read_back(8, 6);
      status_watch_stop = 1'b1;
    end
    status_watch_idle_power();
  join
  status_expect_hits(10, 1);

  if (power_region_installs[0] == region0_before) begin
    fail("nothing was installed in region 0");
  end
  $display("%0d sub-blocks installed in region 0", power_region_installs[0] - region0_before);
  if (up_slverr_beats != slverr_before) begin
    fail($sformatf("%0d SLVERR beats with pd_ack_i[0] high", up_slverr_beats - slverr_before));
  end
  status_expect_idle_power();
  flush_and_compare();
  status_expect_idle_power();
endtask

// The acknowledge of region 0 rises during traffic and falls again during later traffic, at
// no fixed phase of the clock, with the other regions on.
task automatic test_power_ack_region0_changes();
  int unsigned region0_before;
  int unsigned slverr_before;
  random_traffic(200, 8, 6);
  wait_idle();
  slverr_before = up_slverr_beats;
  for (int unsigned step = 0; step < 2; step++) begin
    region0_before = power_region_installs[0];
    status_watch_stop = 1'b0;
    fork
      begin
        status_fill_sets(step);
        random_traffic(400, 8, 6);
        wait_idle();
        status_watch_stop = 1'b1;
      end
      begin
        clocks($urandom_range(100, 300));
        #($urandom_range(100, 3000) * 1ps);
        power_ack_region0 = step == 0;
        $display("[%0d] pd_ack_i[0] set to %b", cycle, power_ack_region0);
      end
      status_watch_idle_power();
    join
    if (pd_ack[0] !== region_mask_t'(step == 0)) begin
      fail($sformatf("pd_ack_i is %b after step %0d", pd_ack[0], step));
    end
    status_expect_hits(9 + step, 1);
    power_read_back(8, 6);
    if (power_region_installs[0] == region0_before) begin
      fail($sformatf("nothing was installed in region 0 in step %0d", step));
    end
  end
  if (up_slverr_beats != slverr_before) begin
    fail($sformatf("%0d SLVERR beats around the change of pd_ack_i[0]",
                   up_slverr_beats - slverr_before));
  end
  status_expect_idle_power();
  flush_and_compare();
endtask

// MAINTENANCE BUSY TESTS
// Reads STATUS, MAINT_STATUS and MAINT_CMD back to back until DONE, and clears DONE.
task automatic status_poll_maint(input int unsigned limit);
  logic [31:0] value;
  int unsigned start;
  bit done;
  start = cycle;
  done = 1'b0;
  status_read(RegStatus, value);
  while (!done && cycle < start + limit) begin
    status_read(RegMaintStatus, value, 1'b1);
    done = value[1] === 1'b1;
    status_read(RegMaintCmd, value, 1'b1);
    status_read(RegStatus, value, 1'b1);
  end
  if (!done) begin
    fail("the maintenance operation did not complete");
    summary();
  end
  expect_bits(0, RegIrqStatus, 32'(IrqMaintDone), 32'(IrqMaintDone), "IRQ_STATUS.MAINT_DONE");
  reg_write(0, RegMaintStatus, 32'h2);
  reg_write(0, RegIrqStatus, 32'(IrqMaintDone));
  status_maint_go = 1'b0;
  status_maint_ended = 1'b0;
  status_read(RegMaintStatus, value);
  if (value !== 32'h0) begin
    fail($sformatf("MAINT_STATUS reads %h after DONE was cleared", value));
  end
  status_read(RegStatus, value);
endtask

// A whole-slice clean written right after the release of reset waits for initialization.
task automatic test_status_maint_busy_before_init();
  int unsigned release_cycle;
  int unsigned go_edge;
  random_traffic(100, 8, 6);
  wait_idle();
  status_reset(release_cycle);
  status_maint_go_write(MaintGoCleanAll);
  go_edge = cycle - release_cycle + 1;
  $display("GO written at edge %0d after the release", go_edge);
  if (go_edge < 4 || go_edge >= TbSets + 2) begin
    fail($sformatf("GO written at edge %0d, expected 4 to %0d", go_edge, TbSets + 1));
  end
  status_poll_maint(MaintTimeout);
  $display("%0d busy reads of 1 before STATUS.INIT_DONE", status_held_reads);
  if (status_held_reads == 0) begin
    fail("no busy bit was read before STATUS.INIT_DONE");
  end
  random_traffic(200, 8, 6);
  wait_idle();
  flush_and_compare();
endtask

// A whole-slice clean written while a power-down runs waits for its end.
task automatic test_status_maint_busy_behind_power();
  logic [31:0] value;
  int unsigned start;
  bit done;
  random_traffic(300, 8, 6);
  wait_idle();
  status_clear_rules();
  status_init_seen = 1'b1;
  status_power_write(4'b1110);
  clocks(20);
  status_maint_go_write(MaintGoCleanAll);
  start = cycle;
  done  = 1'b0;
  status_read(RegStatus, value);
  while (!(done && status_power_ended) && cycle < start + PowerTimeout) begin
    status_read(RegMaintStatus, value, 1'b1);
    if (value[1] === 1'b1 && !done) begin
      done = 1'b1;
      if (pd_req[0] !== 4'b1110 || pd_ack[0] !== 4'b1110) begin
        fail($sformatf("maintenance completed with pd_req_o %b and pd_ack_i %b, before the power sequence ended",
                       pd_req[0], pd_ack[0]));
      end
    end
    status_read(RegStatus, value, 1'b1);
    status_read(RegPowerStatus, value, 1'b1);
    status_read(RegMaintCmd, value, 1'b1);
  end
  if (!done || !status_power_ended) begin
    fail("the power sequence or the maintenance operation did not end");
    summary();
  end
  status_poll_maint(MaintTimeout);
  status_power_write(4'b0000);
  status_poll_power(0, 1'b1, 1'b1);
  random_traffic(200, 8, 6);
  wait_idle();
  flush_and_compare();
endtask

// POWER BUSY TESTS
// A second request written about 100 cycles into a power-down of regions 1 to 3 keeps BUSY
// high across the end of the first sequence until region 3 alone is off. Polls two cycles
// apart can miss a single low cycle, so the pair is repeated at the random phases that the
// acknowledge delays give.
task automatic test_power_busy_between_sequences();
  status_clear_rules();
  status_init_seen = 1'b1;
  for (int unsigned round = 0; round < 20; round++) begin
    int unsigned rises[Regions];
    int unsigned falls[Regions];
    for (int unsigned region = 1; region < Regions; region++) begin
      rises[region] = power_req_rises[0][region];
      falls[region] = power_req_falls[0][region];
    end
    fork
      begin
        if (round >= 16) random_traffic(300, 8, 6);
      end
      begin
        status_power_write(4'b1110);
        status_poll_power(100, 1'b0);
        if (status_last_power[4] !== 1'b1) begin
          fail($sformatf("POWER_STATUS reads %h 100 cycles after the request", status_last_power));
        end
        status_power_write(4'b1000);
        status_poll_power(0, 1'b1, round >= 16 && round % 2 == 1);
      end
    join
    for (int unsigned region = 1; region < Regions; region++) begin
      if (power_req_rises[0][region] != rises[region] + 1 ||
          power_req_falls[0][region] != falls[region] + int'(region != 3)) begin
        fail($sformatf("region %0d went down %0d and up %0d times in round %0d", region,
                       power_req_rises[0][region] - rises[region],
                       power_req_falls[0][region] - falls[region], round));
      end
    end
    status_power_write(4'b0000);
    status_poll_power(0, 1'b1);
    wait_idle();
  end
  power_read_back(8, 6);
  flush_and_compare();
endtask

// Thirty pairs of requests from a fixed seed of the test's own, so that the simulators run the
// same pairs. The second write follows the first after 0 to 400 cycles, within the walk, the
// handshake or after the end. Odd pairs run under traffic.
task automatic test_power_busy_random_pairs();
  int unsigned state;
  logic [31:0] value;
  status_clear_rules();
  status_init_seen = 1'b1;
  state = 32'h3C5A_9617;
  for (int unsigned pair = 0; pair < 30; pair++) begin
    region_mask_t first;
    region_mask_t second;
    int unsigned gap;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    first = region_mask_t'((state % 8) << 1);
    second = region_mask_t'(((state >> 3) % 8) << 1);
    gap = (state >> 6) % 401;
    $display("[%0d] pair %0d: %b then %b after %0d cycles, from %b", cycle, pair, first, second,
             gap, status_down);
    fork
      begin
        if (pair % 2 == 1) random_traffic(200, 8, 6);
      end
      begin
        status_power_write(first);
        status_poll_power(gap, 1'b0, pair % 4 == 3);
        status_power_write(second);
        status_poll_power(0, 1'b1, pair % 4 == 1);
      end
    join
    reg_read(0, RegPowerCtrl, value);
    if (value !== 32'(second)) begin
      fail($sformatf("POWER_CTRL reads %h after writing %h", value, second));
    end
    wait_idle();
  end
  status_power_write(4'b0000);
  status_poll_power(0, 1'b1);
  power_read_back(8, 6);
  flush_and_compare();
endtask

// A POWER_CTRL write right after the release of reset waits for initialization, and both
// busy bits read 1 from the write on.
task automatic test_power_busy_during_init();
  logic [31:0] value;
  int unsigned release_cycle;
  int unsigned write_edge;
  random_traffic(100, 8, 6);
  wait_idle();
  status_reset(release_cycle);
  status_power_write(4'b1110);
  write_edge = cycle - release_cycle + 1;
  $display("POWER_CTRL written at edge %0d after the release", write_edge);
  if (write_edge < 4 || write_edge >= TbSets + 2) begin
    fail($sformatf("POWER_CTRL written at edge %0d, expected 4 to %0d", write_edge, TbSets + 1));
  end
  status_poll_power(0, 1'b1, 1'b1);
  $display("%0d busy reads of 1 before STATUS.INIT_DONE", status_held_reads);
  if (status_held_reads == 0) begin
    fail("no busy bit was read before STATUS.INIT_DONE");
  end
  status_read(RegPowerStatus, value);
  if (value !== 32'h0000_000E) begin
    fail($sformatf("POWER_STATUS reads %h at the end of the sequence", value));
  end
  random_traffic(200, 8, 6);
  wait_idle();
  status_power_write(4'b0000);
  status_poll_power(0, 1'b1, 1'b1);
  random_traffic(200, 8, 6);
  wait_idle();
  flush_and_compare();
endtask

`CF_TB_TEST("test_power_ack_region0_high", test_power_ack_region0_high())
`CF_TB_TEST("test_power_ack_region0_changes", test_power_ack_region0_changes())
`CF_TB_TEST("test_status_maint_busy_before_init", test_status_maint_busy_before_init())
`CF_TB_TEST("test_status_maint_busy_behind_power", test_status_maint_busy_behind_power())
`CF_TB_TEST("test_power_busy_between_sequences", test_power_busy_between_sequences())
`CF_TB_TEST("test_power_busy_random_pairs", test_power_busy_random_pairs())
`CF_TB_TEST("test_power_busy_during_init", test_power_busy_during_init())
