// Slice at 64 sets per slice, the configuration that is placed, routed and run at gate level.
module cf_slice_layout
  import cf_pkg::*;
#(
    // The product's sizes at 64 sets. The slice-select width is that of the four-slice
    // testbench, so that the routed netlist runs in it.
    localparam cf_cfg_t Cfg = '{
        Sets: 64,
        AddrWidth: 40,
        UpIdWidth: 8,
        DnIdWidth: 6,
        SliceLsb: 8,
        SliceWidth: 2,
        ReturnSlots: 64,
        WriteSlots: 32,
        Mshrs: 32,
        MshrTargets: 8,
        WbufEntries: 16,
        WbufTrackers: 16,
        ReadQueue: 32,
        CompEntries: 8,
        ScrubStarveLimit: 64,
        LeaderSets: 4
    },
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

  cf_slice #(.Cfg(Cfg)) u_slice (.*);

endmodule
