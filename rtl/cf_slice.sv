// Compressed system-level cache slice top level.
`include "cf_typedef.svh"

module cf_slice
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    localparam int unsigned UpIdWidth = Cfg.UpIdWidth,
    localparam int unsigned DnIdWidth = Cfg.DnIdWidth,
    localparam int unsigned AddrWidth = Cfg.AddrWidth,
    localparam int unsigned SliceIdWidth = slice_width_min1(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceIdWidth-1:0] slice_id_i,

    // UPSTREAM AXI4 SLAVE
    input logic [UpIdWidth-1:0] s_axi_awid_i,
    input logic [AddrWidth-1:0] s_axi_awaddr_i,
    input logic [7:0] s_axi_awlen_i,
    input logic [2:0] s_axi_awsize_i,
    input logic [1:0] s_axi_awburst_i,
    input logic s_axi_awlock_i,
    input logic [3:0] s_axi_awcache_i,
    input logic [2:0] s_axi_awprot_i,
    input logic [3:0] s_axi_awqos_i,
    input logic [AxiUserWidth-1:0] s_axi_awuser_i,
    input logic [AtopWidth-1:0] s_axi_awatop_i,
    input logic s_axi_awvalid_i,
    output logic s_axi_awready_o,
    input logic [BeatBits-1:0] s_axi_wdata_i,
    input logic [BeatBytes-1:0] s_axi_wstrb_i,
    input logic s_axi_wlast_i,
    input logic s_axi_wvalid_i,
    output logic s_axi_wready_o,
    output logic [UpIdWidth-1:0] s_axi_bid_o,
    output logic [1:0] s_axi_bresp_o,
    output logic s_axi_bvalid_o,
    input logic s_axi_bready_i,
    input logic [UpIdWidth-1:0] s_axi_arid_i,
    input logic [AddrWidth-1:0] s_axi_araddr_i,
    input logic [7:0] s_axi_arlen_i,
    input logic [2:0] s_axi_arsize_i,
    input logic [1:0] s_axi_arburst_i,
    input logic s_axi_arlock_i,
    input logic [3:0] s_axi_arcache_i,
    input logic [2:0] s_axi_arprot_i,
    input logic [3:0] s_axi_arqos_i,
    input logic [AxiUserWidth-1:0] s_axi_aruser_i,
    input logic s_axi_arvalid_i,
    output logic s_axi_arready_o,
    output logic [UpIdWidth-1:0] s_axi_rid_o,
    output logic [BeatBits-1:0] s_axi_rdata_o,
    output logic [1:0] s_axi_rresp_o,
    output logic s_axi_rlast_o,
    output logic s_axi_rvalid_o,
    input logic s_axi_rready_i,

    // DOWNSTREAM AXI4 MASTER
    output logic [DnIdWidth-1:0] m_axi_awid_o,
    output logic [AddrWidth-1:0] m_axi_awaddr_o,
    output logic [7:0] m_axi_awlen_o,
    output logic [2:0] m_axi_awsize_o,
    output logic [1:0] m_axi_awburst_o,
    output logic [3:0] m_axi_awcache_o,
    output logic [2:0] m_axi_awprot_o,
    output logic m_axi_awvalid_o,
    input logic m_axi_awready_i,
    output logic [BeatBits-1:0] m_axi_wdata_o,
    output logic [BeatBytes-1:0] m_axi_wstrb_o,
    output logic m_axi_wlast_o,
    output logic m_axi_wvalid_o,
    input logic m_axi_wready_i,
    input logic [DnIdWidth-1:0] m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i,
    input logic m_axi_bvalid_i,
    output logic m_axi_bready_o,
    output logic [DnIdWidth-1:0] m_axi_arid_o,
    output logic [AddrWidth-1:0] m_axi_araddr_o,
    output logic [7:0] m_axi_arlen_o,
    output logic [2:0] m_axi_arsize_o,
    output logic [1:0] m_axi_arburst_o,
    output logic [3:0] m_axi_arcache_o,
    output logic [2:0] m_axi_arprot_o,
    output logic m_axi_arvalid_o,
    input logic m_axi_arready_i,
    input logic [DnIdWidth-1:0] m_axi_rid_i,
    input logic [BeatBits-1:0] m_axi_rdata_i,
    input logic [1:0] m_axi_rresp_i,
    input logic m_axi_rlast_i,
    input logic m_axi_rvalid_i,
    output logic m_axi_rready_o,

    // APB REGISTERS
    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pwrite_i,
    input logic [ApbAddrWidth-1:0] apb_paddr_i,
    input logic [ApbDataWidth-1:0] apb_pwdata_i,
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic apb_pready_o,
    output logic apb_pslverr_o,

    // REGION POWER HANDSHAKE
    output region_mask_t pd_req_o,
    input  region_mask_t pd_ack_i,

    output logic irq_o
);

  `CF_TYPEDEF_ALL(Cfg)

  localparam int unsigned LineAddrWidth = line_addr_width(Cfg);
  localparam int unsigned SetWidth = set_width(Cfg);
  localparam int unsigned ErrSources = 3;
  localparam int unsigned EventSources = 7;
  localparam int unsigned PassWritebacks = 2 * SuperLines;
  localparam int unsigned WbufFreeWidth = $clog2(Cfg.WbufEntries + 1);

  // RESET AND SYNCHRONIZERS
  logic rst_n;
  region_mask_t pd_ack;

  cf_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  for (genvar region = 0; region < Regions; region++) begin : g_pd_sync
    cf_sync #(
        .ResetValue(1'b0)
    ) u_pd_ack_sync (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .d_i   (pd_ack_i[region]),
        .q_o   (pd_ack[region])
    );
  end

  // INTER-UNIT SIGNALS
  logic init_done;
  cf_ctrl_t ctrl;
  cf_status_t status;
  cf_events_t [EventSources-1:0] events;
  logic [ErrSources-1:0] err_valid;
  err_log_t [ErrSources-1:0] err_log;

  // ingress to tagpipe
  localparam int unsigned TpReadCopies = 4;  // one per tag pipeline array

  logic tp_req_valid;
  logic tp_req_ready;
  tp_req_t tp_req;
  logic [TpReadCopies-1:0][set_width(Cfg)-1:0] tp_req_set;
  logic tp_grant_valid;
  laddr_t tp_grant_laddr;

  // prefetcher
  logic pf_trigger_valid;
  pf_trigger_t pf_trigger;
  logic pf_req_valid;
  logic pf_req_ready;
  pf_req_t pf_req;
  logic tp_pf_credit_return;
  logic pf_quiet;

  // tracker
  logic [TpStages-1:0] tp_busy_valid;
  logic [TpStages-1:0][LineAddrWidth-1:0] tp_busy_laddr;
  logic [Cfg.CompEntries-1:0] comp_busy_valid;
  logic [Cfg.CompEntries-1:0][LineAddrWidth-1:0] comp_busy_laddr;
  logic [Cfg.CompEntries-1:0] comp_dirty_copy;  // line made from a dirty cached copy
  logic [Cfg.Mshrs-1:0] mshr_lines_valid;
  laddr_t [Cfg.Mshrs-1:0] mshr_lines_laddr;
  logic [Cfg.Mshrs-1:0] mshr_lines_closing;
  logic [Cfg.Mshrs-1:0] mshr_lines_full;

  // write acknowledge and credits
  logic wr_ack_valid;
  wslot_t wr_ack_wslot;
  logic tp_credit_return;
  logic [1:0] mshr_credit_return;
  logic atomic_done_valid;
  atomic_done_t atomic_done;

  // ingress to compressor
  logic ing_comp_valid;
  logic ing_comp_ready;
  comp_in_t ing_comp;
  logic [1:0] ing_write_path_valid;
  logic [1:0][LineAddrWidth-1:0] ing_write_path_laddr;

  // mshr to compressor
  logic mshr_comp_valid;
  logic mshr_comp_ready;
  comp_in_t mshr_comp;

  // compressor to tagpipe
  logic install_valid;
  logic install_ready;
  install_t install;
  logic install_done_valid;
  install_done_t install_done;

  // compressor entry read by the data path
  comp_idx_t comp_rd_entry;
  line_t comp_rd_stream;
  line_t comp_rd_line;
  logic comp_release_valid;
  comp_idx_t comp_release_entry;

  // maintenance
  logic maint_req_valid;
  logic maint_req_ready;
  maint_req_t maint_req;
  logic maint_op_valid;
  logic maint_op_ready;
  maint_op_t maint_op;
  logic scrub_valid;
  logic scrub_ready;
  scrub_op_t scrub_op;
  logic tp_maint_done;
  logic [TpPasses-1:0] tp_write_valid;  // write passes in T1 to T3
  logic [TpPasses-1:0][SetWidth-1:0] tp_write_set;
  logic walk_hold_valid;  // ingress holds writes through an MSHR entry
  logic [SetWidth-1:0] walk_hold_base;  // to lines of the sets from this on
  logic ecc_inv_valid;
  logic scrub_done;
  logic ecc_inv_ready;
  maint_op_t ecc_inv;
  region_mask_t region_alloc;
  region_mask_t region_off;
  logic [Cfg.Mshrs-1:0] mshr_busy;
  logic [Cfg.Mshrs-1:0] mshr_dirty_copy;  // line read from a dirty cached copy
  logic [Cfg.Mshrs-1:0][SetWidth-1:0] mshr_dirty_copy_set;
  logic wbuf_drain;
  logic [Cfg.WbufEntries-1:0] wbuf_busy;
  logic [Cfg.WbufEntries-1:0][LineAddrWidth-1:0] wbuf_busy_laddr;
  logic [Cfg.WbufEntries-1:0][PartWidth-1:0] wbuf_busy_part;
  logic [Cfg.WbufTrackers-1:0] wbuf_tracker_busy;
  logic [Cfg.WbufTrackers-1:0][LineAddrWidth-1:0] wbuf_tracker_laddr;
  logic [Cfg.WbufTrackers-1:0][PartWidth-1:0] wbuf_tracker_part;
  logic wbuf_issue_valid;
  wbuf_idx_t wbuf_issue_entry;
  wtrk_idx_t wbuf_issue_tracker;

  // tagpipe to mshr
  laddr_t tp_mshr_laddr;
  logic tp_mshr_hit;
  mshr_idx_t tp_mshr_idx;
  logic mshr_free_valid;
  mshr_idx_t mshr_free_idx;
  logic mshr_req_valid;
  mshr_req_t mshr_req;
  logic read_issue_valid;  // downstream reads for the policy selector
  laddr_t read_issue_laddr;

  // tagpipe to write-back buffer
  laddr_t tp_wbuf_fwd_laddr;
  logic tp_wbuf_fwd_hit;
  wbuf_idx_t tp_wbuf_fwd_idx;
  logic tp_wbuf_line_busy;
  logic [WbufFreeWidth-1:0] tp_wbuf_free_count;
  wbuf_idx_t [PassWritebacks-1:0] tp_wbuf_free_list;
  logic [WbufFreeWidth-1:0] tp_wbuf_alloc_limit;
  logic tp_wbuf_waiting;
  logic [PassWritebacks:0] wb_alloc_valid;  // one port per write-back and the copy
  wb_alloc_t [PassWritebacks:0] wb_alloc;
  logic fwd_req_valid;
  fwd_req_t fwd_req;

  // tagpipe to data path
  logic [DcmdCountWidth-1:0] dcmd_count;
  logic dcmd_pop;
  logic dcmd_valid;
  logic dcmd_ready;
  dcmd_t dcmd;

  // data path outputs
  logic ret_valid;
  ret_t ret;
  logic data_mshr_valid;
  mshr_data_t data_mshr;
  logic data_wbuf_valid;
  wbuf_data_t data_wbuf;

  // decompressor
  logic dec_in_valid;
  logic dec_in_ready;
  logic [MaxCompressedBits-1:0] dec_in_stream;
  size_t dec_in_size;
  dec_ctx_t dec_in_ctx;
  logic dec_out_valid;
  beat_t dec_out_data;
  logic dec_out_malformed;
  dec_ctx_t dec_out_ctx;
  logic dec_line_valid;
  line_t dec_line;
  logic dec_line_malformed;
  dec_ctx_t dec_line_ctx;

  // mshr and ingress buffers
  logic fill_ret_valid;
  logic fill_ret_ready;
  fill_ret_t fill_ret;
  logic wdb_rd_valid;
  logic wdb_rd_ready;
  wslot_t wdb_rd_wslot;
  logic wdb_rd_data_valid;
  wdata_t wdb_rd_data;
  logic wslot_release_valid;
  wslot_t wslot_release;

  // mshr and write-back buffer
  logic mshr_wbuf_lookup_valid;
  laddr_t mshr_wbuf_lookup_laddr;
  logic mshr_wbuf_lookup_hit;
  logic wbuf_fwd_valid;
  logic wbuf_fwd_ready;
  mshr_data_t wbuf_fwd;
  logic wb_part_next_valid;
  laddr_t wb_part_next_laddr;
  logic wb_part_valid;
  logic wb_part_ready;
  wb_part_t wb_part;

  // downstream master
  logic fill_req_valid;
  logic fill_req_ready;
  fill_req_t fill_req;
  logic fill_beat_valid;
  logic fill_beat_ready;
  fill_beat_t fill_beat;
  logic wb_req_valid;
  logic wb_req_ready;
  wb_req_t wb_req;
  logic wb_rsp_valid;
  wb_rsp_t wb_rsp;
  logic read_queue_empty;

  // INGRESS
  cf_ingress #(
      .Cfg        (Cfg),
      .tp_req_t   (tp_req_t),
      .pf_req_t   (pf_req_t),
      .comp_in_t  (comp_in_t),
      .maint_req_t(maint_req_t),
      .ret_t      (ret_t),
      .fill_ret_t (fill_ret_t),
      .wdata_t      (wdata_t),
      .atomic_done_t(atomic_done_t),
      .ReadCopies   (TpReadCopies)
  ) u_ingress (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .init_done_i          (init_done),
      .s_axi_awid_i         (s_axi_awid_i),
      .s_axi_awaddr_i       (s_axi_awaddr_i),
      .s_axi_awlen_i        (s_axi_awlen_i),
      .s_axi_awsize_i       (s_axi_awsize_i),
      .s_axi_awburst_i      (s_axi_awburst_i),
      .s_axi_awlock_i       (s_axi_awlock_i),
      .s_axi_awuser_i       (s_axi_awuser_i),
      .s_axi_awatop_i       (s_axi_awatop_i),
      .s_axi_awvalid_i      (s_axi_awvalid_i),
      .s_axi_awready_o      (s_axi_awready_o),
      .s_axi_wdata_i        (s_axi_wdata_i),
      .s_axi_wstrb_i        (s_axi_wstrb_i),
      .s_axi_wlast_i        (s_axi_wlast_i),
      .s_axi_wvalid_i       (s_axi_wvalid_i),
      .s_axi_wready_o       (s_axi_wready_o),
      .s_axi_bid_o          (s_axi_bid_o),
      .s_axi_bresp_o        (s_axi_bresp_o),
      .s_axi_bvalid_o       (s_axi_bvalid_o),
      .s_axi_bready_i       (s_axi_bready_i),
      .s_axi_arid_i         (s_axi_arid_i),
      .s_axi_araddr_i       (s_axi_araddr_i),
      .s_axi_arlen_i        (s_axi_arlen_i),
      .s_axi_arsize_i       (s_axi_arsize_i),
      .s_axi_arburst_i      (s_axi_arburst_i),
      .s_axi_arlock_i       (s_axi_arlock_i),
      .s_axi_aruser_i       (s_axi_aruser_i),
      .s_axi_arvalid_i      (s_axi_arvalid_i),
      .s_axi_arready_o      (s_axi_arready_o),
      .s_axi_rid_o          (s_axi_rid_o),
      .s_axi_rdata_o        (s_axi_rdata_o),
      .s_axi_rresp_o        (s_axi_rresp_o),
      .s_axi_rlast_o        (s_axi_rlast_o),
      .s_axi_rvalid_o       (s_axi_rvalid_o),
      .s_axi_rready_i       (s_axi_rready_i),
      .tp_req_valid_o       (tp_req_valid),
      .tp_req_ready_i       (tp_req_ready),
      .tp_req_o             (tp_req),
      .tp_req_set_o         (tp_req_set),
      .tp_busy_valid_i      (tp_busy_valid),
      .tp_busy_laddr_i      (tp_busy_laddr),
      .tp_grant_valid_i     (tp_grant_valid),
      .tp_grant_laddr_i     (tp_grant_laddr),
      .comp_busy_valid_i    (comp_busy_valid),
      .comp_busy_laddr_i    (comp_busy_laddr),
      .mshr_valid_i         (mshr_lines_valid),
      .mshr_laddr_i         (mshr_lines_laddr),
      .mshr_closing_i       (mshr_lines_closing),
      .mshr_full_i          (mshr_lines_full),
      .comp_valid_o         (ing_comp_valid),
      .comp_ready_i         (ing_comp_ready),
      .comp_o               (ing_comp),
      .write_path_valid_o   (ing_write_path_valid),
      .write_path_laddr_o   (ing_write_path_laddr),
      .wr_ack_valid_i       (wr_ack_valid),
      .wr_ack_wslot_i       (wr_ack_wslot),
      .tp_credit_return_i   (tp_credit_return),
      .mshr_credit_return_i (mshr_credit_return),
      .ret_valid_i          (ret_valid),
      .ret_i                (ret),
      .fill_ret_valid_i     (fill_ret_valid),
      .fill_ret_ready_o     (fill_ret_ready),
      .fill_ret_i           (fill_ret),
      .wdb_rd_valid_i       (wdb_rd_valid),
      .wdb_rd_ready_o       (wdb_rd_ready),
      .wdb_rd_wslot_i       (wdb_rd_wslot),
      .wdb_rd_data_valid_o  (wdb_rd_data_valid),
      .wdb_rd_data_o        (wdb_rd_data),
      .wslot_release_valid_i(wslot_release_valid),
      .wslot_release_i      (wslot_release),
      .maint_req_valid_i    (maint_req_valid),
      .maint_req_ready_o    (maint_req_ready),
      .maint_req_i          (maint_req),
      .hold_valid_i         (walk_hold_valid),
      .hold_base_i          (walk_hold_base),
      .pf_valid_i           (pf_req_valid),
      .pf_ready_o           (pf_req_ready),
      .pf_i                 (pf_req),
      .tp_pf_credit_return_i(tp_pf_credit_return),
      .atomic_done_valid_i  (atomic_done_valid),
      .atomic_done_i        (atomic_done),
      .events_o             (events[0])
  );

  // TAG PIPELINE
  cf_tagpipe #(
      .Cfg           (Cfg),
      .tp_req_t      (tp_req_t),
      .install_t     (install_t),
      .install_done_t(install_done_t),
      .maint_op_t    (maint_op_t),
      .scrub_op_t    (scrub_op_t),
      .dcmd_t        (dcmd_t),
      .mshr_req_t    (mshr_req_t),
      .wb_alloc_t    (wb_alloc_t),
      .fwd_req_t     (fwd_req_t),
      .pf_trigger_t  (pf_trigger_t),
      .ReadCopies    (TpReadCopies)
  ) u_tagpipe (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .init_done_o            (init_done),
      .req_valid_i            (tp_req_valid),
      .req_ready_o            (tp_req_ready),
      .req_i                  (tp_req),
      .req_set_i              (tp_req_set),
      .install_valid_i        (install_valid),
      .install_ready_o        (install_ready),
      .install_i              (install),
      .install_done_valid_o   (install_done_valid),
      .install_done_o         (install_done),
      .maint_valid_i          (maint_op_valid),
      .maint_ready_o          (maint_op_ready),
      .maint_i                (maint_op),
      .ecc_pending_i          (ecc_inv_valid),
      .scrub_valid_i          (scrub_valid),
      .scrub_ready_o          (scrub_ready),
      .scrub_i                (scrub_op),
      .maint_done_o           (tp_maint_done),
      .write_valid_o          (tp_write_valid),
      .write_set_o            (tp_write_set),
      .busy_valid_o           (tp_busy_valid),
      .busy_laddr_o           (tp_busy_laddr),
      .grant_valid_o          (tp_grant_valid),
      .grant_laddr_o          (tp_grant_laddr),
      .comp_busy_valid_i      (comp_busy_valid),
      .comp_busy_laddr_i      (comp_busy_laddr),
      .comp_in_valid_i        ({ing_write_path_valid, mshr_comp_valid, ing_comp_valid}),
      .comp_in_laddr_i        ({ing_write_path_laddr, mshr_comp.laddr, ing_comp.laddr}),
      .mshr_valid_i           (mshr_lines_valid),
      .mshr_laddr_i           (mshr_lines_laddr),
      .wr_ack_valid_o         (wr_ack_valid),
      .wr_ack_wslot_o         (wr_ack_wslot),
      .credit_return_o        (tp_credit_return),
      .mshr_lookup_laddr_o    (tp_mshr_laddr),
      .mshr_lookup_hit_i      (tp_mshr_hit),
      .mshr_lookup_idx_i      (tp_mshr_idx),
      .mshr_free_valid_i      (mshr_free_valid),
      .mshr_free_idx_i        (mshr_free_idx),
      .mshr_req_valid_o       (mshr_req_valid),
      .mshr_req_o             (mshr_req),
      .wbuf_fwd_laddr_o       (tp_wbuf_fwd_laddr),
      .wbuf_fwd_hit_i         (tp_wbuf_fwd_hit),
      .wbuf_fwd_idx_i         (tp_wbuf_fwd_idx),
      .wbuf_free_count_i      (tp_wbuf_free_count),
      .wbuf_free_list_i       (tp_wbuf_free_list),
      .wbuf_waiting_o         (tp_wbuf_waiting),
      .wbuf_alloc_limit_o     (tp_wbuf_alloc_limit),
      .wb_alloc_valid_o       (wb_alloc_valid),
      .wb_alloc_o             (wb_alloc),
      .fwd_req_valid_o        (fwd_req_valid),
      .fwd_req_o              (fwd_req),
      .dcmd_valid_o           (dcmd_valid),
      .dcmd_ready_i           (dcmd_ready),
      .dcmd_o                 (dcmd),
      .region_alloc_i         (region_alloc),
      .quota_i                (ctrl.quota),
      .occupancy_o            (status.occupancy),
      .bypass_mode_i          (ctrl.bypass_mode),
      .bypass_min_size_i      (ctrl.bypass_min_size),
      .read_issue_valid_i     (read_issue_valid),
      .read_issue_laddr_i     (read_issue_laddr),
      .bypass_selector_o      (status.bypass_selector),
      .bypass_follower_aware_o(status.bypass_follower_aware),
      .dcmd_count_o           (dcmd_count),
      .dcmd_pop_o             (dcmd_pop),
      .wbuf_line_busy_i       (tp_wbuf_line_busy),
      .pf_trigger_valid_o     (pf_trigger_valid),
      .pf_trigger_o           (pf_trigger),
      .pf_credit_return_o     (tp_pf_credit_return),
      .events_o               (events[1])
  );

  // COMPRESSOR
  cf_comp #(
      .Cfg           (Cfg),
      .comp_in_t     (comp_in_t),
      .install_t     (install_t),
      .install_done_t(install_done_t)
  ) u_comp (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .wr_valid_i          (ing_comp_valid),
      .wr_ready_o          (ing_comp_ready),
      .wr_i                (ing_comp),
      .fill_valid_i        (mshr_comp_valid),
      .fill_ready_o        (mshr_comp_ready),
      .fill_i              (mshr_comp),
      .install_valid_o     (install_valid),
      .install_ready_i     (install_ready),
      .install_o           (install),
      .install_done_valid_i(install_done_valid),
      .install_done_i      (install_done),
      .rd_entry_i          (comp_rd_entry),
      .rd_stream_o         (comp_rd_stream),
      .rd_line_o           (comp_rd_line),
      .release_valid_i     (comp_release_valid),
      .release_entry_i     (comp_release_entry),
      .busy_valid_o        (comp_busy_valid),
      .busy_laddr_o        (comp_busy_laddr),
      .busy_dirty_copy_o   (comp_dirty_copy)
  );

  // DATA PATH
  cf_data #(
      .Cfg        (Cfg),
      .dcmd_t     (dcmd_t),
      .ret_t      (ret_t),
      .mshr_data_t(mshr_data_t),
      .wbuf_data_t(wbuf_data_t),
      .dec_ctx_t  (dec_ctx_t),
      .maint_op_t (maint_op_t),
      .err_log_t  (err_log_t)
  ) u_data (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .dcmd_valid_i        (dcmd_valid),
      .dcmd_ready_o        (dcmd_ready),
      .dcmd_i              (dcmd),
      .comp_rd_entry_o     (comp_rd_entry),
      .comp_rd_stream_i    (comp_rd_stream),
      .comp_rd_line_i      (comp_rd_line),
      .comp_release_valid_o(comp_release_valid),
      .comp_release_entry_o(comp_release_entry),
      .dec_valid_o         (dec_in_valid),
      .dec_ready_i         (dec_in_ready),
      .dec_stream_o        (dec_in_stream),
      .dec_size_o          (dec_in_size),
      .dec_ctx_o           (dec_in_ctx),
      .dec_out_valid_i     (dec_out_valid),
      .dec_out_data_i      (dec_out_data),
      .dec_out_malformed_i (dec_out_malformed),
      .dec_out_ctx_i       (dec_out_ctx),
      .dec_line_valid_i    (dec_line_valid),
      .dec_line_i          (dec_line),
      .dec_line_malformed_i(dec_line_malformed),
      .dec_line_ctx_i      (dec_line_ctx),
      .ret_valid_o         (ret_valid),
      .ret_o               (ret),
      .mshr_valid_o        (data_mshr_valid),
      .mshr_o              (data_mshr),
      .wbuf_valid_o        (data_wbuf_valid),
      .wbuf_o              (data_wbuf),
      .ecc_inv_valid_o     (ecc_inv_valid),
      .ecc_inv_ready_i     (ecc_inv_ready),
      .ecc_inv_o           (ecc_inv),
      .scrub_done_o        (scrub_done),
      .region_off_i        (region_off),
      .err_valid_o         (err_valid[0]),
      .err_o               (err_log[0]),
      .events_o            (events[2])
  );

  // DECOMPRESSOR
  cf_decomp #(
      .Cfg  (Cfg),
      .ctx_t(dec_ctx_t)
  ) u_decomp (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .in_valid_i      (dec_in_valid),
      .in_ready_o      (dec_in_ready),
      .in_stream_i     (dec_in_stream),
      .in_size_i       (dec_in_size),
      .in_ctx_i        (dec_in_ctx),
      .out_valid_o     (dec_out_valid),
      .out_data_o      (dec_out_data),
      .out_malformed_o (dec_out_malformed),
      .out_ctx_o       (dec_out_ctx),
      .line_valid_o    (dec_line_valid),
      .line_o          (dec_line),
      .line_malformed_o(dec_line_malformed),
      .line_ctx_o      (dec_line_ctx)
  );

  // MISS STATUS HOLDING REGISTERS
  cf_mshr #(
      .Cfg        (Cfg),
      .mshr_req_t (mshr_req_t),
      .fill_req_t (fill_req_t),
      .fill_beat_t(fill_beat_t),
      .comp_in_t  (comp_in_t),
      .fill_ret_t (fill_ret_t),
      .wdata_t    (wdata_t),
      .mshr_data_t(mshr_data_t),
      .wb_part_t    (wb_part_t),
      .err_log_t    (err_log_t),
      .atomic_done_t(atomic_done_t)
  ) u_mshr (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .lines_valid_o        (mshr_lines_valid),
      .lines_laddr_o        (mshr_lines_laddr),
      .lines_closing_o      (mshr_lines_closing),
      .lines_full_o         (mshr_lines_full),
      .tp_lookup_laddr_i    (tp_mshr_laddr),
      .tp_lookup_hit_o      (tp_mshr_hit),
      .tp_lookup_idx_o      (tp_mshr_idx),
      .free_valid_o         (mshr_free_valid),
      .free_idx_o           (mshr_free_idx),
      .req_valid_i          (mshr_req_valid),
      .req_i                (mshr_req),
      .tp_busy_valid_i      (tp_busy_valid),
      .tp_busy_laddr_i      (tp_busy_laddr),
      .credit_return_o      (mshr_credit_return),
      .rd_req_valid_o       (fill_req_valid),
      .rd_req_ready_i       (fill_req_ready),
      .rd_req_o             (fill_req),
      .rd_beat_valid_i      (fill_beat_valid),
      .rd_beat_ready_o      (fill_beat_ready),
      .rd_beat_i            (fill_beat),
      .read_issue_valid_o   (read_issue_valid),
      .read_issue_laddr_o   (read_issue_laddr),
      .wbuf_lookup_valid_o  (mshr_wbuf_lookup_valid),
      .wbuf_lookup_laddr_o  (mshr_wbuf_lookup_laddr),
      .wbuf_lookup_hit_i    (mshr_wbuf_lookup_hit),
      .fwd_valid_i          (wbuf_fwd_valid),
      .fwd_ready_o          (wbuf_fwd_ready),
      .fwd_i                (wbuf_fwd),
      .cache_valid_i        (data_mshr_valid),
      .cache_i              (data_mshr),
      .comp_valid_o         (mshr_comp_valid),
      .comp_ready_i         (mshr_comp_ready),
      .comp_o               (mshr_comp),
      .fill_ret_valid_o     (fill_ret_valid),
      .fill_ret_ready_i     (fill_ret_ready),
      .fill_ret_o           (fill_ret),
      .wdb_rd_valid_o       (wdb_rd_valid),
      .wdb_rd_ready_i       (wdb_rd_ready),
      .wdb_rd_wslot_o       (wdb_rd_wslot),
      .wdb_rd_data_valid_i  (wdb_rd_data_valid),
      .wdb_rd_data_i        (wdb_rd_data),
      .wslot_release_valid_o(wslot_release_valid),
      .wslot_release_o      (wslot_release),
      .atomic_done_valid_o  (atomic_done_valid),
      .atomic_done_o        (atomic_done),
      .wb_part_next_valid_o (wb_part_next_valid),
      .wb_part_next_laddr_o (wb_part_next_laddr),
      .wb_part_valid_o      (wb_part_valid),
      .wb_part_ready_i      (wb_part_ready),
      .wb_part_o            (wb_part),
      .busy_o               (mshr_busy),
      .dirty_copy_o         (mshr_dirty_copy),
      .dirty_copy_set_o     (mshr_dirty_copy_set),
      .err_valid_o          (err_valid[1]),
      .err_o                (err_log[1]),
      .events_o             (events[3])
  );

  // WRITE-BACK BUFFER
  cf_wbuf #(
      .Cfg        (Cfg),
      .wb_alloc_t (wb_alloc_t),
      .fwd_req_t  (fwd_req_t),
      .wbuf_data_t(wbuf_data_t),
      .mshr_data_t(mshr_data_t),
      .wb_part_t  (wb_part_t),
      .wb_req_t   (wb_req_t),
      .wb_rsp_t   (wb_rsp_t),
      .err_log_t  (err_log_t)
  ) u_wbuf (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .fwd_laddr_i        (tp_wbuf_fwd_laddr),
      .fwd_hit_o          (tp_wbuf_fwd_hit),
      .fwd_idx_o          (tp_wbuf_fwd_idx),
      .fwd_line_busy_o    (tp_wbuf_line_busy),
      .free_count_o       (tp_wbuf_free_count),
      .free_list_o        (tp_wbuf_free_list),
      .tp_waiting_i       (tp_wbuf_waiting),
      .alloc_limit_i      (tp_wbuf_alloc_limit),
      .alloc_valid_i      (wb_alloc_valid),
      .alloc_i            (wb_alloc),
      .fwd_req_valid_i    (fwd_req_valid),
      .fwd_req_i          (fwd_req),
      .fwd_valid_o        (wbuf_fwd_valid),
      .fwd_ready_i        (wbuf_fwd_ready),
      .fwd_o              (wbuf_fwd),
      .data_valid_i       (data_wbuf_valid),
      .data_i             (data_wbuf),
      .mshr_lookup_valid_i(mshr_wbuf_lookup_valid),
      .mshr_lookup_laddr_i(mshr_wbuf_lookup_laddr),
      .mshr_lookup_hit_o  (mshr_wbuf_lookup_hit),
      .part_next_valid_i  (wb_part_next_valid),
      .part_next_laddr_i  (wb_part_next_laddr),
      .part_valid_i       (wb_part_valid),
      .part_ready_o       (wb_part_ready),
      .part_i             (wb_part),
      .wr_valid_o         (wb_req_valid),
      .wr_ready_i         (wb_req_ready),
      .wr_o               (wb_req),
      .rsp_valid_i        (wb_rsp_valid),
      .rsp_i              (wb_rsp),
      .high_mark_i        (ctrl.wbuf_high),
      .low_mark_i         (ctrl.wbuf_low),
      .age_limit_i        (ctrl.wbuf_age),
      .drain_all_i        (wbuf_drain),
      .read_queue_empty_i (read_queue_empty),
      .busy_o             (wbuf_busy),
      .busy_laddr_o       (wbuf_busy_laddr),
      .busy_part_o        (wbuf_busy_part),
      .tracker_busy_o     (wbuf_tracker_busy),
      .tracker_laddr_o    (wbuf_tracker_laddr),
      .tracker_part_o     (wbuf_tracker_part),
      .issue_valid_o      (wbuf_issue_valid),
      .issue_entry_o      (wbuf_issue_entry),
      .issue_tracker_o    (wbuf_issue_tracker),
      .err_valid_o        (err_valid[2]),
      .err_o              (err_log[2]),
      .events_o           (events[4])
  );

  // DOWNSTREAM MASTER
  cf_axim #(
      .Cfg        (Cfg),
      .fill_req_t (fill_req_t),
      .fill_beat_t(fill_beat_t),
      .wb_req_t   (wb_req_t),
      .wb_rsp_t   (wb_rsp_t)
  ) u_axim (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .slice_id_i        (slice_id_i),
      .rd_req_valid_i    (fill_req_valid),
      .rd_req_ready_o    (fill_req_ready),
      .rd_req_i          (fill_req),
      .rd_beat_valid_o   (fill_beat_valid),
      .rd_beat_ready_i   (fill_beat_ready),
      .rd_beat_o         (fill_beat),
      .wr_valid_i        (wb_req_valid),
      .wr_ready_o        (wb_req_ready),
      .wr_i              (wb_req),
      .wr_rsp_valid_o    (wb_rsp_valid),
      .wr_rsp_o          (wb_rsp),
      .read_queue_empty_o(read_queue_empty),
      .m_axi_awid_o      (m_axi_awid_o),
      .m_axi_awaddr_o    (m_axi_awaddr_o),
      .m_axi_awlen_o     (m_axi_awlen_o),
      .m_axi_awsize_o    (m_axi_awsize_o),
      .m_axi_awburst_o   (m_axi_awburst_o),
      .m_axi_awcache_o   (m_axi_awcache_o),
      .m_axi_awprot_o    (m_axi_awprot_o),
      .m_axi_awvalid_o   (m_axi_awvalid_o),
      .m_axi_awready_i   (m_axi_awready_i),
      .m_axi_wdata_o     (m_axi_wdata_o),
      .m_axi_wstrb_o     (m_axi_wstrb_o),
      .m_axi_wlast_o     (m_axi_wlast_o),
      .m_axi_wvalid_o    (m_axi_wvalid_o),
      .m_axi_wready_i    (m_axi_wready_i),
      .m_axi_bid_i       (m_axi_bid_i),
      .m_axi_bresp_i     (m_axi_bresp_i),
      .m_axi_bvalid_i    (m_axi_bvalid_i),
      .m_axi_bready_o    (m_axi_bready_o),
      .m_axi_arid_o      (m_axi_arid_o),
      .m_axi_araddr_o    (m_axi_araddr_o),
      .m_axi_arlen_o     (m_axi_arlen_o),
      .m_axi_arsize_o    (m_axi_arsize_o),
      .m_axi_arburst_o   (m_axi_arburst_o),
      .m_axi_arcache_o   (m_axi_arcache_o),
      .m_axi_arprot_o    (m_axi_arprot_o),
      .m_axi_arvalid_o   (m_axi_arvalid_o),
      .m_axi_arready_i   (m_axi_arready_i),
      .m_axi_rid_i       (m_axi_rid_i),
      .m_axi_rdata_i     (m_axi_rdata_i),
      .m_axi_rresp_i     (m_axi_rresp_i),
      .m_axi_rlast_i     (m_axi_rlast_i),
      .m_axi_rvalid_i    (m_axi_rvalid_i),
      .m_axi_rready_o    (m_axi_rready_o),
      .events_o          (events[5])
  );

  // MAINTENANCE, SCRUB AND POWER
  logic [Cfg.CompEntries-1:0][SetWidth-1:0] comp_busy_set;

  always_comb begin
    for (int unsigned entry = 0; entry < Cfg.CompEntries; entry++) begin
      comp_busy_set[entry] = comp_busy_laddr[entry][LineIndexWidth+:SetWidth];
    end
  end

  cf_maint #(
      .Cfg        (Cfg),
      .maint_req_t(maint_req_t),
      .maint_op_t (maint_op_t),
      .scrub_op_t (scrub_op_t)
  ) u_maint (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .slice_id_i          (slice_id_i),
      .init_done_i         (init_done),
      .ctrl_i              (ctrl),
      .req_valid_o         (maint_req_valid),
      .req_ready_i         (maint_req_ready),
      .req_o               (maint_req),
      .op_valid_o          (maint_op_valid),
      .op_ready_i          (maint_op_ready),
      .op_o                (maint_op),
      .scrub_valid_o       (scrub_valid),
      .scrub_ready_i       (scrub_ready),
      .scrub_o             (scrub_op),
      .scrub_done_i        (scrub_done),
      .tp_done_i           (tp_maint_done),
      .tp_write_valid_i    (tp_write_valid),
      .tp_write_set_i      (tp_write_set),
      .hold_valid_o        (walk_hold_valid),
      .hold_base_o         (walk_hold_base),
      .ecc_inv_valid_i     (ecc_inv_valid),
      .ecc_inv_ready_o     (ecc_inv_ready),
      .ecc_inv_i           (ecc_inv),
      .mshr_busy_i         (mshr_busy),
      .mshr_dirty_copy_i   (mshr_dirty_copy),
      .mshr_set_i          (mshr_dirty_copy_set),
      .comp_busy_i         (comp_busy_valid),
      .comp_dirty_copy_i   (comp_dirty_copy),
      .comp_set_i          (comp_busy_set),
      .wbuf_busy_i         (wbuf_busy),
      .wbuf_busy_laddr_i   (wbuf_busy_laddr),
      .wbuf_busy_part_i    (wbuf_busy_part),
      .wbuf_tracker_busy_i (wbuf_tracker_busy),
      .wbuf_tracker_laddr_i(wbuf_tracker_laddr),
      .wbuf_tracker_part_i (wbuf_tracker_part),
      .wbuf_issue_valid_i  (wbuf_issue_valid),
      .wbuf_issue_entry_i  (wbuf_issue_entry),
      .wbuf_issue_tracker_i(wbuf_issue_tracker),
      .wbuf_drain_o        (wbuf_drain),
      .dcmd_count_i        (dcmd_count),
      .dcmd_pop_i          (dcmd_pop),
      .region_alloc_o      (region_alloc),
      .region_off_o        (region_off),
      .pd_req_o            (pd_req_o),
      .pd_ack_i            (pd_ack),
      .maint_busy_o        (status.maint_busy),
      .maint_done_o        (status.maint_done),
      .power_busy_o        (status.power_busy),
      .power_done_o        (status.power_done),
      .regions_off_o       (status.regions_off)
  );

  assign status.init_done = init_done;

  // SUPER-BLOCK PREFETCHER
  assign pf_quiet = !init_done || status.maint_busy || status.power_busy;

  cf_prefetch #(
      .Cfg         (Cfg),
      .pf_trigger_t(pf_trigger_t),
      .pf_req_t    (pf_req_t)
  ) u_prefetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .enable_i       (ctrl.pf_enable),
      .part_mask_i    (ctrl.pf_part_mask),
      .max_degree_i   (ctrl.pf_max_degree),
      .low_i          (ctrl.pf_low),
      .high_i         (ctrl.pf_high),
      .quiet_i        (pf_quiet),
      .trigger_valid_i(pf_trigger_valid),
      .trigger_i      (pf_trigger),
      .issued_i       (events[1].pf_issued),
      .useful_i       (events[1].pf_useful),
      .late_i         (events[3].pf_late),
      .req_valid_o    (pf_req_valid),
      .req_ready_i    (pf_req_ready),
      .req_o          (pf_req),
      .degree_o       (status.pf_degree),
      .events_o       (events[6])
  );

  // Memory attributes and QoS are accepted and ignored.
  logic unused_attributes;
  assign unused_attributes = ^{
    s_axi_awcache_i, s_axi_awprot_i, s_axi_awqos_i, s_axi_arcache_i, s_axi_arprot_i, s_axi_arqos_i
  };

  // REGISTERS
  cf_csr #(
      .Cfg         (Cfg),
      .EventSources(EventSources),
      .ErrSources  (ErrSources),
      .err_log_t   (err_log_t)
  ) u_csr (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .slice_id_i   (slice_id_i),
      .apb_psel_i   (apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i (apb_pwrite_i),
      .apb_paddr_i  (apb_paddr_i),
      .apb_pwdata_i (apb_pwdata_i),
      .apb_prdata_o (apb_prdata_o),
      .apb_pready_o (apb_pready_o),
      .apb_pslverr_o(apb_pslverr_o),
      .ctrl_o       (ctrl),
      .status_i     (status),
      .events_i     (events),
      .err_valid_i  (err_valid),
      .err_i        (err_log),
      .irq_o        (irq_o)
  );

endmodule
