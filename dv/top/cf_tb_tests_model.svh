// PASS OVERLAP WATCH
// Counts the cycles in which two busy entries of the tag pipeline of slice 0 name one line, as
// the pipeline model's invariant does: T1 to T3 and the holding entries, not the cycle after T3.
// A netlist has no busy lines, so the gate-level build counts nothing.
int unsigned same_line_cycles;
int unsigned model_step;  // step of the running test, printed with each overlap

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
`endif

// CASES FROM THE PROTOCOL MODELS
function automatic bit stored_compressed(addr_t address);
  return placements[0].exists(key_of(address)) && placements[0][key_of(address)].size != 0;
endfunction

// A clean line with a double error is read and then fully written, while failing reads of
// other lines sit ahead of its ECC invalidation in the request queue. The delay between the
// read and the write is swept, so that the install of the write reaches T0 at every point of
// the invalidation's pass.
task automatic test_model_ecc_pass_then_install();
  same_line_cycles = 0;
  for (int unsigned delay = 0; delay < 14; delay++) begin
    addr_t target;
    addr_t others[$];
    model_step = delay;
    target = line_at(13, 30 + delay);
    others.delete();
    for (int unsigned index = 0; index < 3; index++) begin
      others.push_back(line_at(3 + index, 30 + delay));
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
  if (same_line_cycles != 0) begin
    fail($sformatf("two passes of one line were in the tag pipeline in %0d cycles",
                   same_line_cycles));
  end
  flush_and_compare();
endtask

// A partial write hits a clean line with a double error, so the line is refetched, and the
// refetch fails. The merged bytes go to memory as a strobed write while the bad copy waits for
// its ECC invalidation. The message model's ECC run holds this path and found no fault in it.
task automatic test_model_refetch_fill_error();
  int unsigned refetches;
  refetches = 0;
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
  expect_reg(0, RegCntDownReadError, refetches, "CNT_DOWN_READ_ERROR");
  flush_and_compare();
endtask

`CF_TB_TEST("test_model_ecc_pass_then_install", test_model_ecc_pass_then_install())
`CF_TB_TEST("test_model_refetch_fill_error", test_model_refetch_fill_error())
