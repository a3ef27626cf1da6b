// Invalidate walk passes and region power-down, checked in simulation.
module cf_sva_walk #(
    parameter int unsigned Mshrs = 32,
    parameter int unsigned CompEntries = 4,
    parameter int unsigned Passes = 4,
    parameter int unsigned Regions = 4,
    parameter int unsigned LineAddrWidth = 8,
    parameter int unsigned SetWidth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   pass_fire_i,  // T0 takes a maintenance pass
    input cf_pkg::tp_kind_e       pass_kind_i,
    input logic    [SetWidth-1:0] pass_set_i,

    input logic [     Passes-1:0]                    tp_write_valid_i,
    input logic [     Passes-1:0][     SetWidth-1:0] tp_write_set_i,
    input logic [      Mshrs-1:0]                    mshr_dirty_copy_i,
    input logic [      Mshrs-1:0][LineAddrWidth-1:0] mshr_laddr_i,
    input logic [CompEntries-1:0]                    comp_dirty_copy_i,
    input logic [CompEntries-1:0][LineAddrWidth-1:0] comp_laddr_i,

    input logic [Regions-1:0] pd_req_i,
    input logic [Regions-1:0] ram_en_i
);

  localparam int unsigned SetLsb = cf_pkg::LineIndexWidth;

  // SET OF THE PASS
  logic write_in_flight;
  logic mshr_dirty_copy;
  logic comp_dirty_copy;

  always_comb begin
    write_in_flight = 1'b0;
    mshr_dirty_copy = 1'b0;
    comp_dirty_copy = 1'b0;
    for (int unsigned pass = 0; pass < Passes; pass++) begin
      write_in_flight |= tp_write_valid_i[pass] && tp_write_set_i[pass] == pass_set_i;
    end
    for (int unsigned entry = 0; entry < Mshrs; entry++) begin
      mshr_dirty_copy |= mshr_dirty_copy_i[entry] &&
          mshr_laddr_i[entry][SetLsb+:SetWidth] == pass_set_i;
    end
    for (int unsigned entry = 0; entry < CompEntries; entry++) begin
      comp_dirty_copy |= comp_dirty_copy_i[entry] &&
          comp_laddr_i[entry][SetLsb+:SetWidth] == pass_set_i;
    end
  end

  // A walk pass is the only maintenance pass of kind invalidate, because ECC invalidations
  // have a kind of their own and by-line invalidates go through ingress.
  logic invalidate_pass;

  assign invalidate_pass = pass_fire_i && pass_kind_i == cf_pkg::TpInvalidate;

  invalidate_pass_no_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) invalidate_pass |-> !write_in_flight);

  invalidate_pass_no_mshr_copy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) invalidate_pass |-> !mshr_dirty_copy);

  invalidate_pass_no_comp_copy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) invalidate_pass |-> !comp_dirty_copy);

  // POWER-DOWN
  // The switch may remove power once the request rises.
  region_ram_off_after_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pd_req_i & ram_en_i) == '0);

endmodule
