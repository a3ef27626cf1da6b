// Line uniqueness of the MSHR entries, checked in simulation.
module cf_sva_mshr #(
    parameter int unsigned Entries = 32,
    parameter int unsigned LineAddrWidth = 8
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic [      Entries-1:0]                    valid_i,
    input logic [      Entries-1:0][LineAddrWidth-1:0] laddr_i,
    input logic                                        req_valid_i,
    input logic                                        req_alloc_i,
    input logic [LineAddrWidth-1:0]                    req_laddr_i
);

  function automatic logic entries_unique(logic [Entries-1:0] valid,
                                          logic [Entries-1:0][LineAddrWidth-1:0] laddr);
    for (int unsigned first = 0; first < Entries; first++) begin
      for (int unsigned second = first + 1; second < Entries; second++) begin
        if (valid[first] && valid[second] && laddr[first] == laddr[second]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic line_open(logic [Entries-1:0] valid,
                                     logic [Entries-1:0][LineAddrWidth-1:0] laddr,
                                     logic [LineAddrWidth-1:0] line);
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (valid[entry] && laddr[entry] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  one_entry_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_unique(valid_i, laddr_i));

  no_second_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && req_alloc_i |-> !line_open(
      valid_i, laddr_i, req_laddr_i
  ));

endmodule
