`include "cf_typedef.svh"

// Testbench processes update their own state with blocking assignments on clock edges.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off MULTIDRIVEN */
module tb_cf_top;
  import cf_pkg::*;
  import cf_ref_comp_pkg::*;
  import cf_tb_pkg::*;

  localparam cf_cfg_t Cfg = TbCfg;
  `CF_TYPEDEF_ALL(Cfg)

  localparam realtime ClockPeriod = 3.125ns;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned IdWidth = Cfg.UpIdWidth;
  localparam int unsigned DnIdWidth = Cfg.DnIdWidth;
  localparam int unsigned AddrWidth = Cfg.AddrWidth;

  logic clk;
  logic rst_n;
  logic [Slices-1:0] active;
  string test_name;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // FABRIC PORT
  logic [IdWidth-1:0] f_awid;
  logic [AddrWidth-1:0] f_awaddr;
  logic [7:0] f_awlen;
  logic [2:0] f_awsize;
  logic [1:0] f_awburst;
  logic f_awlock;
  logic [AxiUserWidth-1:0] f_awuser;
  logic [AtopWidth-1:0] f_awatop;
  logic f_awvalid;
  logic f_awready;
  beat_t f_wdata;
  logic [BeatBytes-1:0] f_wstrb;
  logic f_wlast;
  logic f_wvalid;
  logic f_wready;
  logic [IdWidth-1:0] f_bid;
  logic [1:0] f_bresp;
  logic f_bvalid;
  logic f_bready;
  logic [IdWidth-1:0] f_arid;
  logic [AddrWidth-1:0] f_araddr;
  logic [7:0] f_arlen;
  logic [2:0] f_arsize;
  logic [1:0] f_arburst;
  logic f_arlock;
  logic [AxiUserWidth-1:0] f_aruser;
  logic f_arvalid;
  logic f_arready;
  logic [IdWidth-1:0] f_rid;
  beat_t f_rdata;
  logic [1:0] f_rresp;
  logic f_rlast;
  logic f_rvalid;
  logic f_rready;

  // SLICE PORTS
  logic [Slices-1:0] s_awvalid;
  logic [Slices-1:0] s_awready;
  logic [Slices-1:0] s_wvalid;
  logic [Slices-1:0] s_wready;
  logic [Slices-1:0][IdWidth-1:0] s_bid;
  logic [Slices-1:0][1:0] s_bresp;
  logic [Slices-1:0] s_bvalid;
  logic [Slices-1:0] s_bready;
  logic [Slices-1:0] s_arvalid;
  logic [Slices-1:0] s_arready;
  logic [Slices-1:0][IdWidth-1:0] s_rid;
  logic [Slices-1:0][BeatBits-1:0] s_rdata;
  logic [Slices-1:0][1:0] s_rresp;
  logic [Slices-1:0] s_rlast;
  logic [Slices-1:0] s_rvalid;
  logic [Slices-1:0] s_rready;

  logic [Slices-1:0] apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [ApbAddrWidth-1:0] apb_paddr;
  logic [ApbDataWidth-1:0] apb_pwdata;
  logic [Slices-1:0][ApbDataWidth-1:0] apb_prdata;
  logic [Slices-1:0] apb_pready;
  logic [Slices-1:0] apb_pslverr;
  logic [Slices-1:0] irq;
  region_mask_t pd_req[Slices];
  region_mask_t pd_ack[Slices];

  // upstream master
  cf_tb_axi_master #(
      .IdWidth  (IdWidth),
      .AddrWidth(AddrWidth)
  ) u_master (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_o   (f_awid),
      .awaddr_o (f_awaddr),
      .awlen_o  (f_awlen),
      .awsize_o (f_awsize),
      .awburst_o(f_awburst),
      .awlock_o (f_awlock),
      .awuser_o (f_awuser),
      .awatop_o (f_awatop),
      .awvalid_o(f_awvalid),
      .awready_i(f_awready),
      .wdata_o  (f_wdata),
      .wstrb_o  (f_wstrb),
      .wlast_o  (f_wlast),
      .wvalid_o (f_wvalid),
      .wready_i (f_wready),
      .bid_i    (f_bid),
      .bresp_i  (f_bresp),
      .bvalid_i (f_bvalid),
      .bready_o (f_bready),
      .arid_o   (f_arid),
      .araddr_o (f_araddr),
      .arlen_o  (f_arlen),
      .arsize_o (f_arsize),
      .arburst_o(f_arburst),
      .arlock_o (f_arlock),
      .aruser_o (f_aruser),
      .arvalid_o(f_arvalid),
      .arready_i(f_arready),
      .rid_i    (f_rid),
      .rdata_i  (f_rdata),
      .rresp_i  (f_rresp),
      .rlast_i  (f_rlast),
      .rvalid_i (f_rvalid),
      .rready_o (f_rready)
  );

  cf_tb_interleaver #(
      .Slices     (Slices),
      .IdWidth    (IdWidth),
      .AddrWidth  (AddrWidth),
      .SelectLsb  (Cfg.SliceLsb),
      .SelectWidth(Cfg.SliceWidth)
  ) u_interleaver (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .active_i (active),
      .awaddr_i (f_awaddr),
      .awlen_i  (f_awlen),
      .awvalid_i(f_awvalid),
      .awready_o(f_awready),
      .wvalid_i (f_wvalid),
      .wready_o (f_wready),
      .bid_o    (f_bid),
      .bresp_o  (f_bresp),
      .bvalid_o (f_bvalid),
      .bready_i (f_bready),
      .araddr_i (f_araddr),
      .arvalid_i(f_arvalid),
      .arready_o(f_arready),
      .rid_o    (f_rid),
      .rdata_o  (f_rdata),
      .rresp_o  (f_rresp),
      .rlast_o  (f_rlast),
      .rvalid_o (f_rvalid),
      .rready_i (f_rready),
      .awvalid_o(s_awvalid),
      .awready_i(s_awready),
      .wvalid_o (s_wvalid),
      .wready_i (s_wready),
      .bid_i    (s_bid),
      .bresp_i  (s_bresp),
      .bvalid_i (s_bvalid),
      .bready_o (s_bready),
      .arvalid_o(s_arvalid),
      .arready_i(s_arready),
      .rid_i    (s_rid),
      .rdata_i  (s_rdata),
      .rresp_i  (s_rresp),
      .rlast_i  (s_rlast),
      .rvalid_i (s_rvalid),
      .rready_o (s_rready)
  );

  cf_tb_apb_master u_apb (
      .clk_i    (clk),
      .psel_o   (apb_psel),
      .penable_o(apb_penable),
      .pwrite_o (apb_pwrite),
      .paddr_o  (apb_paddr),
      .pwdata_o (apb_pwdata),
      .prdata_i (apb_prdata),
      .pready_i (apb_pready),
      .pslverr_i(apb_pslverr)
  );

  // SLICES
  for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
    logic [DnIdWidth-1:0] m_awid;
    logic [AddrWidth-1:0] m_awaddr;
    logic [7:0] m_awlen;
    logic [2:0] m_awsize;
    logic [1:0] m_awburst;
    logic [3:0] m_awcache;
    logic [2:0] m_awprot;
    logic m_awvalid;
    logic m_awready;
    beat_t m_wdata;
    logic [BeatBytes-1:0] m_wstrb;
    logic m_wlast;
    logic m_wvalid;
    logic m_wready;
    logic [DnIdWidth-1:0] m_bid;
    logic [1:0] m_bresp;
    logic m_bvalid;
    logic m_bready;
    logic [DnIdWidth-1:0] m_arid;
    logic [AddrWidth-1:0] m_araddr;
    logic [7:0] m_arlen;
    logic [2:0] m_arsize;
    logic [1:0] m_arburst;
    logic [3:0] m_arcache;
    logic [2:0] m_arprot;
    logic m_arvalid;
    logic m_arready;
    logic [DnIdWidth-1:0] m_rid;
    beat_t m_rdata;
    logic [1:0] m_rresp;
    logic m_rlast;
    logic m_rvalid;
    logic m_rready;

    cf_slice #(
        .Cfg(Cfg)
    ) u_slice (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .slice_id_i     (2'(slice)),
        .s_axi_awid_i   (f_awid),
        .s_axi_awaddr_i (f_awaddr),
        .s_axi_awlen_i  (f_awlen),
        .s_axi_awsize_i (f_awsize),
        .s_axi_awburst_i(f_awburst),
        .s_axi_awlock_i (f_awlock),
        .s_axi_awcache_i(4'b0011),
        .s_axi_awprot_i (3'b000),
        .s_axi_awqos_i  (4'd0),
        .s_axi_awuser_i (f_awuser),
        .s_axi_awatop_i (f_awatop),
        .s_axi_awvalid_i(s_awvalid[slice]),
        .s_axi_awready_o(s_awready[slice]),
        .s_axi_wdata_i  (f_wdata),
        .s_axi_wstrb_i  (f_wstrb),
        .s_axi_wlast_i  (f_wlast),
        .s_axi_wvalid_i (s_wvalid[slice]),
        .s_axi_wready_o (s_wready[slice]),
        .s_axi_bid_o    (s_bid[slice]),
        .s_axi_bresp_o  (s_bresp[slice]),
        .s_axi_bvalid_o (s_bvalid[slice]),
        .s_axi_bready_i (s_bready[slice]),
        .s_axi_arid_i   (f_arid),
        .s_axi_araddr_i (f_araddr),
        .s_axi_arlen_i  (f_arlen),
        .s_axi_arsize_i (f_arsize),
        .s_axi_arburst_i(f_arburst),
        .s_axi_arlock_i (f_arlock),
        .s_axi_arcache_i(4'b0011),
        .s_axi_arprot_i (3'b000),
        .s_axi_arqos_i  (4'd0),
        .s_axi_aruser_i (f_aruser),
        .s_axi_arvalid_i(s_arvalid[slice]),
        .s_axi_arready_o(s_arready[slice]),
        .s_axi_rid_o    (s_rid[slice]),
        .s_axi_rdata_o  (s_rdata[slice]),
        .s_axi_rresp_o  (s_rresp[slice]),
        .s_axi_rlast_o  (s_rlast[slice]),
        .s_axi_rvalid_o (s_rvalid[slice]),
        .s_axi_rready_i (s_rready[slice]),
        .m_axi_awid_o   (m_awid),
        .m_axi_awaddr_o (m_awaddr),
        .m_axi_awlen_o  (m_awlen),
        .m_axi_awsize_o (m_awsize),
        .m_axi_awburst_o(m_awburst),
        .m_axi_awcache_o(m_awcache),
        .m_axi_awprot_o (m_awprot),
        .m_axi_awvalid_o(m_awvalid),
        .m_axi_awready_i(m_awready),
        .m_axi_wdata_o  (m_wdata),
        .m_axi_wstrb_o  (m_wstrb),
        .m_axi_wlast_o  (m_wlast),
        .m_axi_wvalid_o (m_wvalid),
        .m_axi_wready_i (m_wready),
        .m_axi_bid_i    (m_bid),
        .m_axi_bresp_i  (m_bresp),
        .m_axi_bvalid_i (m_bvalid),
        .m_axi_bready_o (m_bready),
        .m_axi_arid_o   (m_arid),
        .m_axi_araddr_o (m_araddr),
        .m_axi_arlen_o  (m_arlen),
        .m_axi_arsize_o (m_arsize),
        .m_axi_arburst_o(m_arburst),
        .m_axi_arcache_o(m_arcache),
        .m_axi_arprot_o (m_arprot),
        .m_axi_arvalid_o(m_arvalid),
        .m_axi_arready_i(m_arready),
        .m_axi_rid_i    (m_rid),
        .m_axi_rdata_i  (m_rdata),
        .m_axi_rresp_i  (m_rresp),
        .m_axi_rlast_i  (m_rlast),
        .m_axi_rvalid_i (m_rvalid),
        .m_axi_rready_o (m_rready),
        .apb_psel_i     (apb_psel[slice]),
        .apb_penable_i  (apb_penable),
        .apb_pwrite_i   (apb_pwrite),
        .apb_paddr_i    (apb_paddr),
        .apb_pwdata_i   (apb_pwdata),
        .apb_prdata_o   (apb_prdata[slice]),
        .apb_pready_o   (apb_pready[slice]),
        .apb_pslverr_o  (apb_pslverr[slice]),
        .pd_req_o       (pd_req[slice]),
        .pd_ack_i       (pd_ack[slice]),
        .irq_o          (irq[slice])
    );

    cf_tb_axi_memory #(
        .Slice    (slice),
        .IdWidth  (DnIdWidth),
        .AddrWidth(AddrWidth)
    ) u_memory (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .awid_i   (m_awid),
        .awaddr_i (m_awaddr),
        .awlen_i  (m_awlen),
        .awsize_i (m_awsize),
        .awburst_i(m_awburst),
        .awcache_i(m_awcache),
        .awprot_i (m_awprot),
        .awvalid_i(m_awvalid),
        .awready_o(m_awready),
        .wdata_i  (m_wdata),
        .wstrb_i  (m_wstrb),
        .wlast_i  (m_wlast),
        .wvalid_i (m_wvalid),
        .wready_o (m_wready),
        .bid_o    (m_bid),
        .bresp_o  (m_bresp),
        .bvalid_o (m_bvalid),
        .bready_i (m_bready),
        .arid_i   (m_arid),
        .araddr_i (m_araddr),
        .arlen_i  (m_arlen),
        .arsize_i (m_arsize),
        .arburst_i(m_arburst),
        .arcache_i(m_arcache),
        .arprot_i (m_arprot),
        .arvalid_i(m_arvalid),
        .arready_o(m_arready),
        .rid_o    (m_rid),
        .rdata_o  (m_rdata),
        .rresp_o  (m_rresp),
        .rlast_o  (m_rlast),
        .rvalid_o (m_rvalid),
        .rready_i (m_rready)
    );

    cf_tb_power_ack u_power (
        .pd_req_i(pd_req[slice]),
        .pd_ack_o(pd_ack[slice])
    );

    cf_tb_slice_monitor #(
        .Slice         (slice),
        .dcmd_t        (dcmd_t),
        .install_t     (install_t),
        .install_done_t(install_done_t),
        .comp_in_t     (comp_in_t),
        .mshr_req_t    (mshr_req_t),
        .mshr_data_t   (mshr_data_t),
        .fwd_req_t     (fwd_req_t),
        .wb_alloc_t    (wb_alloc_t),
        .wb_part_t     (wb_part_t),
        .wb_req_t      (wb_req_t),
        .tp_req_t      (tp_req_t),
        .wdata_t       (wdata_t),
        .fill_ret_t    (fill_ret_t),
        .atomic_done_t (atomic_done_t)
    ) u_monitor (
        .clk_i               (clk),
        .rst_ni              (rst_n),
        .init_done_i         (u_slice.init_done),
        .awid_i              (f_awid),
        .awaddr_i            (f_awaddr),
        .awlen_i             (f_awlen),
        .awsize_i            (f_awsize),
        .awburst_i           (f_awburst),
        .awlock_i            (f_awlock),
        .awatop_i            (f_awatop),
        .awvalid_i           (s_awvalid[slice]),
        .awready_i           (s_awready[slice]),
        .wdata_i             (f_wdata),
        .wstrb_i             (f_wstrb),
        .wlast_i             (f_wlast),
        .wvalid_i            (s_wvalid[slice]),
        .wready_i            (s_wready[slice]),
        .bid_i               (s_bid[slice]),
        .bresp_i             (s_bresp[slice]),
        .bvalid_i            (s_bvalid[slice]),
        .bready_i            (s_bready[slice]),
        .arid_i              (f_arid),
        .araddr_i            (f_araddr),
        .arlen_i             (f_arlen),
        .arsize_i            (f_arsize),
        .arburst_i           (f_arburst),
        .arvalid_i           (s_arvalid[slice]),
        .arready_i           (s_arready[slice]),
        .rid_i               (s_rid[slice]),
        .rdata_i             (s_rdata[slice]),
        .rresp_i             (s_rresp[slice]),
        .rlast_i             (s_rlast[slice]),
        .rvalid_i            (s_rvalid[slice]),
        .rready_i            (s_rready[slice]),
        .m_awid_i            (m_awid),
        .m_awaddr_i          (m_awaddr),
        .m_awvalid_i         (m_awvalid),
        .m_awready_i         (m_awready),
        .m_wvalid_i          (m_wvalid),
        .m_bid_i             (m_bid),
        .m_bvalid_i          (m_bvalid),
        .m_bready_i          (m_bready),
        .m_arid_i            (m_arid),
        .m_araddr_i          (m_araddr),
        .m_arvalid_i         (m_arvalid),
        .m_arready_i         (m_arready),
        .m_rid_i             (m_rid),
        .m_rresp_i           (m_rresp),
        .m_rlast_i           (m_rlast),
        .m_rvalid_i          (m_rvalid),
        .m_rready_i          (m_rready),
        .dcmd_valid_i        (u_slice.dcmd_valid),
        .dcmd_ready_i        (u_slice.dcmd_ready),
        .dcmd_i              (u_slice.dcmd),
        .comp_rd_entry_i     (u_slice.comp_rd_entry),
        .comp_rd_stream_i    (u_slice.comp_rd_stream),
        .comp_rd_line_i      (u_slice.comp_rd_line),
        .comp_release_valid_i(u_slice.comp_release_valid),
        .comp_release_entry_i(u_slice.comp_release_entry),
        .tp_req_valid_i      (u_slice.tp_req_valid),
        .tp_req_ready_i      (u_slice.tp_req_ready),
        .tp_req_i            (u_slice.tp_req),
        .install_valid_i     (u_slice.install_valid),
        .install_ready_i     (u_slice.install_ready),
        .install_i           (u_slice.install),
        .install_done_valid_i(u_slice.install_done_valid),
        .install_done_i      (u_slice.install_done),
        .ing_comp_valid_i    (u_slice.ing_comp_valid),
        .ing_comp_ready_i    (u_slice.ing_comp_ready),
        .mshr_comp_valid_i   (u_slice.mshr_comp_valid),
        .mshr_comp_ready_i   (u_slice.mshr_comp_ready),
        .mshr_comp_i         (u_slice.mshr_comp),
        .mshr_req_valid_i    (u_slice.mshr_req_valid),
        .mshr_req_i          (u_slice.mshr_req),
        .fwd_req_valid_i     (u_slice.fwd_req_valid),
        .fwd_req_i           (u_slice.fwd_req),
        .wbuf_fwd_valid_i    (u_slice.wbuf_fwd_valid),
        .wbuf_fwd_ready_i    (u_slice.wbuf_fwd_ready),
        .wbuf_fwd_i          (u_slice.wbuf_fwd),
        .wb_alloc_valid_i    (u_slice.wb_alloc_valid),
        .wb_alloc_i          (u_slice.wb_alloc),
        .wb_part_valid_i     (u_slice.wb_part_valid),
        .wb_part_ready_i     (u_slice.wb_part_ready),
        .wb_part_i           (u_slice.wb_part),
        .wb_req_valid_i      (u_slice.wb_req_valid),
        .wb_req_ready_i      (u_slice.wb_req_ready),
        .wb_req_i            (u_slice.wb_req),
        .wb_issue_valid_i    (u_slice.wbuf_issue_valid),
        .wb_issue_entry_i    (u_slice.wbuf_issue_entry),
        .wb_issue_tracker_i  (u_slice.wbuf_issue_tracker),
        .wb_busy_laddr_i     (u_slice.wbuf_busy_laddr),
        .read_issue_valid_i  (u_slice.read_issue_valid),
        .read_issue_laddr_i  (u_slice.read_issue_laddr),
        .maint_op_valid_i    (u_slice.maint_op_valid),
        .maint_op_ready_i    (u_slice.maint_op_ready),
        .scrub_valid_i       (u_slice.scrub_valid),
        .scrub_ready_i       (u_slice.scrub_ready),
`ifndef CF_NETLIST
        .wr_ack_valid_i      (u_slice.wr_ack_valid),
        .wr_ack_wslot_i      (u_slice.wr_ack_wslot),
        .wdb_rd_valid_i      (u_slice.wdb_rd_valid),
        .wdb_rd_ready_i      (u_slice.wdb_rd_ready),
        .wdb_rd_wslot_i      (u_slice.wdb_rd_wslot),
        .wdb_rd_data_valid_i (u_slice.wdb_rd_data_valid),
        .wdb_rd_data_i       (u_slice.wdb_rd_data),
        .fill_ret_valid_i    (u_slice.fill_ret_valid),
        .fill_ret_ready_i    (u_slice.fill_ret_ready),
        .fill_ret_i          (u_slice.fill_ret),
        .atomic_done_valid_i (u_slice.atomic_done_valid),
        .atomic_done_i       (u_slice.atomic_done),
        .data_mshr_valid_i   (u_slice.data_mshr_valid),
        .data_mshr_i         (u_slice.data_mshr),
`else
        .wr_ack_valid_i      (1'b0),
        .wr_ack_wslot_i      ('0),
        .wdb_rd_valid_i      (1'b0),
        .wdb_rd_ready_i      (1'b0),
        .wdb_rd_wslot_i      ('0),
        .wdb_rd_data_valid_i (1'b0),
        .wdb_rd_data_i       ('0),
        .fill_ret_valid_i    (1'b0),
        .fill_ret_ready_i    (1'b0),
        .fill_ret_i          ('0),
        .atomic_done_valid_i (1'b0),
        .atomic_done_i       ('0),
        .data_mshr_valid_i   (1'b0),
        .data_mshr_i         ('0),
`endif
        .psel_i              (apb_psel[slice]),
        .penable_i           (apb_penable),
        .pwrite_i            (apb_pwrite),
        .paddr_i             (apb_paddr),
        .pwdata_i            (apb_pwdata),
        .pready_i            (apb_pready[slice]),
        .pd_req_i            (pd_req[slice]),
        .pd_ack_i            (pd_ack[slice]),
        .region_alloc_i      (u_slice.region_alloc)
    );

    cf_tb_cover #(
        .Slice        (slice),
        .dcmd_t       (dcmd_t),
        .mshr_req_t   (mshr_req_t),
        .atomic_done_t(atomic_done_t)
    ) u_cover (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .awid_i      (f_awid),
        .awaddr_i    (f_awaddr),
        .awlen_i     (f_awlen),
        .awsize_i    (f_awsize),
        .awburst_i   (f_awburst),
        .awlock_i    (f_awlock),
        .awatop_i    (f_awatop),
        .awvalid_i   (s_awvalid[slice]),
        .awready_i   (s_awready[slice]),
        .wdata_i     (f_wdata),
        .wstrb_i     (f_wstrb),
        .wvalid_i    (s_wvalid[slice]),
        .wready_i    (s_wready[slice]),
        .bid_i       (s_bid[slice]),
        .bresp_i     (s_bresp[slice]),
        .bvalid_i    (s_bvalid[slice]),
        .bready_i    (s_bready[slice]),
        .arid_i      (f_arid),
        .araddr_i    (f_araddr),
        .arlen_i     (f_arlen),
        .arsize_i    (f_arsize),
        .arburst_i   (f_arburst),
        .arvalid_i   (s_arvalid[slice]),
        .arready_i   (s_arready[slice]),
        .rid_i       (s_rid[slice]),
        .rdata_i     (s_rdata[slice]),
        .rresp_i     (s_rresp[slice]),
        .rlast_i     (s_rlast[slice]),
        .rvalid_i    (s_rvalid[slice]),
        .rready_i    (s_rready[slice]),
        .dcmd_valid_i(u_slice.dcmd_valid),
        .dcmd_ready_i(u_slice.dcmd_ready),
        .dcmd_i      (u_slice.dcmd),
        .mshr_req_valid_i(u_slice.mshr_req_valid),
        .mshr_req_i      (u_slice.mshr_req),
`ifndef CF_NETLIST
        .atomic_done_valid_i(u_slice.atomic_done_valid),
        .atomic_done_i      (u_slice.atomic_done),
`else
        .atomic_done_valid_i(1'b0),
        .atomic_done_i      ('0),
`endif
        .m_araddr_i  (m_araddr),
        .m_arvalid_i (m_arvalid),
        .m_arready_i (m_arready),
        .m_rid_i     (m_rid),
        .m_rresp_i   (m_rresp),
        .m_rlast_i   (m_rlast),
        .m_rvalid_i  (m_rvalid),
        .m_rready_i  (m_rready),
        .m_awaddr_i  (m_awaddr),
        .m_awvalid_i (m_awvalid),
        .m_awready_i (m_awready),
        .m_bresp_i   (m_bresp),
        .m_bvalid_i  (m_bvalid),
        .m_bready_i  (m_bready),
        .psel_i      (apb_psel[slice]),
        .penable_i   (apb_penable),
        .pwrite_i    (apb_pwrite),
        .paddr_i     (apb_paddr),
        .pwdata_i    (apb_pwdata),
        .pready_i    (apb_pready[slice]),
        .pf_degree_i (u_slice.u_prefetch.degree_o),
        .pf_drop_i   (u_slice.u_prefetch.window_drop),
        .pf_merge_i  (u_slice.u_prefetch.merge)
    );
  end

  // RAM PROBES
  bind cf_ram_1rw cf_tb_ram_probe #(
      .Depth(Depth),
      .Width(Width)
  ) u_tb_probe (
      .clk_i (clk_i),
      .en_i  (en_i),
      .we_i  (we_i),
      .addr_i(addr_i),
      .pd_i  (pd_i)
  );

  bind cf_ram_1r1w cf_tb_regfile_probe #(
      .Depth(Depth),
      .Width(Width)
  ) u_tb_probe (
      .clk_i  (clk_i),
      .re_i   (re_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i)
  );

  // The bypass unit of the tag pipeline reports its decisions at T2. A netlist has no such
  // unit, and a target that is not elaborated leaves the bind without effect.
`ifndef CF_NETLIST
  bind cf_tagpipe_bypass cf_tb_bypass_probe #(
      .CountWidth   ($bits(install_count_o)),
      .SelectorWidth($bits(selector_o))
  ) u_tb_bypass (
      .move_i          (move_o),
      .bypass_i        (bypass_o),
      .low_priority_i  (low_priority_o),
      .need_free_i     (need_free_o),
      .need_tag_i      (need_tag_o),
      .need_quota_i    (need_quota_o),
      .aware_i         (aware_o),
      .install_count_i (install_count_o),
      .selector_i      (selector_o),
      .follower_aware_i(follower_aware_o),
      .leader_normal_i (leader_normal_o),
      .leader_aware_i  (leader_aware_o)
  );
`endif

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > last_progress + WatchdogCycles) begin
      fail($sformatf("no progress for %0d cycles in %s", WatchdogCycles, test_name));
      summary();
    end
  end

  `include "cf_tb_tests_power.svh"
  `include "cf_tb_tests_partition.svh"
  `include "cf_tb_tests_random.svh"
  `include "cf_tb_tests_stall.svh"
  `include "cf_tb_tests_offer.svh"
  `include "cf_tb_tests_mutant.svh"
  `include "cf_tb_tests_pick.svh"
  `include "cf_tb_tests.svh"
  `include "cf_tb_tests_victims.svh"
  `include "cf_tb_tests_poison.svh"
  `include "cf_tb_tests_wbuf.svh"
  `include "cf_tb_tests_coverage.svh"
  `include "cf_tb_tests_model.svh"
  `include "cf_tb_tests_tracker.svh"
  `include "cf_tb_tests_prefetch_random.svh"
  `include "cf_tb_tests_prefetch.svh"
  `include "cf_tb_tests_pf_targets.svh"
  `include "cf_tb_tests_ar_fields.svh"
  `include "cf_tb_tests_bypass.svh"
  `include "cf_tb_tests_bypass_targets.svh"
  `include "cf_tb_tests_atomic.svh"
  `include "cf_tb_tests_atomic_targets.svh"
  `include "cf_tb_tests_walk_race.svh"
  `include "cf_tb_tests_status.svh"
  `include "cf_tb_tests_walk_traffic.svh"
  `include "cf_tb_tests_walk_race_sets.svh"
  `include "cf_tb_tests_power_stream.svh"
  `include "cf_tb_tests_walk_hold.svh"

endmodule
