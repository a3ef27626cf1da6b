// Line compressor with two alternating engines.
module cf_comp
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type comp_in_t = logic,
    parameter type install_t = logic,
    parameter type install_done_t = logic,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned EntryWidth = index_width(Cfg.CompEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     wr_valid_i,
    output logic     wr_ready_o,
    input  comp_in_t wr_i,

    input  logic     fill_valid_i,
    output logic     fill_ready_o,
    input  comp_in_t fill_i,

    output logic     install_valid_o,
    input  logic     install_ready_i,
    output install_t install_o,

    input logic          install_done_valid_i,
    input install_done_t install_done_i,

    input  logic [EntryWidth-1:0] rd_entry_i,
    output line_t                 rd_stream_o,
    output line_t                 rd_line_o,

    input logic                  release_valid_i,
    input logic [EntryWidth-1:0] release_entry_i,

    output logic [Cfg.CompEntries-1:0]                    busy_valid_o,
    output logic [Cfg.CompEntries-1:0][LineAddrWidth-1:0] busy_laddr_o
);

  assign wr_ready_o = 1'b0;
  assign fill_ready_o = 1'b0;
  assign install_valid_o = 1'b0;
  assign install_o = '0;
  assign rd_stream_o = '0;
  assign rd_line_o = '0;
  assign busy_valid_o = '0;
  assign busy_laddr_o = '0;

endmodule
