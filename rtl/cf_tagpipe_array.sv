// One set-indexed array of the tag pipeline with its read hold and same-set forwarding.
module cf_tagpipe_array #(
    parameter int unsigned Sets = 16,
    parameter int unsigned Width = 8,
    localparam int unsigned SetWidth = cf_pkg::index_width(Sets)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                read_i,      // T0
    input logic [SetWidth-1:0] read_set_i,
    input logic                advance_i,   // T0 to T2 move on

    input logic                clear_i,     // reset walk
    input logic [SetWidth-1:0] clear_set_i,

    input logic                commit_i,      // a pass leaves T3 and wrote its set
    input logic                write_i,       // this array's row changed
    input logic [SetWidth-1:0] commit_set_i,
    input logic [   Width-1:0] commit_row_i,

    output logic [Width-1:0] row_o  // T2 view of the set
);

  localparam int unsigned FwdDepth = 2;

  logic [Width-1:0] ram_rdata;
  logic fresh_q;  // the T1 pass finds its row on the RAM output
  logic [SetWidth-1:0] t1_set_q;
  logic [SetWidth-1:0] t2_set_q;
  logic [Width-1:0] hold_q;
  logic [Width-1:0] t2_row_q;
  logic [FwdDepth-1:0] fwd_valid_q;
  logic [FwdDepth-1:0][SetWidth-1:0] fwd_set_q;
  logic [FwdDepth-1:0][Width-1:0] fwd_row_q;

  // ARRAY
  cf_ram_1r1w #(
      .Depth(Sets),
      .Width(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (read_i),
      .raddr_i(read_set_i),
      .rdata_o(ram_rdata),
      .we_i   (clear_i || (commit_i && write_i)),
      .waddr_i(clear_i ? clear_set_i : commit_set_i),
      .wdata_i(clear_i ? '0 : commit_row_i)
  );

  // READ HOLD
  // A pass held in T1 keeps the row it read, because the RAM output is only valid in the
  // cycle after the read and the arrays are read once per pass.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fresh_q && !advance_i) begin
      hold_q <= ram_rdata;
    end
    if (advance_i) begin
      t1_set_q <= read_set_i;
      t2_set_q <= t1_set_q;
      t2_row_q <= fresh_q ? ram_rdata : hold_q;
    end
  end

  // SAME-SET FORWARDING
  // The two newest rows written cover every write that a T2 pass can have missed: the one
  // in its T0 cycle (read-during-write returns old data) and the one while it was in T1.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= '0;
    end else if (commit_i) begin
      fwd_valid_q <= {fwd_valid_q[0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_i) begin
      fwd_set_q[1] <= fwd_set_q[0];
      fwd_row_q[1] <= fwd_row_q[0];
      fwd_set_q[0] <= commit_set_i;
      fwd_row_q[0] <= commit_row_i;
    end
  end

  always_comb begin
    row_o = t2_row_q;
    if (fwd_valid_q[1] && fwd_set_q[1] == t2_set_q) begin
      row_o = fwd_row_q[1];
    end
    if (fwd_valid_q[0] && fwd_set_q[0] == t2_set_q) begin
      row_o = fwd_row_q[0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  read_when_moving_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> advance_i);

  clear_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !read_i && !commit_i);
`endif

endmodule
