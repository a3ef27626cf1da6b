// The acknowledge delay is random and never zero, and region 0 has no switch.
/* verilator lint_off ZERODLY */
/* verilator lint_off UNUSEDSIGNAL */
module cf_tb_power_ack
  import cf_pkg::*;
  import cf_tb_pkg::*;
(
    input  region_mask_t pd_req_i,
    output region_mask_t pd_ack_o
);

  initial begin
    pd_ack_o = '0;
  end

  // The delay is not a whole number of clock periods, so the acknowledge lands at
  // any phase of the clock.
  for (genvar region = 1; region < Regions; region++) begin : g_region
    initial begin
      forever begin
        wait (pd_req_i[region] === !pd_ack_o[region]);
        #($urandom_range(5000, 200000) * 1ps + power_ack_extra_ns * 1ns);
        if (pd_req_i[region] === !pd_ack_o[region]) begin
          pd_ack_o[region] = pd_req_i[region];
        end
      end
    end
  end

endmodule
