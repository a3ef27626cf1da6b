// Line decompressor, eight words per cycle.
module cf_decomp
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type ctx_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                         in_valid_i,
    output logic                         in_ready_o,
    input  logic [MaxCompressedBits-1:0] in_stream_i,
    input  size_t                        in_size_i,
    input  ctx_t                         in_ctx_i,

    output logic  out_valid_o,
    output logic  out_half_o,
    output beat_t out_data_o,
    output logic  out_malformed_o,
    output ctx_t  out_ctx_o
);

  assign in_ready_o = 1'b0;
  assign out_valid_o = 1'b0;
  assign out_half_o = 1'b0;
  assign out_data_o = '0;
  assign out_malformed_o = 1'b0;
  assign out_ctx_o = '0;

endmodule
