// Write-back buffer with line CAM, forwarding and watermark drain.
module cf_wbuf
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type wb_alloc_t = logic,
    parameter type fwd_req_t = logic,
    parameter type wbuf_data_t = logic,
    parameter type mshr_data_t = logic,
    parameter type wb_part_t = logic,
    parameter type wb_req_t = logic,
    parameter type wb_rsp_t = logic,
    parameter type err_log_t = logic,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned WbufWidth = index_width(Cfg.WbufEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [LineAddrWidth-1:0] fwd_laddr_i,
    output logic                     fwd_hit_o,
    output logic [WbufWidth-1:0]     fwd_idx_o,
    input  logic [LineAddrWidth-1:0] alloc_laddr_i,
    output logic                     alloc_ok_o,
    output logic                     alloc_wait_o,
    output logic                     alloc_overwrite_o,
    output logic [WbufWidth-1:0]     alloc_idx_o,
    input  logic                     tp_waiting_i,
    input  logic                     alloc_valid_i,
    input  wb_alloc_t                alloc_i,
    input  logic                     fwd_req_valid_i,
    input  fwd_req_t                 fwd_req_i,

    output logic       fwd_valid_o,
    input  logic       fwd_ready_i,
    output mshr_data_t fwd_o,

    input logic       data_valid_i,
    input wbuf_data_t data_i,

    input  logic                     mshr_lookup_valid_i,
    input  logic [LineAddrWidth-1:0] mshr_lookup_laddr_i,
    output logic                     mshr_lookup_hit_o,

    input  logic     part_valid_i,
    output logic     part_ready_o,
    input  wb_part_t part_i,

    output logic    wr_valid_o,
    input  logic    wr_ready_i,
    output wb_req_t wr_o,
    input  logic    rsp_valid_i,
    input  wb_rsp_t rsp_i,

    input logic [WbufMarkWidth-1:0] high_mark_i,
    input logic [WbufMarkWidth-1:0] low_mark_i,
    input logic [AgeWidth-1:0]      age_limit_i,
    input logic                     drain_all_i,
    input logic                     read_queue_empty_i,

    output logic [Cfg.WbufEntries-1:0]                    busy_o,
    output logic [Cfg.WbufEntries-1:0][LineAddrWidth-1:0] busy_laddr_o,
    output logic [Cfg.WbufEntries-1:0][PartWidth-1:0]     busy_part_o,

    output logic       err_valid_o,
    output err_log_t   err_o,
    output cf_events_t events_o
);

  assign fwd_hit_o = 1'b0;
  assign fwd_idx_o = '0;
  assign alloc_ok_o = 1'b0;
  assign alloc_wait_o = 1'b0;
  assign alloc_overwrite_o = 1'b0;
  assign alloc_idx_o = '0;
  assign fwd_valid_o = 1'b0;
  assign fwd_o = '0;
  assign mshr_lookup_hit_o = 1'b0;
  assign part_ready_o = 1'b0;
  assign wr_valid_o = 1'b0;
  assign wr_o = '0;
  assign busy_o = '0;
  assign busy_laddr_o = '0;
  assign busy_part_o = '0;
  assign err_valid_o = 1'b0;
  assign err_o = '0;
  assign events_o = '0;

endmodule
