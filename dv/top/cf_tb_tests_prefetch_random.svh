// Random traffic with the prefetcher on.

// A prefetch can still be on its way from memory to its install when the upstream port has
// gone idle, so the SRAM activity is compared only once no prefetch entry waits for its fill
// and the wiring has shown no prefetch for a while.
task automatic wait_prefetch_quiet();
  int unsigned waited;
  bit busy;
  waited = 0;
  do begin
    busy = 1'b0;
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      if (prefetch_open[slice] != 0 || cycle < prefetch_busy[slice] + QuietCycles) begin
        busy = 1'b1;
      end
    end
    if (busy) begin
      @(posedge clk);
      waited++;
    end
  end while (busy && waited < QuietTimeout);
  if (busy) begin
    fail("prefetches did not drain");
  end
endtask

task automatic test_random_pf();
  profile_prefetch = 1'b1;
  active = '1;
  wait_init();
  profile_prefetch_setup();
  mark_counter_base();
  test_random();
  gather_counters(1'b1);
  report_prefetch_totals();
endtask

`CF_TB_COVER_TEST("test_random_pf", test_random_pf())

`CF_TB_COVER_TEST("test_random_atomics", test_random_atomics())
`CF_TB_TEST("test_random_atomics_hot", test_random_atomics_hot())
`CF_TB_COVER_TEST("test_random_atomics_prefetch_bypass", test_random_atomics_prefetch_bypass())
`CF_TB_COVER_TEST("test_random_atomics_errors", test_random_atomics_errors())
