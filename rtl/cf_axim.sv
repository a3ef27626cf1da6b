// Downstream AXI4 master with the read queue.
module cf_axim
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type fill_req_t = logic,
    parameter type fill_beat_t = logic,
    parameter type wb_req_t = logic,
    parameter type wb_rsp_t = logic,
    localparam int unsigned DnIdWidth = Cfg.DnIdWidth,
    localparam int unsigned AddrWidth = Cfg.AddrWidth,
    localparam int unsigned SliceIdWidth = slice_width_min1(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceIdWidth-1:0] slice_id_i,

    input  logic       rd_req_valid_i,
    output logic       rd_req_ready_o,
    input  fill_req_t  rd_req_i,
    output logic       rd_beat_valid_o,
    input  logic       rd_beat_ready_i,
    output fill_beat_t rd_beat_o,

    input  logic    wr_valid_i,
    output logic    wr_ready_o,
    input  wb_req_t wr_i,
    output logic    wr_rsp_valid_o,
    output wb_rsp_t wr_rsp_o,

    output logic read_queue_empty_o,

    output logic [DnIdWidth-1:0] m_axi_awid_o,
    output logic [AddrWidth-1:0] m_axi_awaddr_o,
    output logic [7:0] m_axi_awlen_o,
    output logic [2:0] m_axi_awsize_o,
    output logic [1:0] m_axi_awburst_o,
    output logic [3:0] m_axi_awcache_o,
    output logic [2:0] m_axi_awprot_o,
    output logic m_axi_awvalid_o,
    input  logic m_axi_awready_i,
    output logic [BeatBits-1:0] m_axi_wdata_o,
    output logic [BeatBytes-1:0] m_axi_wstrb_o,
    output logic m_axi_wlast_o,
    output logic m_axi_wvalid_o,
    input  logic m_axi_wready_i,
    input  logic [DnIdWidth-1:0] m_axi_bid_i,
    input  logic [1:0] m_axi_bresp_i,
    input  logic m_axi_bvalid_i,
    output logic m_axi_bready_o,
    output logic [DnIdWidth-1:0] m_axi_arid_o,
    output logic [AddrWidth-1:0] m_axi_araddr_o,
    output logic [7:0] m_axi_arlen_o,
    output logic [2:0] m_axi_arsize_o,
    output logic [1:0] m_axi_arburst_o,
    output logic [3:0] m_axi_arcache_o,
    output logic [2:0] m_axi_arprot_o,
    output logic m_axi_arvalid_o,
    input  logic m_axi_arready_i,
    input  logic [DnIdWidth-1:0] m_axi_rid_i,
    input  logic [BeatBits-1:0] m_axi_rdata_i,
    input  logic [1:0] m_axi_rresp_i,
    input  logic m_axi_rlast_i,
    input  logic m_axi_rvalid_i,
    output logic m_axi_rready_o,

    output cf_events_t events_o
);

  assign rd_req_ready_o = 1'b0;
  assign rd_beat_valid_o = 1'b0;
  assign rd_beat_o = '0;
  assign wr_ready_o = 1'b0;
  assign wr_rsp_valid_o = 1'b0;
  assign wr_rsp_o = '0;
  assign read_queue_empty_o = 1'b1;
  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = '0;
  assign m_axi_awlen_o = '0;
  assign m_axi_awsize_o = '0;
  assign m_axi_awburst_o = '0;
  assign m_axi_awcache_o = '0;
  assign m_axi_awprot_o = '0;
  assign m_axi_awvalid_o = 1'b0;
  assign m_axi_wdata_o = '0;
  assign m_axi_wstrb_o = '0;
  assign m_axi_wlast_o = 1'b0;
  assign m_axi_wvalid_o = 1'b0;
  assign m_axi_bready_o = 1'b0;
  assign m_axi_arid_o = '0;
  assign m_axi_araddr_o = '0;
  assign m_axi_arlen_o = '0;
  assign m_axi_arsize_o = '0;
  assign m_axi_arburst_o = '0;
  assign m_axi_arcache_o = '0;
  assign m_axi_arprot_o = '0;
  assign m_axi_arvalid_o = 1'b0;
  assign m_axi_rready_o = 1'b0;
  assign events_o = '0;

endmodule
