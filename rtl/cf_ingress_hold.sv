// Line compares of the ingress hold against the state of the next cycle.
module cf_ingress_hold
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter int unsigned Lines = 17,
    parameter int unsigned MshrViews = Cfg.Mshrs,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg)
) (
    input logic [Lines-1:0][LineAddrWidth-1:0] laddr_i,

    input logic [       TpStages-1:0]                    tp_busy_valid_i,
    input logic [       TpStages-1:0][LineAddrWidth-1:0] tp_busy_laddr_i,
    input logic                                          grant_valid_i,
    input logic [  LineAddrWidth-1:0]                    grant_laddr_i,
    input logic [Cfg.CompEntries-1:0]                    comp_busy_valid_i,
    input logic [Cfg.CompEntries-1:0][LineAddrWidth-1:0] comp_busy_laddr_i,

    input logic [MshrViews-1:0]                    mshr_valid_i,
    input logic [MshrViews-1:0][LineAddrWidth-1:0] mshr_laddr_i,
    input logic [MshrViews-1:0]                    mshr_closing_i,
    input logic [MshrViews-1:0]                    mshr_full_i,

    output logic [Lines-1:0]                busy_o,
    output logic [Lines-1:0][MshrViews-1:0] mshr_mask_o,
    output logic [Lines-1:0]                mshr_hit_o,
    output logic [Lines-1:0]                mshr_closing_o,
    output logic [Lines-1:0]                mshr_full_o
);

  // The pass in the cycle after T3 has left by the next cycle, so that busy stage is not
  // compared. Every other stage still holds its line then, or has passed it on.
  localparam int unsigned RetireStage = 3;

  // PIPELINE AND COMPRESSOR
  always_comb begin
    for (int unsigned line = 0; line < Lines; line++) begin
      busy_o[line] = grant_valid_i && grant_laddr_i == laddr_i[line];
      for (int unsigned stage = 0; stage < TpStages; stage++) begin
        if (stage != RetireStage && tp_busy_valid_i[stage]
            && tp_busy_laddr_i[stage] == laddr_i[line]) begin
          busy_o[line] = 1'b1;
        end
      end
      for (int unsigned entry = 0; entry < Cfg.CompEntries; entry++) begin
        if (comp_busy_valid_i[entry] && comp_busy_laddr_i[entry] == laddr_i[line]) begin
          busy_o[line] = 1'b1;
        end
      end
    end
  end

  // MSHR LINES
  always_comb begin
    for (int unsigned line = 0; line < Lines; line++) begin
      for (int unsigned entry = 0; entry < MshrViews; entry++) begin
        mshr_mask_o[line][entry] = mshr_valid_i[entry] && mshr_laddr_i[entry] == laddr_i[line];
      end
      mshr_hit_o[line] = |mshr_mask_o[line];
      mshr_closing_o[line] = |(mshr_mask_o[line] & mshr_closing_i);
      mshr_full_o[line] = |(mshr_mask_o[line] & mshr_full_i);
    end
  end

endmodule
