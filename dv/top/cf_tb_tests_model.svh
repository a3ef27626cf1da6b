// PASS OVERLAP WATCH
// Counts the cycles in which two busy entries of the tag pipeline of slice 0 name one line, as
// the pipeline model's invariant does: T1 to T3 and the holding entries, not the cycle after T3.
// A netlist has no busy lines, so the gate-level build counts nothing.
int unsigned same_line_cycles;
int unsigned model_step;  // step of the running test, printed with each overlap
int unsigned early_ecc_grants;

`ifndef CF_NETLIST
always @(posedge clk) begin
  if (rst_n) begin
    for (int unsigned first = 0; first < TpStages; first++) begin
      for (int unsigned second = first + 1; second < TpStages; second++) begin
        if (first != 3 && second != 3 && g_slice[0].u_slice.tp_busy_valid[first] === 1'b1 &&
            g_slice[0].u_slice.tp_busy_valid[second] === 1'b1 &&
            g_slice[0].u_slice.tp_busy_laddr[first] === g_slice[0].u_slice.tp_busy_laddr[second])
        begin
          same_line_cycles++;
          $display("[%0d] busy entries %0d and %0d of slice 0 both hold line %h, step %0d", cycle,
                   first, second, g_slice[0].u_slice.tp_busy_laddr[first], model_step);
        end
      end
    end
  end
end

// EARLY ECC GRANTS
// Counts the ECC invalidations of slice 0 granted while their line is still on its way to an
// install: a full write in the ingress offer or compressor stage, a compressor entry or an
// MSHR entry. Such a grant shows a hole in the check before any stall of T3 turns it into
// two passes of one line.
always @(posedge clk) begin
  if (rst_n && g_slice[0].u_slice.u_tagpipe.u_arb.maint_ready_o === 1'b1 &&
      g_slice[0].u_slice.u_tagpipe.u_arb.maint_i.kind == TpEccInvalidate) begin
    laddr_t line;
    bit on_way;
    line   = g_slice[0].u_slice.u_tagpipe.u_arb.maint_i.laddr;
    on_way = 0;
    if (g_slice[0].u_slice.u_ingress.u_queue.offer_valid_q === 1'b1 &&
        g_slice[0].u_slice.u_ingress.u_queue.offer_comp_q === 1'b1 &&
        g_slice[0].u_slice.u_ingress.u_queue.offer_q.laddr === line) begin
      on_way = 1;
    end
    if ((g_slice[0].u_slice.u_ingress.u_queue.comp_read_q === 1'b1 ||
         g_slice[0].u_slice.u_ingress.u_queue.comp_valid_q === 1'b1) &&
        g_slice[0].u_slice.u_ingress.u_queue.comp_laddr_q === line) begin
      on_way = 1;
    end
    for (int unsigned entry = 0; entry < Cfg.CompEntries; entry++) begin
      if (g_slice[0].u_slice.comp_busy_valid[entry] === 1'b1 &&
          g_slice[0].u_slice.comp_busy_laddr[entry] === line) begin
        on_way = 1;
      end
    end
    for (int unsigned entry = 0; entry < Cfg.Mshrs; entry++) begin
      if (g_slice[0].u_slice.mshr_lines_valid[entry] === 1'b1 &&
          g_slice[0].u_slice.mshr_lines_laddr[entry] === line) begin
        on_way = 1;
      end
    end
    if (on_way) begin
      early_ecc_grants++;
      $display("[%0d] ECC invalidation of line %h granted beside an install source, step %0d",
               cycle, line, model_step);
    end
  end
end
`endif

// CASES FROM THE PROTOCOL MODELS
function automatic bit stored_compressed(addr_t address);
  return placements[0].exists(key_of(address)) && placements[0][key_of(address)].size != 0;
endfunction

// A clean line with a double error is read and then fully written, while failing reads of
// other lines sit ahead of its ECC invalidation in the request queue. The delay between the
// read and the write and the number of other lines are swept, so that the write reaches the
// compressor and T0 at every point of the invalidation's wait and pass.
task automatic test_model_ecc_pass_then_install();
  same_line_cycles = 0;
  early_ecc_grants = 0;
  for (int unsigned step = 0; step < 4 * 24; step++) begin
    int unsigned delay;
    addr_t target;
    addr_t others[$];
    delay = step % 24;
    model_step = step;
    target = line_at(13, 30 + step);
    others.delete();
    for (int unsigned index = 0; index < step / 24; index++) begin
      others.push_back(line_at(3 + index, 30 + step));
    end

    // clean copies from memory
    read_line(target, 1);
    foreach (others[index]) begin
      read_line(others[index], 4 + index);
    end
    wait_idle();
    if (!stored_compressed(target)) begin
      continue;
    end

    // double errors
    flip_stored_bit(target, 0, 3);
    flip_stored_bit(target, 0, 9, flip_actor);
    set_mode(key_of(target), ModeEither);
    foreach (others[index]) begin
      if (stored_compressed(others[index])) begin
        flip_stored_bit(others[index], 0, 3);
        flip_stored_bit(others[index], 0, 9, flip_actor);
        set_mode(key_of(others[index]), ModeEither);
      end
    end

    // failing reads, then the write behind the target's read
    foreach (others[index]) begin
      read_line(others[index], 4 + index);
    end
    read_line(target, 2);
    clocks(delay);
    write_line(target, make_line(1 + delay % 3), 3);
    wait_idle();

    set_mode(key_of(target), ModeOkay);
    read_line(target, 7);
    wait_idle();
  end
  $display("cycles with two passes of one line in the tag pipeline: %0d", same_line_cycles);
  $display("ECC invalidations granted on the way to an install: %0d", early_ecc_grants);
  if (same_line_cycles != 0) begin
    fail($sformatf("two passes of one line were in the tag pipeline in %0d cycles",
                   same_line_cycles));
  end
  if (early_ecc_grants != 0) begin
    fail($sformatf("%0d ECC invalidations were granted on the way to an install",
                   early_ecc_grants));
  end
  flush_and_compare();
endtask

// A partial write hits a clean line with a double error, so the line is refetched, and the
// refetch fails. The merged bytes go to memory as a strobed write while the bad copy waits for
// its ECC invalidation. The message model's ECC run holds this path and found no fault in it.
task automatic test_model_refetch_fill_error();
  int unsigned refetches;
  refetches = 0;
  early_ecc_grants = 0;
  for (int unsigned round = 0; round < 6; round++) begin
    addr_t target;
    target = line_at(14, 40 + round);
    read_line(target, 1);
    wait_idle();
    if (!stored_compressed(target)) begin
      continue;
    end
    flip_stored_bit(target, 0, 5);
    flip_stored_bit(target, 0, 12, flip_actor);
    set_mode(key_of(target), ModeEither);
    mem_read_errors[key_of(target)] = 1;
    refetches++;
    poke_bytes(target, 2);
    clocks(round);
    read_line(target, 3);
    wait_idle();
    set_mode(key_of(target), ModeOkay);
    read_line(target, 4);
    wait_idle();
  end
  $display("%0d partial write hits refetched a bad clean line", refetches);
  if (refetches == 0) begin
    fail("no line was stored compressed, so nothing was refetched");
  end
  if (early_ecc_grants != 0) begin
    fail($sformatf("%0d ECC invalidations were granted beside an MSHR entry of their line",
                   early_ecc_grants));
  end
  expect_reg(0, RegCntDownReadError, refetches, "CNT_DOWN_READ_ERROR");
  flush_and_compare();
endtask

`CF_TB_TEST("test_model_ecc_pass_then_install", test_model_ecc_pass_then_install())
`CF_TB_TEST("test_model_refetch_fill_error", test_model_refetch_fill_error())
