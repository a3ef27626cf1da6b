// APB register block, event counters and interrupt.
module cf_csr
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter int unsigned EventSources = 1,
    parameter int unsigned ErrSources = 1,
    parameter type err_log_t = logic,
    localparam int unsigned SliceIdWidth = slice_width_min1(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceIdWidth-1:0] slice_id_i,

    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [ApbDataWidth-1:0] apb_pwdata_i,
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o,

    output cf_ctrl_t   ctrl_o,
    input  cf_status_t status_i,

    input cf_events_t [EventSources-1:0] events_i,
    input logic       [  ErrSources-1:0] err_valid_i,
    input err_log_t   [  ErrSources-1:0] err_i,

    output logic irq_o
);

  assign apb_prdata_o = '0;
  assign apb_pready_o = 1'b0;
  assign apb_pslverr_o = 1'b0;
  assign ctrl_o = '0;
  assign irq_o = 1'b0;

endmodule
