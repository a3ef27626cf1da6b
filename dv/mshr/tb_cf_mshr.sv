`include "cf_typedef.svh"

// Directed testbench of cf_mshr: prefetch entries, clean fills, the read issue report and atomics.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module tb_cf_mshr;
  import cf_pkg::*;

  localparam cf_cfg_t Cfg = CfDefaultCfg;
  `CF_TYPEDEF_ALL(Cfg)

  localparam int unsigned Entries = Cfg.Mshrs;
  localparam int unsigned LineAddrWidth = line_addr_width(Cfg);
  localparam int unsigned SetWidth = set_width(Cfg);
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
  logic comp_ready;
  comp_in_t comp;
  logic fill_ret_valid;
  logic ret_ready;
  fill_ret_t fill_ret;
  logic wdb_rd_valid;
  logic [WslotWidth-1:0] wdb_rd_wslot;
  logic wdb_data_valid;
  wdata_t wdb_data;
  logic wslot_release_valid;
  logic [WslotWidth-1:0] wslot_release;
  logic atomic_done_valid;
  atomic_done_t atomic_done;
  logic wb_part_next_valid;
  laddr_t wb_part_next_laddr;
  logic wb_part_valid;
  wb_part_t wb_part;
  logic [Entries-1:0] busy;
  logic [Entries-1:0] dirty_copy;
  logic [Entries-1:0][SetWidth-1:0] dirty_copy_set;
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
      .comp_ready_i         (comp_ready),
      .comp_o               (comp),
      .fill_ret_valid_o     (fill_ret_valid),
      .fill_ret_ready_i     (ret_ready),
      .fill_ret_o           (fill_ret),
      .wdb_rd_valid_o       (wdb_rd_valid),
      .wdb_rd_ready_i       (1'b1),
      .wdb_rd_wslot_o       (wdb_rd_wslot),
      .wdb_rd_data_valid_i  (wdb_data_valid),
      .wdb_rd_data_i        (wdb_data),
      .wslot_release_valid_o(wslot_release_valid),
      .wslot_release_o      (wslot_release),
      .atomic_done_valid_o  (atomic_done_valid),
      .atomic_done_o        (atomic_done),
      .wb_part_next_valid_o (wb_part_next_valid),
      .wb_part_next_laddr_o (wb_part_next_laddr),
      .wb_part_valid_o      (wb_part_valid),
      .wb_part_ready_i      (1'b1),
      .wb_part_o            (wb_part),
      .busy_o               (busy),
      .dirty_copy_o         (dirty_copy),
      .dirty_copy_set_o     (dirty_copy_set),
      .err_valid_o          (err_valid),
      .err_o                (err),
      .events_o             (events)
  );

  assign lookup_laddr = '0;

  // WRITE DATA
  // A write slot holds the lowest eight bytes of the line unless a case loads it. The data is
  // unknown outside the cycle after a read.
  localparam strb_t WriteStrb = strb_t'(8'hff);
  localparam line_t WriteLine = {LineBytes{8'h5a}};

  line_t slot_line[Cfg.WriteSlots];
  strb_t slot_strb[Cfg.WriteSlots];
  atomic_t slot_atomic[Cfg.WriteSlots];
  wslot_t read_wslot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdb_data_valid <= 1'b0;
    end else begin
      wdb_data_valid <= wdb_rd_valid;
      read_wslot <= wdb_rd_wslot;
    end
  end

  always_comb begin
    wdb_data = 'x;
    if (wdb_data_valid) begin
      wdb_data.line = slot_line[read_wslot];
      wdb_data.strb = slot_strb[read_wslot];
      wdb_data.atomic = slot_atomic[read_wslot];
    end
  end

  task automatic reset_slots();
    for (int unsigned slot = 0; slot < Cfg.WriteSlots; slot++) begin
      slot_line[slot] = WriteLine;
      slot_strb[slot] = WriteStrb;
      slot_atomic[slot] = '0;
    end
  endtask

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
      if (comp_valid && comp_ready) begin
        comp_count++;
        comp_seen = comp;
      end
      if (fill_ret_valid && ret_ready) begin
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

  // DIRTY COPY REFERENCE
  // An entry allocated with the cache as its source and a dirty copy shows the flag until it
  // is freed, and its hand-off to the compressor carries it. Every valid entry shows the line
  // it was allocated for, and an entry with the flag shows that line's set.
  logic [Entries-1:0] copy_expected;
  laddr_t [Entries-1:0] line_expected;
  bit copy_of_line[laddr_t];
  int unsigned copy_cycles;
  int unsigned copy_handoffs;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_expected = '0;
      copy_of_line.delete();
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (dirty_copy[entry] !== (busy[entry] && copy_expected[entry])) begin
          errors++;
          $error("entry %0d shows dirty copy %b, expected %b", entry, dirty_copy[entry],
                 busy[entry] && copy_expected[entry]);
        end
      end
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (lines_valid[entry] && lines_laddr[entry] !== line_expected[entry]) begin
          errors++;
          $error("entry %0d shows line %h, allocated for %h", entry, lines_laddr[entry],
                 line_expected[entry]);
        end
        if (dirty_copy[entry] &&
            dirty_copy_set[entry] !== line_expected[entry][LineIndexWidth+:SetWidth]) begin
          errors++;
          $error("entry %0d shows dirty copy set %0d, its line %h is in set %0d", entry,
                 dirty_copy_set[entry], line_expected[entry],
                 line_expected[entry][LineIndexWidth+:SetWidth]);
        end
      end
      if (dirty_copy != '0) copy_cycles++;
      if (comp_valid && comp_ready) begin
        bit expected;
        expected = copy_of_line.exists(comp.laddr) && copy_of_line[comp.laddr];
        if (comp.dirty_copy !== expected) begin
          errors++;
          $error("hand-off of %h with dirty copy %b, expected %b", comp.laddr, comp.dirty_copy,
                 expected);
        end
        copy_handoffs += int'(expected);
      end
      if (req_valid && req.alloc) begin
        copy_expected[req.idx] = req.src == SrcCache && req.dirty;
        line_expected[req.idx] = req.laddr;
        copy_of_line[req.laddr] = req.src == SrcCache && req.dirty;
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
    comp_ready    = 1'b1;
    ret_ready     = 1'b1;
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

  // Back-to-back beats with a pass of the line in one busy stage. A pass in T1 at the last
  // beat alone is one granted at the first beat, and a pass in a later stage was already in
  // the pipeline at the first beat. Either keeps the fill off the fast path, and with no pass
  // the fill takes it.
  int unsigned fast_fills;

  always @(posedge clk) begin
    if (u_mshr.beat_take && u_mshr.beat_fast) fast_fills++;
  end

  task automatic case_busy_stage(input int unsigned stage, input bit shown, input bit last_only);
    mshr_idx_t idx;
    laddr_t laddr;
    int unsigned fast_before;
    string name;
    laddr = laddr_t'(32'h4000 + 32'h40 * stage + 32'h400 * last_only + 32'h800 * shown);
    name = $sformatf("busy stage %0d, shown %0d, at the last beat only %0d", stage, shown,
                     last_only);
    clear_records();
    allocate(1'b1, laddr, idx);
    wait_read(idx);
    fast_before = fast_fills;
    if (shown && !last_only) begin
      busy_valid[stage] = 1'b1;
      busy_laddr[stage] = laddr;
    end
    beat(idx, 1'b0, 1'b0, pattern(laddr, 1'b0));
    if (shown && last_only) begin
      busy_valid[stage] = 1'b1;
      busy_laddr[stage] = laddr;
    end
    beat(idx, 1'b1, 1'b0, pattern(laddr, 1'b1));
    repeat (2) @(negedge clk);
    busy_valid[stage] = 1'b0;
    busy_laddr[stage] = '0;
    wait_free(idx);
    expect_counts(name, 1, 0, 0, 0, 0, 0, 0);
    expect_handoff(name, laddr, 1'b1, 1'b0, fill_line(laddr), 1'b1);
    check(fast_fills - fast_before == int'(!shown), $sformatf("%s: %0d fast fills, expected %0d",
          name, fast_fills - fast_before, int'(!shown)));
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

  // ATOMIC REFERENCE
  // One atomic on a line, byte by byte from the interface note.
  function automatic line_t atomic_reference(input line_t line, input line_t data,
                                             input atomic_t fields);
    int unsigned outbound;
    int unsigned length;
    int unsigned base;
    int unsigned swap_base;
    logic [63:0] old_number;
    logic [63:0] operand;
    logic [63:0] result;
    logic [63:0] sign;
    logic [63:0] keep;
    bit match;
    bit less_signed;
    bit less_unsigned;
    line_t next;
    next = line;
    base = fields.offset;
    outbound = 1 << fields.size;
    length = fields.kind == AtomicCompare ? outbound / 2 : outbound;
    if (fields.kind == AtomicCompare) begin
      swap_base = base % outbound == 0 ? base + length : base - length;
      match = 1'b1;
      for (int unsigned i = 0; i < length; i++) begin
        if (line[(base+i)*8+:8] != data[(base+i)*8+:8]) match = 1'b0;
      end
      if (match) begin
        for (int unsigned i = 0; i < length; i++) next[(base+i)*8+:8] = data[(swap_base+i)*8+:8];
      end
      return next;
    end
    old_number = '0;
    operand = '0;
    for (int unsigned i = 0; i < length; i++) begin
      int unsigned shift;
      shift = fields.big_endian ? 8 * (length - 1 - i) : 8 * i;
      old_number |= 64'(line[(base+i)*8+:8]) << shift;
      operand |= 64'(data[(base+i)*8+:8]) << shift;
    end
    keep = length == 8 ? '1 : (64'd1 << (8 * length)) - 1;
    sign = 64'd1 << (8 * length - 1);
    less_unsigned = old_number < operand;
    less_signed = (old_number ^ sign) < (operand ^ sign);
    if (fields.kind == AtomicSwap) begin
      result = operand;
    end else begin
      case (fields.op)
        AtomicAdd:  result = old_number + operand;
        AtomicClr:  result = old_number & ~operand;
        AtomicEor:  result = old_number ^ operand;
        AtomicSet:  result = old_number | operand;
        AtomicSmax: result = less_signed ? operand : old_number;
        AtomicSmin: result = less_signed ? old_number : operand;
        AtomicUmax: result = less_unsigned ? operand : old_number;
        default:    result = less_unsigned ? old_number : operand;
      endcase
    end
    result &= keep;
    for (int unsigned i = 0; i < length; i++) begin
      int unsigned shift;
      shift = fields.big_endian ? 8 * (length - 1 - i) : 8 * i;
      next[(base+i)*8+:8] = result[shift+:8];
    end
    return next;
  endfunction

  function automatic atomic_t atomic_fields(input atomic_kind_e kind, input atomic_op_e op,
                                            input bit big_endian, input int unsigned size,
                                            input int unsigned offset);
    atomic_t fields;
    fields.kind = kind;
    fields.op = op;
    fields.big_endian = big_endian;
    fields.size = 3'(size);
    fields.offset = LineOffsetWidth'(offset);
    return fields;
  endfunction

  function automatic line_t random_line();
    line_t line;
    for (int unsigned word = 0; word < LineBytes / 4; word++) begin
      line[word*32+:32] = $urandom;
    end
    return line;
  endfunction

  // A legal atomic of any type at a random place.
  function automatic atomic_t random_atomic();
    atomic_kind_e kind;
    int unsigned size;
    int unsigned length;
    kind = atomic_kind_e'($urandom_range(3));
    size = kind == AtomicCompare ? $urandom_range(5, 1) : $urandom_range(3);
    length = kind == AtomicCompare ? (1 << size) / 2 : 1 << size;
    return atomic_fields(kind, atomic_op_e'($urandom_range(7)), 1'($urandom_range(1)), size,
                         $urandom_range(LineBytes / length - 1) * length);
  endfunction

  // An atomic slot holds random data and strobes, since atomics ignore the strobes.
  task automatic load_atomic(input int unsigned slot, input atomic_t fields);
    slot_line[slot] = random_line();
    slot_strb[slot] = {$urandom, $urandom};
    slot_atomic[slot] = fields;
  endtask

  task automatic load_write(input int unsigned slot, input strb_t strb);
    slot_line[slot] = random_line();
    slot_strb[slot] = strb;
    slot_atomic[slot] = '0;
  endtask

  // Makes the compare value of a Compare slot equal to the location in the given line.
  task automatic make_match(input int unsigned slot, input line_t line);
    int unsigned length;
    int unsigned base;
    length = (1 << slot_atomic[slot].size) / 2;
    base = slot_atomic[slot].offset;
    for (int unsigned i = 0; i < length; i++) begin
      slot_line[slot][(base+i)*8+:8] = line[(base+i)*8+:8];
    end
  endtask

  // WALK MODEL
  typedef enum {
    TargetRead,
    TargetWrite,
    TargetAtomic
  } target_kind_e;

  typedef struct {
    target_kind_e kind;
    int unsigned rslot;
    int unsigned wslot;
  } target_spec_t;

  typedef struct {
    line_t line;
    bit error;
  } return_expect_t;

  typedef struct {
    line_t line;
    bit dirty;
    bit poison;
  } comp_expect_t;

  typedef struct {
    line_t line;
    strb_t strb;
  } part_expect_t;

  bit model_on;  // the atomic cases check every observation against the model
  return_expect_t return_expected[int unsigned];
  bit done_expected[int unsigned];
  comp_expect_t comp_expected[laddr_t];
  part_expect_t part_expected[laddr_t];
  bit atomic_rslot[int unsigned];
  int unsigned performed_expected;
  int unsigned atomic_error_expected;
  int unsigned performed_seen;
  int unsigned atomic_error_seen;
  int unsigned done_seen;
  int unsigned held_returns;
  int unsigned waited_feeds;
  int unsigned cycle;
  int unsigned done_cycles[$];

  function automatic target_spec_t target(input target_kind_e kind, input int unsigned rslot,
                                          input int unsigned wslot);
    target_spec_t spec;
    spec.kind = kind;
    spec.rslot = rslot;
    spec.wslot = wslot;
    return spec;
  endfunction

  function automatic line_t merge_write(input line_t line, input int unsigned slot);
    line_t result;
    result = line;
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      if (slot_strb[slot][byte_index]) result[byte_index*8+:8] = slot_line[slot][byte_index*8+:8];
    end
    return result;
  endfunction

  // The line after the given targets when nothing fails.
  function automatic line_t line_after(input line_t line, input target_spec_t targets[$]);
    line_t current;
    current = line;
    foreach (targets[index]) begin
      if (targets[index].kind == TargetWrite) begin
        current = merge_write(current, targets[index].wslot);
      end else if (targets[index].kind == TargetAtomic) begin
        current = atomic_reference(current, slot_line[targets[index].wslot],
                                   slot_atomic[targets[index].wslot]);
      end
    end
    return current;
  endfunction

  // Expected returns, completions and the hand-off of one entry, walked in target order.
  task automatic expect_walk(input laddr_t laddr, input line_t line, input bit fill_error,
                             input bit poison, input bit source_dirty,
                             input target_spec_t targets[$]);
    line_t current;
    strb_t strb;
    bit error;
    bit plain;
    bit dirty;
    current = line;
    strb = '0;
    error = fill_error || poison;
    plain = 1'b0;
    dirty = source_dirty || poison;
    foreach (targets[index]) begin
      int unsigned rslot;
      int unsigned wslot;
      rslot = targets[index].rslot;
      wslot = targets[index].wslot;
      case (targets[index].kind)
        TargetRead: begin
          return_expected[rslot] = '{line: current, error: error};
        end
        TargetWrite: begin
          plain = 1'b1;
          dirty = 1'b1;
          current = merge_write(current, wslot);
          strb |= slot_strb[wslot];
        end
        default: begin
          dirty = 1'b1;
          atomic_rslot[rslot] = 1'b1;
          if (slot_atomic[wslot].kind != AtomicStore) begin
            return_expected[rslot] = '{line: current, error: error};
          end
          done_expected[wslot] = error;
          if (error) begin
            atomic_error_expected++;
          end else begin
            performed_expected++;
            current = atomic_reference(current, slot_line[wslot], slot_atomic[wslot]);
          end
        end
      endcase
    end
    if (fill_error) begin
      if (plain) part_expected[laddr] = '{line: current, strb: strb};
    end else begin
      comp_expected[laddr] = '{line: current, dirty: dirty, poison: poison};
    end
  endtask

  task automatic clear_model();
    return_expected.delete();
    done_expected.delete();
    comp_expected.delete();
    part_expected.delete();
    atomic_rslot.delete();
    performed_expected = 0;
    atomic_error_expected = 0;
    performed_seen = 0;
    atomic_error_seen = 0;
    done_seen = 0;
    held_returns = 0;
    waited_feeds = 0;
    done_cycles.delete();
    clear_records();
  endtask

  task automatic expect_model(input string name, input int unsigned entries);
    repeat (4) @(negedge clk);
    check(return_expected.num() == 0, $sformatf("%s: %0d returns missing", name,
          return_expected.num()));
    check(done_expected.num() == 0, $sformatf("%s: %0d completions missing", name,
          done_expected.num()));
    check(comp_expected.num() == 0, $sformatf("%s: %0d hand-offs missing", name,
          comp_expected.num()));
    check(part_expected.num() == 0, $sformatf("%s: %0d partial lines missing", name,
          part_expected.num()));
    check(performed_seen == performed_expected && atomic_error_seen == atomic_error_expected,
          $sformatf("%s: %0d performed and %0d error events, expected %0d and %0d", name,
          performed_seen, atomic_error_seen, performed_expected, atomic_error_expected));
    check(credit_count == entries, $sformatf("%s: %0d credits returned, expected %0d", name,
          credit_count, entries));
    check(lines_valid == '0, $sformatf("%s: entries left valid", name));
  endtask

  // Every observation must be expected. Returns and hand-offs of failed fills are checked for
  // the error alone, and partial lines on their strobed bytes.
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
    end else begin
      cycle++;
      if (fill_ret_valid && ret_ready && model_on) begin
        if (!return_expected.exists(fill_ret.rslot)) begin
          errors++;
          $error("return to slot %0d not expected", fill_ret.rslot);
        end else begin
          return_expect_t expected;
          expected = return_expected[fill_ret.rslot];
          if (fill_ret.error != expected.error || !expected.error && fill_ret.line != expected.line) begin
            errors++;
            $error("return to slot %0d: error %0d, expected %0d%s", fill_ret.rslot, fill_ret.error,
                   expected.error, fill_ret.line == expected.line ? "" : ", line differs");
          end
          return_expected.delete(fill_ret.rslot);
        end
      end
      if (fill_ret_valid && !ret_ready && atomic_rslot.exists(fill_ret.rslot)) held_returns++;
      if (atomic_done_valid) begin
        done_seen++;
        done_cycles.push_back(cycle);
        if (!done_expected.exists(atomic_done.wslot)) begin
          errors++;
          $error("completion of write slot %0d not expected", atomic_done.wslot);
        end else begin
          if (atomic_done.error != done_expected[atomic_done.wslot]) begin
            errors++;
            $error("completion of write slot %0d: error %0d, expected %0d", atomic_done.wslot,
                   atomic_done.error, done_expected[atomic_done.wslot]);
          end
          done_expected.delete(atomic_done.wslot);
        end
      end
      if (comp_valid && comp_ready && model_on) begin
        if (!comp_expected.exists(comp.laddr)) begin
          errors++;
          $error("hand-off of %h not expected", comp.laddr);
        end else begin
          comp_expect_t expected;
          expected = comp_expected[comp.laddr];
          if (comp.line != expected.line || comp.dirty != expected.dirty ||
              comp.poison != expected.poison || comp.clean_fill || comp.prefetch || comp.ack) begin
            errors++;
            $error("hand-off of %h: dirty %0d poison %0d clean %0d, expected %0d %0d 0%s",
                   comp.laddr, comp.dirty, comp.poison, comp.clean_fill, expected.dirty,
                   expected.poison, comp.line == expected.line ? "" : ", line differs");
          end
          comp_expected.delete(comp.laddr);
        end
      end
      if (wb_part_valid && model_on) begin
        if (!part_expected.exists(wb_part.laddr)) begin
          errors++;
          $error("partial line of %h not expected", wb_part.laddr);
        end else begin
          part_expect_t expected;
          bit same;
          expected = part_expected[wb_part.laddr];
          same = wb_part.strb == expected.strb;
          for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
            if (expected.strb[byte_index] &&
                wb_part.line[byte_index*8+:8] != expected.line[byte_index*8+:8]) same = 1'b0;
          end
          if (!same) begin
            errors++;
            $error("partial line of %h differs", wb_part.laddr);
          end
          part_expected.delete(wb_part.laddr);
        end
      end
      if (events.atomic_performed) performed_seen++;
      if (events.atomic_error) atomic_error_seen++;
      if (u_mshr.u_walker.at_data_q && !u_mshr.u_walker.walk_error_q &&
          !u_mshr.u_walker.atomic_ready_i) begin
        waited_feeds++;
      end
    end
  end

  // Random readiness of cf_comp and the return port while stall is set. Long stalls hold
  // cf_comp off for eight cycles of every ten, so the hand-off register stays full.
  bit stall;
  bit long_stall;

  always @(negedge clk) begin
    if (stall) begin
      comp_ready = $urandom_range(2) != 0;
      ret_ready  = $urandom_range(3) != 0;
    end
    if (long_stall) begin
      comp_ready = cycle % 10 >= 8;
    end
  end

  task automatic stop_stall();
    stall = 1'b0;
    long_stall = 1'b0;
    comp_ready = 1'b1;
    ret_ready = 1'b1;
  endtask

  // ATOMIC CASES
  task automatic send_target(input bit alloc, input laddr_t laddr, input mshr_idx_t idx,
                             input target_spec_t spec, input mshr_src_e src, input bit dirty);
    mshr_req_t next;
    next = '0;
    next.alloc = alloc;
    next.idx = idx;
    next.laddr = laddr;
    next.part = part_t'(1);
    next.src = src;
    next.dirty = dirty;
    next.write = spec.kind != TargetRead;
    next.atomic = spec.kind == TargetAtomic;
    next.rslot = rslot_t'(spec.rslot);
    next.wslot = wslot_t'(spec.wslot);
    req_valid = 1'b1;
    req = next;
    @(negedge clk);
    req_valid = 1'b0;
    req = '0;
  endtask

  // The first target comes with the allocation, the others join.
  task automatic open_entry(input mshr_src_e src, input bit dirty, input laddr_t laddr,
                            input target_spec_t targets[$], output mshr_idx_t idx);
    check(free_valid, "no free entry");
    idx = free_idx;
    read_sent[idx] = 1'b0;
    foreach (targets[index]) begin
      send_target(index == 0, laddr, idx, targets[index], src, dirty);
    end
  endtask

  task automatic fill(input mshr_idx_t idx, input line_t line, input bit lower_error,
                      input bit upper_error);
    wait_read(idx);
    beat(idx, 1'b0, lower_error, line[0+:BeatBits]);
    beat(idx, 1'b1, upper_error, line[BeatBits+:BeatBits]);
  endtask

  // One atomic alone on a cached line, for a spread of types, sizes, offsets and orders.
  task automatic case_atomic_alone();
    atomic_t list[$];
    list.push_back(atomic_fields(AtomicLoad, AtomicAdd, 1'b0, 3, 8));
    list.push_back(atomic_fields(AtomicLoad, AtomicAdd, 1'b1, 2, 52));
    list.push_back(atomic_fields(AtomicStore, AtomicSmax, 1'b1, 2, 36));
    list.push_back(atomic_fields(AtomicStore, AtomicSmin, 1'b0, 3, 56));
    list.push_back(atomic_fields(AtomicLoad, AtomicUmax, 1'b1, 3, 24));
    list.push_back(atomic_fields(AtomicLoad, AtomicUmin, 1'b0, 0, 17));
    list.push_back(atomic_fields(AtomicLoad, AtomicClr, 1'b0, 2, 20));
    list.push_back(atomic_fields(AtomicStore, AtomicEor, 1'b1, 3, 0));
    list.push_back(atomic_fields(AtomicLoad, AtomicSet, 1'b0, 1, 46));
    list.push_back(atomic_fields(AtomicSwap, AtomicAdd, 1'b0, 1, 62));
    list.push_back(atomic_fields(AtomicSwap, AtomicAdd, 1'b0, 3, 32));
    list.push_back(atomic_fields(AtomicCompare, AtomicAdd, 1'b0, 5, 32));
    list.push_back(atomic_fields(AtomicCompare, AtomicAdd, 1'b0, 5, 16));
    list.push_back(atomic_fields(AtomicCompare, AtomicAdd, 1'b0, 2, 6));
    list.push_back(atomic_fields(AtomicCompare, AtomicAdd, 1'b0, 1, 41));
    list.push_back(atomic_fields(AtomicCompare, AtomicAdd, 1'b0, 4, 8));
    clear_model();
    foreach (list[index]) begin
      mshr_idx_t idx;
      laddr_t laddr;
      line_t old_line;
      target_spec_t targets[$];
      laddr = laddr_t'(32'h1000 + 32'h40 * index);
      old_line = random_line();
      load_atomic(1, list[index]);
      if (list[index].kind == AtomicCompare && index % 2 == 1) make_match(1, old_line);
      targets = '{target(TargetAtomic, 30, 1)};
      expect_walk(laddr, old_line, 1'b0, 1'b0, 1'b0, targets);
      open_entry(SrcCache, 1'b0, laddr, targets, idx);
      cache_line(idx, old_line, 1'b0);
      wait_free(idx);
    end
    expect_model("atomic alone", list.size());
  endtask

  // An atomic alone on a miss is never a fast fill.
  task automatic case_atomic_miss();
    mshr_idx_t idx;
    laddr_t laddr = laddr_t'(32'h1800);
    line_t line;
    target_spec_t targets[$];
    clear_model();
    line = random_line();
    load_atomic(2, atomic_fields(AtomicLoad, AtomicAdd, 1'b0, 3, 40));
    targets = '{target(TargetAtomic, 31, 2)};
    expect_walk(laddr, line, 1'b0, 1'b0, 1'b0, targets);
    open_entry(SrcMemory, 1'b0, laddr, targets, idx);
    fill(idx, line, 1'b0, 1'b0);
    wait_free(idx);
    expect_model("atomic miss", 1);
    check(fill_count == 1, "atomic miss: no fill event");
  endtask

  // Reads, writes and atomics in one list. Writes and atomics overlap, so each one sees
  // the one before it, and the compares match the line as the targets before them leave it.
  task automatic case_atomic_mixed(input bit stalled, input bit atomic_last);
    mshr_idx_t idx;
    laddr_t laddr;
    line_t line;
    target_spec_t targets[$];
    string name;
    laddr = laddr_t'(32'h2000 + 32'h40 * {stalled, atomic_last});
    name = $sformatf("atomic mixed, stalled %0d, atomic last %0d", stalled, atomic_last);
    clear_model();
    line = random_line();
    load_write(3, strb_t'(64'h0000_0000_0000_ffff));
    load_atomic(4, atomic_fields(AtomicLoad, AtomicAdd, 1'b0, 3, 8));
    load_atomic(5, atomic_fields(AtomicSwap, AtomicAdd, 1'b0, 2, 12));
    load_write(6, strb_t'(64'h0000_0000_0000_3000));
    load_atomic(7, atomic_fields(AtomicCompare, AtomicAdd, 1'b0, 3, 8));
    load_atomic(8, atomic_fields(AtomicStore, AtomicUmax, 1'b1, 1, 14));
    targets = '{
        target(TargetRead, 20, 0),
        target(TargetWrite, 0, 3),
        target(TargetAtomic, 21, 4),
        target(TargetRead, 22, 0),
        target(TargetAtomic, 23, 5),
        target(TargetWrite, 0, 6),
        target(TargetAtomic, 24, 7),
        target(TargetRead, 25, 0)
    };
    if (atomic_last) targets[7] = target(TargetAtomic, 26, 8);
    make_match(7, line_after(line, targets[0:5]));
    expect_walk(laddr, line, 1'b0, 1'b0, 1'b0, targets);
    open_entry(SrcMemory, 1'b0, laddr, targets, idx);
    stall = stalled;
    fill(idx, line, 1'b0, 1'b0);
    wait_free(idx);
    stop_stall();
    expect_model(name, 1);
  endtask

  // Two atomics on one location: the second sees the first's result. As the last two targets
  // the second is handed over, and before a read the read sees both.
  task automatic case_two_atomics(input bit read_after);
    mshr_idx_t idx;
    laddr_t laddr;
    line_t line;
    target_spec_t targets[$];
    string name;
    laddr = laddr_t'(read_after ? 32'h2200 : 32'h2240);
    name = $sformatf("two atomics, read after %0d", read_after);
    clear_model();
    line = random_line();
    load_atomic(9, atomic_fields(AtomicLoad, AtomicAdd, 1'b0, 2, 40));
    load_atomic(10, atomic_fields(AtomicLoad, AtomicAdd, 1'b0, 2, 40));
    targets = '{target(TargetAtomic, 27, 9), target(TargetAtomic, 28, 10)};
    if (read_after) targets.push_back(target(TargetRead, 29, 0));
    expect_walk(laddr, line, 1'b0, 1'b0, 1'b1, targets);
    open_entry(SrcCache, 1'b1, laddr, targets, idx);
    cache_line(idx, line, 1'b0);
    wait_free(idx);
    expect_model(name, 1);
  endtask

  // Atomics in a chain on one location: the write slot of each one is read while the
  // arithmetic of the one before runs, so without stalls they complete two cycles apart.
  task automatic case_atomic_chain();
    mshr_idx_t idx;
    laddr_t laddr;
    line_t line;
    target_spec_t targets[$];
    int unsigned widest;
    string name;
    laddr = laddr_t'(32'h2280);
    name = "atomic chain";
    clear_model();
    line = random_line();
    load_atomic(11, atomic_fields(AtomicLoad, AtomicAdd, 1'b0, 3, 16));
    load_atomic(12, atomic_fields(AtomicSwap, AtomicAdd, 1'b0, 3, 16));
    load_atomic(13, atomic_fields(AtomicLoad, AtomicSmax, 1'b1, 3, 16));
    load_write(14, strb_t'(64'h0000_0000_00ff_0000));
    load_atomic(15, atomic_fields(AtomicStore, AtomicEor, 1'b0, 2, 20));
    load_atomic(16, atomic_fields(AtomicLoad, AtomicAdd, 1'b0, 3, 16));
    targets = '{
        target(TargetAtomic, 30, 11),
        target(TargetAtomic, 31, 12),
        target(TargetAtomic, 32, 13),
        target(TargetWrite, 0, 14),
        target(TargetAtomic, 33, 15),
        target(TargetAtomic, 34, 16),
        target(TargetRead, 35, 0)
    };
    expect_walk(laddr, line, 1'b0, 1'b0, 1'b0, targets);
    open_entry(SrcCache, 1'b0, laddr, targets, idx);
    cache_line(idx, line, 1'b0);
    wait_free(idx);
    expect_model(name, 1);
    check(done_cycles.size() == 5, $sformatf("%s: %0d completions, expected 5", name,
          done_cycles.size()));
    widest = 0;
    for (int unsigned done = 1; done < done_cycles.size(); done++) begin
      if (done == 3) continue;  // the plain write sits between these two
      if (done_cycles[done] - done_cycles[done-1] > widest) begin
        widest = done_cycles[done] - done_cycles[done-1];
      end
    end
    check(widest <= 2, $sformatf("%s: chained completions %0d cycles apart, expected 2", name,
          widest));
  endtask

  // A failed fill answers every atomic with an error, and the partial line carries the
  // plain writes alone, or is not sent when there are none.
  task automatic case_atomic_fill_error(input bit plain);
    mshr_idx_t idx;
    laddr_t laddr;
    line_t line;
    target_spec_t targets[$];
    string name;
    laddr = laddr_t'(plain ? 32'h2400 : 32'h2440);
    name = $sformatf("atomic fill error, plain writes %0d", plain);
    clear_model();
    line = random_line();
    load_write(11, strb_t'(64'h0000_0000_0000_00ff));
    load_atomic(12, atomic_fields(AtomicLoad, AtomicAdd, 1'b0, 3, 0));
    load_atomic(13, atomic_fields(AtomicStore, AtomicSet, 1'b0, 3, 8));
    load_atomic(14, atomic_fields(AtomicCompare, AtomicAdd, 1'b0, 5, 0));
    make_match(14, line);
    targets = '{
        target(TargetAtomic, 32, 12),
        target(TargetRead, 33, 0),
        target(TargetAtomic, 34, 13),
        target(TargetAtomic, 35, 14)
    };
    if (plain) begin
      targets.push_front(target(TargetWrite, 0, 11));
      targets.push_back(target(TargetWrite, 0, 11));
    end
    expect_walk(laddr, line, 1'b1, 1'b0, 1'b0, targets);
    open_entry(SrcMemory, 1'b0, laddr, targets, idx);
    fill(idx, line, 1'b0, 1'b1);
    wait_free(idx);
    expect_model(name, 1);
    check(part_count == 32'(plain), $sformatf("%s: %0d partial lines", name, part_count));
    check(comp_count == 0, $sformatf("%s: %0d hand-offs", name, comp_count));
  endtask

  // A poisoned line keeps its data and poison, and its atomics answer with an error.
  task automatic case_atomic_poisoned();
    mshr_idx_t idx;
    laddr_t laddr = laddr_t'(32'h2600);
    line_t line;
    target_spec_t targets[$];
    clear_model();
    line = random_line();
    load_atomic(15, atomic_fields(AtomicLoad, AtomicAdd, 1'b0, 3, 16));
    load_atomic(16, atomic_fields(AtomicCompare, AtomicAdd, 1'b0, 3, 16));
    make_match(16, line);
    load_atomic(17, atomic_fields(AtomicStore, AtomicEor, 1'b0, 0, 3));
    targets = '{
        target(TargetAtomic, 36, 15),
        target(TargetRead, 37, 0),
        target(TargetAtomic, 38, 16),
        target(TargetAtomic, 39, 17)
    };
    expect_walk(laddr, line, 1'b0, 1'b1, 1'b1, targets);
    open_entry(SrcCache, 1'b1, laddr, targets, idx);
    cache_line(idx, line, 1'b1);
    wait_free(idx);
    expect_model("atomic poisoned", 1);
  endtask

  // A bad copy of a clean line is read again, and the atomic is performed on the new copy.
  task automatic case_atomic_refetch();
    mshr_idx_t idx;
    laddr_t laddr = laddr_t'(32'h2800);
    line_t bad_line;
    line_t line;
    target_spec_t targets[$];
    clear_model();
    bad_line = random_line();
    line = random_line();
    load_atomic(18, atomic_fields(AtomicCompare, AtomicAdd, 1'b0, 4, 24));
    make_match(18, line);
    load_atomic(19, atomic_fields(AtomicLoad, AtomicSmax, 1'b1, 3, 48));
    targets = '{target(TargetAtomic, 40, 18), target(TargetAtomic, 41, 19)};
    expect_walk(laddr, line, 1'b0, 1'b0, 1'b0, targets);
    open_entry(SrcCache, 1'b0, laddr, targets, idx);
    cache_line(idx, bad_line, 1'b1);
    fill(idx, line, 1'b0, 1'b0);
    wait_free(idx);
    expect_model("atomic refetch", 1);
  endtask

  // Entries with one random atomic each, whose lines arrive back to back. Without stalls
  // the walker completes one every three cycles. With stalls, results and hand-offs wait.
  task automatic case_atomic_stream(input bit stalled, input int unsigned entries,
                                    input bit held_off = 1'b0);
    mshr_idx_t idx[$];
    line_t lines[$];
    laddr_t laddr;
    string name;
    int unsigned widest;
    name = $sformatf("atomic stream, stalled %0d, cf_comp held off %0d", stalled, held_off);
    clear_model();
    for (int unsigned entry = 0; entry < entries; entry++) begin
      target_spec_t targets[$];
      mshr_idx_t entry_idx;
      laddr = laddr_t'(32'h3000 + 32'h40 * entry + 32'h1000 * stalled + 32'h2000 * held_off);
      lines.push_back(random_line());
      load_atomic(entry, random_atomic());
      if (slot_atomic[entry].kind == AtomicCompare && $urandom_range(1)) begin
        make_match(entry, lines[entry]);
      end
      targets = '{target(TargetAtomic, entry, entry)};
      expect_walk(laddr, lines[entry], 1'b0, 1'b0, 1'b0, targets);
      open_entry(SrcCache, 1'b0, laddr, targets, entry_idx);
      idx.push_back(entry_idx);
    end
    stall = stalled;
    long_stall = held_off;
    for (int unsigned entry = 0; entry < entries; entry++) begin
      cache_line(idx[entry], lines[entry], 1'b0);
    end
    for (int unsigned entry = 0; entry < entries; entry++) begin
      wait_free(idx[entry]);
    end
    stop_stall();
    expect_model(name, entries);
    widest = 0;
    for (int unsigned done = 1; done < done_cycles.size(); done++) begin
      if (done_cycles[done] - done_cycles[done-1] > widest) begin
        widest = done_cycles[done] - done_cycles[done-1];
      end
    end
    $display("%s: %0d completions, widest gap %0d cycles, %0d returns held, %0d waited",
             name, done_seen, widest, held_returns, waited_feeds);
    if (held_off) begin
      check(waited_feeds > 0, $sformatf("%s: no atomic waited for the hand-off register",
            name));
    end else if (!stalled) begin
      check(widest <= 3, $sformatf("%s: completions %0d cycles apart, expected at most 3",
            name, widest));
    end
  endtask

  // Several mixed entries at once under random stalls, checked against the model.
  task automatic case_atomic_random(input int unsigned rounds);
    int unsigned held;
    int unsigned waited;
    held = 0;
    waited = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      mshr_idx_t idx[4];
      line_t lines[4];
      int unsigned slot;
      int unsigned rslot;
      clear_model();
      slot = 0;
      rslot = 0;
      for (int unsigned entry = 0; entry < 4; entry++) begin
        target_spec_t targets[$];
        laddr_t laddr;
        int unsigned count;
        laddr = laddr_t'(32'h8000 + 32'h40 * entry + 32'h100 * round);
        lines[entry] = random_line();
        count = $urandom_range(Cfg.MshrTargets, 1);
        for (int unsigned position = 0; position < count; position++) begin
          case ($urandom_range(2))
            0: targets.push_back(target(TargetRead, rslot, 0));
            1: begin
              load_write(slot, {$urandom, $urandom} & {$urandom, $urandom});
              targets.push_back(target(TargetWrite, 0, slot));
              slot++;
            end
            default: begin
              load_atomic(slot, random_atomic());
              if (slot_atomic[slot].kind == AtomicCompare && $urandom_range(1)) begin
                make_match(slot, line_after(lines[entry], targets));
              end
              targets.push_back(target(TargetAtomic, rslot, slot));
              slot++;
            end
          endcase
          rslot++;
        end
        expect_walk(laddr, lines[entry], 1'b0, 1'b0, 1'b0, targets);
        open_entry(SrcCache, 1'b0, laddr, targets, idx[entry]);
      end
      stall = 1'b1;
      for (int unsigned entry = 0; entry < 4; entry++) begin
        cache_line(idx[entry], lines[entry], 1'b0);
      end
      for (int unsigned entry = 0; entry < 4; entry++) begin
        wait_free(idx[entry]);
      end
      stop_stall();
      expect_model($sformatf("atomic random, round %0d", round), 4);
      held += held_returns;
      waited += waited_feeds;
    end
    $display("atomic random: %0d returns held, %0d atomics waited for the hand-off register",
             held, waited);
    check(held > 0, "atomic random: no atomic return was held");
  endtask

  // SEQUENCE
  initial begin
    errors = 0;
    fast_fills = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    read_sent  = '0;
    stall      = 1'b0;
    long_stall = 1'b0;
    model_on   = 1'b0;
    reset_slots();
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
    case_busy_stage(0, 1'b0, 1'b0);
    case_busy_stage(0, 1'b1, 1'b1);
    for (int unsigned stage = 0; stage < TpStages; stage++) begin
      case_busy_stage(stage, 1'b1, 1'b0);
    end

    model_on = 1'b1;
    case_atomic_alone();
    case_atomic_miss();
    case_atomic_mixed(1'b0, 1'b0);
    case_atomic_mixed(1'b0, 1'b1);
    case_atomic_mixed(1'b1, 1'b0);
    case_atomic_mixed(1'b1, 1'b1);
    case_two_atomics(1'b0);
    case_two_atomics(1'b1);
    case_atomic_chain();
    case_atomic_fill_error(1'b1);
    case_atomic_fill_error(1'b0);
    case_atomic_poisoned();
    case_atomic_refetch();
    case_atomic_stream(1'b0, 12);
    case_atomic_stream(1'b1, 12);
    case_atomic_stream(1'b0, 12, 1'b1);
    case_atomic_random(12);

    check(copy_cycles != 0 && copy_handoffs != 0, $sformatf(
          "dirty copies shown in %0d cycles and handed off %0d times", copy_cycles,
          copy_handoffs));

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
