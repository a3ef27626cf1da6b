// Testbench of cf_inv_queue at the ECC queue size against a queue model.
module tb_cf_inv_queue;

  localparam int unsigned Depth = 18;
  localparam int unsigned Lanes = 5;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = Cycles + 1000;
  localparam int unsigned ResetCycle = Cycles / 2;

  typedef logic [15:0] data_t;

  logic clk;
  logic rst_n;
  int unsigned errors;
  int unsigned seed;
  int unsigned cycle;

  logic [Lanes-1:0] push;
  data_t [Lanes-1:0] data;
  logic out_valid;
  logic out_ready;
  data_t out_data;
  data_t model[$];
  data_t staged[$];  // pushed in the last cycle, held in the request stage
  int unsigned popped;
  int unsigned full_cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  cf_inv_queue #(
      .Depth (Depth),
      .Lanes (Lanes),
      .data_t(data_t)
  ) u_queue (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .push_i     (push),
      .data_i     (data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // RESET AND SEQUENCE
  initial begin
    errors = 0;
    popped = 0;
    full_cycles = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (cycle == ResetCycle) begin
        rst_n <= 1'b0;
      end else if (cycle == ResetCycle + 2) begin
        rst_n <= 1'b1;
      end
    end

    if (popped < Cycles / 4 || full_cycles < 10) begin
      errors++;
      $error("too little traffic: %0d popped, %0d cycles with every entry held", popped,
             full_cycles);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // STIMULUS
  // Pushes never exceed the free entries, as the data path guarantees. The consumer stalls for
  // long phases, so the queue runs full and its pointers wrap at every fill level.
  always @(negedge clk) begin
    int unsigned room;
    push = '0;
    data = '0;
    out_ready = 1'b0;
    if (rst_n === 1'b1) begin
      room = Depth - model.size() - staged.size();
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        data[lane] = data_t'($urandom);
        if (room != 0 && $urandom_range(99) < (cycle % 400 < 200 ? 45 : 15)) begin
          push[lane] = 1'b1;
          room--;
        end
      end
      out_ready = $urandom_range(99) < (cycle % 300 < 120 ? 5 : 70);
    end
  end

  // MODEL AND CHECKS
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
      staged.delete();
    end else begin
      if (out_valid !== (model.size() > 0)) begin
        errors++;
        $error("valid %b with %0d held", out_valid, model.size());
      end
      if (model.size() == Depth) begin
        full_cycles++;
      end
      if (out_valid && out_ready) begin
        if (model.size() == 0 || out_data !== model[0]) begin
          errors++;
          $error("popped %h, expected %h", out_data, model[0]);
        end
        void'(model.pop_front());
        popped++;
      end
      while (staged.size() > 0) begin
        model.push_back(staged.pop_front());
      end
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (push[lane]) begin
          staged.push_back(data[lane]);
        end
      end
    end
  end

endmodule
