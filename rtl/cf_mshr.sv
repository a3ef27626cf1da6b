// Miss status holding registers with ordered target lists.
module cf_mshr
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type mshr_req_t = logic,
    parameter type fill_req_t = logic,
    parameter type fill_beat_t = logic,
    parameter type comp_in_t = logic,
    parameter type fill_ret_t = logic,
    parameter type wdata_t = logic,
    parameter type mshr_data_t = logic,
    parameter type wb_part_t = logic,
    parameter type err_log_t = logic,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned MshrWidth = index_width(Cfg.Mshrs),
    localparam int unsigned WslotWidth = index_width(Cfg.WriteSlots)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [LineAddrWidth-1:0] ing_lookup_laddr_i,
    output logic                     ing_lookup_hit_o,
    output logic                     ing_lookup_closing_o,
    output logic                     ing_lookup_full_o,

    input  logic [LineAddrWidth-1:0] tp_lookup_laddr_i,
    output logic                     tp_lookup_hit_o,
    output logic [MshrWidth-1:0]     tp_lookup_idx_o,
    output logic                     free_valid_o,
    output logic [MshrWidth-1:0]     free_idx_o,
    input  logic                     req_valid_i,
    input  mshr_req_t                req_i,

    input logic [TpStages-1:0]                    tp_busy_valid_i,
    input logic [TpStages-1:0][LineAddrWidth-1:0] tp_busy_laddr_i,

    output logic [1:0] credit_return_o,

    output logic       rd_req_valid_o,
    input  logic       rd_req_ready_i,
    output fill_req_t  rd_req_o,
    input  logic       rd_beat_valid_i,
    output logic       rd_beat_ready_o,
    input  fill_beat_t rd_beat_i,

    output logic                     wbuf_lookup_valid_o,
    output logic [LineAddrWidth-1:0] wbuf_lookup_laddr_o,
    input  logic                     wbuf_lookup_hit_i,

    input  logic       fwd_valid_i,
    output logic       fwd_ready_o,
    input  mshr_data_t fwd_i,

    input logic       cache_valid_i,
    input mshr_data_t cache_i,

    output logic     comp_valid_o,
    input  logic     comp_ready_i,
    output comp_in_t comp_o,

    output logic      fill_ret_valid_o,
    input  logic      fill_ret_ready_i,
    output fill_ret_t fill_ret_o,

    output logic                  wdb_rd_valid_o,
    input  logic                  wdb_rd_ready_i,
    output logic [WslotWidth-1:0] wdb_rd_wslot_o,
    input  logic                  wdb_rd_data_valid_i,
    input  wdata_t                wdb_rd_data_i,

    output logic                  wslot_release_valid_o,
    output logic [WslotWidth-1:0] wslot_release_o,

    output logic     wb_part_valid_o,
    input  logic     wb_part_ready_i,
    output wb_part_t wb_part_o,

    output logic [Cfg.Mshrs-1:0] busy_o,

    output logic       err_valid_o,
    output err_log_t   err_o,
    output cf_events_t events_o
);

  assign ing_lookup_hit_o = 1'b0;
  assign ing_lookup_closing_o = 1'b0;
  assign ing_lookup_full_o = 1'b0;
  assign tp_lookup_hit_o = 1'b0;
  assign tp_lookup_idx_o = '0;
  assign free_valid_o = 1'b0;
  assign free_idx_o = '0;
  assign credit_return_o = '0;
  assign rd_req_valid_o = 1'b0;
  assign rd_req_o = '0;
  assign rd_beat_ready_o = 1'b0;
  assign wbuf_lookup_valid_o = 1'b0;
  assign wbuf_lookup_laddr_o = '0;
  assign fwd_ready_o = 1'b0;
  assign comp_valid_o = 1'b0;
  assign comp_o = '0;
  assign fill_ret_valid_o = 1'b0;
  assign fill_ret_o = '0;
  assign wdb_rd_valid_o = 1'b0;
  assign wdb_rd_wslot_o = '0;
  assign wslot_release_valid_o = 1'b0;
  assign wslot_release_o = '0;
  assign wb_part_valid_o = 1'b0;
  assign wb_part_o = '0;
  assign busy_o = '0;
  assign err_valid_o = 1'b0;
  assign err_o = '0;
  assign events_o = '0;

endmodule
