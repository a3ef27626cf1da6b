// Invalidate walk passes and region power-down, checked in simulation.
module cf_sva_walk #(
    parameter int unsigned Mshrs = 32,
    parameter int unsigned CompEntries = 4,
    parameter int unsigned Passes = 4,
    parameter int unsigned Regions = 4,
    parameter int unsigned LineAddrWidth = 8,
    parameter int unsigned SetWidth = 4,
    parameter int unsigned CountWidth = 3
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
    input logic [Regions-1:0] ram_en_i,

    input logic                  evict_end_i,   // the eviction walk of a power-down ends
    input logic [CountWidth-1:0] dcmd_count_i,  // entries in the data command queue
    input logic                  dcmd_pop_i     // an entry leaves the queue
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

  // SETTLE OF THE POWER-DOWN
  // The entries queued at the end of the eviction walk, less one that leaves in that cycle,
  // are counted out, and the request rises exactly four cycles after the last of them left.
  // An entry that leaves in the walk's last cycle times the request alone. A queue that is
  // empty then gives no time to check against.
  logic [Regions-1:0] pd_req_q;
  logic [Regions-1:0] request_rise;
  logic counting_q;
  logic [CountWidth-1:0] left_q;
  logic timing_q;
  logic [2:0] tail_q;  // cycles since the last counted entry left

  assign request_rise = pd_req_i & ~pd_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pd_req_q   <= '0;
      counting_q <= 1'b0;
      left_q     <= '0;
      timing_q   <= 1'b0;
      tail_q     <= '0;
    end else begin
      pd_req_q <= pd_req_i;
      if (evict_end_i) begin
        left_q     <= dcmd_count_i - CountWidth'(dcmd_pop_i);
        counting_q <= dcmd_count_i - CountWidth'(dcmd_pop_i) != '0;
        timing_q   <= dcmd_count_i == CountWidth'(1) && dcmd_pop_i;
        tail_q     <= 3'd1;
      end else if (counting_q) begin
        if (dcmd_pop_i) begin
          left_q <= left_q - 1'b1;
          if (left_q == CountWidth'(1)) begin
            counting_q <= 1'b0;
            timing_q   <= 1'b1;
            tail_q     <= 3'd1;
          end
        end
      end else if (timing_q) begin
        if (tail_q == 3'd4) timing_q <= 1'b0;
        else tail_q <= tail_q + 1'b1;
      end
    end
  end

  settle_request_not_early_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      counting_q || (timing_q && tail_q < 3'd4) |-> request_rise == '0);

  settle_request_in_time_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      timing_q && tail_q == 3'd4 |-> request_rise != '0);

endmodule
