// Directed test of the prefetch pass, the trigger and the prefetched bit of cf_tagpipe.
module tb_cf_tagpipe_pf;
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
  dcmd_t dcmd;
  logic [Partitions-1:0][QuotaWidth-1:0] occupancy;
  cf_events_t events;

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
      .dcmd_ready_i           (1'b1),
      .dcmd_o                 (dcmd),
      .dcmd_count_o           (),
      .dcmd_pop_o             (),
      .region_alloc_i         ('1),
      .quota_i                ('1),
      .occupancy_o            (occupancy),
      .bypass_mode_i          (BypassOff),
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
    end
  end

  // CHECKS
  int unsigned errors;
  int unsigned checks;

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

  task automatic present(laddr_t laddr, size_t size, logic prefetch, logic ack, logic dirty);
    @(negedge clk);
    install = '0;
    install.laddr = laddr;
    install.size = size;
    install.prefetch = prefetch;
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

  task automatic put(laddr_t laddr, logic prefetch, logic ack = 1'b0, logic dirty = 1'b0);
    present(laddr, 2, prefetch, ack, dirty);
    repeat (SettleCycles) @(posedge clk);
  endtask

  // A demand pass on a prefetched line, and right behind it an install of another line of
  // its set, which sits in T2 while the demand pass leaves.
  task automatic hit_beside_install(tp_kind_e kind, laddr_t hit_line, laddr_t install_line);
    fork
      offer(kind, hit_line, 1'b1);
      present(install_line, 1, 1'b0, 1'b0, 1'b0);
    join
    repeat (SettleCycles) @(posedge clk);
  endtask

  // SEQUENCE
  initial begin
    laddr_t first;
    laddr_t second;
    laddr_t other_tag;
    laddr_t buffered;
    req_valid = 1'b0;
    req = '0;
    install_valid = 1'b0;
    install = '0;
    held_line_valid = 1'b0;
    held_line = '0;
    errors = 0;
    checks = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (init_done);
    repeat (2) @(posedge clk);

    first = line_of(5, 3, 1);
    second = line_of(5, 3, 2);
    other_tag = line_of(7, 3, 0);
    buffered = line_of(9, 4, 3);

    // Prefetch of an absent line
    send(TpPrefetch, first);
    expect_value("issued prefetches", issued, 1);
    expect_value("prefetch MSHR requests", prefetch_requests, 1);
    expect_value("request allocates", last_request.alloc, 1);
    expect_value("request from memory", last_request.src == SrcMemory, 1);
    expect_value("request writes", last_request.write, 0);
    expect_value("credit returns", credits, 0);
    expect_value("prefetch credit returns", prefetch_credits, 0);
    expect_value("triggers", triggers, 0);

    // Prefetch of a line with an MSHR entry
    send(TpPrefetch, first);
    expect_value("dropped for an MSHR entry", dropped, 1);
    expect_value("prefetch credit returns", prefetch_credits, 1);
    expect_value("prefetch MSHR requests", prefetch_requests, 1);
    mshr_lines.delete();

    // Prefetch installs: the LRU moves only for a new super-tag
    lru_writes = 0;
    put(first, 1'b1);
    expect_value("LRU writes of a prefetch install into a new super-tag", lru_writes, 1);
    put(second, 1'b1);
    expect_value("LRU writes of a prefetch install into its super-tag", lru_writes, 1);

    // Prefetch of a valid line
    send(TpPrefetch, first);
    expect_value("dropped for a valid line", dropped, 2);
    expect_value("prefetch credit returns", prefetch_credits, 2);
    expect_value("credit returns", credits, 0);

    // Prefetch of a line in the write-back buffer
    held_line = buffered;
    held_line_valid = 1'b1;
    send(TpPrefetch, buffered);
    held_line_valid = 1'b0;
    expect_value("dropped for a buffered line", dropped, 3);
    expect_value("prefetch credit returns", prefetch_credits, 3);
    expect_value("issued prefetches", issued, 1);

    // First and second demand hit
    tag_writes = 0;
    send(TpRead, first);
    expect_value("read hits", read_hits, 1);
    expect_value("useful after the first hit", useful, 1);
    expect_value("tag writes of the first hit", tag_writes, 1);
    send(TpRead, first);
    expect_value("read hits", read_hits, 2);
    expect_value("useful after the second hit", useful, 1);
    expect_value("tag writes of the second hit", tag_writes, 1);

    // Triggers of a miss, a join and a miss without a super-tag
    send(TpRead, line_of(5, 3, 3));
    expect_value("triggers", triggers, 1);
    expect_value("valid lines of the trigger", last_trigger.valid_lines, 'b0110);
    expect_value("line of the trigger", last_trigger.laddr == line_of(5, 3, 3), 1);
    send(TpRead, line_of(5, 3, 3));
    expect_value("triggers after a join", triggers, 1);
    send(TpRead, other_tag);
    expect_value("triggers", triggers, 2);
    expect_value("valid lines of a trigger without a super-tag", last_trigger.valid_lines, 0);
    mshr_lines.delete();

    // Full write onto a prefetched line
    put(second, 1'b0, 1'b1, 1'b1);
    expect_value("useful after a full write", useful, 2);
    send(TpRead, second);
    expect_value("useful after a hit on the written line", useful, 2);

    // Invalidations
    put(buffered, 1'b1);
    send(TpInvalidate, buffered, 1'b0);
    expect_value("useless after invalidating a prefetched line", useless, 1);
    send(TpInvalidate, first, 1'b0);
    expect_value("useless after invalidating a used line", useless, 1);
    expect_value("credit returns", credits, 4);

    // First hits with a pass of the same set right behind
    put(line_of(11, 6, 0), 1'b1);
    useful = 0;
    interlocks = 0;
    hit_beside_install(TpRead, line_of(11, 6, 0), line_of(12, 6, 1));
    expect_value("useful of a read hit beside an install", useful, 1);
    expect_value("interlocks behind the read hit", interlocks > 0, 1);
    send(TpRead, line_of(11, 6, 0));
    expect_value("useful of the next read", useful, 1);

    put(line_of(13, 7, 0), 1'b1);
    interlocks = 0;
    hit_beside_install(TpWrite, line_of(13, 7, 0), line_of(14, 7, 1));
    expect_value("useful of a partial write hit beside an install", useful, 2);
    expect_value("interlocks behind the partial write hit", interlocks > 0, 1);
    mshr_lines.delete();
    send(TpRead, line_of(13, 7, 0));
    expect_value("useful of the next read", useful, 2);

    if (errors == 0) begin
      $display("TEST PASSED tagpipe prefetch: %0d checks", checks);
    end else begin
      $display("TEST FAILED tagpipe prefetch: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED tagpipe prefetch: watchdog");
    $finish;
  end

endmodule
