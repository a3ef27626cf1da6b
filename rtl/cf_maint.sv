// Maintenance walker, scrubber and region power sequencer.
module cf_maint
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type maint_req_t = logic,
    parameter type maint_op_t = logic,
    parameter type scrub_op_t = logic,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned SliceIdWidth = slice_width_min1(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceIdWidth-1:0] slice_id_i,
    input logic init_done_i,
    input cf_ctrl_t ctrl_i,

    output logic       req_valid_o,
    input  logic       req_ready_i,
    output maint_req_t req_o,

    output logic      op_valid_o,
    input  logic      op_ready_i,
    output maint_op_t op_o,

    output logic      scrub_valid_o,
    input  logic      scrub_ready_i,
    output scrub_op_t scrub_o,

    input logic tp_done_i,

    input  logic      ecc_inv_valid_i,
    output logic      ecc_inv_ready_o,
    input  maint_op_t ecc_inv_i,

    input logic [Cfg.Mshrs-1:0]                          mshr_busy_i,
    input logic [Cfg.CompEntries-1:0]                    comp_busy_i,
    input logic [Cfg.WbufEntries-1:0]                    wbuf_busy_i,
    input logic [Cfg.WbufEntries-1:0][LineAddrWidth-1:0] wbuf_busy_laddr_i,
    input logic [Cfg.WbufEntries-1:0][PartWidth-1:0]     wbuf_busy_part_i,
    output logic                                          wbuf_drain_o,

    output region_mask_t region_alloc_o,
    output region_mask_t region_off_o,
    output region_mask_t pd_req_o,
    input  region_mask_t pd_ack_i,

    output logic         maint_busy_o,
    output logic         maint_done_o,
    output logic         power_busy_o,
    output logic         power_done_o,
    output region_mask_t regions_off_o
);

  assign req_valid_o = 1'b0;
  assign req_o = '0;
  assign op_valid_o = 1'b0;
  assign op_o = '0;
  assign scrub_valid_o = 1'b0;
  assign scrub_o = '0;
  assign ecc_inv_ready_o = 1'b0;
  assign wbuf_drain_o = 1'b0;
  assign region_alloc_o = '1;
  assign region_off_o = '0;
  assign pd_req_o = '0;
  assign maint_busy_o = 1'b0;
  assign maint_done_o = 1'b0;
  assign power_busy_o = 1'b0;
  assign power_done_o = 1'b0;
  assign regions_off_o = '0;

endmodule
