// Tag pipeline array without a row copy, as the tag halves and the back-pointer array use it.
module cf_equiv_tagpipe_array
  import cf_tagpipe_pkg::*;
#(
    parameter int unsigned Sets = 16,
    parameter int unsigned Width = 8,
    localparam int unsigned SetWidth = cf_pkg::index_width(Sets)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                read_i,
    input  logic [SetWidth-1:0] read_set_i,
    input  stage_ctrl_t         stage_i,
    input  logic                clear_i,
    input  logic [SetWidth-1:0] clear_set_i,
    input  logic                commit_i,
    input  logic                write_i,
    input  logic [SetWidth-1:0] commit_set_i,
    input  logic [   Width-1:0] commit_row_i,
    output logic [   Width-1:0] row_o
);

  // Both users tie the copy port to a wire that drives nothing.
  logic unused_copy;

  `CF_EQUIV_TAGPIPE_ARRAY #(
      .Sets (Sets),
      .Width(Width)
  ) u_array (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read_i),
      .read_set_i  (read_set_i),
      .stage_i     (stage_i),
      .clear_i     (clear_i),
      .clear_set_i (clear_set_i),
      .commit_i    (commit_i),
      .write_i     (write_i),
      .commit_set_i(commit_set_i),
      .commit_row_i(commit_row_i),
      .row_o       (row_o),
      .copy_o      (unused_copy)
  );

endmodule
