// Prefetcher with the slice's request and trigger types, built from the original or the mutant.
`include "cf_typedef.svh"

package cf_equiv_prefetch_pkg;
  import cf_pkg::*;

  localparam cf_cfg_t Cfg = CfDefaultCfg;

  `CF_TYPEDEF_ALL(Cfg)
endpackage

module cf_equiv_prefetch
  import cf_pkg::*;
  import cf_equiv_prefetch_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  enable_i,
    input  logic [Partitions-1:0] part_mask_i,
    input  degree_t               max_degree_i,
    input  threshold_t            low_i,
    input  threshold_t            high_i,
    input  logic                  quiet_i,
    input  logic                  trigger_valid_i,
    input  pf_trigger_t           trigger_i,
    input  logic                  issued_i,
    input  logic                  useful_i,
    input  logic                  late_i,
    output logic                  req_valid_o,
    input  logic                  req_ready_i,
    output pf_req_t               req_o,
    output degree_t               degree_o,
    output cf_events_t            events_o
);

  `CF_EQUIV_PREFETCH #(
      .Cfg         (Cfg),
      .pf_trigger_t(pf_trigger_t),
      .pf_req_t    (pf_req_t)
  ) u_prefetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .part_mask_i    (part_mask_i),
      .max_degree_i   (max_degree_i),
      .low_i          (low_i),
      .high_i         (high_i),
      .quiet_i        (quiet_i),
      .trigger_valid_i(trigger_valid_i),
      .trigger_i      (trigger_i),
      .issued_i       (issued_i),
      .useful_i       (useful_i),
      .late_i         (late_i),
      .req_valid_o    (req_valid_o),
      .req_ready_i    (req_ready_i),
      .req_o          (req_o),
      .degree_o       (degree_o),
      .events_o       (events_o)
  );

endmodule
