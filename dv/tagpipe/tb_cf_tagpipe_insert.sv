// Directed test of the bypass and low-priority insertion of clean fills in cf_tagpipe.
module tb_cf_tagpipe_insert;
  import cf_pkg::*;
  import cf_tagpipe_pkg::*;

  localparam cf_cfg_t Cfg = CfTestCfg;
  `include "cf_typedef.svh"
  `CF_TYPEDEF_ALL(Cfg)

  localparam int unsigned Items = 2 * SuperLines;
  localparam int unsigned FreeWidth = $clog2(Cfg.WbufEntries + 1);
  localparam int unsigned SetWidth = set_width(Cfg);
  localparam int unsigned TagWidth = tag_width(Cfg);
  localparam int unsigned SettleCycles = 8;  // longer than a pass from T0 to the row write
  localparam int unsigned WatchdogCycles = 20000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  initial begin
    forever #5 clk = !clk;
  end

  // DUT
  logic init_done;
  logic req_valid;
  logic req_ready;
  tp_req_t req;
  logic install_valid;
  logic install_ready;
  install_t install;
  logic install_done_valid;
  install_done_t install_done;
  logic maint_ready;
  logic scrub_ready;
  logic maint_done;
  logic [TpStages-1:0] busy_valid;
  laddr_t [TpStages-1:0] busy_laddr;
  logic grant_valid;
  laddr_t grant_laddr;
  logic [Cfg.CompEntries-1:0] comp_busy_valid;
  laddr_t [Cfg.CompEntries-1:0] comp_busy_laddr;
  logic wr_ack_valid;
  wslot_t wr_ack_wslot;
  logic credit_return;
  laddr_t mshr_lookup_laddr;
  logic mshr_lookup_hit;
  logic mshr_req_valid;
  mshr_req_t mshr_req;
  laddr_t wbuf_fwd_laddr;
  logic wbuf_line_busy;
  wbuf_idx_t [Items-1:0] free_list;
  logic wbuf_waiting;
  logic [FreeWidth-1:0] alloc_limit;
  logic [Items:0] wb_alloc_valid;
  wb_alloc_t [Items:0] wb_alloc;
  logic fwd_req_valid;
  fwd_req_t fwd_req;
  logic pf_trigger_valid;
  pf_trigger_t pf_trigger;
  logic pf_credit_return;
  logic dcmd_valid;
  logic dcmd_ready;
  dcmd_t dcmd;
  logic [DcmdCountWidth-1:0] dcmd_count;
  logic dcmd_pop;
  logic [Partitions-1:0][QuotaWidth-1:0] occupancy;
  cf_events_t events;
  bypass_mode_e mode;

  cf_tagpipe #(
      .Cfg           (Cfg),
      .tp_req_t      (tp_req_t),
      .install_t     (install_t),
      .install_done_t(install_done_t),
      .maint_op_t    (maint_op_t),
      .scrub_op_t    (scrub_op_t),
      .dcmd_t        (dcmd_t),
      .mshr_req_t    (mshr_req_t),
      .wb_alloc_t    (wb_alloc_t),
      .fwd_req_t     (fwd_req_t),
      .pf_trigger_t  (pf_trigger_t)
  ) u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .init_done_o            (init_done),
      .req_valid_i            (req_valid),
      .req_ready_o            (req_ready),
      .req_i                  (req),
      .req_set_i              ({4{req.laddr[LineIndexWidth+:SetWidth]}}),
      .install_valid_i        (install_valid),
      .install_ready_o        (install_ready),
      .install_i              (install),
      .install_done_valid_o   (install_done_valid),
      .install_done_o         (install_done),
      .maint_valid_i          (1'b0),
      .maint_ready_o          (maint_ready),
      .maint_i                ('0),
      .ecc_pending_i          (1'b0),
      .scrub_valid_i          (1'b0),
      .scrub_ready_o          (scrub_ready),
      .scrub_i                ('0),
      .maint_done_o           (maint_done),
      .busy_valid_o           (busy_valid),
      .busy_laddr_o           (busy_laddr),
      .grant_valid_o          (grant_valid),
      .grant_laddr_o          (grant_laddr),
      .comp_busy_valid_i      (comp_busy_valid),
      .comp_busy_laddr_i      (comp_busy_laddr),
      .comp_in_valid_i        ('0),
      .comp_in_laddr_i        ('0),
      .mshr_valid_i           ('0),
      .mshr_laddr_i           ('0),
      .wr_ack_valid_o         (wr_ack_valid),
      .wr_ack_wslot_o         (wr_ack_wslot),
      .credit_return_o        (credit_return),
      .mshr_lookup_laddr_o    (mshr_lookup_laddr),
      .mshr_lookup_hit_i      (mshr_lookup_hit),
      .mshr_lookup_idx_i      ('0),
      .mshr_free_valid_i      (1'b1),
      .mshr_free_idx_i        ('0),
      .mshr_req_valid_o       (mshr_req_valid),
      .mshr_req_o             (mshr_req),
      .wbuf_fwd_laddr_o       (wbuf_fwd_laddr),
      .wbuf_fwd_hit_i         (1'b0),
      .wbuf_fwd_idx_i         ('0),
      .wbuf_free_count_i      (FreeWidth'(Cfg.WbufEntries)),
      .wbuf_free_list_i       (free_list),
      .wbuf_waiting_o         (wbuf_waiting),
      .wbuf_alloc_limit_o     (alloc_limit),
      .wb_alloc_valid_o       (wb_alloc_valid),
      .wb_alloc_o             (wb_alloc),
      .fwd_req_valid_o        (fwd_req_valid),
      .fwd_req_o              (fwd_req),
      .wbuf_line_busy_i       (wbuf_line_busy),
      .pf_trigger_valid_o     (pf_trigger_valid),
      .pf_trigger_o           (pf_trigger),
      .pf_credit_return_o     (pf_credit_return),
      .dcmd_valid_o           (dcmd_valid),
      .dcmd_ready_i           (dcmd_ready),
      .dcmd_o                 (dcmd),
      .dcmd_count_o           (dcmd_count),
      .dcmd_pop_o             (dcmd_pop),
      .region_alloc_i         ('1),
      .quota_i                ('1),
      .occupancy_o            (occupancy),
      .bypass_mode_i          (mode),
      .bypass_min_size_i      (size_t'(RawSize)),
      .read_issue_valid_i     (1'b0),
      .read_issue_laddr_i     ('0),
      .bypass_selector_o      (),
      .bypass_follower_aware_o(),
      .events_o               (events)
  );

  // NEIGHBOUR MODELS
  // Every line with an MSHR entry stays in the list until the test clears it. The compressor
  // lists an install from its handshake until it leaves T3, as cf_comp does.
  laddr_t mshr_lines[$];
  laddr_t held_line;
  logic held_line_valid;
  logic listed_valid;
  laddr_t listed_line;

  for (genvar item = 0; item < Items; item++) begin : g_free
    assign free_list[item] = wbuf_idx_t'(item);
  end

  always_comb begin
    mshr_lookup_hit = 1'b0;
    foreach (mshr_lines[index]) begin
      if (mshr_lines[index] == mshr_lookup_laddr) mshr_lookup_hit = 1'b1;
    end
  end

  assign wbuf_line_busy = held_line_valid && wbuf_fwd_laddr == held_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_valid <= 1'b0;
    end else if (install_valid && install_ready) begin
      listed_valid <= 1'b1;
      listed_line  <= install.laddr;
    end else if (install_done_valid) begin
      listed_valid <= 1'b0;
    end
  end

  always_comb begin
    comp_busy_valid = '0;
    comp_busy_laddr = '0;
    comp_busy_valid[0] = listed_valid;
    comp_busy_laddr[0] = listed_line;
  end

  // OBSERVED OUTCOMES
  int unsigned issued;
  int unsigned dropped;
  int unsigned useful;
  int unsigned useless;
  int unsigned triggers;
  int unsigned credits;
  int unsigned prefetch_credits;
  int unsigned read_hits;
  int unsigned prefetch_requests;
  int unsigned lru_writes;
  int unsigned tag_writes;
  int unsigned interlocks;
  int unsigned bypasses;
  int unsigned low_priority;
  int unsigned data_due;
  int unsigned installs_done;
  int unsigned pushes;
  int unsigned evictions;
  pf_trigger_t last_trigger;
  mshr_req_t   last_request;

  always @(posedge clk) begin
    if (rst_n) begin
      issued += int'(events.pf_issued);
      dropped += int'(events.pf_dropped);
      useful += int'(events.pf_useful);
      useless += int'(events.pf_useless);
      read_hits += int'(events.read_hit);
      credits += int'(credit_return);
      prefetch_credits += int'(pf_credit_return);
      if (pf_trigger_valid) begin
        triggers++;
        last_trigger = pf_trigger;
      end
      if (mshr_req_valid) begin
        last_request = mshr_req;
        if (mshr_req.prefetch) prefetch_requests++;
        if (mshr_req.alloc) mshr_lines.push_back(mshr_req.laddr);
      end
      if (u_dut.leave && u_dut.lru_write) lru_writes++;
      if (u_dut.leave && u_dut.tags_write) tag_writes++;
      if (u_dut.interlock) interlocks++;
      bypasses += int'(events.bypass);
      low_priority += int'(events.low_priority);
      evictions += int'(events.eviction_lines);
      pushes += int'(u_dut.cmd_push);
      if (install_done_valid) begin
        installs_done++;
        data_due += int'(install_done.data_needed);
      end
    end
  end

  // CHECKS
  int unsigned errors;
  int unsigned checks;

  // DATA COMMAND QUEUE REFERENCE
  // An entry holds a pass with its victim reads and its own command, and leaves with the
  // last of them. A pass with no victim read that finds the queue empty goes straight to the
  // data path and never takes an entry.
  int unsigned queued[$];  // commands left in each entry, oldest first
  int unsigned queue_peak;
  int unsigned long_entries;  // entries that left after more than one command
  int unsigned queue_errors;

  always @(posedge clk) begin
    if (!rst_n) begin
      queued.delete();
    end else begin
      bit taken;
      bit direct;
      bit popped;
      int unsigned commands;
      taken  = dcmd_valid && dcmd_ready;
      direct = queued.size() == 0 && u_dut.cmd_push && u_dut.cmd.reads == '0;
      commands = $countones(u_dut.cmd.reads) + int'(u_dut.cmd.final_valid);
      if (dcmd_count !== DcmdCountWidth'(queued.size())) begin
        queue_errors++;
        $display("ERROR data command queue count %0d, expected %0d", dcmd_count, queued.size());
      end
      popped = 1'b0;
      if (taken && queued.size() != 0) begin
        queued[0]--;
        if (queued[0] == 0) begin
          popped = 1'b1;
          void'(queued.pop_front());
        end
      end
      if (dcmd_pop !== popped) begin
        queue_errors++;
        $display("ERROR data command queue pop %b, expected %b", dcmd_pop, popped);
      end
      if (u_dut.cmd_push && !(direct && taken)) begin
        queued.push_back(commands);
        if (commands > 1) long_entries++;
      end
      if (queued.size() > queue_peak) queue_peak = queued.size();
    end
  end

  task automatic expect_value(string what, int seen, int expected);
    checks++;
    if (seen != expected) begin
      errors++;
      $display("ERROR %s: seen %0d, expected %0d", what, seen, expected);
    end
  endtask

  function automatic laddr_t line_of(int unsigned tag, int unsigned set, int unsigned line);
    return {TagWidth'(tag), SetWidth'(set), LineIndexWidth'(line)};
  endfunction

  // STIMULUS
  // Requests change at the falling edge, so a ready seen there holds at the next rising edge.
  task automatic offer(tp_kind_e kind, laddr_t laddr, logic credit);
    @(negedge clk);
    req = '0;
    req.kind = kind;
    req.laddr = laddr;
    req.credit = credit;
    req_valid = 1'b1;
    #1;
    while (!req_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 req_valid = 1'b0;
  endtask

  task automatic present(laddr_t laddr, size_t size, logic prefetch, logic ack, logic dirty,
                         logic clean_fill = 1'b0);
    @(negedge clk);
    install = '0;
    install.laddr = laddr;
    install.size = size;
    install.prefetch = prefetch;
    install.clean_fill = clean_fill;
    install.ack = ack;
    install.dirty = dirty;
    install_valid = 1'b1;
    #1;
    while (!install_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 install_valid = 1'b0;
  endtask

  task automatic send(tp_kind_e kind, laddr_t laddr, logic credit = 1'b1);
    offer(kind, laddr, credit);
    repeat (SettleCycles) @(posedge clk);
  endtask

  task automatic put(laddr_t laddr, size_t size, logic clean_fill, logic prefetch = 1'b0);
    present(laddr, size, prefetch, 1'b0, 1'b0, clean_fill);
    repeat (SettleCycles) @(posedge clk);
  endtask

  // A clean raw fill and right behind it a read of another line of its set.
  task automatic read_behind_fill(laddr_t fill_line, laddr_t read_line);
    fork
      present(fill_line, size_t'(RawSize), 1'b0, 1'b0, 1'b0, 1'b1);
      begin
        // The install register takes the fill first, so T0 grants it ahead of the read.
        @(negedge clk);
        offer(TpRead, read_line, 1'b1);
      end
    join
    repeat (SettleCycles) @(posedge clk);
  endtask

  // Every super-tag of the set holds one line of one sub-block, so a new super-block needs
  // a super-block victim while regions still have free slots.
  task automatic fill_tags(int unsigned set, int unsigned first_tag);
    for (int unsigned way = 0; way < SuperTags; way++) begin
      put(line_of(first_tag + way, set, 0), 1, 1'b0);
    end
  endtask

  task automatic expect_counts(string what, int unsigned bypassed, int unsigned placed_low,
                               int unsigned due);
    expect_value({what, ": bypassed"}, bypasses, bypassed);
    expect_value({what, ": placed at low priority"}, low_priority, placed_low);
    expect_value({what, ": data due"}, data_due, due);
  endtask

  task automatic clear_counts();
    bypasses = 0;
    low_priority = 0;
    data_due = 0;
    installs_done = 0;
    pushes = 0;
    lru_writes = 0;
    tag_writes = 0;
    interlocks = 0;
    evictions = 0;
    useless = 0;
    read_hits = 0;
  endtask

  // SEQUENCE
  initial begin
    req_valid = 1'b0;
    req = '0;
    install_valid = 1'b0;
    install = '0;
    held_line_valid = 1'b0;
    held_line = '0;
    errors = 0;
    checks = 0;
    mode = BypassOff;
    dcmd_ready = 1'b1;
    queue_errors = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (init_done);
    repeat (2) @(posedge clk);

    // Mode off: a clean raw fill into a full set evicts as before
    fill_tags(1, 16);
    clear_counts();
    put(line_of(40, 1, 0), size_t'(RawSize), 1'b1);
    expect_counts("mode off", 0, 0, 1);
    expect_value("mode off: evicted lines", evictions, 1);
    expect_value("mode off: LRU writes", lru_writes, 1);
    expect_value("mode off: follower policy", u_dut.bypass_follower_aware_o, 0);

    // Aware mode: the same fill into a full set is bypassed and writes nothing
    mode = BypassAware;
    fill_tags(2, 16);
    clear_counts();
    put(line_of(40, 2, 0), size_t'(RawSize), 1'b1);
    expect_counts("aware, no super-tag", 1, 0, 0);
    expect_value("aware, no super-tag: installs done", installs_done, 1);
    expect_value("aware, no super-tag: tag writes", tag_writes, 0);
    expect_value("aware, no super-tag: LRU writes", lru_writes, 0);
    expect_value("aware, no super-tag: data commands", pushes, 0);
    expect_value("aware, no super-tag: evicted lines", evictions, 0);
    send(TpRead, line_of(40, 2, 0));
    expect_value("read after a bypass misses", read_hits, 0);
    mshr_lines.delete();

    // A fill below the minimum size and a fill without the clean-fill bit are installed as
    // usual
    clear_counts();
    put(line_of(41, 2, 0), 3, 1'b1);
    put(line_of(42, 2, 0), size_t'(RawSize), 1'b0);
    expect_counts("not candidates", 0, 0, 2);
    expect_value("not candidates: LRU writes", lru_writes, 2);

    // Sixteen lines of one sub-block fill region 0, so a raw fill with a free super-tag
    // lacks free slots
    for (int unsigned line = 0; line < 16; line++) begin
      put(line_of(60 + line / SuperLines, 5, line % SuperLines), 1, 1'b0);
    end
    clear_counts();
    put(line_of(70, 5, 0), size_t'(RawSize), 1'b1);
    expect_counts("aware, region 0 full", 1, 0, 0);
    expect_value("aware, region 0 full: evicted lines", evictions, 0);

    // A bypassed prefetch fill counts as useless
    fill_tags(3, 16);
    clear_counts();
    put(line_of(40, 3, 0), size_t'(RawSize), 1'b1, 1'b1);
    expect_counts("aware, prefetch", 1, 0, 0);
    expect_value("aware, prefetch: useless", useless, 1);

    // A candidate with room is placed at low priority, even into a new super-tag
    clear_counts();
    put(line_of(50, 4, 0), size_t'(RawSize), 1'b1);
    expect_counts("aware, room", 0, 1, 1);
    expect_value("aware, room: tag writes", tag_writes, 1);
    expect_value("aware, room: LRU writes", lru_writes, 0);
    send(TpRead, line_of(50, 4, 0));
    expect_value("read after a low-priority insertion hits", read_hits, 1);

    // A read of the set right behind a bypassed fill follows it without a bubble
    clear_counts();
    read_behind_fill(line_of(41, 3, 1), line_of(17, 3, 0));
    expect_counts("read behind a bypass", 1, 0, 0);
    expect_value("read behind a bypass: interlocks", interlocks, 0);
    expect_value("read behind a bypass: hits", read_hits, 1);

    // and one bubble behind a fill that is installed
    clear_counts();
    read_behind_fill(line_of(51, 4, 1), line_of(50, 4, 0));
    expect_counts("read behind an insertion", 0, 1, 1);
    expect_value("read behind an insertion: interlocks", interlocks, 1);

    // Dueling: a follower set uses the normal policy while the selector is at its midpoint
    mode = BypassDueling;
    fill_tags(7, 16);
    clear_counts();
    put(line_of(40, 7, 0), size_t'(RawSize), 1'b1);
    expect_counts("dueling follower", 0, 0, 1);
    expect_value("dueling follower: LRU writes", lru_writes, 1);

    // Data command queue: with the data path stalled, two read hits and an install that
    // evicts a dirty line fill three entries, and each leaves with its last command
    for (int unsigned way = 0; way < SuperTags; way++) begin
      present(line_of(80 + way, 9, 0), 2, 1'b0, 1'b0, 1'b1);
      repeat (SettleCycles) @(posedge clk);
    end
    queue_peak = 0;
    long_entries = 0;
    @(negedge clk);
    dcmd_ready = 1'b0;
    send(TpRead, line_of(80, 9, 0));
    send(TpRead, line_of(81, 9, 0));
    put(line_of(120, 9, 0), size_t'(RawSize), 1'b0);
    expect_value("stalled queue: entries", queue_peak, 3);
    expect_value("stalled queue: entries with victim reads", long_entries, 1);
    @(negedge clk);
    dcmd_ready = 1'b1;
    repeat (SettleCycles) @(posedge clk);
    expect_value("drained queue: entries", queued.size(), 0);
    expect_value("queue count and pop mismatches", queue_errors, 0);

    if (errors == 0) begin
      $display("TEST PASSED tagpipe insertion: %0d checks", checks);
    end else begin
      $display("TEST FAILED tagpipe insertion: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED tagpipe insertion: watchdog");
    $finish;
  end

endmodule
