// Testbench of the round-robin arbiter against a search from the last accepted requester.
module tb_cf_rr_arbiter;

  localparam int unsigned Sizes = 3;
  localparam int unsigned SizeList[Sizes] = '{5, 32, 64};
  localparam int unsigned MaxN = 64;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = Cycles + 1000;

  logic                    clk;
  logic                    rst_n;
  int unsigned             errors;
  int unsigned             seed;
  logic        [Sizes-1:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // The first requester after the last accepted one, searching upwards and wrapping.
  function automatic logic [MaxN-1:0] expected_grant(logic [MaxN-1:0] requests, int unsigned n,
                                                     int unsigned after);
    for (int unsigned step = 1; step <= n; step++) begin
      if (requests[(after+step)%n]) begin
        return MaxN'(1) << ((after + step) % n);
      end
    end
    return '0;
  endfunction

  // Dense and sparse request patterns alike.
  function automatic logic [MaxN-1:0] random_requests();
    logic [MaxN-1:0] requests;
    requests = {$urandom, $urandom};
    for (int unsigned thin = $urandom_range(4); thin != 0; thin--) begin
      requests &= {$urandom, $urandom};
    end
    return requests;
  endfunction

  // ARBITERS
  for (genvar size = 0; size < Sizes; size++) begin : g_size
    localparam int unsigned N = SizeList[size];

    logic        [N-1:0] req;
    logic        [N-1:0] gnt;
    logic                accept;
    int unsigned         last;
    int unsigned         grants [N];

    cf_rr_arbiter #(
        .N(N)
    ) u_arbiter (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .req_i   (req),
        .gnt_o   (gnt),
        .accept_i(accept)
    );

    initial begin
      logic [MaxN-1:0] expected;
      done[size] = 1'b0;
      for (int unsigned index = 0; index < N; index++) begin
        grants[index] = 0;
      end
      req    = '0;
      accept = 1'b0;
      last   = N - 1;
      wait (rst_n === 1'b1);
      @(negedge clk);

      for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
        req = N'(random_requests());
        accept = |req && $urandom_range(3) != 0;
        #1;
        expected = expected_grant(MaxN'(req), N, last);
        if (gnt !== N'(expected)) begin
          errors++;
          $error("%0d requesters, requests %h after %0d: grant %h, expected %h", N, req, last, gnt,
                 N'(expected));
        end
        if (accept) begin
          for (int unsigned index = 0; index < N; index++) begin
            if (gnt[index]) begin
              last = index;
              grants[index]++;
            end
          end
        end
        @(negedge clk);
      end

      for (int unsigned index = 0; index < N; index++) begin
        if (grants[index] < Cycles / (4 * N)) begin
          errors++;
          $error("requester %0d of %0d was granted only %0d times", index, N, grants[index]);
        end
      end
      done[size] = 1'b1;
    end
  end

  initial begin
    errors = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    wait (done == '1);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
