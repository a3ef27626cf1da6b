`include "cf_typedef.svh"

// Directed testbench of cf_mshr: prefetch entries, clean fills and the read issue report.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_cf_mshr;
  import cf_pkg::*;

  localparam cf_cfg_t Cfg = CfDefaultCfg;
  `CF_TYPEDEF_ALL(Cfg)

  localparam int unsigned Entries = Cfg.Mshrs;
  localparam int unsigned LineAddrWidth = line_addr_width(Cfg);
  localparam int unsigned WslotWidth = index_width(Cfg.WriteSlots);
  localparam int unsigned WaitLimit = 200;
  localparam int unsigned WatchdogCycles = 20000;

  logic clk;
  logic rst_n;
  int unsigned errors;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // DEVICE UNDER TEST
  logic [Entries-1:0] lines_valid;
  laddr_t [Entries-1:0] lines_laddr;
  logic [Entries-1:0] lines_closing;
  logic [Entries-1:0] lines_full;
  laddr_t lookup_laddr;
  logic lookup_hit;
  mshr_idx_t lookup_idx;
  logic free_valid;
  mshr_idx_t free_idx;
  logic req_valid;
  mshr_req_t req;
  logic [TpStages-1:0] busy_valid;
  laddr_t [TpStages-1:0] busy_laddr;
  logic [1:0] credit_return;
  logic rd_req_valid;
  logic rd_req_ready;
  fill_req_t rd_req;
  logic read_issue_valid;
  laddr_t read_issue_laddr;
  logic rd_beat_valid;
  logic rd_beat_ready;
  fill_beat_t rd_beat;
  logic wbuf_lookup_valid;
  laddr_t wbuf_lookup_laddr;
  logic fwd_valid;
  logic fwd_ready;
  mshr_data_t fwd;
  logic cache_valid;
  mshr_data_t cache;
  logic comp_valid;
  comp_in_t comp;
  logic fill_ret_valid;
  fill_ret_t fill_ret;
  logic wdb_rd_valid;
  logic [WslotWidth-1:0] wdb_rd_wslot;
  logic wdb_data_valid;
  wdata_t wdb_data;
  logic wslot_release_valid;
  logic [WslotWidth-1:0] wslot_release;
  logic wb_part_next_valid;
  laddr_t wb_part_next_laddr;
  logic wb_part_valid;
  wb_part_t wb_part;
  logic [Entries-1:0] busy;
  logic err_valid;
  err_log_t err;
  cf_events_t events;

  cf_mshr #(
      .Cfg        (Cfg),
      .mshr_req_t (mshr_req_t),
      .fill_req_t (fill_req_t),
      .fill_beat_t(fill_beat_t),
      .comp_in_t  (comp_in_t),
      .fill_ret_t (fill_ret_t),
      .wdata_t    (wdata_t),
      .mshr_data_t(mshr_data_t),
      .wb_part_t    (wb_part_t),
      .err_log_t    (err_log_t),
      .atomic_done_t(atomic_done_t)
  ) u_mshr (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .lines_valid_o        (lines_valid),
      .lines_laddr_o        (lines_laddr),
      .lines_closing_o      (lines_closing),
      .lines_full_o         (lines_full),
      .tp_lookup_laddr_i    (lookup_laddr),
      .tp_lookup_hit_o      (lookup_hit),
      .tp_lookup_idx_o      (lookup_idx),
      .free_valid_o         (free_valid),
      .free_idx_o           (free_idx),
      .req_valid_i          (req_valid),
      .req_i                (req),
      .tp_busy_valid_i      (busy_valid),
      .tp_busy_laddr_i      (busy_laddr),
      .credit_return_o      (credit_return),
      .rd_req_valid_o       (rd_req_valid),
      .rd_req_ready_i       (rd_req_ready),
      .rd_req_o             (rd_req),
      .rd_beat_valid_i      (rd_beat_valid),
      .rd_beat_ready_o      (rd_beat_ready),
      .rd_beat_i            (rd_beat),
      .read_issue_valid_o   (read_issue_valid),
      .read_issue_laddr_o   (read_issue_laddr),
      .wbuf_lookup_valid_o  (wbuf_lookup_valid),
      .wbuf_lookup_laddr_o  (wbuf_lookup_laddr),
      .wbuf_lookup_hit_i    (1'b0),
      .fwd_valid_i          (fwd_valid),
      .fwd_ready_o          (fwd_ready),
      .fwd_i                (fwd),
      .cache_valid_i        (cache_valid),
      .cache_i              (cache),
      .comp_valid_o         (comp_valid),
      .comp_ready_i         (1'b1),
      .comp_o               (comp),
      .fill_ret_valid_o     (fill_ret_valid),
      .fill_ret_ready_i     (1'b1),
      .fill_ret_o           (fill_ret),
      .wdb_rd_valid_o       (wdb_rd_valid),
      .wdb_rd_ready_i       (1'b1),
      .wdb_rd_wslot_o       (wdb_rd_wslot),
      .wdb_rd_data_valid_i  (wdb_data_valid),
      .wdb_rd_data_i        (wdb_data),
      .wslot_release_valid_o(wslot_release_valid),
      .wslot_release_o      (wslot_release),
      .atomic_done_valid_o  (),
      .atomic_done_o        (),
      .wb_part_next_valid_o (wb_part_next_valid),
      .wb_part_next_laddr_o (wb_part_next_laddr),
      .wb_part_valid_o      (wb_part_valid),
      .wb_part_ready_i      (1'b1),
      .wb_part_o            (wb_part),
      .busy_o               (busy),
      .err_valid_o          (err_valid),
      .err_o                (err),
      .events_o             (events)
  );

  assign lookup_laddr = '0;

  // WRITE DATA
  // Every write slot holds the same bytes: the lowest eight bytes of the line.
  localparam strb_t WriteStrb = strb_t'(8'hff);
  localparam line_t WriteLine = {LineBytes{8'h5a}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdb_data_valid <= 1'b0;
    end else begin
      wdb_data_valid <= wdb_rd_valid;
    end
  end

  assign wdb_data = '{line: WriteLine, strb: WriteStrb};

  // RECORDS
  logic [Entries-1:0] read_sent;
  int unsigned comp_count;
  comp_in_t comp_seen;
  int unsigned return_count;
  fill_ret_t return_seen;
  int unsigned write_count;
  int unsigned part_count;
  int unsigned err_count;
  err_log_t err_seen;
  int unsigned late_count;
  int unsigned failed_count;
  int unsigned fill_count;
  int unsigned credit_count;
  int unsigned issue_count;

  task automatic clear_records();
    comp_count   = 0;
    return_count = 0;
    write_count  = 0;
    part_count   = 0;
    err_count    = 0;
    late_count   = 0;
    failed_count = 0;
    fill_count   = 0;
    credit_count = 0;
    issue_count  = 0;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_req_valid && rd_req_ready) read_sent[rd_req.mshr] = 1'b1;
      if (comp_valid) begin
        comp_count++;
        comp_seen = comp;
      end
      if (fill_ret_valid) begin
        return_count++;
        return_seen = fill_ret;
      end
      if (wdb_rd_valid) write_count++;
      if (wb_part_valid) part_count++;
      if (err_valid) begin
        err_count++;
        err_seen = err;
      end
      if (events.pf_late) late_count++;
      if (events.pf_failed) failed_count++;
      if (events.fill) fill_count++;
      credit_count += credit_return;
    end
  end

  // READ ISSUE REFERENCE
  // Every read handed over counts, in handshake order, unless its entry is a prefetch that
  // no demand has joined before the handshake. A join in the handshake cycle is too late.
  logic [Entries-1:0] unjoined;
  laddr_t issue_expected[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      unjoined = '0;
      issue_expected.delete();
    end else begin
      if (rd_req_valid && rd_req_ready && !unjoined[rd_req.mshr]) begin
        issue_expected.push_back(rd_req.laddr);
      end
      if (read_issue_valid) begin
        issue_count++;
        if (issue_expected.size() == 0) begin
          errors++;
          $error("read issue report of %h with no read to report", read_issue_laddr);
        end else if (issue_expected[0] != read_issue_laddr) begin
          errors++;
          $error("read issue report of %h, expected %h", read_issue_laddr, issue_expected[0]);
          void'(issue_expected.pop_front());
        end else begin
          void'(issue_expected.pop_front());
        end
      end
      if (req_valid) begin
        unjoined[req.idx] = req.alloc && req.prefetch;
      end
    end
  end

  // STIMULUS
  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  // Inputs change and outputs are read at the falling edge, so every task starts and ends
  // there.
  task automatic idle();
    req_valid     = 1'b0;
    req           = '0;
    rd_beat_valid = 1'b0;
    rd_beat       = '0;
    rd_req_ready  = 1'b1;
    fwd_valid     = 1'b0;
    fwd           = '0;
    cache_valid   = 1'b0;
    cache         = '0;
  endtask

  // One T3 request at the next rising edge. An allocation takes the free entry that the
  // unit shows now.
  task automatic send(input bit alloc, input bit prefetch, input laddr_t laddr,
                      input mshr_idx_t idx, input bit write, input rslot_t rslot,
                      input wslot_t wslot, input mshr_src_e src = SrcMemory,
                      input bit dirty = 1'b0);
    mshr_req_t next;
    next = '0;
    next.alloc = alloc;
    next.idx = idx;
    next.laddr = laddr;
    next.part = part_t'(2);
    next.src = src;
    next.dirty = dirty;
    next.write = write;
    next.rslot = rslot;
    next.wslot = wslot;
    next.prefetch = prefetch;
    req_valid = 1'b1;
    req = next;
    @(negedge clk);
    req_valid = 1'b0;
    req = '0;
  endtask

  task automatic allocate(input bit prefetch, input laddr_t laddr, output mshr_idx_t idx);
    check(free_valid, "no free entry");
    idx = free_idx;
    read_sent[idx] = 1'b0;
    send(1'b1, prefetch, laddr, idx, 1'b0, rslot_t'(1), '0);
  endtask

  // A demand allocation from another source, with one read or write target.
  task automatic allocate_from(input mshr_src_e src, input bit dirty, input bit write,
                               input laddr_t laddr, output mshr_idx_t idx);
    check(free_valid, "no free entry");
    idx = free_idx;
    read_sent[idx] = 1'b0;
    send(1'b1, 1'b0, laddr, idx, write, rslot_t'(write ? 0 : 2), wslot_t'(write ? 6 : 0), src,
         dirty);
  endtask

  // A line from the write-back buffer, held until the line buffers take it.
  task automatic forward(input mshr_idx_t idx, input line_t line, input bit error);
    bit taken;
    fwd_valid = 1'b1;
    fwd = '{mshr: idx, line: line, error: error};
    do begin
      taken = fwd_ready;
      @(negedge clk);
    end while (!taken);
    fwd_valid = 1'b0;
    fwd = '0;
  endtask

  // The old copy of a partial-write hit, read from the cache.
  task automatic cache_line(input mshr_idx_t idx, input line_t line, input bit error);
    cache_valid = 1'b1;
    cache = '{mshr: idx, line: line, error: error};
    @(negedge clk);
    cache_valid = 1'b0;
    cache = '0;
  endtask

  task automatic wait_read(input mshr_idx_t idx);
    for (int unsigned cycle = 0; cycle < WaitLimit && !read_sent[idx]; cycle++) begin
      @(negedge clk);
    end
    check(read_sent[idx], $sformatf("entry %0d sent no read", idx));
  endtask

  task automatic beat(input mshr_idx_t idx, input bit upper, input bit error, input beat_t data);
    bit taken;
    rd_beat_valid = 1'b1;
    rd_beat = '{mshr: idx, data: data, error: error, last: upper};
    do begin
      taken = rd_beat_ready;
      @(negedge clk);
    end while (!taken);
    rd_beat_valid = 1'b0;
    rd_beat = '0;
  endtask

  task automatic wait_free(input mshr_idx_t idx);
    for (int unsigned cycle = 0; cycle < WaitLimit && lines_valid[idx]; cycle++) begin
      @(negedge clk);
    end
    check(!lines_valid[idx], $sformatf("entry %0d never freed", idx));
    repeat (4) @(negedge clk);
  endtask

  task automatic show_busy(input laddr_t laddr, input bit shown);
    busy_valid[0] = shown;
    busy_laddr[0] = shown ? laddr : '0;
  endtask

  function automatic beat_t pattern(input laddr_t laddr, input bit upper);
    return {8{laddr_t'(laddr) ^ laddr_t'(upper ? 32'h00a5_0000 : 32'h0000_5a00)}};
  endfunction

  function automatic line_t fill_line(input laddr_t laddr);
    return {pattern(laddr, 1'b1), pattern(laddr, 1'b0)};
  endfunction

  function automatic line_t merged(input line_t line);
    line_t result;
    result = line;
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      if (WriteStrb[byte_index]) result[byte_index*8+:8] = WriteLine[byte_index*8+:8];
    end
    return result;
  endfunction

  task automatic expect_counts(input string name, input int unsigned comps,
                               input int unsigned returns, input int unsigned writes,
                               input int unsigned parts, input int unsigned logs,
                               input int unsigned late, input int unsigned failed);
    check(comp_count == comps, $sformatf("%s: %0d hand-offs, expected %0d", name, comp_count, comps
          ));
    check(return_count == returns, $sformatf(
          "%s: %0d returns, expected %0d", name, return_count, returns));
    check(write_count == writes, $sformatf(
          "%s: %0d write merges, expected %0d", name, write_count, writes));
    check(part_count == parts, $sformatf(
          "%s: %0d partial lines, expected %0d", name, part_count, parts));
    check(err_count == logs, $sformatf("%s: %0d error logs, expected %0d", name, err_count, logs));
    check(late_count == late, $sformatf("%s: %0d late events, expected %0d", name, late_count, late
          ));
    check(failed_count == failed, $sformatf(
          "%s: %0d failed events, expected %0d", name, failed_count, failed));
    check(fill_count == 1, $sformatf("%s: %0d fill events, expected 1", name, fill_count));
    check(credit_count == 1, $sformatf("%s: %0d credits returned, expected 1", name, credit_count));
  endtask

  task automatic expect_issues(input string name, input int unsigned issues);
    check(issue_count == issues, $sformatf(
          "%s: %0d read issue reports, expected %0d", name, issue_count, issues));
    check(issue_expected.size() == 0, $sformatf(
          "%s: %0d reads not reported", name, issue_expected.size()));
  endtask

  task automatic expect_clean(input string name, input bit clean);
    check(comp_seen.clean_fill == clean, $sformatf(
          "%s: hand-off with clean fill %0d, expected %0d", name, comp_seen.clean_fill, clean));
  endtask

  task automatic expect_handoff(input string name, input laddr_t laddr, input bit prefetch,
                                input bit dirty, input line_t line, input bit clean);
    expect_clean(name, clean);
    check(
        comp_seen.laddr == laddr && comp_seen.prefetch == prefetch &&
              comp_seen.dirty == dirty && comp_seen.line == line && !comp_seen.poison,
        $sformatf(
        "%s: hand-off of %h prefetch %0d dirty %0d, expected %h prefetch %0d dirty %0d%s",
        name,
        comp_seen.laddr,
        comp_seen.prefetch,
        comp_seen.dirty,
        laddr,
        prefetch,
        dirty,
        comp_seen.line == line ? "" : ", line differs"
        ));
  endtask

  // CASES
  // A prefetch that no demand meets fills by the fast path and hands off with the flag.
  task automatic case_alone();
    mshr_idx_t idx;
    laddr_t laddr = laddr_t'(32'h100);
    clear_records();
    allocate(1'b1, laddr, idx);
    wait_read(idx);
    beat(idx, 1'b0, 1'b0, pattern(laddr, 1'b0));
    beat(idx, 1'b1, 1'b0, pattern(laddr, 1'b1));
    wait_free(idx);
    expect_counts("alone", 1, 0, 0, 0, 0, 0, 0);
    expect_handoff("alone", laddr, 1'b1, 1'b0, fill_line(laddr), 1'b1);
    expect_issues("alone", 0);
  endtask

  // A pass of the line in the pipeline at the last beat forces the normal walk.
  task automatic case_alone_walked();
    mshr_idx_t idx;
    laddr_t laddr = laddr_t'(32'h180);
    clear_records();
    allocate(1'b1, laddr, idx);
    wait_read(idx);
    show_busy(laddr, 1'b1);
    beat(idx, 1'b0, 1'b0, pattern(laddr, 1'b0));
    beat(idx, 1'b1, 1'b0, pattern(laddr, 1'b1));
    repeat (3) @(negedge clk);
    show_busy(laddr, 1'b0);
    wait_free(idx);
    expect_counts("alone, walked", 1, 0, 0, 0, 0, 0, 0);
    expect_handoff("alone, walked", laddr, 1'b1, 1'b0, fill_line(laddr), 1'b1);
    expect_issues("alone, walked", 0);
  endtask

  // Two reads join, only the first is late, and the line is handed off as a demand fill.
  task automatic case_read_joins();
    mshr_idx_t idx;
    laddr_t laddr = laddr_t'(32'h200);
    clear_records();
    allocate(1'b1, laddr, idx);
    send(1'b0, 1'b0, laddr, idx, 1'b0, rslot_t'(5), '0);
    send(1'b0, 1'b0, laddr, idx, 1'b0, rslot_t'(6), '0);
    wait_read(idx);
    beat(idx, 1'b0, 1'b0, pattern(laddr, 1'b0));
    beat(idx, 1'b1, 1'b0, pattern(laddr, 1'b1));
    wait_free(idx);
    expect_counts("read joins", 1, 2, 0, 0, 0, 1, 0);
    expect_handoff("read joins", laddr, 1'b0, 1'b0, fill_line(laddr), 1'b1);
    expect_issues("read joins", 1);
    check(return_seen.rslot == rslot_t'(6) && !return_seen.error && return_seen.line == fill_line(
          laddr), "read joins: wrong last return");
  endtask

  // A partial write joins, so the line is dirty and not a prefetch.
  task automatic case_write_joins();
    mshr_idx_t idx;
    laddr_t laddr = laddr_t'(32'h300);
    clear_records();
    allocate(1'b1, laddr, idx);
    send(1'b0, 1'b0, laddr, idx, 1'b1, '0, wslot_t'(3));
    wait_read(idx);
    beat(idx, 1'b0, 1'b0, pattern(laddr, 1'b0));
    beat(idx, 1'b1, 1'b0, pattern(laddr, 1'b1));
    wait_free(idx);
    expect_counts("write joins", 1, 0, 1, 0, 0, 1, 0);
    expect_handoff("write joins", laddr, 1'b0, 1'b1, merged(fill_line(laddr)), 1'b0);
    expect_issues("write joins", 1);
  endtask

  // A failed fill with no target leaves no trace but the failed event and the credit.
  task automatic case_failed_alone(input bit lower_error);
    mshr_idx_t idx;
    laddr_t laddr = laddr_t'(lower_error ? 32'h480 : 32'h400);
    clear_records();
    allocate(1'b1, laddr, idx);
    wait_read(idx);
    beat(idx, 1'b0, lower_error, pattern(laddr, 1'b0));
    beat(idx, 1'b1, !lower_error, pattern(laddr, 1'b1));
    wait_free(idx);
    expect_counts("failed alone", 0, 0, 0, 0, 0, 0, 1);
    expect_issues("failed alone", 0);
  endtask

  // A read joined before the beats, so the failed fill is logged and answered.
  task automatic case_failed_joined();
    mshr_idx_t idx;
    laddr_t laddr = laddr_t'(32'h500);
    clear_records();
    allocate(1'b1, laddr, idx);
    send(1'b0, 1'b0, laddr, idx, 1'b0, rslot_t'(9), '0);
    wait_read(idx);
    beat(idx, 1'b0, 1'b0, pattern(laddr, 1'b0));
    beat(idx, 1'b1, 1'b1, pattern(laddr, 1'b1));
    wait_free(idx);
    expect_counts("failed, joined early", 0, 1, 0, 0, 1, 1, 0);
    expect_issues("failed, joined early", 1);
    check(err_seen.laddr == laddr && err_seen.kind == ErrFill, "failed, joined early: wrong log");
    check(return_seen.rslot == rslot_t'(9) && return_seen.error,
          "failed, joined early: wrong return");
  endtask

  // A pass already in the pipeline joins after the failed last beat. The log waits for the
  // walk, and the write reaches memory as a partial line.
  task automatic case_failed_joined_late();
    mshr_idx_t idx;
    laddr_t laddr = laddr_t'(32'h600);
    clear_records();
    allocate(1'b1, laddr, idx);
    wait_read(idx);
    show_busy(laddr, 1'b1);
    beat(idx, 1'b0, 1'b0, pattern(laddr, 1'b0));
    beat(idx, 1'b1, 1'b1, pattern(laddr, 1'b1));
    check(err_count == 0, "failed, joined late: logged before the join");
    send(1'b0, 1'b0, laddr, idx, 1'b1, '0, wslot_t'(4));
    @(negedge clk);
    show_busy(laddr, 1'b0);
    wait_free(idx);
    expect_counts("failed, joined late", 0, 0, 1, 1, 1, 1, 0);
    expect_issues("failed, joined late", 0);
    check(err_seen.laddr == laddr && err_seen.kind == ErrFill, "failed, joined late: wrong log");
    check(wb_part.laddr == laddr && wb_part.strb == WriteStrb,
          "failed, joined late: wrong partial line");
  endtask

  // A read joins in the cycle of the failed last beat.
  task automatic case_failed_join_at_beat();
    mshr_idx_t idx;
    laddr_t laddr = laddr_t'(32'h680);
    clear_records();
    allocate(1'b1, laddr, idx);
    wait_read(idx);
    show_busy(laddr, 1'b1);
    beat(idx, 1'b0, 1'b0, pattern(laddr, 1'b0));
    fork
      beat(idx, 1'b1, 1'b1, pattern(laddr, 1'b1));
      send(1'b0, 1'b0, laddr, idx, 1'b0, rslot_t'(11), '0);
    join
    @(negedge clk);
    show_busy(laddr, 1'b0);
    wait_free(idx);
    expect_counts("failed, joined at the beat", 0, 1, 0, 0, 1, 1, 0);
    expect_issues("failed, joined at the beat", 0);
    check(err_seen.laddr == laddr && return_seen.rslot == rslot_t'(11) && return_seen.error,
          "failed, joined at the beat: wrong log or return");
  endtask

  // A demand miss keeps its usual hand-off and log.
  task automatic case_demand();
    mshr_idx_t idx;
    laddr_t laddr = laddr_t'(32'h700);
    clear_records();
    allocate(1'b0, laddr, idx);
    wait_read(idx);
    beat(idx, 1'b0, 1'b0, pattern(laddr, 1'b0));
    beat(idx, 1'b1, 1'b1, pattern(laddr, 1'b1));
    wait_free(idx);
    expect_counts("demand, failed", 0, 1, 0, 0, 1, 0, 0);
    expect_issues("demand, failed", 1);
  endtask

  // CLEAN FILLS AND READ ISSUES
  // A demand read miss filled from memory is a clean fill, by the fast path or a walk.
  task automatic case_demand_clean(input bit walked);
    mshr_idx_t idx;
    string name;
    laddr_t laddr = laddr_t'(walked ? 32'h880 : 32'h800);
    name = walked ? "demand, walked" : "demand";
    clear_records();
    allocate(1'b0, laddr, idx);
    wait_read(idx);
    show_busy(laddr, walked);
    beat(idx, 1'b0, 1'b0, pattern(laddr, 1'b0));
    beat(idx, 1'b1, 1'b0, pattern(laddr, 1'b1));
    repeat (3) @(negedge clk);
    show_busy(laddr, 1'b0);
    wait_free(idx);
    expect_counts(name, 1, 1, 0, 0, 0, 0, 0);
    expect_handoff(name, laddr, 1'b0, 1'b0, fill_line(laddr), 1'b1);
    expect_issues(name, 1);
  endtask

  // A line forwarded from the write-back buffer is never a clean fill, poisoned or not.
  task automatic case_forwarded(input bit error);
    mshr_idx_t idx;
    string name;
    laddr_t laddr = laddr_t'(error ? 32'h980 : 32'h900);
    line_t line = ~fill_line(laddr);
    name = error ? "forwarded, poisoned" : "forwarded";
    clear_records();
    allocate_from(SrcWbuf, 1'b0, 1'b0, laddr, idx);
    forward(idx, line, error);
    wait_free(idx);
    check(comp_count == 1 && return_count == 1 && credit_count == 1 && fill_count == 0, $sformatf(
          "%s: %0d hand-offs, %0d returns, %0d credits, %0d fills, expected 1, 1, 1, 0",
          name,
          comp_count,
          return_count,
          credit_count,
          fill_count
          ));
    check(
        comp_seen.laddr == laddr && comp_seen.line == line && comp_seen.poison == error &&
              comp_seen.dirty == error && !comp_seen.prefetch && return_seen.error == error,
        $sformatf("%s: wrong hand-off or return", name));
    expect_clean(name, 1'b0);
    expect_issues(name, 0);
  endtask

  // A partial-write hit merges into the old copy from the cache. A bad dirty copy is
  // poisoned, and a bad clean one is read again from memory.
  task automatic case_cached(input bit dirty, input bit error);
    mshr_idx_t idx;
    string name;
    bit refetch;
    laddr_t laddr = laddr_t'(32'ha00 + 32'h40 * {dirty, error});
    line_t old_line = ~fill_line(laddr);
    refetch = error && !dirty;
    name = $sformatf("cached, dirty %0d, error %0d", dirty, error);
    clear_records();
    allocate_from(SrcCache, dirty, 1'b1, laddr, idx);
    cache_line(idx, old_line, error);
    if (refetch) begin
      wait_read(idx);
      beat(idx, 1'b0, 1'b0, pattern(laddr, 1'b0));
      beat(idx, 1'b1, 1'b0, pattern(laddr, 1'b1));
    end
    wait_free(idx);
    check(comp_count == 1 && write_count == 1 && credit_count == 1 && fill_count == refetch,
          $sformatf(
          "%s: %0d hand-offs, %0d merges, %0d credits, %0d fills",
          name,
          comp_count,
          write_count,
          credit_count,
          fill_count
          ));
    check(
        comp_seen.laddr == laddr && comp_seen.dirty &&
              comp_seen.poison == (error && dirty) &&
              comp_seen.line == merged(
        refetch ? fill_line(laddr) : old_line), $sformatf("%s: wrong hand-off", name));
    expect_clean(name, 1'b0);
    expect_issues(name, refetch);
  endtask

  // A cache-source entry with a read target alone, which the tag pipeline never makes, shows
  // that a refetch is not a clean fill even without a merged write.
  task automatic case_refetch_read();
    mshr_idx_t idx;
    laddr_t laddr = laddr_t'(32'hb00);
    clear_records();
    allocate_from(SrcCache, 1'b0, 1'b0, laddr, idx);
    cache_line(idx, ~fill_line(laddr), 1'b1);
    wait_read(idx);
    beat(idx, 1'b0, 1'b0, pattern(laddr, 1'b0));
    beat(idx, 1'b1, 1'b0, pattern(laddr, 1'b1));
    wait_free(idx);
    expect_counts("refetch, read only", 1, 1, 0, 0, 0, 0, 0);
    check(comp_seen.laddr == laddr && comp_seen.line == fill_line(laddr
          ) && !comp_seen.dirty && !comp_seen.poison, "refetch, read only: wrong hand-off");
    expect_clean("refetch, read only", 1'b0);
    expect_issues("refetch, read only", 1);
  endtask

  // The read request waits for the queue. A read that joins before the handshake makes the
  // read count, and one that joins in the handshake cycle does not.
  task automatic case_join_at_issue(input bit same_cycle);
    mshr_idx_t idx;
    string name;
    laddr_t laddr = laddr_t'(same_cycle ? 32'hc80 : 32'hc00);
    name = same_cycle ? "join at the handshake" : "join before the handshake";
    clear_records();
    rd_req_ready = 1'b0;
    allocate(1'b1, laddr, idx);
    for (int unsigned cycle = 0; cycle < WaitLimit && !rd_req_valid; cycle++) begin
      @(negedge clk);
    end
    check(rd_req_valid && rd_req.mshr == idx, $sformatf("%s: no read request", name));
    repeat (2) @(negedge clk);
    if (same_cycle) begin
      rd_req_ready = 1'b1;
      send(1'b0, 1'b0, laddr, idx, 1'b0, rslot_t'(7), '0);
    end else begin
      send(1'b0, 1'b0, laddr, idx, 1'b0, rslot_t'(7), '0);
      rd_req_ready = 1'b1;
    end
    wait_read(idx);
    beat(idx, 1'b0, 1'b0, pattern(laddr, 1'b0));
    beat(idx, 1'b1, 1'b0, pattern(laddr, 1'b1));
    wait_free(idx);
    expect_counts(name, 1, 1, 0, 0, 0, 1, 0);
    expect_handoff(name, laddr, 1'b0, 1'b0, fill_line(laddr), 1'b1);
    expect_issues(name, same_cycle ? 0 : 1);
  endtask

  // Demand and prefetch misses side by side while the queue stalls at random: the reports
  // keep the order of the handshakes and leave out the unjoined prefetches.
  task automatic case_issue_order();
    mshr_idx_t idx[6];
    laddr_t laddr[6];
    bit prefetch[6];
    clear_records();
    for (int unsigned miss = 0; miss < 6; miss++) begin
      laddr[miss] = laddr_t'(32'hd00 + 32'h40 * miss);
      prefetch[miss] = miss % 3 == 1;
      rd_req_ready = $urandom_range(1);
      allocate(prefetch[miss], laddr[miss], idx[miss]);
    end
    for (int unsigned cycle = 0; cycle < 60; cycle++) begin
      rd_req_ready = $urandom_range(1);
      @(negedge clk);
    end
    rd_req_ready = 1'b1;
    for (int unsigned miss = 0; miss < 6; miss++) begin
      wait_read(idx[miss]);
      beat(idx[miss], 1'b0, 1'b0, pattern(laddr[miss], 1'b0));
      beat(idx[miss], 1'b1, 1'b0, pattern(laddr[miss], 1'b1));
    end
    for (int unsigned miss = 0; miss < 6; miss++) begin
      wait_free(idx[miss]);
    end
    check(comp_count == 6 && credit_count == 6, "issue order: not every line handed off");
    expect_issues("issue order", 4);
  endtask

  // SEQUENCE
  initial begin
    errors = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    read_sent  = '0;
    busy_valid = '0;
    busy_laddr = '0;
    idle();
    clear_records();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case_alone();
    case_alone_walked();
    case_read_joins();
    case_write_joins();
    case_failed_alone(1'b0);
    case_failed_alone(1'b1);
    case_failed_joined();
    case_failed_joined_late();
    case_failed_join_at_beat();
    case_demand();
    case_demand_clean(1'b0);
    case_demand_clean(1'b1);
    case_forwarded(1'b0);
    case_forwarded(1'b1);
    case_cached(1'b0, 1'b0);
    case_cached(1'b1, 1'b0);
    case_cached(1'b0, 1'b1);
    case_cached(1'b1, 1'b1);
    case_refetch_read();
    case_join_at_issue(1'b0);
    case_join_at_issue(1'b1);
    case_issue_order();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
