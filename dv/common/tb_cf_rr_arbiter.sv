// Testbench of the round-robin arbiter against a search from the last accepted requester.
module tb_cf_rr_arbiter;

  localparam int unsigned N = 5;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = Cycles + 1000;

  logic                clk;
  logic                rst_n;
  logic        [N-1:0] req;
  logic        [N-1:0] gnt;
  logic                accept;
  int unsigned         errors;
  int unsigned         seed;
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
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // The first requester after the last accepted one, searching upwards and wrapping.
  function automatic logic [N-1:0] expected_grant(logic [N-1:0] requests, int unsigned after);
    for (int unsigned step = 1; step <= N; step++) begin
      if (requests[(after+step)%N]) begin
        return N'(1) << ((after + step) % N);
      end
    end
    return '0;
  endfunction

  initial begin
    errors = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    for (int unsigned index = 0; index < N; index++) begin
      grants[index] = 0;
    end
    rst_n  = 1'b0;
    req    = '0;
    accept = 1'b0;
    last   = N - 1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      req = N'($urandom);
      accept = |req && $urandom_range(3) != 0;
      #1;
      if (gnt !== expected_grant(req, last)) begin
        errors++;
        $error("requests %b after %0d: grant %b, expected %b", req, last, gnt, expected_grant(
               req, last));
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
      if (grants[index] < Cycles / (2 * N)) begin
        errors++;
        $error("requester %0d was granted only %0d times", index, grants[index]);
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
