// Testbench of the RAM simulation models against a reference array.
module tb_cf_ram;

  localparam int unsigned Depth = 24;
  localparam int unsigned Width = 40;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = Cycles + 1000;

  typedef logic [Width-1:0] word_t;

  logic                        clk;
  int unsigned                 errors;
  int unsigned                 seed;
  int unsigned                 checked_old;

  // Two-port RAM
  logic                        re;
  logic        [AddrWidth-1:0] raddr;
  word_t                       rdata;
  logic                        we;
  logic        [AddrWidth-1:0] waddr;
  word_t                       wdata;
  word_t                       two_port_model    [Depth];
  bit                          two_port_known    [Depth];
  word_t                       two_port_expected;
  bit                          two_port_check;

  // One-port RAM
  logic                        en;
  logic                        one_port_we;
  logic        [AddrWidth-1:0] addr;
  word_t                       one_port_wdata;
  word_t                       one_port_rdata;
  logic                        pd;
  word_t                       one_port_model    [Depth];
  bit                          one_port_known    [Depth];
  word_t                       one_port_expected;
  bit                          one_port_check;

  cf_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_two_port (
      .clk_i  (clk),
      .rst_ni (1'b1),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  cf_ram_1rw #(
      .Depth(Depth),
      .Width(Width)
  ) u_one_port (
      .clk_i  (clk),
      .en_i   (en),
      .we_i   (one_port_we),
      .addr_i (addr),
      .wdata_i(one_port_wdata),
      .rdata_o(one_port_rdata),
      .pd_i   (pd)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

  function automatic word_t random_word();
    return {$urandom, $urandom};
  endfunction

  // STIMULUS AND REFERENCE
  // A read in the cycle of a write to the same address expects the old word.
  initial begin
    errors = 0;
    checked_old = 0;
    two_port_check = 1'b0;
    one_port_check = 1'b0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    {re, we, en, one_port_we, pd} = '0;
    for (int unsigned index = 0; index < Depth; index++) begin
      two_port_known[index] = 1'b0;
      one_port_known[index] = 1'b0;
    end

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (two_port_check && rdata !== two_port_expected) begin
        report($sformatf("two-port read %h, expected %h", rdata, two_port_expected));
      end
      if (one_port_check && one_port_rdata !== one_port_expected) begin
        report($sformatf("one-port read %h, expected %h", one_port_rdata, one_port_expected));
      end

      re = $urandom_range(1);
      we = $urandom_range(1);
      raddr = AddrWidth'($urandom_range(Depth - 1));
      waddr = $urandom_range(3) == 0 ? raddr : AddrWidth'($urandom_range(Depth - 1));
      wdata = random_word();
      two_port_check = re && two_port_known[raddr];
      two_port_expected = two_port_model[raddr];
      if (two_port_check && we && waddr == raddr) begin
        checked_old++;
      end
      if (we) begin
        two_port_model[waddr] = wdata;
        two_port_known[waddr] = 1'b1;
      end

      if (cycle % 5000 == 4000) begin
        pd = 1'b1;
      end else if (cycle % 5000 == 4100) begin
        pd = 1'b0;
      end
      en = $urandom_range(1);
      one_port_we = en && $urandom_range(1);  // a write strobe only with the enable
      addr = AddrWidth'($urandom_range(Depth - 1));
      one_port_wdata = random_word();
      one_port_check = en && !pd && !one_port_we && one_port_known[addr];
      one_port_expected = one_port_model[addr];
      if (pd) begin
        for (int unsigned index = 0; index < Depth; index++) begin
          one_port_known[index] = 1'b0;
        end
      end else if (en && one_port_we) begin
        one_port_model[addr] = one_port_wdata;
        one_port_known[addr] = 1'b1;
      end
    end

    if (checked_old < Cycles / 50) begin
      report($sformatf("only %0d reads met a write to their address", checked_old));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  task automatic report(string detail);
    errors++;
    $error("%s", detail);
  endtask

endmodule
