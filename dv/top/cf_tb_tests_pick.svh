// Tests of the registered picks in the read return buffer and the MSHR read path.

// PICK OBSERVATION
// Slice 0 is watched from inside its return buffer and MSHR unit, to show that each case
// was reached. Data, order and burst checks come from the reference model.
int unsigned straight_deferred;  // a read that could go straight found a pick waiting
int unsigned pick_held_current;  // a two-beat read in progress while a pick waits
int unsigned pick_held_no_space;  // no room in the output queue while a pick waits
int unsigned pick_reloaded;  // a new pick loaded in the cycle its predecessor issued
int unsigned pick_single_streak;  // a one-beat pick issued right after another
int unsigned pick_half_pending;  // a two-beat read picked before its second half is ready
int unsigned pick_illegal_issues;  // an illegal read issued from the pick register
int unsigned pick_error_issues;  // a failed-fill read issued from the pick register
int unsigned straight_second_half;  // a second half given alone while the straight path is free
int unsigned mshr_lookup_drops;  // lookup found a write-back entry of the line
int unsigned mshr_repicks;  // a dropped entry picked again
int unsigned mshr_pick_moves;
logic [31:0] mshr_dropped_mask;

task automatic pick_watch_clear();
  straight_deferred    = 0;
  pick_held_current    = 0;
  pick_held_no_space   = 0;
  pick_reloaded        = 0;
  pick_single_streak   = 0;
  pick_half_pending    = 0;
  pick_illegal_issues  = 0;
  pick_error_issues    = 0;
  straight_second_half = 0;
  mshr_lookup_drops    = 0;
  mshr_repicks         = 0;
  mshr_pick_moves      = 0;
  mshr_dropped_mask    = '0;
endtask

always @(posedge clk) begin
  if (rst_n === 1'b1) begin
    if (g_slice[0].u_slice.u_ingress.u_rbuf.pick_valid_q === 1'b1) begin
      if (g_slice[0].u_slice.u_ingress.u_rbuf.cur_valid_q === 1'b1) begin
        pick_held_current++;
      end else if (g_slice[0].u_slice.u_ingress.u_rbuf.pick_start === 1'b0) begin
        pick_held_no_space++;
      end
    end
    if (g_slice[0].u_slice.u_ingress.u_rbuf.pick_start === 1'b1) begin
      if (g_slice[0].u_slice.u_ingress.u_rbuf.eligible != '0) begin
        pick_reloaded++;
      end
      if (g_slice[0].u_slice.u_ingress.u_rbuf.pick_retire_q === 1'b1) begin
        pick_single_streak++;
      end
      if (g_slice[0].u_slice.u_ingress.u_rbuf.pick_illegal_q === 1'b1) begin
        pick_illegal_issues++;
      end else if (g_slice[0].u_slice.u_ingress.u_rbuf.pick_error_q === 1'b1) begin
        pick_error_issues++;
      end
    end
    if (g_slice[0].u_slice.u_ingress.u_rbuf.pick_load === 1'b1 &&
        g_slice[0].u_slice.u_ingress.u_rbuf.eligible != '0) begin
      int unsigned slot;
      slot = int'(g_slice[0].u_slice.u_ingress.u_rbuf.grant_slot);
      if (g_slice[0].u_slice.u_ingress.u_rbuf.len_q[slot] == 8'd1 &&
          g_slice[0].u_slice.u_ingress.u_rbuf.ready_q[slot] != 2'b11) begin
        pick_half_pending++;
      end
    end
    if (g_slice[0].u_slice.u_ingress.u_rbuf.ret_valid_i === 1'b1) begin
      int unsigned slot;
      logic upper;
      slot  = int'(g_slice[0].u_slice.u_ingress.u_rbuf.ret_slot);
      upper = g_slice[0].u_slice.u_ingress.u_rbuf.upper_q[slot];
      if (g_slice[0].u_slice.u_ingress.u_rbuf.ret_i.halves[upper] === 1'b1 &&
          g_slice[0].u_slice.u_ingress.u_rbuf.valid_q[slot] === 1'b1 &&
          g_slice[0].u_slice.u_ingress.u_rbuf.illegal_q[slot] === 1'b0 &&
          g_slice[0].u_slice.u_ingress.u_rbuf.head[slot] === 1'b1 &&
          g_slice[0].u_slice.u_ingress.u_rbuf.cur_valid_q === 1'b0 &&
          g_slice[0].u_slice.u_ingress.u_rbuf.count_q == 2'd0 &&
          g_slice[0].u_slice.u_ingress.u_rbuf.inflight_q === 1'b0 &&
          g_slice[0].u_slice.u_ingress.u_rbuf.pick_valid_q === 1'b1) begin
        straight_deferred++;
      end
      if (g_slice[0].u_slice.u_ingress.u_rbuf.ret_i.halves[upper] !== 1'b1 &&
          g_slice[0].u_slice.u_ingress.u_rbuf.len_q[slot] == 8'd1 &&
          g_slice[0].u_slice.u_ingress.u_rbuf.head[slot] === 1'b1 &&
          g_slice[0].u_slice.u_ingress.u_rbuf.cur_valid_q === 1'b0 &&
          g_slice[0].u_slice.u_ingress.u_rbuf.count_q == 2'd0 &&
          g_slice[0].u_slice.u_ingress.u_rbuf.inflight_q === 1'b0) begin
        straight_second_half++;
      end
    end

    if (g_slice[0].u_slice.u_mshr.lookup_drop === 1'b1) begin
      mshr_lookup_drops++;
      mshr_dropped_mask = mshr_dropped_mask | 32'(g_slice[0].u_slice.u_mshr.lookup_mask_q);
    end
    if (g_slice[0].u_slice.u_mshr.pick_load === 1'b1 &&
        (32'(g_slice[0].u_slice.u_mshr.read_grant) & mshr_dropped_mask) != '0) begin
      mshr_repicks++;
    end
    if (g_slice[0].u_slice.u_mshr.lookup_load === 1'b1) begin
      mshr_pick_moves++;
    end
  end
end

// HELPERS
task automatic pick_expect(input string what, input int unsigned value, input int unsigned minimum);
  if (value < minimum) begin
    fail($sformatf("%s: %0d, at least %0d needed", what, value, minimum));
  end else begin
    $display("%s: %0d", what, value);
  end
endtask

// Hit lines in sets 0 to 15, sizes one to four and zero.
task automatic install_hit_lines(input int unsigned first_tag, input int unsigned count);
  for (int unsigned line = 0; line < count; line++) begin
    write_line(line_at(line % 16, first_tag + line / 16), make_line(line % 5), 1 + line % 8);
  end
  wait_idle();
endtask

task automatic random_hit_reads(input int unsigned first_tag, input int unsigned count,
                                input int unsigned reads);
  for (int unsigned index = 0; index < reads; index++) begin
    int unsigned line;
    int unsigned len;
    line = $urandom_range(count - 1);
    len  = $urandom_range(1);
    u_master.read($urandom_range(15), line_at(line % 16, first_tag + line / 16
                  ) | (len == 0 ? addr_t'($urandom_range(1) * 32) : '0), len, BurstIncr);
  end
endtask

// RETURN BUFFER
// Mixed one-beat and two-beat hits from 16 IDs, first with R throttled and then at full
// rate, so that a waiting pick meets a read that could go straight, a read in progress and
// a full output queue, and one-beat picks issue back to back.
task automatic test_rbuf_pick_waits();
  pick_watch_clear();
  install_hit_lines(300, 48);
  rready_pct = 40;
  random_hit_reads(300, 48, 600);
  wait_idle();
  rready_pct = 100;
  random_hit_reads(300, 48, 600);
  wait_idle();
  pick_expect("straight reads deferred behind a waiting pick", straight_deferred, 1);
  pick_expect("pick waited behind a two-beat read", pick_held_current, 1);
  pick_expect("pick waited for output queue room", pick_held_no_space, 1);
  pick_expect("pick reloaded in its issue cycle", pick_reloaded, 1);
  pick_expect("one-beat picks back to back", pick_single_streak, 1);
  pick_expect("two-beat reads picked before their second half was ready", pick_half_pending, 1);
  pick_expect("second halves given alone with the straight path free", straight_second_half, 1);
  flush_and_compare();
endtask

// Illegal reads and reads of a failed fill are answered from slots that nothing writes
// after allocation. With R throttled they wait in the buffer and issue through the pick
// register, ahead of later reads of their IDs.
task automatic test_rbuf_pick_unwritten_slots();
  addr_t failing;
  pick_watch_clear();
  install_hit_lines(340, 32);
  set_memory(30);
  rready_pct = 30;
  for (int unsigned round = 0; round < 6; round++) begin
    failing = line_at(round, 360 + round);
    mem_read_errors[key_of(failing)] = 1;
    set_mode(key_of(failing), ModeSlvErr);
    random_hit_reads(340, 32, 8);
    u_master.read(5, line_at(round, 340), 0, BurstIncr, 3'd4);
    u_master.read(5, line_at(round, 340), 2, BurstIncr);
    read_line(line_at(round, 340), 5);
    read_line(failing, 6);
    read_line(line_at(round + 1, 340), 6);
    random_hit_reads(340, 32, 8);
    wait_idle();
    set_mode(key_of(failing), ModeOkay);
  end
  rready_pct = 100;
  pick_expect("illegal reads issued from the pick register", pick_illegal_issues, 1);
  pick_expect("failed-fill reads issued from the pick register", pick_error_issues, 1);
  flush_and_compare();
endtask

// R is held low until a pick waits in the register, and the slice is reset in that cycle.
// No beat of a read from before the reset may appear, and the first reads after it must
// return their data.
task automatic test_rbuf_pick_reset_pending();
  int unsigned waited;
  install_hit_lines(320, 32);
  rready_pct = 0;
  random_hit_reads(320, 32, 40);
  waited = 0;
  while (g_slice[0].u_slice.u_ingress.u_rbuf.pick_valid_q !== 1'b1 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (g_slice[0].u_slice.u_ingress.u_rbuf.pick_valid_q !== 1'b1) begin
    fail("no pick waited while R was held low");
  end
  clocks(5);
  if (g_slice[0].u_slice.u_ingress.u_rbuf.pick_valid_q !== 1'b1) begin
    fail("the pick left the register while R was held low");
  end
  apply_reset();
  rready_pct = 100;
  if (g_slice[0].u_slice.u_ingress.u_rbuf.pick_valid_q !== 1'b0) begin
    fail("the pick register kept its slot through the reset");
  end
  wait_init();
  install_hit_lines(320, 32);
  random_hit_reads(320, 32, 200);
  wait_idle();
  flush_and_compare();
endtask

// MSHR READS
// A failed fill with a merged write leaves a partial entry in the write-back buffer, whose
// B is held back. A new miss on the line then finds the entry on every lookup, is dropped
// and picked again, and reads memory once the B has come. Other misses keep the pick
// register busy meanwhile.
task automatic test_mshr_pick_dropped_lookup();
  addr_t address;
  key_t key;
  int unsigned reads_before;
  pick_watch_clear();
  address = line_at(9, 80);
  key = key_of(address);
  set_memory(40);
  mem_hold_b[0] = 1'b1;
  mem_read_errors[key] = 1;
  set_mode(key, ModeEither);
  read_line(address, 1);
  poke_bytes(address, 2);
  clocks(150);
  reads_before = down_reads_of.exists(key) ? down_reads_of[key] : 0;
  read_line(address, 3);
  for (int unsigned index = 0; index < 24; index++) begin
    read_line(line_at(index % 16, 90 + index / 16), 4 + index % 8);
  end
  clocks(200);
  if ((down_reads_of.exists(key) ? down_reads_of[key] : 0) != reads_before) begin
    fail("the line was read from memory before its partial write-back had its B");
  end
  mem_hold_b[0] = 1'b0;
  wait_idle();
  if ((down_reads_of.exists(key) ? down_reads_of[key] : 0) != reads_before + 1) begin
    fail($sformatf(
         "the line was read %0d times after its B, once expected", down_reads_of[key] - reads_before
         ));
  end
  pick_expect("lookups dropped on the write-back entry", mshr_lookup_drops, 2);
  pick_expect("dropped entries picked again", mshr_repicks, 2);
  pick_expect("picks moved to the lookup", mshr_pick_moves, 25);
  set_mode(key, ModeOkay);
  read_line(address, 5);
  wait_idle();
  flush_and_compare();
endtask

// Misses arrive one a cycle, and the slice is reset while an entry sits in the pick
// register. No read picked before the reset may reach memory after it, and the same lines
// are read again afterwards.
task automatic test_mshr_pick_reset_pending();
  int unsigned waited;
  int unsigned reads_at_reset;
  set_memory(60);
  for (int unsigned index = 0; index < 20; index++) begin
    read_line(line_at(index % 16, 110 + index / 16), 1 + index % 8);
  end
  waited = 0;
  while (g_slice[0].u_slice.u_mshr.pick_valid_q !== 1'b1 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  if (g_slice[0].u_slice.u_mshr.pick_valid_q !== 1'b1) begin
    fail("no MSHR read was seen in the pick register");
  end
  apply_reset();
  reads_at_reset = mem_reads[0];
  if (g_slice[0].u_slice.u_mshr.pick_valid_q !== 1'b0 ||
      g_slice[0].u_slice.u_mshr.lookup_valid_q !== 1'b0) begin
    fail("the MSHR read registers kept an entry through the reset");
  end
  wait_init();
  if (mem_reads[0] != reads_at_reset) begin
    fail($sformatf(
         "%0d memory reads issued after the reset with no request", mem_reads[0] - reads_at_reset));
  end
  for (int unsigned index = 0; index < 20; index++) begin
    read_line(line_at(index % 16, 110 + index / 16), 1 + index % 8);
  end
  wait_idle();
  flush_and_compare();
endtask
