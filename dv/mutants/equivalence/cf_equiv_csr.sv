// Register block with the slice's sources and error log, built from the original or the mutant.
`include "cf_typedef.svh"

package cf_equiv_csr_pkg;
  import cf_pkg::*;

  localparam cf_cfg_t Cfg = CfDefaultCfg;
  localparam int unsigned EventSources = 7;
  localparam int unsigned ErrSources = 3;

  `CF_TYPEDEF_ALL(Cfg)
endpackage

module cf_equiv_csr
  import cf_pkg::*;
  import cf_equiv_csr_pkg::*;
#(
    localparam int unsigned SliceIdWidth = slice_width_min1(Cfg)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic       [SliceIdWidth-1:0] slice_id_i,
    input  logic                          apb_psel_i,
    input  logic                          apb_penable_i,
    input  logic                          apb_pwrite_i,
    input  logic       [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic       [ApbDataWidth-1:0] apb_pwdata_i,
    output logic       [ApbDataWidth-1:0] apb_prdata_o,
    output logic                          apb_pready_o,
    output logic                          apb_pslverr_o,
    output cf_ctrl_t                      ctrl_o,
    input  cf_status_t                    status_i,
    input  cf_events_t [EventSources-1:0] events_i,
    input  logic       [  ErrSources-1:0] err_valid_i,
    input  err_log_t   [  ErrSources-1:0] err_i,
    output logic                          irq_o
);

  `CF_EQUIV_CSR #(
      .Cfg         (Cfg),
      .EventSources(EventSources),
      .ErrSources  (ErrSources),
      .err_log_t   (err_log_t)
  ) u_csr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slice_id_i   (slice_id_i),
      .apb_psel_i   (apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i (apb_pwrite_i),
      .apb_paddr_i  (apb_paddr_i),
      .apb_pwdata_i (apb_pwdata_i),
      .apb_prdata_o (apb_prdata_o),
      .apb_pready_o (apb_pready_o),
      .apb_pslverr_o(apb_pslverr_o),
      .ctrl_o       (ctrl_o),
      .status_i     (status_i),
      .events_i     (events_i),
      .err_valid_i  (err_valid_i),
      .err_i        (err_i),
      .irq_o        (irq_o)
  );

endmodule
