`include "cf_typedef.svh"

// Testbench code runs on clock edges with blocking updates of its own state, uses the reset
// as a model reset and mixes integer counters with line and address vectors.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
module tb_cf_prefetch;
  import cf_pkg::*;

  localparam cf_cfg_t Cfg = CfTestCfg;
  `CF_TYPEDEF_ALL(Cfg)

  localparam int unsigned LineAddrWidth = line_addr_width(Cfg);
  localparam int unsigned BlockWidth = LineAddrWidth - LineIndexWidth;
  localparam int unsigned RandomCycles = 60000;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned MessageLimit = 20;

  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [SuperLines-1:0] lines_t;

  typedef struct {
    block_t block;
    part_t part;
    int unsigned demand;
    lines_t lines;
  } entry_t;

  typedef struct {
    block_t block;
    int unsigned line;
  } fired_t;

  logic clk;
  logic rst_n;

  // DUT INPUTS
  logic enable;
  logic [Partitions-1:0] part_mask;
  degree_t max_degree;
  threshold_t low;
  threshold_t high;
  logic quiet;
  logic trigger_valid;
  pf_trigger_t trigger;
  logic issued;
  logic useful;
  logic late;
  logic req_ready;

  // DUT OUTPUTS
  logic req_valid;
  pf_req_t req;
  degree_t degree;
  cf_events_t events;

  int unsigned errors;
  int unsigned messages;
  int unsigned seed;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  cf_prefetch #(
      .Cfg         (Cfg),
      .pf_trigger_t(pf_trigger_t),
      .pf_req_t    (pf_req_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .enable_i       (enable),
      .part_mask_i    (part_mask),
      .max_degree_i   (max_degree),
      .low_i          (low),
      .high_i         (high),
      .quiet_i        (quiet),
      .trigger_valid_i(trigger_valid),
      .trigger_i      (trigger),
      .issued_i       (issued),
      .useful_i       (useful),
      .late_i         (late),
      .req_valid_o    (req_valid),
      .req_ready_i    (req_ready),
      .req_o          (req),
      .degree_o       (degree),
      .events_o       (events)
  );

  function automatic void fail(string message);
    errors++;
    if (messages < MessageLimit) begin
      messages++;
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  // REFERENCE MODEL
  // Written from the architecture note. A trigger is judged at the port, against the enable,
  // quiet and partition bits, and its candidates are found in the next cycle with the degree
  // of that cycle. The request register loads the next line of the oldest entry whenever it
  // is empty or handed over, and drops its line while the unit is quiet or disabled. The
  // issued, useful and late pulses reach the window one cycle after they arrive.
  entry_t model_queue[$];
  bit model_trigger_valid;
  pf_trigger_t model_trigger;
  bit model_out_valid;
  fired_t model_out;
  part_t model_out_part;
  bit model_enable_q;
  int unsigned model_degree;
  int unsigned model_issued;
  int unsigned model_useful;
  int unsigned model_sample;
  bit model_dropped_q;
  bit model_issued_q;
  bit model_useful_q;
  bit model_late_q;
  bit model_merge;
  bit model_window_end;
  bit model_window_drop;

  // Lines that went to the ingress, in order, for the directed checks.
  fired_t fired[$];

  // COVERAGE OF THE BENCH
  int unsigned seen_merge;
  int unsigned seen_drop;
  int unsigned seen_window_drop;
  int unsigned seen_window_raise;
  int unsigned seen_window_keep;
  int unsigned seen_lowered;
  int unsigned seen_sampled;
  int unsigned seen_degree_candidates[3];
  int unsigned seen_quiet_flush;
  int unsigned seen_disable_flush;
  int unsigned seen_reenable;
  int unsigned seen_reset_busy;
  int unsigned seen_stall;
  int unsigned seen_masked;

  function automatic int unsigned top_degree(degree_t value);
    return value > 2 ? 2 : int'(value);
  endfunction

  function automatic lines_t line_bit(int unsigned line);
    return lines_t'(1) << (line % SuperLines);
  endfunction

  function automatic lines_t model_candidates(pf_trigger_t found, int unsigned level, bit sample);
    lines_t open;
    int unsigned demand;
    demand = found.laddr[LineIndexWidth-1:0];
    open   = 0;
    for (int unsigned line = 0; line < SuperLines; line++) begin
      if (!found.valid_lines[line] && line != demand) begin
        open[line] = 1'b1;
      end
    end
    if (level >= 2) begin
      return open;
    end
    if (level == 1 || sample) begin
      return open & line_bit(demand + 1);
    end
    return 0;
  endfunction

  function automatic int unsigned model_next_line(entry_t entry);
    for (int unsigned offset = 1; offset <= SuperLines; offset++) begin
      if (entry.lines[(entry.demand+offset)%SuperLines]) begin
        return (entry.demand + offset) % SuperLines;
      end
    end
    return SuperLines;
  endfunction

  task automatic model_reset();
    model_queue.delete();
    model_trigger_valid = 0;
    model_trigger = '0;
    model_out_valid = 0;
    model_enable_q = 0;
    model_degree = 0;
    model_issued = 0;
    model_useful = 0;
    model_sample = 0;
    model_dropped_q = 0;
    model_issued_q = 0;
    model_useful_q = 0;
    model_late_q = 0;
  endtask

  task automatic model_step();
    bit active;
    bit start;
    bit handed_over;
    bit issue;
    int unsigned issue_line;
    bit add;
    entry_t added;
    int unsigned total;

    active = enable && !quiet;
    start = enable && !model_enable_q;
    handed_over = model_out_valid && active && req_ready;
    model_merge = 0;
    model_window_end = 0;
    model_window_drop = 0;
    model_dropped_q = 0;
    issue = 0;
    add = 0;

    if (!active) begin
      if (model_queue.size() != 0 || model_out_valid) begin
        if (enable) seen_quiet_flush++;
        else seen_disable_flush++;
      end
      model_queue.delete();
      model_out_valid = 0;
    end else begin
      if (model_out_valid && !req_ready) begin
        seen_stall++;
      end
      if (!model_out_valid || handed_over) begin
        model_out_valid = model_queue.size() != 0;
        if (model_out_valid) begin
          issue = 1;
          issue_line = model_next_line(model_queue[0]);
          model_out.block = model_queue[0].block;
          model_out.line = issue_line;
          model_out_part = model_queue[0].part;
        end
      end

      if (model_trigger_valid) begin
        lines_t candidates;
        block_t trigger_block;
        int found;
        bit sample;
        trigger_block = model_trigger.laddr[LineAddrWidth-1:LineIndexWidth];
        sample = model_sample == PrefetchSample - 1;
        candidates = model_candidates(model_trigger, model_degree, sample);
        model_sample = (model_sample + 1) % PrefetchSample;
        if (candidates != 0) begin
          seen_degree_candidates[model_degree]++;
          if (model_degree == 0) seen_sampled++;
          found = -1;
          foreach (model_queue[index]) begin
            if (model_queue[index].block == trigger_block) begin
              found = index;
            end
          end
          if (found >= 0) begin
            model_queue[found].lines |= candidates;
            model_merge = 1;
            seen_merge++;
          end else if (model_queue.size() == PrefetchEntries) begin
            model_dropped_q = 1;
            seen_drop++;
          end else begin
            add = 1;
            added.block = trigger_block;
            added.part = model_trigger.part;
            added.demand = model_trigger.laddr[LineIndexWidth-1:0];
            added.lines = candidates;
          end
        end
      end

      if (issue) begin
        model_queue[0].lines &= ~line_bit(issue_line);
        if (model_queue[0].lines == 0) begin
          void'(model_queue.pop_front());
        end
      end
      if (add) begin
        model_queue.push_back(added);
      end
    end

    // throttle
    if (!enable) begin
      model_degree = 0;
      model_issued = 0;
      model_useful = 0;
      model_sample = 0;
    end else if (start) begin
      model_degree = top_degree(max_degree);
      model_issued = 0;
      model_useful = 0;
      seen_reenable++;
    end else begin
      total = model_useful + int'(model_useful_q) + int'(model_late_q);
      if (total > 127) total = 127;
      model_window_end = model_issued_q && model_issued == PrefetchWindow - 1;
      if (model_issued_q) model_issued = (model_issued + 1) % PrefetchWindow;
      if (model_window_end && total < int'(low)) begin
        model_degree = 0;
        model_window_drop = 1;
        seen_window_drop++;
      end else if (model_degree > top_degree(max_degree)) begin
        model_degree = top_degree(max_degree);
        seen_lowered++;
      end else if (model_window_end && total >= int'(high) && model_degree < top_degree(
              max_degree
          )) begin
        model_degree++;
        seen_window_raise++;
      end else if (model_window_end) begin
        seen_window_keep++;
      end
      model_useful = model_window_end ? 0 : total;
    end

    model_trigger_valid = trigger_valid && active && part_mask[trigger.part];
    if (trigger_valid && active && !part_mask[trigger.part]) seen_masked++;
    model_trigger  = trigger;
    model_enable_q = enable;
    model_issued_q = issued;
    model_useful_q = useful;
    model_late_q   = late;
  endtask

  // CHECKS
  // Outputs of the closing cycle are compared with the model before it steps, and the
  // internal pulses named for the cover points after it.
  always @(posedge clk) begin
    bit expected_valid;
    laddr_t expected_laddr;
    cf_events_t others;
    if (!rst_n) begin
      if (model_queue.size() != 0 || model_out_valid) seen_reset_busy++;
      model_reset();
    end else begin
      expected_valid = model_out_valid && enable && !quiet;
      expected_laddr = {model_out.block, LineIndexWidth'(model_out.line)};
      if (req_valid !== expected_valid) begin
        fail($sformatf("req_valid %b, expected %b", req_valid, expected_valid));
      end else if (expected_valid && (req.laddr !== expected_laddr || req.part !== model_out_part))
      begin
        fail($sformatf(
             "request line %h part %0d, expected %h part %0d",
             req.laddr,
             req.part,
             expected_laddr,
             model_out_part
             ));
      end
      if (expected_valid && req_ready) begin
        fired.push_back(model_out);
      end
      if (degree !== degree_t'(model_degree)) begin
        fail($sformatf("degree %0d, expected %0d", degree, model_degree));
      end
      if (events.pf_dropped !== model_dropped_q) begin
        fail($sformatf("pf_dropped %b, expected %b", events.pf_dropped, model_dropped_q));
      end
      others = events;
      others.pf_dropped = 1'b0;
      if (others !== '0) begin
        fail($sformatf("events %h besides pf_dropped", events));
      end

      model_step();

      if (u_dut.merge !== model_merge) begin
        fail($sformatf("merge %b, expected %b", u_dut.merge, model_merge));
      end
      if (u_dut.window_end !== model_window_end) begin
        fail($sformatf("window_end %b, expected %b", u_dut.window_end, model_window_end));
      end
      if (u_dut.window_drop !== model_window_drop) begin
        fail($sformatf("window_drop %b, expected %b", u_dut.window_drop, model_window_drop));
      end
    end
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  always @(posedge clk) cycle++;

  // STIMULUS HELPERS
  // Inputs change at the falling edge.
  task automatic idle_inputs();
    trigger_valid = 1'b0;
    trigger = '0;
    issued = 1'b0;
    useful = 1'b0;
    late = 1'b0;
  endtask

  task automatic step(int unsigned count = 1);
    repeat (count) begin
      @(negedge clk);
      idle_inputs();
    end
  endtask

  task automatic setup(bit on, int unsigned top = 2, logic [Partitions-1:0] mask = '1,
                       int unsigned low_value = 8, int unsigned high_value = 32);
    @(negedge clk);
    idle_inputs();
    enable = on;
    max_degree = degree_t'(top);
    part_mask = mask;
    low = threshold_t'(low_value);
    high = threshold_t'(high_value);
  endtask

  task automatic send(block_t block, int unsigned demand, lines_t valid_lines = '0,
                      part_t part = '0);
    @(negedge clk);
    idle_inputs();
    trigger_valid = 1'b1;
    trigger.laddr = {block, LineIndexWidth'(demand)};
    trigger.part = part;
    trigger.valid_lines = valid_lines;
  endtask

  task automatic do_reset(int unsigned cycles = 2);
    @(negedge clk);
    idle_inputs();
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic settle();
    req_ready = 1'b1;
    step(20);
  endtask

  task automatic expect_fired(string what, fired_t expected[$]);
    string seen;
    string wanted;
    bit same;
    same = fired.size() == expected.size();
    foreach (expected[index]) begin
      if (same && (fired[index].block !== expected[index].block ||
                   fired[index].line != expected[index].line)) begin
        same = 0;
      end
    end
    if (!same) begin
      seen   = "";
      wanted = "";
      foreach (fired[index]) begin
        seen = {seen, $sformatf(" %h:%0d", fired[index].block, fired[index].line)};
      end
      foreach (expected[index]) begin
        wanted = {wanted, $sformatf(" %h:%0d", expected[index].block, expected[index].line)};
      end
      fail($sformatf("%s: lines sent%s, expected%s", what, seen, wanted));
    end
    fired.delete();
  endtask

  task automatic expect_nothing(string what);
    fired_t none[$];
    expect_fired(what, none);
  endtask

  function automatic fired_t at(block_t block, int unsigned line);
    fired_t item;
    item.block = block;
    item.line  = line;
    return item;
  endfunction

  task automatic expect_degree(string what, int unsigned expected);
    if (degree !== degree_t'(expected)) begin
      fail($sformatf("%s: degree %0d, expected %0d", what, degree, expected));
    end
  endtask

  // Ends a throttle window of 64 issued prefetches with the given useful and late events.
  task automatic window(int unsigned useful_events, int unsigned late_events = 0);
    for (int unsigned index = 0; index < PrefetchWindow; index++) begin
      @(negedge clk);
      idle_inputs();
      issued = 1'b1;
      useful = index < useful_events;
      late   = index < late_events;
    end
    step(3);
  endtask

  // DIRECTED CASES
  // Expected lines and degrees below are worked out by hand from the architecture note.
  task automatic directed();
    fired_t expected[$];

    // trigger in the first cycle after reset, enable held through the reset
    enable = 1'b1;
    rst_n  = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    trigger_valid = 1'b1;
    trigger.laddr = {block_t'('h100), 2'd0};
    trigger.part = 2'd1;
    trigger.valid_lines = '0;
    settle();
    expect_fired("first trigger after reset", '{at('h100, 1), at('h100, 2), at('h100, 3)});
    expect_degree("after reset with enable high", 2);

    // issue order from the line after the demand line, valid lines skipped
    send('h101, 2);
    send('h102, 3, 4'b0010);
    settle();
    expect_fired("degree 2 order",
                 '{at('h101, 3), at('h101, 0), at('h101, 1), at('h102, 0), at('h102, 2)});

    // merge into queued entries while the request waits, one of them on its demand line
    req_ready = 1'b0;
    send('h10F, 0);
    send('h110, 0, 4'b1100);
    send('h111, 1);
    send('h112, 0, 4'b0110);
    send('h110, 1, 4'b0011);
    send('h111, 1);
    send('h112, 3);
    step(4);
    settle();
    expect_fired("merge",
                 '{
                     at('h10F, 1),
                     at('h10F, 2),
                     at('h10F, 3),
                     at('h110, 1),
                     at('h110, 2),
                     at('h110, 3),
                     at('h111, 2),
                     at('h111, 3),
                     at('h111, 0),
                     at('h112, 1),
                     at('h112, 2),
                     at('h112, 3),
                     at('h112, 0)
                 });

    // a trigger with no candidate is neither queued nor dropped
    send('h120, 0, 4'b1110);
    settle();
    expect_nothing("no candidate");

    // full queue: the first super-block waits in the request register, eight fill the
    // queue, the tenth is dropped and a merge still lands
    req_ready = 1'b0;
    for (int unsigned block = 0; block < PrefetchEntries + 2; block++) begin
      send(block_t'('h200 + block), 3, 4'b0110);
    end
    send('h201, 1, 4'b1001);
    step(3);
    settle();
    expected.delete();
    for (int unsigned block = 0; block <= PrefetchEntries; block++) begin
      expected.push_back(at(block_t'('h200 + block), 0));
      if (block == 1) expected.push_back(at(block_t'('h201), 2));
    end
    expect_fired("full queue", expected);

    // partition mask
    setup(1, 2, 4'b1011);
    send('h130, 0, 4'b0000, 2);
    send('h131, 0, 4'b1100, 3);
    settle();
    expect_fired("partition mask", '{at('h131, 1)});

    // degree 1 takes the next line, wrapping
    setup(0);
    setup(1, 1);
    send('h140, 3);
    send('h141, 1, 4'b0100);
    send('h142, 1);
    settle();
    expect_fired("degree 1", '{at('h140, 0), at('h142, 2)});
    expect_degree("degree 1 start", 1);

    // degree 0 takes one trigger in 16 from the enable
    setup(0);
    setup(1, 0);
    for (int unsigned index = 0; index < 2 * PrefetchSample; index++) begin
      send(block_t'('h300 + index), index % SuperLines);
    end
    settle();
    expect_fired("degree 0 sample", '{at('h30F, 0), at('h31F, 0)});

    // quiet empties the queue and drops the waiting request
    setup(0);
    setup(1, 2);
    req_ready = 1'b0;
    send('h150, 0);
    send('h151, 0);
    step(4);
    quiet = 1'b1;
    send('h152, 0);
    step(3);
    quiet = 1'b0;
    settle();
    expect_nothing("quiet");
    expect_degree("after quiet", 2);

    // disable empties it as well, and the enable restarts at the maximum
    req_ready = 1'b0;
    send('h160, 1);
    step(4);
    setup(0, 2);
    step(2);
    expect_degree("disabled", 0);
    setup(1, 2);
    settle();
    expect_nothing("disable");

    // windows: a poor one drops to 0, good ones climb back one step each
    setup(0);
    setup(1, 2, '1, 8, 32);
    window(7);
    expect_degree("window under LOW", 0);
    window(20, 12);
    expect_degree("window of 32 useful and late events", 1);
    window(31);
    expect_degree("window of 31 useful events", 1);
    window(40);
    expect_degree("second good window", 2);
    window(64, 64);
    expect_degree("good window at the maximum", 2);
    window(8);
    expect_degree("window at LOW", 2);

    // a lower maximum caps the climb
    setup(0);
    setup(1, 1, '1, 8, 32);
    window(0);
    expect_degree("empty window", 0);
    window(40);
    window(40);
    expect_degree("climb under a maximum of 1", 1);

    // a lower maximum takes effect at once
    setup(1, 2);
    window(40);
    expect_degree("climb after the maximum is raised", 2);
    setup(1, 1);
    step(1);
    expect_degree("maximum lowered to 1", 1);
    setup(1, 0);
    step(1);
    expect_degree("maximum lowered to 0", 0);
    setup(1, 2);
    window(40);
    expect_degree("maximum raised again", 1);

    // a write of 3 acts as 2
    setup(0);
    setup(1, 3);
    step(1);
    expect_degree("maximum of 3", 2);

    // re-enable clears the window
    for (int unsigned index = 0; index < PrefetchWindow - 1; index++) begin
      @(negedge clk);
      idle_inputs();
      issued = 1'b1;
    end
    // An issue that arrives while disabled is not counted, one in the enabling cycle is.
    setup(0);
    @(negedge clk);
    idle_inputs();
    issued = 1'b1;
    @(negedge clk);
    idle_inputs();
    enable = 1'b1;
    max_degree = 2'd2;
    issued = 1'b1;
    for (int unsigned index = 0; index < PrefetchWindow - 2; index++) begin
      @(negedge clk);
      idle_inputs();
      issued = 1'b1;
    end
    step(3);
    expect_degree("63 issues after re-enable", 2);
    @(negedge clk);
    idle_inputs();
    issued = 1'b1;
    step(3);
    expect_degree("64th issue after re-enable", 0);

    // reset in the middle of operation
    setup(0);
    setup(1, 2);
    req_ready = 1'b0;
    for (int unsigned block = 0; block < 5; block++) begin
      send(block_t'('h400 + block), 0);
    end
    step(3);
    do_reset();
    settle();
    expect_nothing("reset with a full queue");
    expect_degree("after reset", 2);
    setup(0);
    step(2);
  endtask

  // RANDOM PHASE
  // A small pool of super-blocks keeps merges and full-queue drops frequent. Quiet, disable,
  // control changes and one reset arrive at random.
  task automatic random_phase();
    int unsigned ready_percent;
    setup(0);
    setup(1, 2, 4'b1101);
    for (int unsigned index = 0; index < RandomCycles; index++) begin
      @(negedge clk);
      idle_inputs();
      if (index % 2000 == 0) begin
        ready_percent = $urandom_range(0, 3) * 30 + 5;
      end
      req_ready = $urandom_range(99) < ready_percent;
      if ($urandom_range(99) < 40) begin
        trigger_valid = 1'b1;
        trigger.laddr = {block_t'('h500 + $urandom_range(11)), LineIndexWidth'($urandom)};
        trigger.part = part_t'($urandom);
        trigger.valid_lines = $urandom_range(99) < 50 ? '0 : lines_t'($urandom);
      end
      issued = $urandom_range(99) < 30;
      useful = $urandom_range(99) < (index % 8000 < 4000 ? 40 : 2);
      late   = $urandom_range(99) < (index % 8000 < 4000 ? 5 : 1);
      if ($urandom_range(999) == 0) quiet = !quiet;
      else if (quiet && $urandom_range(19) == 0) quiet = 1'b0;
      if ($urandom_range(2999) == 0) enable = !enable;
      else if (!enable && $urandom_range(49) == 0) enable = 1'b1;
      if ($urandom_range(4999) == 0) max_degree = degree_t'($urandom);
      if ($urandom_range(4999) == 0) part_mask = $urandom_range(99) < 50 ? '1 : 4'($urandom);
      if ($urandom_range(4999) == 0) begin
        low  = threshold_t'($urandom_range(0, 30));
        high = threshold_t'($urandom_range(10, 70));
      end
      if (index == RandomCycles / 2) begin
        rst_n = 1'b0;
      end else if (index == RandomCycles / 2 + 2) begin
        rst_n = 1'b1;
      end
    end
    quiet = 1'b0;
    settle();
  endtask

  // SEQUENCE
  initial begin
    errors = 0;
    messages = 0;
    cycle = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    rst_n = 1'b0;
    enable = 1'b0;
    part_mask = '1;
    max_degree = 2'd2;
    low = threshold_t'(8);
    high = threshold_t'(32);
    quiet = 1'b0;
    req_ready = 1'b1;
    idle_inputs();
    model_reset();
    repeat (3) @(negedge clk);

    directed();
    fired.delete();
    random_phase();

    if (seen_merge < 10 || seen_drop < 10 || seen_window_drop < 3 || seen_window_raise < 3 ||
        seen_window_keep < 3 || seen_sampled < 2 || seen_degree_candidates[1] < 10 ||
        seen_degree_candidates[2] < 10 || seen_quiet_flush < 3 || seen_disable_flush < 3 ||
        seen_reenable < 5 || seen_lowered < 2 || seen_reset_busy < 1 || seen_stall < 100 || seen_masked < 10) begin
      fail($sformatf(
           {
             "too little covered: %0d merges, %0d drops, windows %0d down %0d up ",
             "%0d kept, %0d samples, candidates at degree 1 %0d and 2 %0d, flushes ",
             "%0d quiet %0d disabled, %0d enables, %0d busy resets, %0d stalls, ",
             "%0d masked"
           },
           seen_merge,
           seen_drop,
           seen_window_drop,
           seen_window_raise,
           seen_window_keep,
           seen_sampled,
           seen_degree_candidates[1],
           seen_degree_candidates[2],
           seen_quiet_flush,
           seen_disable_flush,
           seen_reenable,
           seen_reset_busy,
           seen_stall,
           seen_masked
           ));
    end
    $display("merges %0d, drops %0d, windows %0d down %0d up %0d kept, samples %0d, enables %0d",
             seen_merge, seen_drop, seen_window_drop, seen_window_raise, seen_window_keep,
             seen_sampled, seen_reenable);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
