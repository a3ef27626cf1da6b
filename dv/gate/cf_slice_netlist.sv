// Netlist stand-in for cf_slice, which runs the routed 64-set netlist behind the slice's ports.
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

  // INTERNAL SIGNALS
  // The testbench watches these inside the RTL. A netlist has none of them, so they are held
  // idle and the checks built on them see no traffic. The port checks against the reference
  // model are unchanged.
  logic init_done;
  logic dcmd_valid;
  logic dcmd_ready;
  dcmd_t dcmd;
  comp_idx_t comp_rd_entry;
  line_t comp_rd_stream;
  line_t comp_rd_line;
  logic comp_release_valid;
  comp_idx_t comp_release_entry;
  logic tp_req_valid;
  logic tp_req_ready;
  tp_req_t tp_req;
  logic install_valid;
  logic install_ready;
  logic maint_op_valid;
  logic maint_op_ready;
  logic scrub_valid;
  logic scrub_ready;

  assign init_done = 1'b1;
  assign dcmd_valid = 1'b0;
  assign dcmd_ready = 1'b0;
  assign dcmd = '0;
  assign comp_rd_entry = '0;
  assign comp_rd_stream = '0;
  assign comp_rd_line = '0;
  assign comp_release_valid = 1'b0;
  assign comp_release_entry = '0;
  assign tp_req_valid = 1'b0;
  assign tp_req_ready = 1'b0;
  assign tp_req = '0;
  assign install_valid = 1'b0;
  assign install_ready = 1'b0;
  assign maint_op_valid = 1'b0;
  assign maint_op_ready = 1'b0;
  assign scrub_valid = 1'b0;
  assign scrub_ready = 1'b0;

  // DATA COMMAND QUEUE AND STATUS
  cf_status_t status;
  logic [DcmdCountWidth-1:0] dcmd_count;
  logic dcmd_pop;

  assign status = '0;
  assign dcmd_count = '0;
  assign dcmd_pop = 1'b0;

  // WRITE-BACK AND MSHR HANDSHAKES
  localparam int unsigned PassWritebacks = 2 * SuperLines;
  logic mshr_req_valid;
  mshr_req_t mshr_req;
  logic [Cfg.Mshrs-1:0] mshr_lines_closing;
  laddr_t [Cfg.Mshrs-1:0] mshr_lines_laddr;
  logic [PassWritebacks:0] wb_alloc_valid;
  wb_alloc_t [PassWritebacks:0] wb_alloc;
  logic data_wbuf_valid;
  wbuf_data_t data_wbuf;
  logic wb_req_valid;
  logic wb_req_ready;
  wb_req_t wb_req;
  logic wb_rsp_valid;
  wb_rsp_t wb_rsp;
  logic wbuf_issue_valid;
  wbuf_idx_t wbuf_issue_entry;
  wtrk_idx_t wbuf_issue_tracker;
  logic [Cfg.WbufEntries-1:0][line_addr_width(Cfg)-1:0] wbuf_busy_laddr;
  logic read_issue_valid;
  logic [line_addr_width(Cfg)-1:0] read_issue_laddr;
  region_mask_t region_alloc;

  assign mshr_req_valid = 1'b0;
  assign mshr_req = '0;
  assign mshr_lines_closing = '0;
  assign mshr_lines_laddr = '0;
  assign wb_alloc_valid = '0;
  assign wb_alloc = '0;
  assign data_wbuf_valid = 1'b0;
  assign data_wbuf = '0;
  assign wb_req_valid = 1'b0;
  assign wb_req_ready = 1'b0;
  assign wb_req = '0;
  assign wb_rsp_valid = 1'b0;
  assign wb_rsp = '0;
  assign wbuf_issue_valid = 1'b0;
  assign wbuf_issue_entry = '0;
  assign wbuf_issue_tracker = '0;
  assign wbuf_busy_laddr = '0;
  assign read_issue_valid = 1'b0;
  assign read_issue_laddr = '0;
  assign region_alloc = '0;

  // COMPRESSOR, FORWARD AND PARTIAL-LINE HANDSHAKES
  install_t install;
  logic install_done_valid;
  install_done_t install_done;
  logic ing_comp_valid;
  logic ing_comp_ready;
  logic mshr_comp_valid;
  logic mshr_comp_ready;
  comp_in_t mshr_comp;
  logic fwd_req_valid;
  fwd_req_t fwd_req;
  logic wbuf_fwd_valid;
  logic wbuf_fwd_ready;
  mshr_data_t wbuf_fwd;
  logic wb_part_valid;
  logic wb_part_ready;
  wb_part_t wb_part;

  assign install = '0;
  assign install_done_valid = 1'b0;
  assign install_done = '0;
  assign ing_comp_valid = 1'b0;
  assign ing_comp_ready = 1'b0;
  assign mshr_comp_valid = 1'b0;
  assign mshr_comp_ready = 1'b0;
  assign mshr_comp = '0;
  assign fwd_req_valid = 1'b0;
  assign fwd_req = '0;
  assign wbuf_fwd_valid = 1'b0;
  assign wbuf_fwd_ready = 1'b0;
  assign wbuf_fwd = '0;
  assign wb_part_valid = 1'b0;
  assign wb_part_ready = 1'b0;
  assign wb_part = '0;

  // UNIT SCOPES
  // The white-box tests reach into these units by name. They are not run on a netlist, but
  // the testbench has to compile, so each name is an idle signal in a block of the unit's
  // instance name.
  localparam int unsigned ReturnSlots = Cfg.ReturnSlots;
  localparam int unsigned SlotWidth = index_width(Cfg.ReturnSlots);

  if (1) begin : u_ingress
    logic [15:0] queue_free;
    assign queue_free = '1;

    if (1) begin : u_queue
      logic withdraw;
      logic offer_valid_q;
      logic [index_width(16)-1:0] offer_entry_q;
      assign withdraw = 1'b0;
      assign offer_valid_q = 1'b0;
      assign offer_entry_q = '0;
    end

    if (1) begin : u_rbuf
      logic ret_valid_i;
      ret_t ret_i;
      logic [ReturnSlots-1:0] valid_q;
      logic [ReturnSlots-1:0] upper_q;
      logic [ReturnSlots-1:0] illegal_q;
      logic [ReturnSlots-1:0][1:0] ready_q;
      logic [7:0] len_q[ReturnSlots];
      logic [ReturnSlots-1:0] head;
      logic [ReturnSlots-1:0] eligible;
      logic [SlotWidth-1:0] ret_slot;
      logic [SlotWidth-1:0] grant_slot;
      logic cur_valid_q;
      logic pick_valid_q;
      logic pick_start;
      logic pick_load;
      logic pick_retire_q;
      logic pick_illegal_q;
      logic pick_error_q;
      logic inflight_q;
      logic [1:0] count_q;
      assign ret_valid_i = 1'b0;
      assign ret_i = '0;
      assign valid_q = '0;
      assign upper_q = '0;
      assign illegal_q = '0;
      assign ready_q = '0;
      assign len_q = '{default: '0};
      assign head = '0;
      assign eligible = '0;
      assign ret_slot = '0;
      assign grant_slot = '0;
      assign cur_valid_q = 1'b0;
      assign pick_valid_q = 1'b0;
      assign pick_start = 1'b0;
      assign pick_load = 1'b0;
      assign pick_retire_q = 1'b0;
      assign pick_illegal_q = 1'b0;
      assign pick_error_q = 1'b0;
      assign inflight_q = 1'b0;
      assign count_q = '0;
    end
  end

  if (1) begin : u_mshr
    logic [Cfg.Mshrs-1:0] read_grant;
    logic [Cfg.Mshrs-1:0] lookup_mask_q;
    logic pick_valid_q;
    logic pick_load;
    logic lookup_valid_q;
    logic lookup_load;
    logic lookup_drop;
    assign read_grant = '0;
    assign lookup_mask_q = '0;
    assign pick_valid_q = 1'b0;
    assign pick_load = 1'b0;
    assign lookup_valid_q = 1'b0;
    assign lookup_load = 1'b0;
    assign lookup_drop = 1'b0;
  end

  if (1) begin : u_tagpipe
    logic t3_valid;
    logic cmd_room;
    assign t3_valid = 1'b0;
    assign cmd_room = 1'b1;
  end

  if (1) begin : u_data
    if (1) begin : u_inv_queue
      logic [7:0] count_q;
      assign count_q = '0;
    end
  end

  if (1) begin : u_maint
    logic walk_done;
    logic evict_request;
    assign walk_done = 1'b0;
    assign evict_request = 1'b0;
  end

  if (1) begin : u_prefetch
    degree_t degree_o;
    logic window_drop;
    logic merge;
    assign degree_o = '0;
    assign window_drop = 1'b0;
    assign merge = 1'b0;
  end

  // NETLIST
  cf_slice_layout u_netlist (.*);

  // The netlist is built for exactly one configuration.
  if (Cfg.Sets != 64 || Cfg.SliceWidth != 2) begin : gen_wrong_config
    $error("cf_slice netlist stand-in: the netlist has 64 sets and 2 slice-select bits");
  end

endmodule
