// Tests of the ingress offer register.

// OFFER OBSERVATION
// Everything below watches slice 0: its AR port, T0 and the offer register of ingress.
localparam int unsigned OfferWaitLimit = 4000;

int unsigned offer_withdrawals;  // cycles with a withdrawn offer
key_t offer_withdrawn_key;
int unsigned offer_ar_cycle[key_t];  // latest AR handshake of a line
int unsigned offer_grant_cycle[key_t];  // latest T0 grant of a line to ingress
int unsigned offer_grant_log[key_t][$];  // every T0 grant of a line to ingress
int unsigned offer_first_grant_cycle;  // first ingress grant after offer_watch_clear
key_t offer_first_grant_key;
int unsigned offer_grants;
int unsigned offer_refused_run;  // cycles in a row that T0 refused the same offer
int unsigned offer_kept_longest;
int unsigned offer_entry_changes;  // refused offers replaced while T0 refused
int unsigned offer_last_entry;
int unsigned offer_full_queue_cycles;  // cycles with every queue entry taken
int unsigned closing_set_cycle[key_t];  // first cycle with the line's MSHR closing bit set
logic [TbCfg.Mshrs-1:0] closing_seen;

task automatic offer_watch_clear();
  offer_withdrawals = 0;
  offer_ar_cycle.delete();
  offer_grant_cycle.delete();
  offer_grant_log.delete();
  offer_first_grant_cycle = 0;
  offer_grants = 0;
  offer_refused_run = 0;
  offer_kept_longest = 0;
  offer_entry_changes = 0;
  offer_full_queue_cycles = 0;
endtask

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    offer_refused_run = 0;
  end else begin
    logic offered;
    logic taken;
    key_t key;

    offered = g_slice[0].u_slice.tp_req_valid === 1'b1;
    taken = offered && g_slice[0].u_slice.tp_req_ready === 1'b1;
    key = key_of_laddr(0, tb_laddr_t'(g_slice[0].u_slice.tp_req.laddr));

    // WITHDRAWAL
    if (g_slice[0].u_slice.u_ingress.u_queue.offer_valid_q === 1'b1 &&
        g_slice[0].u_slice.u_ingress.u_queue.withdraw === 1'b1) begin
      offer_withdrawals++;
      offer_withdrawn_key = key;
      if (offered) begin
        fail("a withdrawn offer is still valid at T0");
      end
    end

    // GRANTS
    if (taken) begin
      offer_grant_cycle[key] = cycle;
      offer_grant_log[key].push_back(cycle);
      if (offer_grants == 0) begin
        offer_first_grant_cycle = cycle;
        offer_first_grant_key   = key;
      end
      offer_grants++;
    end

    // REFUSED OFFERS
    if (offered && !taken) begin
      if (offer_refused_run != 0 &&
          int'(g_slice[0].u_slice.u_ingress.u_queue.offer_entry_q) != offer_last_entry) begin
        offer_entry_changes++;
      end
      offer_last_entry = int'(g_slice[0].u_slice.u_ingress.u_queue.offer_entry_q);
      offer_refused_run++;
      if (offer_refused_run > offer_kept_longest) begin
        offer_kept_longest = offer_refused_run;
      end
    end else begin
      offer_refused_run = 0;
    end
    if (g_slice[0].u_slice.u_ingress.queue_free === '0) begin
      offer_full_queue_cycles++;
    end

    // MSHR CLOSING
    for (int unsigned entry = 0; entry < TbCfg.Mshrs; entry++) begin
      if (g_slice[0].u_slice.mshr_lines_closing[entry] === 1'b1 && !closing_seen[entry]) begin
        closing_set_cycle[
            key_of_laddr(0, tb_laddr_t'(g_slice[0].u_slice.mshr_lines_laddr[entry]))] = cycle;
      end
      closing_seen[entry] = g_slice[0].u_slice.mshr_lines_closing[entry] === 1'b1;
    end

    // AR PORT
    if (s_arvalid[0] === 1'b1 && s_arready[0] === 1'b1) begin
      offer_ar_cycle[key_of(f_araddr)] = cycle;
    end
  end
end

// HELPERS
task automatic wait_offer_refused(input int unsigned run, input string what);
  int unsigned waited;
  waited = 0;
  while (offer_refused_run < run && waited < OfferWaitLimit) begin
    @(posedge clk);
    waited++;
  end
  if (offer_refused_run < run) begin
    fail($sformatf(
         "%s: no offer was refused for %0d cycles in a row (longest %0d)",
         what,
         run,
         offer_kept_longest
         ));
  end
endtask

task automatic wait_ar_held(input int unsigned held);
  int unsigned waited;
  waited = 0;
  while (stall_up_ar_held < held && waited < OfferWaitLimit) begin
    @(posedge clk);
    waited++;
  end
  if (stall_up_ar_held < held) begin
    fail($sformatf("upstream AR was never held for %0d cycles", held));
  end
endtask

// Fills the write-back buffer of slice 0 with AW and W stalled, then writes a line whose install
// evicts a dirty line of the set, so that its pass waits in T3 for a buffer entry.
task automatic stall_t3(input int unsigned set, inout int unsigned filler_tag, input string what);
  fill_dirty_raw(set, 1);
  set_write_stalls(100, 100);
  fill_write_back_buffer(set, filler_tag, what);
  write_line(line_at(set, 20, 0), make_line(RawSize), 9);
  clocks(40);
endtask

// WITHDRAWN IN ITS CYCLE
// A second read of X is moved across the first beat of X's fill, with the slice otherwise idle.
// When it is accepted in the beat cycle, its offer passed the hold check against the registered
// state of that cycle and is loaded just as the closing bit is set. The offer must then be
// withdrawn, and X must still be read from memory once with the second read served from the fill.
task automatic test_offer_withdrawn_by_closing();
  addr_t address;
  key_t key;
  int unsigned delay;
  int unsigned tag;
  int unsigned withdrawn_lines;
  int unsigned beat_cycle_grants;
  set_memory(40);
  offer_watch_clear();

  // AR handshake to first fill beat
  address = line_at(13, 1);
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
  withdrawn_lines = 0;
  beat_cycle_grants = 0;
  for (int lead = int'(delay) + 3; lead >= int'(delay) - 8; lead--) begin
    int unsigned first_ar;
    int unsigned withdrawals_before;
    if (lead < 0) begin
      continue;
    end
    address = line_at(13, tag++, 1);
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
    withdrawals_before = offer_withdrawals;
    read_line(address, 2);
    wait_idle();
    if (offer_withdrawals != withdrawals_before && offer_withdrawn_key == key) begin
      withdrawn_lines++;
      $display("offer of line %h withdrawn, second AR %0d cycles from the first beat", key,
               int'(up_ar_cycle[key]) - int'(first_beat_cycle[key]));
    end
    // A grant in the cycle before the closing bit is set joins the closing entry.
    if (closing_set_cycle.exists(
            key
        ) && offer_grant_cycle.exists(
            key
        ) && offer_grant_cycle[key] + 1 == closing_set_cycle[key]) begin
      beat_cycle_grants++;
      $display("read of line %h granted in the cycle of its first fill beat", key);
    end
    if (down_reads_of[key] != 1) begin
      fail($sformatf("line %h read from memory %0d times", key, down_reads_of[key]));
    end
  end
  stall_expect("lines whose offer was withdrawn by the closing bit", withdrawn_lines, 1);
  stall_expect("reads granted in the cycle of their line's first fill beat", beat_cycle_grants, 1);
  flush_and_compare();
endtask

// BYPASS ON AN IDLE SLICE
// A read that reaches an idle slice with an empty queue is granted by T0 in the cycle after its
// AR handshake, for a hit and for a miss. A second read of the same line right behind it is held
// until the first pass has left T3 and is granted in the first cycle after that.
task automatic test_offer_bypass_idle();
  addr_t hit_address;
  addr_t miss_address;
  key_t  key;
  hit_address  = line_at(14, 1);
  miss_address = line_at(14, 2);
  write_line(hit_address, make_line(2));
  wait_idle();
  offer_watch_clear();

  for (int unsigned index = 0; index < 2; index++) begin
    addr_t address;
    address = index == 0 ? hit_address : miss_address;
    key = key_of(address);
    read_line(address, 4);
    wait_idle();
    if (!offer_ar_cycle.exists(key) || !offer_grant_cycle.exists(key)) begin
      fail($sformatf("line %h: no AR handshake or no T0 grant seen", key));
    end else if (offer_grant_cycle[key] != offer_ar_cycle[key] + 1) begin
      fail($sformatf(
           "line %h: T0 grant %0d cycles after the AR handshake, 1 expected",
           key,
           offer_grant_cycle[key] - offer_ar_cycle[key]
           ));
    end else begin
      $display("line %h: T0 grant in the cycle after the AR handshake", key);
    end
  end

  // SAME LINE BACK TO BACK
  // The pass is in T1 to T3 for three cycles and in the cycle after T3 for one, so the second
  // grant comes five cycles after the first.
  key = key_of(hit_address);
  offer_grant_log.delete(key);
  read_line(hit_address, 5);
  read_line(hit_address, 6);
  wait_idle();
  if (!offer_grant_log.exists(key) || offer_grant_log[key].size() != 2) begin
    fail("two reads of one line were not granted twice");
  end else if (offer_grant_log[key][1] != offer_grant_log[key][0] + 5) begin
    fail($sformatf(
         "second read of one line granted %0d cycles after the first, 5 expected",
         offer_grant_log[key][1] - offer_grant_log[key][0]
         ));
  end else begin
    $display("second read of one line granted 5 cycles after the first");
  end
  flush_and_compare();
endtask

// FULL QUEUE BEHIND A STALLED T3
// T3 waits for a write-back buffer entry. Reads of other sets fill T2, the holding queue and then
// every queue entry. The offer at the head stays in the register while T0 refuses it, and every
// read completes once the stall ends.
task automatic test_offer_full_queue_stalled_t3();
  int unsigned filler_tag;
  filler_tag = 5;
  for (int unsigned index = 0; index < 32; index++) begin
    read_line(line_at(index % 4, 30 + index / 16, (index / 4) % SuperLines), 1 + index % 8);
  end
  wait_idle();
  offer_watch_clear();
  stall_watch_clear();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_b_delay[slice] = 200;
  end
  stall_t3(8, filler_tag, "buffer filled with AW stalled");

  for (int unsigned index = 0; index < 40; index++) begin
    read_line(line_at(index % 4, 30 + (index / 16) % 2, (index / 4) % SuperLines), 16 + index % 32);
  end

  // AR needs two free entries and AW one, so writes sent once AR waits take the last entry.
  wait_ar_held(10);
  for (int unsigned index = 0; index < 2; index++) begin
    poke_bytes(line_at(index, 40, 0), 9 + index);
  end
  wait_offer_refused(100, "queue behind the stalled T3");
  stall_expect("cycles with every queue entry taken", offer_full_queue_cycles, 1);
  stall_expect("cycles of upstream AR held", stall_up_ar_held, 1);
  if (offer_entry_changes != 0) begin
    fail($sformatf(
         "the refused offer was replaced %0d times while T0 refused it", offer_entry_changes));
  end
  $display("refused offer kept for %0d cycles", offer_kept_longest);

  set_write_stalls(0, 0);
  wait_idle();
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_b_delay[slice] = 4;
  end
  flush_and_compare();
endtask

// RESET WITH AN OFFER PENDING
// The reset lands while T0 refuses an offer behind a stalled T3. The offer register must be
// empty from the reset on, and the first ingress grant after initialization is the new read,
// in the cycle after its AR handshake.
task automatic test_offer_reset_pending();
  addr_t address;
  key_t key;
  int unsigned filler_tag;
  filler_tag = 5;
  offer_watch_clear();
  stall_watch_clear();
  stall_t3(10, filler_tag, "buffer filled before the reset");
  for (int unsigned index = 0; index < 6; index++) begin
    read_line(line_at(10, 1 + index, index % SuperLines), 16 + index);
  end
  wait_offer_refused(20, "offer behind the stalled T3");

  // RESET
  #(ClockPeriod / 3);
  rst_n = 1'b0;
  u_master.flush();
  reset_model();
  resets++;
  set_write_stalls(0, 0);
  #1;
  if (g_slice[0].u_slice.u_ingress.u_queue.offer_valid_q !== 1'b0) begin
    fail("the offer register is not empty in reset");
  end
  clocks(3);
  #(ClockPeriod / 3);
  rst_n = 1'b1;
  wait_init();
  offer_watch_clear();
  clocks(5);
  if (offer_grants != 0) begin
    fail("T0 granted an ingress request before any request after the reset");
  end

  // FIRST ACCESS
  address = line_at(10, 3, 2);
  key = key_of(address);
  read_line(address, 1);
  wait_idle();
  if (offer_grants != 1 || offer_first_grant_key != key) begin
    fail($sformatf(
         "%0d ingress grants after the reset, the first of line %h",
         offer_grants,
         offer_first_grant_key
         ));
  end else if (!offer_ar_cycle.exists(
          key
      ) || offer_first_grant_cycle != offer_ar_cycle[key] + 1) begin
    fail("the first read after the reset was not granted in the cycle after its AR handshake");
  end
  read_line(line_at(10, 20, 0), 2);
  wait_idle();
  flush_and_compare();
endtask
