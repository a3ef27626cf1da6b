// Tag pipeline: lookup, decision and state update for every operation.
module cf_tagpipe
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type tp_req_t = logic,
    parameter type install_t = logic,
    parameter type install_done_t = logic,
    parameter type maint_op_t = logic,
    parameter type scrub_op_t = logic,
    parameter type dcmd_t = logic,
    parameter type mshr_req_t = logic,
    parameter type wb_alloc_t = logic,
    parameter type fwd_req_t = logic,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned WslotWidth = index_width(Cfg.WriteSlots),
    localparam int unsigned MshrWidth = index_width(Cfg.Mshrs),
    localparam int unsigned WbufWidth = index_width(Cfg.WbufEntries)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    input  logic    req_valid_i,
    output logic    req_ready_o,
    input  tp_req_t req_i,

    input  logic     install_valid_i,
    output logic     install_ready_o,
    input  install_t install_i,

    output logic          install_done_valid_o,
    output install_done_t install_done_o,

    input  logic      maint_valid_i,
    output logic      maint_ready_o,
    input  maint_op_t maint_i,

    input  logic      scrub_valid_i,
    output logic      scrub_ready_o,
    input  scrub_op_t scrub_i,

    output logic maint_done_o,

    output logic [TpStages-1:0]                    busy_valid_o,
    output logic [TpStages-1:0][LineAddrWidth-1:0] busy_laddr_o,

    output logic                  wr_ack_valid_o,
    output logic [WslotWidth-1:0] wr_ack_wslot_o,
    output logic                  credit_return_o,

    output logic [LineAddrWidth-1:0] mshr_lookup_laddr_o,
    input  logic                     mshr_lookup_hit_i,
    input  logic [MshrWidth-1:0]     mshr_lookup_idx_i,
    input  logic                     mshr_free_valid_i,
    input  logic [MshrWidth-1:0]     mshr_free_idx_i,
    output logic                     mshr_req_valid_o,
    output mshr_req_t                mshr_req_o,

    output logic [LineAddrWidth-1:0] wbuf_fwd_laddr_o,
    input  logic                     wbuf_fwd_hit_i,
    input  logic [WbufWidth-1:0]     wbuf_fwd_idx_i,
    output logic [LineAddrWidth-1:0] wbuf_alloc_laddr_o,
    input  logic                     wbuf_alloc_ok_i,
    input  logic                     wbuf_alloc_wait_i,
    input  logic                     wbuf_alloc_overwrite_i,
    input  logic [WbufWidth-1:0]     wbuf_alloc_idx_i,
    output logic                     wbuf_waiting_o,
    output logic                     wb_alloc_valid_o,
    output wb_alloc_t                wb_alloc_o,
    output logic                     fwd_req_valid_o,
    output fwd_req_t                 fwd_req_o,

    output logic  dcmd_valid_o,
    input  logic  dcmd_ready_i,
    output dcmd_t dcmd_o,

    input  region_mask_t                            region_alloc_i,
    input  logic [Partitions-1:0][QuotaWidth-1:0]   quota_i,
    output logic [Partitions-1:0][QuotaWidth-1:0]   occupancy_o,

    output cf_events_t events_o
);

  assign init_done_o = 1'b0;
  assign req_ready_o = 1'b0;
  assign install_ready_o = 1'b0;
  assign install_done_valid_o = 1'b0;
  assign install_done_o = '0;
  assign maint_ready_o = 1'b0;
  assign scrub_ready_o = 1'b0;
  assign maint_done_o = 1'b0;
  assign busy_valid_o = '0;
  assign busy_laddr_o = '0;
  assign wr_ack_valid_o = 1'b0;
  assign wr_ack_wslot_o = '0;
  assign credit_return_o = 1'b0;
  assign mshr_lookup_laddr_o = '0;
  assign mshr_req_valid_o = 1'b0;
  assign mshr_req_o = '0;
  assign wbuf_fwd_laddr_o = '0;
  assign wbuf_alloc_laddr_o = '0;
  assign wbuf_waiting_o = 1'b0;
  assign wb_alloc_valid_o = 1'b0;
  assign wb_alloc_o = '0;
  assign fwd_req_valid_o = 1'b0;
  assign fwd_req_o = '0;
  assign dcmd_valid_o = 1'b0;
  assign dcmd_o = '0;
  assign occupancy_o = '0;
  assign events_o = '0;

endmodule
