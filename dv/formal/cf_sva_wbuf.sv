// Line uniqueness of the write-back buffer and of its downstream writes, in simulation.
module cf_sva_wbuf #(
    parameter int unsigned Entries = 16,
    parameter int unsigned LineAddrWidth = 8,
    localparam int unsigned IdxWidth = cf_pkg::index_width(Entries)
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic [      Entries-1:0]                    unissued_i,
    input logic [      Entries-1:0][LineAddrWidth-1:0] laddr_i,
    input logic                                        wr_take_i,
    input logic [     IdxWidth-1:0]                    wr_idx_i,
    input logic [LineAddrWidth-1:0]                    wr_laddr_i,
    input logic                                        rsp_valid_i,
    input logic [     IdxWidth-1:0]                    rsp_idx_i
);

  // Writes sent downstream and not yet answered.
  logic [Entries-1:0] open_q;
  logic [Entries-1:0][LineAddrWidth-1:0] open_laddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      if (rsp_valid_i) open_q[rsp_idx_i] <= 1'b0;
      if (wr_take_i) begin
        open_q[wr_idx_i]       <= 1'b1;
        open_laddr_q[wr_idx_i] <= wr_laddr_i;
      end
    end
  end

  function automatic logic unissued_unique(logic [Entries-1:0] unissued,
                                           logic [Entries-1:0][LineAddrWidth-1:0] laddr);
    for (int unsigned first = 0; first < Entries; first++) begin
      for (int unsigned second = first + 1; second < Entries; second++) begin
        if (unissued[first] && unissued[second] && laddr[first] == laddr[second]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic write_open(logic [Entries-1:0] open,
                                      logic [Entries-1:0][LineAddrWidth-1:0] laddr,
                                      logic [LineAddrWidth-1:0] line);
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (open[entry] && laddr[entry] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  one_unissued_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unissued_unique(unissued_i, laddr_i));

  // A response in the same cycle closes its write first.
  one_write_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_take_i |-> !write_open(
      open_q & ~(rsp_valid_i ? Entries'(1) << rsp_idx_i : '0), open_laddr_q, wr_laddr_i
  ));

endmodule
