// Region SRAM control, SECDED and read data routing.
module cf_data
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type dcmd_t = logic,
    parameter type ret_t = logic,
    parameter type mshr_data_t = logic,
    parameter type wbuf_data_t = logic,
    parameter type dec_ctx_t = logic,
    parameter type maint_op_t = logic,
    parameter type err_log_t = logic,
    localparam int unsigned EntryWidth = index_width(Cfg.CompEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  dcmd_valid_i,
    output logic  dcmd_ready_o,
    input  dcmd_t dcmd_i,

    output logic [EntryWidth-1:0] comp_rd_entry_o,
    input  line_t                 comp_rd_stream_i,
    input  line_t                 comp_rd_line_i,
    output logic                  comp_release_valid_o,
    output logic [EntryWidth-1:0] comp_release_entry_o,

    output logic                         dec_valid_o,
    input  logic                         dec_ready_i,
    output logic [MaxCompressedBits-1:0] dec_stream_o,
    output size_t                        dec_size_o,
    output dec_ctx_t                     dec_ctx_o,
    input  logic                         dec_out_valid_i,
    input  logic                         dec_out_half_i,
    input  beat_t                        dec_out_data_i,
    input  logic                         dec_out_malformed_i,
    input  dec_ctx_t                     dec_out_ctx_i,

    output logic ret_valid_o,
    output ret_t ret_o,
    output logic       mshr_valid_o,
    output mshr_data_t mshr_o,
    output logic       wbuf_valid_o,
    output wbuf_data_t wbuf_o,

    output logic      ecc_inv_valid_o,
    input  logic      ecc_inv_ready_i,
    output maint_op_t ecc_inv_o,

    input region_mask_t region_off_i,

    output logic       err_valid_o,
    output err_log_t   err_o,
    output cf_events_t events_o
);

  assign dcmd_ready_o = 1'b0;
  assign comp_rd_entry_o = '0;
  assign comp_release_valid_o = 1'b0;
  assign comp_release_entry_o = '0;
  assign dec_valid_o = 1'b0;
  assign dec_stream_o = '0;
  assign dec_size_o = '0;
  assign dec_ctx_o = '0;
  assign ret_valid_o = 1'b0;
  assign ret_o = '0;
  assign mshr_valid_o = 1'b0;
  assign mshr_o = '0;
  assign wbuf_valid_o = 1'b0;
  assign wbuf_o = '0;
  assign ecc_inv_valid_o = 1'b0;
  assign ecc_inv_o = '0;
  assign err_valid_o = 1'b0;
  assign err_o = '0;
  assign events_o = '0;

endmodule
