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

  region_mask_t ack;

  initial begin
    ack = '0;
  end

  // The delay is not a whole number of clock periods, so the acknowledge lands at
  // any phase of the clock.
  for (genvar region = 1; region < Regions; region++) begin : g_region
    initial begin
      forever begin
        wait (pd_req_i[region] === !ack[region]);
        #($urandom_range(5000, 200000) * 1ps + power_ack_extra_ns * 1ns);
        if (pd_req_i[region] === !ack[region]) begin
          ack[region] = pd_req_i[region];
        end
      end
    end
  end

  // Region 0 has no request, so its acknowledge follows the test alone.
  assign pd_ack_o = {ack[Regions-1:1], power_ack_region0};

endmodule
