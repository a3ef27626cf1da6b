// Upstream AXI4 slave, response ordering and dispatch.
module cf_ingress
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type tp_req_t = logic,
    parameter type comp_in_t = logic,
    parameter type maint_req_t = logic,
    parameter type ret_t = logic,
    parameter type fill_ret_t = logic,
    parameter type wdata_t = logic,
    localparam int unsigned UpIdWidth = Cfg.UpIdWidth,
    localparam int unsigned AddrWidth = Cfg.AddrWidth,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned WslotWidth = index_width(Cfg.WriteSlots)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input  logic [UpIdWidth-1:0] s_axi_awid_i,
    input  logic [AddrWidth-1:0] s_axi_awaddr_i,
    input  logic [7:0] s_axi_awlen_i,
    input  logic [2:0] s_axi_awsize_i,
    input  logic [1:0] s_axi_awburst_i,
    input  logic s_axi_awlock_i,
    input  logic [AxiUserWidth-1:0] s_axi_awuser_i,
    input  logic s_axi_awvalid_i,
    output logic s_axi_awready_o,
    input  logic [BeatBits-1:0] s_axi_wdata_i,
    input  logic [BeatBytes-1:0] s_axi_wstrb_i,
    input  logic s_axi_wlast_i,
    input  logic s_axi_wvalid_i,
    output logic s_axi_wready_o,
    output logic [UpIdWidth-1:0] s_axi_bid_o,
    output logic [1:0] s_axi_bresp_o,
    output logic s_axi_bvalid_o,
    input  logic s_axi_bready_i,
    input  logic [UpIdWidth-1:0] s_axi_arid_i,
    input  logic [AddrWidth-1:0] s_axi_araddr_i,
    input  logic [7:0] s_axi_arlen_i,
    input  logic [2:0] s_axi_arsize_i,
    input  logic [1:0] s_axi_arburst_i,
    input  logic s_axi_arlock_i,
    input  logic [AxiUserWidth-1:0] s_axi_aruser_i,
    input  logic s_axi_arvalid_i,
    output logic s_axi_arready_o,
    output logic [UpIdWidth-1:0] s_axi_rid_o,
    output logic [BeatBits-1:0] s_axi_rdata_o,
    output logic [1:0] s_axi_rresp_o,
    output logic s_axi_rlast_o,
    output logic s_axi_rvalid_o,
    input  logic s_axi_rready_i,

    output logic    tp_req_valid_o,
    input  logic    tp_req_ready_i,
    output tp_req_t tp_req_o,

    input logic [TpStages-1:0]                        tp_busy_valid_i,
    input logic [TpStages-1:0][LineAddrWidth-1:0]     tp_busy_laddr_i,
    input logic [Cfg.CompEntries-1:0]                 comp_busy_valid_i,
    input logic [Cfg.CompEntries-1:0][LineAddrWidth-1:0] comp_busy_laddr_i,

    output logic [LineAddrWidth-1:0] mshr_lookup_laddr_o,
    input  logic                     mshr_lookup_hit_i,
    input  logic                     mshr_lookup_closing_i,
    input  logic                     mshr_lookup_full_i,

    output logic     comp_valid_o,
    input  logic     comp_ready_i,
    output comp_in_t comp_o,

    input logic                  wr_ack_valid_i,
    input logic [WslotWidth-1:0] wr_ack_wslot_i,
    input logic                  tp_credit_return_i,
    input logic [1:0]            mshr_credit_return_i,

    input logic ret_valid_i,
    input ret_t ret_i,

    input  logic      fill_ret_valid_i,
    output logic      fill_ret_ready_o,
    input  fill_ret_t fill_ret_i,

    input  logic                  wdb_rd_valid_i,
    output logic                  wdb_rd_ready_o,
    input  logic [WslotWidth-1:0] wdb_rd_wslot_i,
    output logic                  wdb_rd_data_valid_o,
    output wdata_t                wdb_rd_data_o,

    input logic                  wslot_release_valid_i,
    input logic [WslotWidth-1:0] wslot_release_i,

    input  logic       maint_req_valid_i,
    output logic       maint_req_ready_o,
    input  maint_req_t maint_req_i,

    output cf_events_t events_o
);

  assign s_axi_awready_o = 1'b0;
  assign s_axi_wready_o = 1'b0;
  assign s_axi_bid_o = '0;
  assign s_axi_bresp_o = '0;
  assign s_axi_bvalid_o = 1'b0;
  assign s_axi_arready_o = 1'b0;
  assign s_axi_rid_o = '0;
  assign s_axi_rdata_o = '0;
  assign s_axi_rresp_o = '0;
  assign s_axi_rlast_o = 1'b0;
  assign s_axi_rvalid_o = 1'b0;
  assign tp_req_valid_o = 1'b0;
  assign tp_req_o = '0;
  assign mshr_lookup_laddr_o = '0;
  assign comp_valid_o = 1'b0;
  assign comp_o = '0;
  assign fill_ret_ready_o = 1'b0;
  assign wdb_rd_ready_o = 1'b0;
  assign wdb_rd_data_valid_o = 1'b0;
  assign wdb_rd_data_o = '0;
  assign maint_req_ready_o = 1'b0;
  assign events_o = '0;

endmodule
