// Netlist reset check: from unknown state, every control output is known once reset ends.
module tb_cf_gate_reset;
  import cf_pkg::*;

  localparam realtime ClockPeriod = 3.125ns;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned WatchCycles = 400;  // past the tag initialization of 64 sets
  localparam int unsigned UpIdWidth = 8;
  localparam int unsigned DnIdWidth = 6;
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned SliceIdWidth = 2;

  logic clk;
  logic rst_n;
  int unsigned errors;

  // CONTROL OUTPUTS
  logic s_awready;
  logic s_wready;
  logic s_bvalid;
  logic s_arready;
  logic s_rvalid;
  logic m_awvalid;
  logic m_wvalid;
  logic m_bready;
  logic m_arvalid;
  logic m_rready;
  logic apb_pready;
  logic apb_pslverr;
  region_mask_t pd_req;
  logic irq;

  // PAYLOAD OUTPUTS
  logic [UpIdWidth-1:0] s_bid;
  logic [1:0] s_bresp;
  logic [UpIdWidth-1:0] s_rid;
  logic [BeatBits-1:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rlast;
  logic [DnIdWidth-1:0] m_awid;
  logic [AddrWidth-1:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic [BeatBits-1:0] m_wdata;
  logic [BeatBytes-1:0] m_wstrb;
  logic m_wlast;
  logic [DnIdWidth-1:0] m_arid;
  logic [AddrWidth-1:0] m_araddr;
  logic [7:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic [3:0] m_arcache;
  logic [2:0] m_arprot;
  logic [ApbDataWidth-1:0] apb_prdata;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Every input is idle and known, and the power acknowledge follows no request.
  cf_slice_layout u_netlist (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .slice_id_i     (SliceIdWidth'(1)),
      .s_axi_awid_i   ('0),
      .s_axi_awaddr_i ('0),
      .s_axi_awlen_i  ('0),
      .s_axi_awsize_i ('0),
      .s_axi_awburst_i('0),
      .s_axi_awlock_i (1'b0),
      .s_axi_awcache_i('0),
      .s_axi_awprot_i ('0),
      .s_axi_awqos_i  ('0),
      .s_axi_awuser_i ('0),
      .s_axi_awatop_i ('0),
      .s_axi_awvalid_i(1'b0),
      .s_axi_awready_o(s_awready),
      .s_axi_wdata_i  ('0),
      .s_axi_wstrb_i  ('0),
      .s_axi_wlast_i  (1'b0),
      .s_axi_wvalid_i (1'b0),
      .s_axi_wready_o (s_wready),
      .s_axi_bid_o    (s_bid),
      .s_axi_bresp_o  (s_bresp),
      .s_axi_bvalid_o (s_bvalid),
      .s_axi_bready_i (1'b1),
      .s_axi_arid_i   ('0),
      .s_axi_araddr_i ('0),
      .s_axi_arlen_i  ('0),
      .s_axi_arsize_i ('0),
      .s_axi_arburst_i('0),
      .s_axi_arlock_i (1'b0),
      .s_axi_arcache_i('0),
      .s_axi_arprot_i ('0),
      .s_axi_arqos_i  ('0),
      .s_axi_aruser_i ('0),
      .s_axi_arvalid_i(1'b0),
      .s_axi_arready_o(s_arready),
      .s_axi_rid_o    (s_rid),
      .s_axi_rdata_o  (s_rdata),
      .s_axi_rresp_o  (s_rresp),
      .s_axi_rlast_o  (s_rlast),
      .s_axi_rvalid_o (s_rvalid),
      .s_axi_rready_i (1'b1),
      .m_axi_awid_o   (m_awid),
      .m_axi_awaddr_o (m_awaddr),
      .m_axi_awlen_o  (m_awlen),
      .m_axi_awsize_o (m_awsize),
      .m_axi_awburst_o(m_awburst),
      .m_axi_awcache_o(m_awcache),
      .m_axi_awprot_o (m_awprot),
      .m_axi_awvalid_o(m_awvalid),
      .m_axi_awready_i(1'b1),
      .m_axi_wdata_o  (m_wdata),
      .m_axi_wstrb_o  (m_wstrb),
      .m_axi_wlast_o  (m_wlast),
      .m_axi_wvalid_o (m_wvalid),
      .m_axi_wready_i (1'b1),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  ('0),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (m_bready),
      .m_axi_arid_o   (m_arid),
      .m_axi_araddr_o (m_araddr),
      .m_axi_arlen_o  (m_arlen),
      .m_axi_arsize_o (m_arsize),
      .m_axi_arburst_o(m_arburst),
      .m_axi_arcache_o(m_arcache),
      .m_axi_arprot_o (m_arprot),
      .m_axi_arvalid_o(m_arvalid),
      .m_axi_arready_i(1'b1),
      .m_axi_rid_i    ('0),
      .m_axi_rdata_i  ('0),
      .m_axi_rresp_i  ('0),
      .m_axi_rlast_i  (1'b0),
      .m_axi_rvalid_i (1'b0),
      .m_axi_rready_o (m_rready),
      .apb_psel_i     (1'b0),
      .apb_penable_i  (1'b0),
      .apb_pwrite_i   (1'b0),
      .apb_paddr_i    ('0),
      .apb_pwdata_i   ('0),
      .apb_prdata_o   (apb_prdata),
      .apb_pready_o   (apb_pready),
      .apb_pslverr_o  (apb_pslverr),
      .pd_req_o       (pd_req),
      .pd_ack_i       ('0),
      .irq_o          (irq)
  );

  function automatic logic [Regions+12:0] controls();
    return {
      s_awready,
      s_wready,
      s_bvalid,
      s_arready,
      s_rvalid,
      m_awvalid,
      m_wvalid,
      m_bready,
      m_arvalid,
      m_rready,
      apb_pready,
      apb_pslverr,
      irq,
      pd_req
    };
  endfunction

  function automatic void check_known(string phase);
    if ($isunknown(controls())) begin
      errors++;
      if (errors <= 10) begin
        $error("%s: control outputs unknown at %0t: %b", phase, $time, controls());
      end
    end
  endfunction

  // RESET FROM UNKNOWN STATE
  // The reset is asserted only after a few cycles, so every register is unknown when it
  // arrives. Controls are checked from the second cycle of reset, when the reset
  // synchronizer output has reached every flop, to the end of the watch.
  initial begin
    errors = 0;
    rst_n  = 1'bx;
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (!$isunknown(controls())) begin
      $error("the control outputs are known before reset, so the run did not start from X");
      errors++;
    end
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    repeat (ResetCycles) begin
      @(negedge clk);
      check_known("in reset");
    end
    rst_n = 1'b1;
    repeat (WatchCycles) begin
      @(negedge clk);
      check_known("after reset");
    end
    if (errors == 0) begin
      $display("TEST PASSED reset from X: every control output known through %0d cycles",
               WatchCycles);
    end else begin
      $display("TEST FAILED reset from X: %0d cycles with unknown control outputs", errors);
    end
    $finish;
  end

endmodule
