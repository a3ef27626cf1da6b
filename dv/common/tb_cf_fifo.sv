// Testbench of cf_fifo at a power-of-two and an odd depth against a queue model.
module tb_cf_fifo;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = Cycles + 1000;
  localparam int unsigned ResetCycle = Cycles / 2;

  typedef logic [15:0] data_t;

  logic clk;
  logic rst_n;
  int unsigned errors;
  int unsigned seed;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // WATCHDOG
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  // RESET AND SEQUENCE
  initial begin
    errors = 0;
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

    if (gen_fifo[0].popped < Cycles / 4 || gen_fifo[1].popped < Cycles / 4) begin
      errors++;
      $error("too little traffic: %0d and %0d popped", gen_fifo[0].popped, gen_fifo[1].popped);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  for (genvar instance_index = 0; instance_index < 2; instance_index++) begin : gen_fifo
    localparam int unsigned Depth = instance_index == 0 ? 4 : 3;
    localparam int unsigned CountWidth = $clog2(Depth + 1);

    logic                         in_valid;
    logic                         in_ready;
    data_t                        in_data;
    logic                         out_valid;
    logic                         out_ready;
    data_t                        out_data;
    logic        [CountWidth-1:0] count;
    data_t                        model      [$];
    int unsigned                  popped = 0;

    cf_fifo #(
        .Depth (Depth),
        .data_t(data_t)
    ) u_fifo (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );

    // STIMULUS
    // The producer keeps valid and data until the FIFO takes them. Load varies in phases.
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_valid  <= 1'b0;
        in_data   <= '0;
        out_ready <= 1'b0;
      end else begin
        if (!in_valid || in_ready) begin
          in_valid <= ($urandom_range(99) < (cycle % 3000 < 1500 ? 70 : 30));
          in_data  <= data_t'($urandom);
        end
        out_ready <= ($urandom_range(99) < (cycle % 2000 < 1000 ? 40 : 80));
      end
    end

    // MODEL AND CHECKS
    always @(posedge clk) begin
      if (!rst_n) begin
        model.delete();
      end else begin
        if (count !== CountWidth'(model.size())) begin
          errors++;
          $error("depth %0d: count %0d, model holds %0d", Depth, count, model.size());
        end
        if (in_ready !== (model.size() < Depth) || out_valid !== (model.size() > 0)) begin
          errors++;
          $error("depth %0d: ready %b valid %b with %0d held", Depth, in_ready, out_valid,
                 model.size());
        end
        if (out_valid && out_ready) begin
          if (model.size() == 0 || out_data !== model[0]) begin
            errors++;
            $error("depth %0d: popped %h, expected %h", Depth, out_data, model[0]);
          end
          void'(model.pop_front());
          popped++;
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
        end
      end
    end

  end

endmodule
