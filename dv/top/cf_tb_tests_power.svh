// Region power-down, scrub, error and counter tests.

// POWER AND SCRUB STATE
localparam int unsigned PowerTimeout = 40000;
localparam int unsigned ScrubTimeout = 40000;
localparam int unsigned IrqDelayMin = 2;  // acknowledge synchronizer
localparam int unsigned IrqDelayMax = 10;
localparam int unsigned ScrubStarveSlack = 8;
localparam int unsigned ScrubRows = TbSets * RegionSlots;
localparam int unsigned ScrubSpacing = 6;  // cycles between scrub grants on an idle slice
localparam logic [11:0] RegErrAddrHi = 12'h084;
localparam logic [11:0] RegPowerBusyStatus = 12'h00C;

localparam logic [4:0] IrqEccUncorr = 5'b00001;
localparam logic [4:0] IrqWbError = 5'b00010;
localparam logic [4:0] IrqFillError = 5'b00100;
localparam logic [4:0] IrqMaintDone = 5'b01000;
localparam logic [4:0] IrqPowerDone = 5'b10000;

// handshake history per slice and region
region_mask_t power_req_q[Slices];
region_mask_t power_req_half[Slices];  // value at the falling edge
region_mask_t power_ack_q[Slices];
int unsigned power_req_stable[Slices][Regions];
int unsigned power_ack_stable[Slices][Regions];
int unsigned power_req_rises[Slices][Regions];
int unsigned power_req_falls[Slices][Regions];
int unsigned power_ack_last_change[Slices];
bit power_irq_q[Slices];
int power_irq_delay[Slices];  // cycles from the last acknowledge change to the IRQ rise
int unsigned irq_rises[Slices];
int unsigned irq_rise_cycle[Slices];  // edge at which irq_o was first seen high
int unsigned irq_clear_cycle;  // edge that took the latest IRQ_STATUS write of slice 0

// region RAM gating on slice 0
int power_region_probe[Regions] = '{-1, -1, -1, -1};
bit power_blocked[Regions];
int unsigned power_blocked_edges[Regions];
int unsigned power_enable_base[Regions];
int unsigned power_ack_low_edges[Regions];

// data commands of slice 0
int unsigned power_region_installs[Regions];
int unsigned power_narrow_installs;  // installs of at most one sub-block
bit power_one_region;  // regions 1 to 3 are off
bit power_status_strict;  // check OFF against the handshake on every poll
int unsigned power_busy_gaps;  // BUSY seen low with a request still pending
int unsigned scrub_row_set;
int unsigned scrub_row_slot;
int unsigned scrub_row_region;
int unsigned scrub_row_passes;
int unsigned scrub_commands_seen;
int unsigned ecc_queue_peak;  // requests waiting in the ECC invalidation queue of slice 0

// scrub arbitration on slice 0
int unsigned scrub_wait;
int unsigned scrub_wait_max;
int unsigned scrub_long_waits;  // passes that waited half the starvation bound or more
int unsigned scrub_passes;

function automatic int unsigned mask_count(region_mask_t mask);
  int unsigned count;
  count = 0;
  for (int unsigned region = 0; region < Regions; region++) begin
    count += int'(mask[region]);
  end
  return count;
endfunction

// HANDSHAKE MONITOR
// From a random start the first edge in reset is the one that clears the registers, so the
// checks start at the edge after it.
bit power_checks_on;

always @(posedge clk) begin
  if (!power_checks_on) begin
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      power_req_q[slice] = '0;
      power_ack_q[slice] = pd_ack[slice];
      power_irq_q[slice] = irq[slice] === 1'b1;
    end
    power_checks_on = rst_n === 1'b0;
  end else begin
    power_monitor_edge();
  end
end

task automatic power_monitor_edge();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    if (rst_n !== 1'b1 && pd_req[slice] !== '0) begin
      fail($sformatf("slice %0d pd_req_o is %b in reset", slice, pd_req[slice]));
    end
    if (pd_req[slice][0] !== 1'b0) begin
      fail($sformatf("slice %0d pd_req_o[0] is %b", slice, pd_req[slice][0]));
    end
    if (rst_n === 1'b1 && pd_req[slice] !== power_req_half[slice]) begin
      fail($sformatf("slice %0d pd_req_o changed between clock edges", slice));
    end
    for (int unsigned region = 1; region < Regions; region++) begin
      if (pd_req[slice][region] === 1'b1 && power_req_q[slice][region] !== 1'b1) begin
        power_req_rises[slice][region]++;
        if (power_ack_q[slice][region] !== 1'b0 || power_ack_stable[slice][region] < 2) begin
          fail($sformatf(
               "slice %0d pd_req_o[%0d] rose while pd_ack_i[%0d] was high", slice, region, region));
        end
      end
      if (pd_req[slice][region] === 1'b0 && power_req_q[slice][region] === 1'b1) begin
        power_req_falls[slice][region]++;
        if (rst_n === 1'b1 &&
            (power_ack_q[slice][region] !== 1'b1 || power_ack_stable[slice][region] < 2)) begin
          fail($sformatf(
               "slice %0d pd_req_o[%0d] fell before pd_ack_i[%0d] rose", slice, region, region));
        end
      end
      if (pd_req[slice][region] !== power_req_q[slice][region]) begin
        power_req_stable[slice][region] = 0;
      end else begin
        power_req_stable[slice][region]++;
      end
      if (pd_ack[slice][region] !== power_ack_q[slice][region]) begin
        power_ack_stable[slice][region] = 0;
        power_ack_last_change[slice] = cycle;
      end else begin
        power_ack_stable[slice][region]++;
      end
    end
    if (irq[slice] === 1'b1 && !power_irq_q[slice]) begin
      power_irq_delay[slice] = int'(cycle - power_ack_last_change[slice]);
      irq_rises[slice]++;
      irq_rise_cycle[slice] = cycle;
    end
    power_req_q[slice] = pd_req[slice];
    power_ack_q[slice] = pd_ack[slice];
    power_irq_q[slice] = irq[slice] === 1'b1;
  end
endtask

// IRQ_STATUS WRITE MONITOR
always @(posedge clk) begin
  if (apb_psel[0] === 1'b1 && apb_penable === 1'b1 && apb_pwrite === 1'b1 &&
      apb_paddr === RegIrqStatus && apb_pready[0] === 1'b1) begin
    irq_clear_cycle = cycle;
  end
end

// REGION GATING MONITOR
// Checked on the falling edge, when every probe has counted the rising edge before it.
// A region opens again two falling edges after its acknowledge is seen low, which is the
// earliest the synchronized acknowledge can release an enable.
always @(negedge clk) begin
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    power_req_half[slice] = pd_req[slice];
  end
  for (int unsigned region = 1; region < Regions; region++) begin
    if (power_region_probe[region] >= 0) begin
      int unsigned enables;
      enables = probe_enables[power_region_probe[region]];
      if (power_blocked[region] && enables != power_enable_base[region]) begin
        fail($sformatf(
             "region %0d of slice 0 enabled %0d times while powered down or requested down",
             region,
             enables - power_enable_base[region]
             ));
      end
      power_enable_base[region] = enables;
      if (pd_req[0][region] === 1'b1) begin
        power_blocked[region] = 1'b1;
        power_ack_low_edges[region] = 0;
      end else if (power_blocked[region]) begin
        power_ack_low_edges[region] = pd_ack[0][region] === 1'b0 ? power_ack_low_edges[region] + 1 : 0;
        if (power_ack_low_edges[region] >= 2) begin
          power_blocked[region] = 1'b0;
        end
      end
      if (power_blocked[region]) begin
        power_blocked_edges[region]++;
      end
    end
  end
end

// DATA COMMAND MONITOR
always @(posedge clk) begin
  if (rst_n === 1'b1 && g_slice[0].u_slice.dcmd_valid === 1'b1 &&
      g_slice[0].u_slice.dcmd_ready === 1'b1) begin
    case (g_slice[0].u_slice.dcmd.kind)
      DcWrite: begin
        region_mask_t mask;
        mask = g_slice[0].u_slice.dcmd.mask;
        for (int unsigned region = 0; region < Regions; region++) begin
          power_region_installs[region] += int'(mask[region]);
        end
        if (mask_count(mask) <= 1) begin
          power_narrow_installs++;
        end
        if (power_one_region && mask_count(mask) >= 2) begin
          fail($sformatf("slice 0 installs a line in regions %b with only region 0 powered", mask));
        end
      end
      DcScrub: begin
        scrub_commands_seen++;
        if (int'(g_slice[0].u_slice.dcmd.set) == scrub_row_set &&
            int'(g_slice[0].u_slice.dcmd.slots[scrub_row_region]) == scrub_row_slot) begin
          scrub_row_passes++;
        end
      end
      default: begin
      end
    endcase
  end
end

// ECC REQUEST QUEUE MONITOR
always @(posedge clk) begin
  if (rst_n === 1'b1 && int'(g_slice[0].u_slice.u_data.u_inv_queue.count_q) > ecc_queue_peak) begin
    ecc_queue_peak = int'(g_slice[0].u_slice.u_data.u_inv_queue.count_q);
  end
end

// SCRUB ARBITRATION MONITOR
always @(posedge clk) begin
  if (rst_n === 1'b1 && g_slice[0].u_slice.scrub_valid === 1'b1) begin
    if (g_slice[0].u_slice.scrub_ready === 1'b1) begin
      scrub_passes++;
      if (scrub_wait > scrub_wait_max) begin
        scrub_wait_max = scrub_wait;
      end
      if (scrub_wait >= TbCfg.ScrubStarveLimit / 2) begin
        scrub_long_waits++;
      end
      scrub_wait = 0;
    end else begin
      scrub_wait++;
    end
  end
end

// POWER HELPERS
task automatic expect_bits(input int unsigned slice, input logic [11:0] offset,
                           input logic [31:0] mask, input logic [31:0] expected, input string what);
  logic [31:0] value;
  reg_read(slice, offset, value);
  if ((value & mask) !== expected) begin
    fail($sformatf("slice %0d %s reads %h, expected %h", slice, what, value & mask, expected));
  end
endtask

// OFF must follow the request and the acknowledge wherever both have been stable long
// enough for the synchronizer. Only the test of that rule checks it on every poll, so that
// the other power tests still judge the data and the gating when it is broken.
// The poll ends on the clock edge that the handshake monitor also samples. An acknowledge
// that changed just before that edge is not yet counted, so the stable counts are trusted
// only once the monitor holds the current values.
task automatic check_power_status(input logic [31:0] status);
  if (status[0] !== 1'b0 || status[31:5] !== '0) begin
    fail($sformatf("POWER_STATUS reads %h, bit 0 and bits above 4 must be zero", status));
  end
  for (int unsigned region = 1; region < Regions; region++) begin
    if (power_status_strict && pd_req[0][region] === power_req_q[0][region] &&
        pd_ack[0][region] === power_ack_q[0][region] && power_req_stable[0][region] >= 6 &&
        power_ack_stable[0][region] >= 6 &&
        status[region] !== (pd_req[0][region] & pd_ack[0][region])) begin
      fail($sformatf(
           "POWER_STATUS.OFF[%0d] is %b with pd_req_o %b and pd_ack_i %b",
           region,
           status[region],
           pd_req[0][region],
           pd_ack[0][region]
           ));
    end
  end
endtask

task automatic power_request(input region_mask_t down);
  reg_write(0, RegPowerCtrl, 32'(down));
endtask

// Waits for the sequence to end, checks the handshake state, POWER_DONE and irq_o, and
// clears POWER_DONE. IRQ_ENABLE must hold POWER_DONE alone.
task automatic power_wait_done(input region_mask_t down, input bit sequence_ran = 1);
  logic [31:0] status;
  int unsigned polls;
  polls = 0;
  do begin
    reg_read(0, RegPowerStatus, status);
    check_power_status(status);
    polls++;
    if (status[4] === 1'b0 && status[3:0] !== down) begin
      power_busy_gaps++;
      $display("[%0d] POWER_STATUS.BUSY low with OFF %b while %b is requested", cycle, status[3:0],
               down);
      status[4] = 1'b1;
    end
  end while (status[4] !== 1'b0 && polls < PowerTimeout / 4);
  if (status[4] !== 1'b0) begin
    fail($sformatf("power sequence to %b did not end", down));
    summary();
  end
  if (status[3:0] !== down) begin
    fail($sformatf("POWER_STATUS.OFF is %b after requesting %b", status[3:0], down));
  end
  if (pd_req[0] !== down || pd_ack[0] !== down) begin
    fail($sformatf("power handshake req %b ack %b after requesting %b", pd_req[0], pd_ack[0], down
         ));
  end
  expect_bits(0, RegPowerBusyStatus, 32'h4, 32'h0, "STATUS.POWER_BUSY");
  expect_bits(0, RegPowerCtrl, 32'hFFFF_FFFF, 32'(down & 4'hE), "POWER_CTRL");
  if (!sequence_ran) begin
    expect_bits(0, RegIrqStatus, 32'(IrqPowerDone), 32'h0, "IRQ_STATUS.POWER_DONE with no change");
    return;
  end
  expect_bits(0, RegIrqStatus, 32'(IrqPowerDone), 32'(IrqPowerDone), "IRQ_STATUS.POWER_DONE");
  if (irq[0] !== 1'b1) begin
    fail("irq_o is low with POWER_DONE set and enabled");
  end else if (power_irq_delay[0] < int'(IrqDelayMin) || power_irq_delay[0] > int'(IrqDelayMax))
  begin
    fail($sformatf(
         "irq_o rose %0d cycles after the last acknowledge change, expected %0d to %0d",
         power_irq_delay[0],
         IrqDelayMin,
         IrqDelayMax
         ));
  end
  reg_write(0, RegIrqStatus, 32'(IrqPowerDone));
  clocks(2);
  if (irq[0] !== 1'b0) begin
    fail("irq_o stays high after POWER_DONE was cleared");
  end
endtask

// Random traffic until the sequence has ended, so that every step overlaps traffic.
task automatic power_step(input region_mask_t down, input int unsigned count);
  region_mask_t newly_down;
  newly_down = down & ~pd_req[0];
  for (int unsigned region = 1; region < Regions; region++) begin
    if (newly_down[region] && power_region_installs[region] == 0) begin
      fail($sformatf("nothing was installed in region %0d before it was powered down", region));
    end
  end
  fork
    random_traffic(count, 8, 6);
    begin
      power_request(down);
      power_wait_done(down);
    end
  join
  wait_idle();
  for (int unsigned region = 0; region < Regions; region++) begin
    power_region_installs[region] = 0;
  end
  power_read_back(8, 6);
endtask

// Reads every line that the random traffic can touch.
task automatic power_read_back(input int unsigned sets, input int unsigned tags);
  for (int unsigned set = 0; set < sets; set++) begin
    for (int unsigned tag = 1; tag <= tags; tag++) begin
      for (int unsigned line = 0; line < SuperLines; line++) begin
        read_line(line_at(set, tag, line), 1 + line);
      end
    end
  end
  wait_idle();
endtask

// Mixed-size traffic until every data RAM of slice 0 is known by its region.
task automatic power_warm_up();
  for (int unsigned round = 0; round < 4; round++) begin
    for (int unsigned index = 0; index < 24; index++) begin
      write_line(line_at(index % 8, 1 + index / 8 + round, index % SuperLines), make_line(
                 1 + (index + round) % 4), 1 + index % 8);
    end
    wait_idle();
  end
  random_traffic(150, 8, 6);
  wait_idle();
  for (int unsigned region = 0; region < Regions; region++) begin
    power_region_probe[region] = -1;
  end
  foreach (probe_slice[index]) begin
    bit known;
    known = probe_slice[index] == 0 && is_data_region(index);
    if (known && mask_count(probe_regions[index]) == 1) begin
      for (int unsigned region = 0; region < Regions; region++) begin
        if (probe_regions[index][region]) begin
          power_region_probe[region] = index;
          power_enable_base[region]  = probe_enables[index];
        end
      end
    end
  end
  for (int unsigned region = 0; region < Regions; region++) begin
    if (power_region_probe[region] < 0) begin
      fail($sformatf("the data RAM of region %0d of slice 0 was not identified", region));
    end
  end
  reg_write(0, RegIrqEnable, 32'(IrqPowerDone));
endtask

task automatic power_expect_blocked(input region_mask_t regions);
  for (int unsigned region = 1; region < Regions; region++) begin
    $display("region %0d: RAM probe %0d, %0d cycles gated, %0d requests down", region,
             power_region_probe[region], power_blocked_edges[region], power_req_rises[0][region]);
    if (regions[region] && power_blocked_edges[region] == 0) begin
      fail($sformatf("region %0d was never powered down", region));
    end
  end
endtask

// POWER TESTS
task automatic test_power_down_under_traffic();
  power_warm_up();
  power_step(4'b0100, 200);
  power_step(4'b1110, 200);
  power_step(4'b0000, 200);
  power_step(4'b1110, 200);
  power_step(4'b1000, 200);
  power_step(4'b0000, 200);
  for (int unsigned region = 1; region < Regions; region++) begin
    if (power_req_rises[0][region] != 2 ||
        power_req_falls[0][region] != power_req_rises[0][region]) begin
      fail($sformatf(
           "region %0d requested down %0d and up %0d times",
           region,
           power_req_rises[0][region],
           power_req_falls[0][region]
           ));
    end
  end
  power_expect_blocked(4'b1110);
  flush_and_compare();
endtask

// A request written while a sequence runs is taken when it ends, so region 1 goes down
// and comes back before regions 2 and 3 go down.
task automatic test_power_request_while_busy();
  logic [31:0] status;
  power_warm_up();
  fork
    random_traffic(300, 8, 6);
    begin
      power_request(4'b0010);
      reg_read(0, RegPowerStatus, status);
      if (status[4] !== 1'b1) begin
        fail("POWER_STATUS.BUSY is low right after a request");
      end
      power_request(4'b1100);
      power_wait_done(4'b1100);
    end
  join
  if (power_req_rises[0][1] != 1 || power_req_falls[0][1] != 1) begin
    fail($sformatf(
         "region 1 went down %0d and up %0d times, expected once each",
         power_req_rises[0][1],
         power_req_falls[0][1]
         ));
  end
  wait_idle();
  power_read_back(8, 6);
  fork
    random_traffic(200, 8, 6);
    begin
      power_request(4'b0110);
      power_request(4'b0000);
      power_wait_done(4'b0000);
    end
  join
  if (power_req_rises[0][2] != 1 || power_req_rises[0][3] != 1 || power_req_falls[0][3] != 1) begin
    fail("regions 2 and 3 did not each go down and come back once");
  end
  power_expect_blocked(4'b1110);
  wait_idle();
  power_read_back(8, 6);
  flush_and_compare();
endtask

// With region 0 alone, lines of two or more sub-blocks are not installed and every read of
// them goes to memory, while zero lines and lines of one sub-block are cached.
task automatic test_power_one_region_on();
  logic [31:0] hits_before;
  logic [31:0] misses_before;
  logic [31:0] hits_after;
  logic [31:0] misses_after;
  int unsigned narrow_before;
  int unsigned expected_hits;
  int unsigned expected_misses;
  power_warm_up();
  power_request(4'b1110);
  power_wait_done(4'b1110);
  power_one_region = 1'b1;
  narrow_before = power_narrow_installs;

  reg_read(0, RegCntReadHit, hits_before);
  reg_read(0, RegCntReadMiss, misses_before);
  expected_hits   = 0;
  expected_misses = 0;
  for (int unsigned size = 0; size <= RawSize; size++) begin
    addr_t address;
    address = line_at(9, 1 + size);
    write_line(address, make_line(size), 1);
    wait_idle();
    for (int unsigned repeat_index = 0; repeat_index < 3; repeat_index++) begin
      read_line(address, 2);
      wait_idle();
    end
    if (size <= 1) begin
      expected_hits += 3;
    end else begin
      expected_misses += 3;
    end
  end
  reg_read(0, RegCntReadHit, hits_after);
  reg_read(0, RegCntReadMiss, misses_after);
  if (hits_after - hits_before != expected_hits || misses_after - misses_before != expected_misses)
  begin
    fail($sformatf(
         "with one region on: %0d read hits and %0d misses, expected %0d and %0d",
         hits_after - hits_before,
         misses_after - misses_before,
         expected_hits,
         expected_misses
         ));
  end
  if (power_narrow_installs == narrow_before) begin
    fail("no line was installed with one region on");
  end

  // size changes across the limit in both directions
  for (int unsigned round = 0; round < 4; round++) begin
    addr_t address;
    address = line_at(10, 1 + round);
    write_line(address, make_line(1), 1);
    write_line(address, make_line(2 + round % 3), 2);
    read_line(address, 3);
    write_line(address, make_line(round % 2), 4);
    read_line(address, 5);
    poke_bytes(address, 6);
    read_line(address, 7);
  end
  random_traffic(300, 8, 6);
  wait_idle();
  power_read_back(8, 6);
  power_one_region = 1'b0;
  power_request(4'b0000);
  power_wait_done(4'b0000);
  random_traffic(150, 8, 6);
  wait_idle();
  flush_and_compare();
endtask

// The acknowledge arrives about 900 cycles after each request change. Meanwhile the
// sequence stays busy, OFF stays low and the region takes nothing.
task automatic test_power_late_ack();
  logic [31:0] status;
  int unsigned waited;
  int unsigned start_scrubs;
  power_warm_up();
  power_ack_extra_ns = 3000;
  scrub_start(4);
  start_scrubs = scrub_commands_seen;
  fork
    random_traffic(600, 8, 6);
    begin
      power_request(4'b0010);
      waited = 0;
      while (pd_req[0][1] !== 1'b1 && waited < PowerTimeout) begin
        @(posedge clk);
        waited++;
      end
      if (pd_req[0][1] !== 1'b1) begin
        fail("pd_req_o[1] never rose");
        summary();
      end
      clocks(200);
      if (pd_ack[0][1] !== 1'b0) begin
        fail("the acknowledge was not late");
      end
      reg_read(0, RegPowerStatus, status);
      if (status[4:0] !== 5'b10000) begin
        fail($sformatf("POWER_STATUS is %h while the acknowledge is pending", status));
      end
      expect_bits(0, RegPowerBusyStatus, 32'h4, 32'h4, "STATUS.POWER_BUSY");
      expect_bits(0, RegIrqStatus, 32'(IrqPowerDone), 32'h0, "IRQ_STATUS.POWER_DONE");
      if (irq[0] !== 1'b0) begin
        fail("irq_o is high before the acknowledge");
      end
      power_wait_done(4'b0010);

      power_request(4'b0000);
      waited = 0;
      while (pd_req[0][1] !== 1'b0 && waited < PowerTimeout) begin
        @(posedge clk);
        waited++;
      end
      clocks(200);
      if (pd_ack[0][1] !== 1'b1) begin
        fail("the acknowledge of the power-up was not late");
      end
      reg_read(0, RegPowerStatus, status);
      if (status[4] !== 1'b1) begin
        fail($sformatf("POWER_STATUS is %h while the power-up is pending", status));
      end
      power_wait_done(4'b0000);
    end
  join
  power_ack_extra_ns = 0;
  scrub_stop();
  if (scrub_commands_seen == start_scrubs) begin
    fail("no scrub pass ran while region 1 was off");
  end
  if (power_blocked_edges[1] < 1500) begin
    fail($sformatf("region 1 was held down only %0d cycles", power_blocked_edges[1]));
  end
  wait_idle();
  power_read_back(8, 6);
  flush_and_compare();
endtask

// The second request arrives while the first sequence still waits for region 3 to come up.
// Region 1 must still go down in the first sequence and come up in the second.
task automatic test_power_request_during_power_up();
  power_warm_up();
  power_request(4'b1000);
  power_wait_done(4'b1000);
  power_ack_extra_ns = 2000;
  fork
    random_traffic(300, 8, 6);
    begin
      power_request(4'b0010);
      while (pd_req[0][3] !== 1'b0 && cycle < last_progress + PowerTimeout) begin
        @(posedge clk);
      end
      clocks(50);
      if (pd_ack[0][3] !== 1'b1) begin
        fail("the power-up acknowledge of region 3 was not late");
      end
      power_request(4'b0000);
      power_wait_done(4'b0000);
    end
  join
  power_ack_extra_ns = 0;
  if (power_req_rises[0][1] != 1 || power_req_falls[0][1] != 1) begin
    fail($sformatf(
         "region 1 went down %0d and up %0d times, expected once each",
         power_req_rises[0][1],
         power_req_falls[0][1]
         ));
  end
  wait_idle();
  power_read_back(8, 6);
  flush_and_compare();
endtask

// Random requests at random times, some written while a sequence runs, under traffic with
// stalls on the memory side and the scrubber running.
task automatic test_power_random_sequences();
  power_warm_up();
  set_memory(30);
  set_stalls(10, 20, 10, 10, 20);
  scrub_start(8);
  for (int unsigned step = 0; step < 10; step++) begin
    region_mask_t previous;
    region_mask_t down;
    region_mask_t pending;
    bit changed;
    previous = pd_req[0];
    down = region_mask_t'($urandom_range(7) << 1);
    pending = region_mask_t'($urandom_range(7) << 1);
    changed = down != previous;
    fork
      random_traffic(150, 8, 6);
      begin
        clocks($urandom_range(100));
        power_request(down);
        if ($urandom_range(2) == 0) begin
          clocks($urandom_range(50));
          power_request(pending);
          changed |= pending != previous;
          down = pending;
        end
        power_wait_done(down, changed);
      end
    join
    wait_idle();
  end
  scrub_stop();
  set_stalls(0, 0, 0, 0);
  if (pd_req[0] != '0) begin
    power_request(4'b0000);
    power_wait_done(4'b0000);
  end
  power_read_back(8, 6);
  $display("%0d polls saw BUSY low with a request still pending", power_busy_gaps);
  flush_and_compare();
endtask

// Late acknowledges on every region, so that OFF is seen low with the request up and the
// acknowledge down, and again with the request down and the acknowledge still up.
task automatic test_power_status_follows_handshake();
  logic [31:0] status;
  power_warm_up();
  power_status_strict = 1'b1;
  power_ack_extra_ns  = 1500;
  for (int unsigned step = 0; step < 4; step++) begin
    region_mask_t down;
    down = step % 2 == 0 ? 4'b1110 : 4'b0000;
    fork
      random_traffic(200, 8, 6);
      begin
        power_request(down);
        while (pd_req[0] !== down && cycle < last_progress + PowerTimeout) begin
          @(posedge clk);
        end
        clocks(100);
        reg_read(0, RegPowerStatus, status);
        check_power_status(status);
        if (status[4:0] !== 5'b10000) begin
          fail($sformatf(
               "POWER_STATUS is %h with requests %b and acknowledges %b",
               status,
               pd_req[0],
               pd_ack[0]
               ));
        end
        power_wait_done(down);
      end
    join
    wait_idle();
  end
  power_ack_extra_ns  = 0;
  power_status_strict = 1'b0;
  flush_and_compare();
endtask

// Holds an AR and an AW across the release and checks that both go in at the end of
// initialization, and that APB answers from edge 3.
task automatic power_reset_with_access(input addr_t read_address, input addr_t write_address);
  logic [31:0] value;
  int unsigned release_cycle;
  int unsigned accept_edge;
  #(ClockPeriod / 3);
  $display("[%0d] reset with requests %b and acknowledges %b", cycle, pd_req[0], pd_ack[0]);
  rst_n = 1'b0;
  u_master.flush();
  reset_model();
  resets++;
  #1;
  if (pd_req[0] !== '0) begin
    fail($sformatf("pd_req_o is %b right after reset asserted", pd_req[0]));
  end
  clocks(3);
  read_line(read_address, 1);
  write_line(write_address, make_line(RawSize), 2);
  #(ClockPeriod / 3);
  rst_n = 1'b1;
  release_cycle = cycle;
  reg_read(0, RegPowerStatus, value);
  if (cycle - release_cycle > 4) begin
    fail($sformatf(
         "first APB read after reset ended %0d edges after the release", cycle - release_cycle));
  end
  if (value[4:0] !== 5'b00000) begin
    fail($sformatf("POWER_STATUS reads %h after reset", value));
  end
  expect_bits(0, RegPowerCtrl, 32'hFFFF_FFFF, 32'h0, "POWER_CTRL after reset");
  while (!(s_arvalid[0] === 1'b1 && s_arready[0] === 1'b1) && cycle < release_cycle + 200) begin
    @(posedge clk);
  end
  accept_edge = cycle - release_cycle + 1;
  if (accept_edge < 2 + TbSets || accept_edge > 2 + TbSets + 5) begin
    fail($sformatf(
         "AR held across reset accepted %0d edges after the release, expected %0d to %0d",
         accept_edge,
         2 + TbSets,
         2 + TbSets + 5
         ));
  end
  last_progress = cycle;
endtask

task automatic test_power_reset_mid_sequence();
  power_warm_up();
  power_ack_extra_ns = 2000;

  // reset while the eviction walk runs
  power_request(4'b1110);
  random_traffic(40, 8, 6);
  power_reset_with_access(line_at(2, 3), line_at(3, 4));
  random_traffic(150, 8, 6);
  wait_idle();

  // reset with the regions off, so the acknowledges fall late after it
  reg_write(0, RegIrqEnable, 32'(IrqPowerDone));
  power_request(4'b1110);
  random_traffic(150, 8, 6);
  while (pd_ack[0] !== 4'b1110 && cycle < last_progress + PowerTimeout) begin
    @(posedge clk);
  end
  if (pd_ack[0] !== 4'b1110) begin
    fail("the regions were never acknowledged down");
    summary();
  end
  power_reset_with_access(line_at(4, 5), line_at(5, 6));

  // raw lines right after reset, while the acknowledges are still high
  for (int unsigned index = 0; index < 16; index++) begin
    write_line(line_at(index % 8, 7, index % SuperLines), make_line(RawSize), 1 + index % 4);
  end
  wait_idle();
  if (pd_ack[0] !== 4'b1110) begin
    fail($sformatf("the acknowledges fell too early for the test (%b)", pd_ack[0]));
  end
  while (pd_ack[0] !== '0 && cycle < last_progress + PowerTimeout) begin
    @(posedge clk);
  end
  power_ack_extra_ns = 0;
  clocks(10);
  expect_bits(0, RegPowerStatus, 32'h1F, 32'h0, "POWER_STATUS after the acknowledges fell");
  reg_write(0, RegIrqEnable, 32'(IrqPowerDone));
  power_step(4'b0100, 150);
  power_step(4'b0000, 150);
  power_expect_blocked(4'b1110);
  flush_and_compare();
endtask

// SCRUB HELPERS
// Slot of the lowest region that a line holds.
function automatic int unsigned first_slot(input addr_t address);
  placement_t placement;
  placement = placements[0][key_of(address)];
  for (int unsigned region = 0; region < Regions; region++) begin
    if (placement.mask[region]) return int'(placement.slots[region]);
  end
  return 0;
endfunction

function automatic bit region_of_sub_block(input addr_t address, input int unsigned sub_block,
                                           output int unsigned region);
  placement_t  placement;
  int unsigned seen;
  if (!placements[0].exists(key_of(address))) begin
    return 0;
  end
  placement = placements[0][key_of(address)];
  seen = 0;
  for (int unsigned candidate = 0; candidate < Regions; candidate++) begin
    if (placement.mask[candidate]) begin
      if (seen == sub_block) begin
        region = candidate;
        return 1;
      end
      seen++;
    end
  end
  return 0;
endfunction

// Follows the scrub passes over the slot row of one sub-block.
task automatic scrub_watch(input addr_t address, input int unsigned sub_block);
  int unsigned region;
  if (!region_of_sub_block(address, sub_block, region)) begin
    fail($sformatf("line %h has no sub-block %0d to watch", address, sub_block));
    return;
  end
  scrub_row_set = placements[0][key_of(address)].set;
  scrub_row_region = region;
  scrub_row_slot = int'(placements[0][key_of(address)].slots[region]);
  scrub_row_passes = 0;
endtask

task automatic scrub_start(input int unsigned interval);
  reg_write(0, RegScrubInterval, interval);
  reg_write(0, RegCtrl, 1);
endtask

task automatic scrub_stop();
  reg_write(0, RegCtrl, 0);
  clocks(20);
endtask

// Waits for a full sweep after the given count of scrub commands.
task automatic scrub_wait_sweep();
  int unsigned start;
  int unsigned waited;
  start  = scrub_commands_seen;
  waited = 0;
  while (scrub_commands_seen < start + ScrubRows + 2 && waited < ScrubTimeout) begin
    @(posedge clk);
    waited++;
    last_progress = cycle;
  end
  if (waited >= ScrubTimeout) begin
    fail($sformatf("scrub made %0d passes in %0d cycles", scrub_commands_seen - start, waited));
  end
endtask

task automatic scrub_wait_counter(input logic [11:0] offset, input string what);
  logic [31:0] value;
  int unsigned polls;
  polls = 0;
  do begin
    reg_read(0, offset, value);
    polls++;
  end while (value == 0 && polls < ScrubTimeout / 4);
  if (value == 0) begin
    fail($sformatf("%s stayed zero while scrubbing", what));
  end
endtask

// An error found by the scrubber is logged with the set and slice bits of the line alone,
// so only those bits are compared for it.
task automatic expect_error_log(input addr_t address, input err_kind_e kind,
                                input bit from_scrub = 0);
  logic [63:0] mask;
  logic [31:0] info;
  logic [31:0] low;
  logic [31:0] high;
  reg_read(0, RegErrInfo, info);
  reg_read(0, RegErrAddrLo, low);
  reg_read(0, RegErrAddrHi, high);
  if (info[0] !== 1'b1 || info[5:4] !== kind) begin
    fail($sformatf("ERR_INFO reads %h, expected VALID with KIND %0d", info, kind));
  end
  mask = from_scrub ? 64'h3F00 : ~64'(LineBytes - 1);
  if (({high, low} & mask) !== (64'(address) & mask)) begin
    fail($sformatf("error log holds address %h, expected %h", {high, low}, address));
  end
endtask

// Only VALID is checked unless whole is set, so that the other tests do not depend on the
// address and kind being cleared too.
task automatic clear_error_log(input bit whole = 0);
  reg_write(0, RegErrInfo, 1);
  if (whole) begin
    expect_bits(0, RegErrInfo, 32'hFFFF_FFFF, 32'h0, "ERR_INFO after clearing");
    expect_bits(0, RegErrAddrLo, 32'hFFFF_FFFF, 32'h0, "ERR_ADDR_LO after clearing");
    expect_bits(0, RegErrAddrHi, 32'hFFFF_FFFF, 32'h0, "ERR_ADDR_HI after clearing");
  end else begin
    expect_bits(0, RegErrInfo, 32'h1, 32'h0, "ERR_INFO.VALID after clearing");
  end
endtask

// A line of the set whose memory contents compress to at least the given sub-blocks.
function automatic addr_t stored_line(input int unsigned set, input int unsigned first_tag,
                                      input int unsigned min_size = 1);
  for (int unsigned tag = first_tag; tag < first_tag + 64; tag++) begin
    if (ref_size(initial_line(key_of(line_at(set, tag)))) >= min_size) begin
      return line_at(set, tag);
    end
  end
  return line_at(set, first_tag);
endfunction

// SCRUB TESTS
task automatic test_scrub_single_error_idle_line();
  addr_t address;
  logic [31:0] value;
  address = line_at(3, 2);
  write_line(address, make_line(3));
  install_lines(5, 1, 6, 2);
  flip_stored_bit(address, 1, 40);
  scrub_start(2);
  scrub_wait_counter(RegCntEccCorr, "CNT_ECC_CORR");
  scrub_wait_sweep();
  scrub_stop();
  reg_read(0, RegCntEccCorr, value);
  if (value != 1) begin
    fail($sformatf("CNT_ECC_CORR is %0d after a sweep past one corrected bit, expected 1", value));
  end
  read_line(address, 4);
  wait_idle();
  expect_reg(0, RegCntEccCorr, 1, "CNT_ECC_CORR after the read of the scrubbed line");
  expect_reg(0, RegCntEccUncorr, 0, "CNT_ECC_UNCORR");
  expect_bits(0, RegErrInfo, 32'h1, 32'h0, "ERR_INFO.VALID after a corrected error");
  expect_bits(0, RegIrqStatus, 32'h1F, 32'h0, "IRQ_STATUS");
  flush_and_compare();
endtask

task automatic test_scrub_double_error_clean();
  addr_t address;
  logic [31:0] misses;
  address = stored_line(6, 1);
  read_line(address, 1);
  wait_idle();
  flip_stored_bit(address, 0, 5);
  flip_stored_bit(address, 0, 9, flip_actor);
  scrub_watch(address, 0);
  reg_write(0, RegIrqEnable, 32'(IrqEccUncorr));
  scrub_start(2);
  scrub_wait_counter(RegCntEccUncorr, "CNT_ECC_UNCORR");
  scrub_wait_sweep();
  scrub_stop();
  $display("%0d scrub passes over the bad row", scrub_row_passes);
  expect_reg(0, RegCntEccUncorr, 1, "CNT_ECC_UNCORR after the clean line was dropped");
  expect_bits(0, RegIrqStatus, 32'h1F, 32'(IrqEccUncorr), "IRQ_STATUS");
  if (irq[0] !== 1'b1) begin
    fail("irq_o is low with ECC_UNCORR set and enabled");
  end
  expect_error_log(address, ErrEccUncorrectable, 1);
  reg_read(0, RegCntReadMiss, misses);
  read_line(address, 2);
  wait_idle();
  expect_reg(0, RegCntReadMiss, misses + 1, "CNT_READ_MISS after the scrub dropped the line");
  reg_write(0, RegIrqStatus, 32'(IrqEccUncorr));
  clocks(2);
  if (irq[0] !== 1'b0) begin
    fail("irq_o stays high after ECC_UNCORR was cleared");
  end
  clear_error_log();
  flush_and_compare();
endtask

// The dirty line keeps its bad sub-block, so every scrub pass over its row finds it again.
task automatic test_scrub_double_error_dirty();
  addr_t address;
  logic [31:0] value;
  int unsigned expected;
  address = line_at(7, 3);
  write_line(address, make_line(2));
  wait_idle();
  flip_stored_bit(address, 0, 3);
  flip_stored_bit(address, 0, 4, flip_actor);
  scrub_watch(address, 0);
  scrub_start(2);
  scrub_wait_counter(RegCntEccUncorr, "CNT_ECC_UNCORR");
  scrub_stop();
  expected = scrub_row_passes;
  expect_bits(0, RegIrqStatus, 32'h1F, 32'(IrqEccUncorr), "IRQ_STATUS after the scrub");
  reg_read(0, RegCntEccUncorr, value);
  if (value != expected || expected == 0) begin
    fail($sformatf("CNT_ECC_UNCORR is %0d after %0d scrub passes over the bad row", value, expected
         ));
  end
  expect_error_log(address, ErrEccUncorrectable, 1);
  set_mode(key_of(address), ModeSlvErr);
  read_line(address, 1);
  wait_idle();
  read_line(address, 2);
  wait_idle();
  expected += 2;
  expect_reg(0, RegCntEccUncorr, expected, "CNT_ECC_UNCORR after two reads of the dirty line");
  write_line(address, make_line(1), 3);
  wait_idle();
  set_mode(key_of(address), ModeOkay);
  read_line(address, 4);
  wait_idle();
  expect_reg(0, RegCntEccUncorr, expected, "CNT_ECC_UNCORR after the line was replaced");
  clear_error_log();
  flush_and_compare();
endtask

// More clean lines fail at once than one invalidation pass can drop: a burst of reads from
// every ID, and a scrub row in which two lines of one sub-block each hold a double error.
// Every line must be dropped, and its next read must miss and return the model's data.
task automatic test_ecc_invalidation_burst();
  addr_t bad_lines[$];
  addr_t read_lines[$];
  addr_t row_lines[$];
  logic [31:0] misses;
  logic [31:0] uncorrectable;
  logic [31:0] value;

  // clean lines of one sub-block in set 5, and clean lines read from memory in sets 8 to 15
  install_lines(5, 40, 20, 1);
  maint_start(0, MaintClean, ScopeAll);
  wait_maint_done(0);
  for (int unsigned set = 8; set < 16; set++) begin
    for (int unsigned tag = 60; tag < 124; tag++) begin
      addr_t address;
      address = line_at(set, tag);
      if (ref_size(initial_line(key_of(address))) >= 1 && read_lines.size() < 2 * (set - 7)) begin
        read_line(address, 1 + read_lines.size() % 15);
        read_lines.push_back(address);
      end
    end
  end
  wait_idle();

  // two lines of set 5 that share a slot row in different regions go to the scrubber
  for (int unsigned first = 0; first < 20 && row_lines.size() == 0; first++) begin
    for (int unsigned second = 0; second < 20 && row_lines.size() == 0; second++) begin
      addr_t first_line;
      addr_t second_line;
      region_mask_t shared;
      first_line = line_at(5, 40 + first / 4, first % 4);
      second_line = line_at(5, 40 + second / 4, second % 4);
      shared = placements[0][key_of(first_line)].mask & placements[0][key_of(second_line)].mask;
      if (shared == '0 && first_slot(first_line) == first_slot(second_line)) begin
        row_lines.push_back(first_line);
        row_lines.push_back(second_line);
      end
    end
  end
  if (row_lines.size() != 2) begin
    fail("no slot row of set 5 holds two lines");
    return;
  end
  for (int unsigned index = 0; index < 20; index++) begin
    addr_t address;
    address = line_at(5, 40 + index / 4, index % 4);
    if (address != row_lines[0] && address != row_lines[1]) begin
      read_lines.push_back(address);
    end
  end
  bad_lines = {read_lines, row_lines};
  foreach (bad_lines[index]) begin
    flip_stored_bit(bad_lines[index], 0, 6);
    flip_stored_bit(bad_lines[index], 0, 11, flip_actor);
    set_mode(key_of(bad_lines[index]), ModeEither);
  end
  $display("%0d bad clean lines, %0d of them read, 2 in scrub row %0d of set 5", bad_lines.size(),
           read_lines.size(), first_slot(row_lines[0]));

  // Two reads of each line from different IDs, with full writes of other lines between
  // them, start a few rows before the scrubber reaches the bad row. The installs of the
  // writes go ahead of the invalidation passes at T0, so requests pile up.
  reg_read(0, RegCntReadMiss, misses);
  ecc_queue_peak = 0;
  scrub_start(1);
  while (scrub_commands_seen < 5 * RegionSlots - 4) begin
    @(posedge clk);
  end
  foreach (read_lines[index]) begin
    read_line(read_lines[index], (2 * index) % 16);
    write_line(line_at(index % 4, 200 + index / 4), make_line(1 + index % 4), (2 * index + 1) % 16);
    read_line(read_lines[index], (2 * index + 1) % 16);
  end
  wait_idle();
  scrub_wait_sweep();
  scrub_stop();
  wait_idle();
  $display("ECC request queue held up to %0d requests", ecc_queue_peak);
  if (ecc_queue_peak <= 2) begin
    fail($sformatf("the ECC request queue never held more than %0d requests", ecc_queue_peak));
  end

  // A line that was not dropped would answer SLVERR here. Every line is fetched again at
  // least once after its error, and more than once when a late request drops the new copy.
  reg_read(0, RegCntEccUncorr, uncorrectable);
  foreach (bad_lines[index]) begin
    set_mode(key_of(bad_lines[index]), ModeOkay);
    read_line(bad_lines[index], index % 16);
  end
  wait_idle();
  expect_reg(0, RegCntEccUncorr, uncorrectable, "CNT_ECC_UNCORR after rereading every bad line");
  reg_read(0, RegCntReadMiss, value);
  if (value < misses + bad_lines.size()) begin
    fail($sformatf("%0d read misses after %0d lines were dropped", value - misses, bad_lines.size()
         ));
  end
  clear_error_log();
  flush_and_compare();
endtask

// A clean writes a dirty line back with its data as decoded and leaves it clean with the bad
// sub-block. The two flipped bits are check bits, so the decoded data is the written line and
// memory stays comparable. The scrubber then finds a clean owner and has the line dropped.
task automatic test_scrub_double_error_cleaned();
  addr_t address;
  logic [31:0] misses;
  address = line_at(9, 7);
  write_line(address, make_line(3));
  wait_idle();
  flip_stored_bit(address, 0, 130);
  flip_stored_bit(address, 0, 133, flip_actor);
  set_mode(key_of(address), ModeSlvErr);
  read_line(address, 1);
  wait_idle();
  clean_line(address);
  wait_idle();
  expect_reg(0, RegCntEccUncorr, 2, "CNT_ECC_UNCORR after the read and the clean");
  scrub_watch(address, 0);
  scrub_start(2);
  scrub_wait_sweep();
  scrub_wait_sweep();
  scrub_stop();
  if (scrub_row_passes < 2) begin
    fail($sformatf("%0d scrub passes over the bad row, expected two or more", scrub_row_passes));
  end
  expect_reg(0, RegCntEccUncorr, 3, "CNT_ECC_UNCORR after two sweeps");
  set_mode(key_of(address), ModeOkay);
  reg_read(0, RegCntReadMiss, misses);
  read_line(address, 2);
  wait_idle();
  expect_reg(0, RegCntReadMiss, misses + 1, "CNT_READ_MISS after the scrub dropped the line");
  clear_error_log();
  flush_and_compare();
endtask

// On an idle slice one scrub pass is in flight at a time, so the passes are granted every
// ScrubSpacing cycles even with an interval of one.
task automatic test_scrub_shortest_spacing();
  int unsigned start_passes;
  int unsigned passes;
  install_lines(2, 30, 8, 2);
  scrub_start(1);
  clocks(100);
  start_passes = scrub_passes;
  clocks(ScrubSpacing * 100);
  passes = scrub_passes - start_passes;
  scrub_stop();
  $display("%0d scrub passes in %0d cycles", passes, ScrubSpacing * 100);
  if (passes < 99 || passes > 101) begin
    fail($sformatf("%0d scrub passes in %0d cycles, expected one every %0d cycles", passes,
                   ScrubSpacing * 100, ScrubSpacing));
  end
  flush_and_compare();
endtask

// Back-to-back hits keep ingress busy, so a scrub pass gets in only through the
// starvation bound.
task automatic test_scrub_starvation_under_traffic();
  int unsigned start_passes;
  int unsigned start_cycle;
  for (int unsigned line = 0; line < 64; line++) begin
    write_line(line_at(line % 16, 200 + line / 16), make_line(1 + line % 4), 1 + line % 8);
  end
  wait_idle();
  scrub_start(1);
  clocks(100);
  scrub_wait_max = 0;
  scrub_long_waits = 0;
  start_passes = scrub_passes;
  start_cycle = cycle;
  for (int unsigned index = 0; index < 1200; index++) begin
    int unsigned line;
    line = $urandom_range(63);
    if (index % 4 == 3) begin
      poke_bytes(line_at(line % 16, 200 + line / 16), 1 + index % 8);
    end else begin
      read_line(line_at(line % 16, 200 + line / 16), index % 16);
    end
  end
  wait_idle();
  scrub_stop();
  $display("scrub under traffic: %0d passes in %0d cycles, longest wait %0d, %0d long waits",
           scrub_passes - start_passes, cycle - start_cycle, scrub_wait_max, scrub_long_waits);
  if (scrub_long_waits == 0) begin
    fail("no scrub pass waited behind traffic");
  end
  if (scrub_wait_max > TbCfg.ScrubStarveLimit + ScrubStarveSlack) begin
    fail($sformatf(
         "a scrub pass waited %0d cycles, bound %0d",
         scrub_wait_max,
         TbCfg.ScrubStarveLimit + ScrubStarveSlack
         ));
  end
  if ((scrub_passes - start_passes) * (TbCfg.ScrubStarveLimit + ScrubStarveSlack + 1) <
      cycle - start_cycle - 200) begin
    fail($sformatf("scrub made only %0d passes", scrub_passes - start_passes));
  end
  flush_and_compare();
endtask

// Full writes of partition 1 at a quota of zero are never placed and leave through the
// write-back buffer at once. With AW stalled they fill the master's write queue and the
// buffer's output register, so that a later write-back keeps its data in its entry and can
// be forwarded.
localparam int unsigned WritePathLines = 4;

task automatic occupy_write_path(input int unsigned avoid_set);
  set_quota(0, 1, 0);
  for (int unsigned index = 0; index < WritePathLines; index++) begin
    write_line(line_at((avoid_set + 1 + index) % TbSets, 90, index % SuperLines), make_line(1),
               10 + index, 1);
  end
  wait_idle();
  set_quota(0, 1, 64 * TbSets);
endtask

// COUNTER TEST
typedef struct {
  int unsigned read_hit;
  int unsigned read_miss;
  int unsigned write_hit;
  int unsigned write_miss;
  int unsigned fill;
  int unsigned eviction;
  int unsigned write_back;
  int unsigned forward;
  int unsigned merge;
  int unsigned ecc_corr;
  int unsigned ecc_uncorr;
  int unsigned down_read_error;
  int unsigned down_write_error;
  int unsigned illegal;
} counts_t;

task automatic expect_counters(input counts_t expected, input string when);
  logic [11:0] offsets[14];
  int unsigned values[14];
  string names[14];
  offsets = '{
      RegCntReadHit,
      RegCntReadMiss,
      RegCntWriteHit,
      RegCntWriteMiss,
      RegCntFill,
      RegCntEviction,
      RegCntWriteBack,
      RegCntForward,
      RegCntMshrMerge,
      RegCntEccCorr,
      RegCntEccUncorr,
      RegCntDownReadError,
      RegCntDownWriteError,
      RegCntIllegal
  };
  values = '{
      expected.read_hit,
      expected.read_miss,
      expected.write_hit,
      expected.write_miss,
      expected.fill,
      expected.eviction,
      expected.write_back,
      expected.forward,
      expected.merge,
      expected.ecc_corr,
      expected.ecc_uncorr,
      expected.down_read_error,
      expected.down_write_error,
      expected.illegal
  };
  names = '{
      "CNT_READ_HIT",
      "CNT_READ_MISS",
      "CNT_WRITE_HIT",
      "CNT_WRITE_MISS",
      "CNT_FILL",
      "CNT_EVICTION",
      "CNT_WRITE_BACK",
      "CNT_FORWARD",
      "CNT_MSHR_MERGE",
      "CNT_ECC_CORR",
      "CNT_ECC_UNCORR",
      "CNT_DOWN_READ_ERROR",
      "CNT_DOWN_WRITE_ERROR",
      "CNT_ILLEGAL"
  };
  for (int unsigned index = 0; index < 14; index++) begin
    expect_reg(0, offsets[index], values[index], {names[index], " ", when});
  end
endtask

task automatic test_counter_events();
  counts_t expected;
  addr_t address;
  addr_t other;
  logic [31:0] irq_expected;
  expected = '{default: 0};
  reg_write(0, RegWbAge, 32);
  reg_write(0, RegIrqEnable, 32'h1F);
  expect_counters(expected, "after reset");

  // read misses, then hits
  for (int unsigned tag = 1; tag <= 4; tag++) begin
    read_line(line_at(1, tag), tag);
    wait_idle();
  end
  for (int unsigned tag = 1; tag <= 4; tag++) begin
    read_line(line_at(1, tag), tag);
    wait_idle();
  end
  expected.read_miss += 4;
  expected.fill += 4;
  expected.read_hit += 4;
  expect_counters(expected, "after read misses and hits");

  // full and partial writes to present and absent lines
  write_line(line_at(2, 1), make_line(2), 1);
  wait_idle();
  write_line(line_at(1, 1), make_line(3), 1);
  wait_idle();
  poke_bytes(line_at(1, 2), 2);
  wait_idle();
  poke_bytes(line_at(2, 2), 3);
  wait_idle();
  expected.write_miss += 2;
  expected.write_hit += 2;
  expected.fill += 1;
  expect_counters(expected, "after write hits and misses");

  // a read and a partial write join a slow fill
  set_memory(150);
  address = line_at(3, 1);
  read_line(address, 1);
  clocks(20);
  read_line(address, 2);
  poke_bytes(address, 3);
  wait_idle();
  set_memory(20);
  expected.read_miss += 1;
  expected.fill += 1;
  expected.merge += 2;
  expect_counters(expected, "after merges");

  // Super-tags 0 to 15 are filled in order, so the cold group is 0 to 3 and the line of
  // one sub-block in super-tag 0 frees the most. Its reinstall from the write-back buffer
  // then finds super-tags 8 to 11 cold and evicts the zero line of super-tag 8.
  write_line(line_at(4, 1), make_line(1), 1);
  wait_idle();
  for (int unsigned tag = 2; tag <= 16; tag++) begin
    write_line(line_at(4, tag), '0, 1);
    wait_idle();
  end
  expected.write_miss += 16;
  mem_aw_stall_pct[0] = 100;
  occupy_write_path(4);
  write_line(line_at(4, 17), '0, 1);
  wait_idle();
  read_line(line_at(4, 1), 2);
  wait_idle();
  mem_aw_stall_pct[0] = 0;
  clocks(300);
  expected.write_miss += 1 + WritePathLines;
  expected.eviction += 2;
  expected.write_back += 2 + WritePathLines;
  expected.read_miss += 1;
  expected.forward += 1;
  expect_counters(expected, "after hits, misses, merges and evictions");
  expect_bits(0, RegIrqStatus, 32'h1F, 32'h0, "IRQ_STATUS before any error");

  // single and double ECC errors on a clean line
  address = stored_line(5, 1);
  read_line(address, 1);
  wait_idle();
  flip_stored_bit(address, 0, 20);
  read_line(address, 2);
  wait_idle();
  flip_stored_bit(address, 0, 21, flip_actor);
  set_mode(key_of(address), ModeSlvErr);
  read_line(address, 3);
  wait_idle();
  set_mode(key_of(address), ModeOkay);
  read_line(address, 4);
  wait_idle();
  expected.read_miss += 2;
  expected.fill += 2;
  expected.read_hit += 2;
  expected.ecc_corr += 1;
  expected.ecc_uncorr += 1;
  irq_expected = 32'(IrqEccUncorr);
  expect_bits(0, RegIrqStatus, 32'h1F, irq_expected, "IRQ_STATUS after an ECC error");
  expect_error_log(address, ErrEccUncorrectable);

  // fill error, logged only after the log is cleared
  other = line_at(6, 1);
  mem_read_errors[key_of(other)] = 1;
  set_mode(key_of(other), ModeSlvErr);
  read_line(other, 1);
  wait_idle();
  set_mode(key_of(other), ModeOkay);
  expected.read_miss += 1;
  expected.fill += 1;
  expected.down_read_error += 1;
  irq_expected |= 32'(IrqFillError);
  expect_bits(0, RegIrqStatus, 32'h1F, irq_expected, "IRQ_STATUS after a fill error");
  expect_error_log(address, ErrEccUncorrectable);
  clear_error_log();
  mem_read_errors[key_of(other)] = 1;
  set_mode(key_of(other), ModeSlvErr);
  read_line(other, 2);
  wait_idle();
  set_mode(key_of(other), ModeOkay);
  expected.read_miss += 1;
  expected.fill += 1;
  expected.down_read_error += 1;
  expect_error_log(other, ErrFill);
  clear_error_log();

  // write-back error from a clean by address
  address = line_at(7, 1);
  write_line(address, make_line(RawSize), 1);
  wait_idle();
  mem_write_errors[key_of(address)] = 1;
  clean_line(address);
  wait_idle();
  expected.write_miss += 1;
  expected.write_back += 1;
  expected.down_write_error += 1;
  irq_expected |= 32'(IrqWbError | IrqMaintDone);
  expect_bits(0, RegIrqStatus, 32'h1F, irq_expected, "IRQ_STATUS after a write-back error");
  expect_error_log(address, ErrWriteBack);
  clear_error_log();

  // illegal requests
  u_master.read(1, line_at(8, 1), 0, BurstIncr, 3'd4);
  u_master.read(1, line_at(8, 1) | 40'h20, 1, BurstIncr);
  u_master.write(2, line_at(8, 2), random_data(), '1, 3, BurstIncr);
  wait_idle();
  expected.illegal += 3;
  expect_counters(expected, "after errors");

  // interrupt bits clear one at a time
  if (irq[0] !== 1'b1) begin
    fail("irq_o is low with interrupt causes pending");
  end
  for (int unsigned bit_index = 0; bit_index < 5; bit_index++) begin
    if (irq_expected[bit_index]) begin
      reg_write(0, RegIrqStatus, 32'(1) << bit_index);
      irq_expected[bit_index] = 1'b0;
      expect_bits(0, RegIrqStatus, 32'h1F, irq_expected, "IRQ_STATUS while clearing");
      if (irq[0] !== (irq_expected != 0)) begin
        fail($sformatf("irq_o is %b with IRQ_STATUS %h", irq[0], irq_expected));
      end
    end
  end

  // a disabled cause is still recorded
  reg_write(0, RegIrqEnable, 32'(IrqPowerDone));
  other = line_at(9, 1);
  mem_read_errors[key_of(other)] = 1;
  set_mode(key_of(other), ModeSlvErr);
  read_line(other, 1);
  wait_idle();
  set_mode(key_of(other), ModeOkay);
  expect_bits(0, RegIrqStatus, 32'h1F, 32'(IrqFillError), "IRQ_STATUS with FILL_ERROR disabled");
  clocks(2);
  if (irq[0] !== 1'b0) begin
    fail("irq_o rose for a disabled cause");
  end
  reg_write(0, RegIrqEnable, 32'h1F);
  clocks(2);
  if (irq[0] !== 1'b1) begin
    fail("irq_o stayed low after the pending cause was enabled");
  end
  reg_write(0, RegIrqStatus, 32'h1F);
  clear_error_log();

  // clear, then count from zero
  reg_write(0, RegCntClear, 1);
  expected = '{default: 0};
  expect_counters(expected, "after CNT_CLEAR");
  expect_reg(0, RegCntClear, 0, "CNT_CLEAR");
  read_line(line_at(1, 3), 1);
  wait_idle();
  expected.read_hit = 1;
  expect_counters(expected, "after one hit following CNT_CLEAR");
  flush_and_compare();
endtask

// Flips a bit in the RAM of the sub-block's own region, which the shared helper cannot tell
// apart when two sub-blocks of the line sit at the same slot.
task automatic flip_sub_block(input addr_t address, input int unsigned sub_block,
                              input int unsigned bit_index);
  int unsigned region;
  if (!region_of_sub_block(address, sub_block, region)) begin
    fail($sformatf("line %h has no sub-block %0d", address, sub_block));
    return;
  end
  flip_stored_bit(address, sub_block, bit_index, power_region_probe[region]);
endtask

// ECC errors count once per line read whatever the number of bad sub-blocks, and a zero
// line owns no sub-block but still counts as a hit.
task automatic test_counter_ecc_per_line();
  counts_t expected;
  addr_t   address;
  addr_t   zero_address;
  power_warm_up();
  reg_write(0, RegCntClear, 1);
  expected = '{default: 0};
  address = stored_line(9, 1, 2);
  zero_address = line_at(10, 1);
  read_line(address, 1);
  write_line(zero_address, '0, 2);
  wait_idle();
  read_line(zero_address, 3);
  wait_idle();
  expected.read_miss = 1;
  expected.fill = 1;
  expected.write_miss = 1;
  expected.read_hit = 1;
  expect_counters(expected, "after a zero line hit");

  // two corrected sub-blocks in one read, twice, because reads leave the stored copy alone
  flip_sub_block(address, 0, 30);
  flip_sub_block(address, 1, 31);
  read_line(address, 1);
  wait_idle();
  read_line(address, 2);
  wait_idle();
  expected.read_hit += 2;
  expected.ecc_corr += 2;
  expect_counters(expected, "after reads with two corrected sub-blocks");

  // one uncorrectable and one corrected sub-block count as uncorrectable alone
  flip_sub_block(address, 0, 32);
  set_mode(key_of(address), ModeSlvErr);
  read_line(address, 3);
  wait_idle();
  expected.read_hit += 1;
  expected.ecc_uncorr += 1;
  expect_counters(expected, "after a read with a corrected and an uncorrectable sub-block");
  set_mode(key_of(address), ModeOkay);
  read_line(address, 4);
  wait_idle();
  expected.read_miss += 1;
  expected.fill += 1;
  expect_counters(expected, "after the line was fetched again");
  flush_and_compare();
endtask

// Writes clearing FILL_ERROR are swept across the cycle in which a failed fill sets it. The
// status flop is written at edge E and irq_o is first seen high two edges later, so a write
// taken at edge W meets the event when the rise is seen at W + 2, and the event must win.
task automatic test_counter_irq_clear_meets_event();
  int unsigned met;
  reg_write(0, RegIrqEnable, 32'(IrqFillError));
  met = 0;
  for (int unsigned offset = 0; offset < 64; offset++) begin
    addr_t address;
    logic [31:0] status;
    int unsigned rises;
    address = line_at(offset % 16, 20 + offset / 16);
    mem_read_errors[key_of(address)] = 1;
    set_mode(key_of(address), ModeSlvErr);
    rises = irq_rises[0];
    fork
      read_line(address, 1);
      begin
        clocks(offset);
        reg_write(0, RegIrqStatus, 32'(IrqFillError));
      end
    join
    wait_idle();
    set_mode(key_of(address), ModeOkay);
    reg_read(0, RegIrqStatus, status);
    if (irq_rises[0] == rises) begin
      fail($sformatf(
           "FILL_ERROR never reached irq_o with a clearing write at edge %0d", irq_clear_cycle));
    end else if (irq_rise_cycle[0] == irq_clear_cycle + 2) begin
      met++;
      if (status[2] !== 1'b1) begin
        fail("a clearing write in the cycle of the FILL_ERROR event won over it");
      end
    end else if (status[2] !== (irq_rise_cycle[0] > irq_clear_cycle + 2)) begin
      fail($sformatf(
           "FILL_ERROR is %b with the event seen at edge %0d and the clear at edge %0d",
           status[2],
           irq_rise_cycle[0],
           irq_clear_cycle
           ));
    end
    reg_write(0, RegIrqStatus, 32'(IrqFillError));
    clocks(2);
  end
  if (met == 0) begin
    fail("no clearing write met the FILL_ERROR event");
  end
  $display("%0d clearing writes met the event", met);
  flush_and_compare();
endtask

// The log keeps the first error until VALID is cleared, and the clear takes the address and
// the kind with it.
task automatic test_counter_error_log();
  addr_t first;
  addr_t second;
  first  = line_at(6, 1);
  second = line_at(6, 2);
  expect_bits(0, RegErrInfo, 32'hFFFF_FFFF, 32'h0, "ERR_INFO after reset");
  write_line(second, make_line(RawSize), 1);
  wait_idle();
  mem_read_errors[key_of(first)] = 1;
  set_mode(key_of(first), ModeSlvErr);
  read_line(first, 1);
  wait_idle();
  set_mode(key_of(first), ModeOkay);
  expect_error_log(first, ErrFill);
  mem_write_errors[key_of(second)] = 1;
  clean_line(second);
  wait_idle();
  expect_reg(0, RegCntDownWriteError, 1, "CNT_DOWN_WRITE_ERROR");
  expect_error_log(first, ErrFill);
  clear_error_log(1);
  mem_write_errors[key_of(first)] = 1;
  write_line(first, make_line(2), 2);
  wait_idle();
  clean_line(first);
  wait_idle();
  expect_error_log(first, ErrWriteBack);
  clear_error_log(1);
  flush_and_compare();
endtask

// Requests on slice 0 that keep away from one set, so that they can never evict its lines.
task automatic traffic_beside_set(input int unsigned count, input int unsigned avoid_set);
  for (int unsigned index = 0; index < count; index++) begin
    addr_t address;
    int unsigned set;
    do begin
      set = $urandom_range(TbSets - 1);
    end while (set == avoid_set);
    address = line_at(set, 50 + $urandom_range(20), $urandom_range(SuperLines - 1));
    case ($urandom_range(
        3
    ))
      0: read_line(address, 8 + $urandom_range(7));
      1: write_line(address, make_line($urandom_range(RawSize)), 8 + $urandom_range(7));
      2: poke_bytes(address, 8 + $urandom_range(7));
      default: u_master.read(8 + $urandom_range(7), address | 40'h20, 0, BurstIncr);
    endcase
    if ($urandom_range(3) == 0) begin
      clocks($urandom_range(4));
    end
  end
endtask

task automatic expect_line_writes(input addr_t address, input int unsigned expected,
                                  input string what);
  int unsigned seen;
  seen = mem_line_writes.exists(key_of(address)) ? mem_line_writes[key_of(address)] : 0;
  if (seen != expected) begin
    fail($sformatf(
         "%s: %0d downstream writes of %h, expected %0d", what, seen, key_of(address), expected));
  end
endtask

// A clean whose write-back is answered SLVERR leaves the line cached and clean with its
// data. The error is counted, logged with the line address and raises WB_ERROR, and the
// first error stays in the log. The line is written back again only once it is dirty.
task automatic test_writeback_error_line_stays_cached();
  addr_t line;
  addr_t other;
  line_t old_memory;
  int unsigned errors_base;
  logic [31:0] status;
  line = line_at(9, 3, 1);
  other = line_at(4, 3, 2);
  old_memory = memory_line(key_of(line));
  clear_error_log(1);
  reg_write(0, RegIrqStatus, 32'h1F);
  reg_write(0, RegIrqEnable, 32'(IrqWbError));
  read_counter(0, RegCntDownWriteError, errors_base);

  // dirty line, cleaned with a failing write-back while traffic runs beside its set
  write_line(line, make_line(2), 1);
  write_line(other, make_line(3), 2);
  wait_idle();
  mem_write_errors[key_of(line)] = 1;
  mem_error_kept[key_of(line)]   = 1'b1;
  fork
    traffic_beside_set(150, 9);
    begin
      clocks(40);
      clean_line(line);
    end
  join
  wait_idle();
  expect_line_writes(line, 1, "failed clean");
  if (memory_line(key_of(line)) != old_memory) begin
    fail("memory changed by a write answered SLVERR");
  end
  expect_reg(0, RegCntDownWriteError, errors_base + 1, "CNT_DOWN_WRITE_ERROR");
  expect_error_log(line, ErrWriteBack);
  reg_read(0, RegIrqStatus, status);
  if (status[2:0] !== IrqWbError[2:0]) begin
    fail($sformatf(
         "IRQ_STATUS reads %h after the failed write-back, expected WB_ERROR alone", status & 32'h7
         ));
  end
  if (irq[0] !== 1'b1) begin
    fail("irq_o low with WB_ERROR set and enabled");
  end

  // the cached data answers the read, and the clean line is not written back again
  read_line(line, 3);
  wait_idle();
  clean_line(line);
  wait_idle();
  expect_line_writes(line, 1, "clean of the line kept clean");
  if (memory_line(key_of(line)) != old_memory) begin
    fail("a clean line was written back after its failed write-back");
  end

  // a second failure while the log is valid is counted but not logged
  mem_write_errors[key_of(other)] = 1;
  mem_error_kept[key_of(other)]   = 1'b1;
  clean_line(other);
  wait_idle();
  expect_reg(0, RegCntDownWriteError, errors_base + 2, "CNT_DOWN_WRITE_ERROR");
  expect_error_log(line, ErrWriteBack);

  // once written again, each line reaches memory whole
  poke_bytes(line, 4);
  write_line(other, make_line(1), 5);
  wait_idle();
  clean_line(line);
  clean_line(other);
  wait_idle();
  expect_line_writes(line, 2, "clean after a new write");
  if (memory_line(key_of(line)) != current_line(key_of(line))) begin
    fail($sformatf("line %h not in memory after its clean", key_of(line)));
  end
  reg_write(0, RegIrqStatus, 32'(IrqWbError));
  clocks(2);
  if (irq[0] !== 1'b0) begin
    fail("irq_o high after WB_ERROR was cleared");
  end
  reg_write(0, RegIrqEnable, 32'h0);
  clear_error_log(1);
  mem_error_kept.delete();
  flush_and_compare();
endtask

// A dirty line is evicted while downstream writes are held behind others, read back by
// forwarding from its queued entry, and then its write-back fails. The line installed from
// the entry keeps its data, and as a clean line it is not written back again.
task automatic test_writeback_error_forwarded_line();
  addr_t line;
  line_t old_memory;
  int unsigned forwards;
  int unsigned errors_base;
  line = line_at(11, 1, 2);
  old_memory = memory_line(key_of(line));
  read_counter(0, RegCntDownWriteError, errors_base);
  write_line(line, make_line(2), 1);
  wait_idle();

  // zero lines of fifteen other super-blocks fill the super-tags, and the sixteenth takes
  // the one super-block that frees sub-blocks
  mem_aw_stall_pct[0] = 100;
  occupy_write_path(11);
  for (int unsigned tag = 2; tag <= SuperTags + 1; tag++) begin
    write_line(line_at(11, tag, 0), make_line(0), 2 + tag % 6);
  end
  wait_idle();
  expect_line_writes(line, 0, "eviction with downstream writes held");
  read_line(line, 3);
  wait_idle();
  read_counter(0, RegCntForward, forwards);
  if (forwards != 1) begin
    fail($sformatf("CNT_FORWARD reads %0d after a read of a queued line, expected 1", forwards));
  end

  // the held write-back now fails
  mem_write_errors[key_of(line)] = 1;
  mem_error_kept[key_of(line)] = 1'b1;
  mem_aw_stall_pct[0] = 0;
  traffic_beside_set(100, 11);
  wait_idle();
  expect_line_writes(line, 1, "failed write-back");
  expect_reg(0, RegCntDownWriteError, errors_base + 1, "CNT_DOWN_WRITE_ERROR");
  if (memory_line(key_of(line)) != old_memory) begin
    fail("memory changed by a write answered SLVERR");
  end
  read_line(line, 4);
  wait_idle();
  clean_line(line);
  wait_idle();
  expect_line_writes(line, 1, "clean of the forwarded line");

  // a new write makes it dirty, and the clean then reaches memory
  poke_bytes(line, 5);
  wait_idle();
  clean_line(line);
  wait_idle();
  expect_line_writes(line, 2, "clean after a new write");
  if (memory_line(key_of(line)) != current_line(key_of(line))) begin
    fail($sformatf("line %h not in memory after its clean", key_of(line)));
  end
  mem_error_kept.delete();
  flush_and_compare();
endtask

// When the request of the region rises, memory must already hold the given dirty lines.
task automatic power_expect_written(input int unsigned region, input addr_t first,
                                    input int unsigned count);
  int unsigned waited;
  waited = 0;
  while (pd_req[0][region] !== 1'b1 && waited < PowerTimeout) begin
    @(posedge clk);
    waited++;
  end
  if (pd_req[0][region] !== 1'b1) begin
    fail($sformatf("region %0d was never requested down", region));
    return;
  end
  for (int unsigned line = 0; line < count; line++) begin
    key_t key;
    key = key_of(first) + key_t'(line);
    if (memory_line(key) != current_line(key)) begin
      fail($sformatf("pd_req_o[%0d] rose before dirty line %h reached memory", region, key));
    end
  end
endtask

// Lines that own a slot in a region leave through the power-down walk, which writes the
// dirty ones back but counts no eviction. With every region empty below them, raw lines are
// the only ones in region 3 and lines of two sub-blocks sit in regions 0 and 1.
task automatic test_counter_power_down();
  counts_t expected;
  addr_t raw_clean[2];
  int unsigned found;
  expected = '{default: 0};
  reg_write(0, RegWbAge, 32);
  reg_write(0, RegIrqEnable, 32'(IrqPowerDone));
  for (int unsigned line = 0; line < 3; line++) begin
    write_line(line_at(2, 1, line), make_line(RawSize), 1 + line);
  end
  for (int unsigned line = 0; line < 2; line++) begin
    write_line(line_at(3, 1, line), make_line(2), 1 + line);
  end
  found = 0;
  for (int unsigned tag = 1; tag < 200 && found < 2; tag++) begin
    if (ref_size(initial_line(key_of(line_at(4, tag)))) == RawSize) begin
      raw_clean[found] = line_at(4, tag);
      read_line(raw_clean[found], 5 + found);
      found++;
    end
  end
  if (found < 2) begin
    fail("no raw line found in memory for set 4");
  end
  wait_idle();
  clocks(200);
  reg_write(0, RegCntClear, 1);
  expect_counters(expected, "after CNT_CLEAR");

  fork
    begin
      power_request(4'b1000);
      power_wait_done(4'b1000);
      power_request(4'b1110);
      power_wait_done(4'b1110);
    end
    begin
      power_expect_written(3, line_at(2, 1), 3);
      power_expect_written(1, line_at(3, 1), 2);
    end
  join
  clocks(200);
  expected.write_back = 5;
  expect_counters(expected, "after the power-down walks");

  for (int unsigned line = 0; line < 3; line++) begin
    read_line(line_at(2, 1, line), 1 + line);
    wait_idle();
  end
  read_line(raw_clean[0], 4);
  wait_idle();
  expected.read_miss = 4;
  expected.fill = 4;
  expect_counters(expected, "after reading raw lines with one region on");

  power_request(4'b0000);
  power_wait_done(4'b0000);
  flush_and_compare();
endtask
