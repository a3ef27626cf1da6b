// One set-indexed array of the tag pipeline with its row staging and same-set forwarding.
module cf_tagpipe_array
  import cf_tagpipe_pkg::*;
#(
    parameter int unsigned Sets = 16,
    parameter int unsigned Width = 8,
    parameter int unsigned CopyWidth = 0,  // low row bits also given through their own select
    localparam int unsigned CopyPorts = CopyWidth > 0 ? CopyWidth : 1,
    localparam int unsigned SetWidth = cf_pkg::index_width(Sets)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       read_i,      // T0
    input logic        [SetWidth-1:0] read_set_i,
    input stage_ctrl_t                stage_i,

    input logic                clear_i,     // reset walk
    input logic [SetWidth-1:0] clear_set_i,

    input logic                commit_i,      // a pass leaves T3 and writes its set
    input logic                write_i,       // this array's row changes
    input logic [SetWidth-1:0] commit_set_i,
    input logic [   Width-1:0] commit_row_i,

    output logic [          Width-1:0] row_o,  // T2 view of the set
    output logic [      CopyPorts-1:0] copy_o
);

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [Width-1:0] row_t;

  row_t ram_rdata;
  set_t t1_set_q;
  set_t t2_set_q;
  row_t t2_row_q;
  set_t [HoldDepth-1:0] hold_set_q;
  row_t [HoldDepth-1:0] hold_row_q;
  logic write_valid_q;
  logic t2_forward_q;  // the write register holds the set of the T2 pass
  set_t write_set_q;
  row_t write_row_q;
  logic last_valid_q;
  set_t last_set_q;
  row_t last_row_q;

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
      .we_i   (clear_i || write_valid_q),
      .waddr_i(clear_i ? clear_set_i : write_set_q),
      .wdata_i(clear_i ? '0 : write_row_q)
  );

  // WRITE REGISTER
  // The decided row reaches the RAM one cycle after the pass leaves T3. The row is kept
  // one more cycle, because a read at the edge of the RAM write still returns the old row
  // and that pass is in T1 one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      last_valid_q  <= 1'b0;
    end else begin
      write_valid_q <= commit_i && write_i;
      last_valid_q  <= write_valid_q;
    end
  end

  // The T2 select is decided a cycle early, because it steers the whole row in front of the
  // tag compare.
  set_t t2_set;

  assign t2_set = !stage_i.t2_load ? t2_set_q : stage_i.from_hold ? hold_set_q[0] : t1_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_forward_q <= 1'b0;
    end else begin
      t2_forward_q <= commit_i && write_i && commit_set_i == t2_set;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_i && write_i) begin
      write_set_q <= commit_set_i;
      write_row_q <= commit_row_i;
    end
    if (write_valid_q) begin
      last_set_q <= write_set_q;
      last_row_q <= write_row_q;
    end
  end

  // FORWARDING
  row_t t1_row;
  row_t t2_row;
  row_t [HoldDepth-1:0] hold_row;

  always_comb begin
    t1_row = ram_rdata;
    if (last_valid_q && last_set_q == t1_set_q) begin
      t1_row = last_row_q;
    end
    if (write_valid_q && write_set_q == t1_set_q) begin
      t1_row = write_row_q;
    end
    t2_row = t2_forward_q ? write_row_q : t2_row_q;
    for (int unsigned entry = 0; entry < HoldDepth; entry++) begin
      hold_row[entry] = (write_valid_q && write_set_q == hold_set_q[entry]) ? write_row_q :
          hold_row_q[entry];
    end
  end

  // STAGING
  always_ff @(posedge clk_i) begin
    t1_set_q <= read_set_i;
    t2_set_q <= t2_set;
    if (stage_i.t2_load) begin
      t2_row_q <= stage_i.from_hold ? hold_row[0] : t1_row;
    end else begin
      t2_row_q <= t2_row;
    end
    for (int unsigned entry = 0; entry < HoldDepth; entry++) begin
      if (stage_i.hold_load[entry]) begin
        hold_set_q[entry] <= t1_set_q;
        hold_row_q[entry] <= t1_row;
      end else if (stage_i.hold_shift && entry + 1 < HoldDepth) begin
        hold_set_q[entry] <= hold_set_q[(entry+1)%HoldDepth];
        hold_row_q[entry] <= hold_row[(entry+1)%HoldDepth];
      end else begin
        hold_row_q[entry] <= hold_row[entry];
      end
    end
  end

  assign row_o = t2_row;

  // ROW COPY
  // A few row bits reach many loads at T2. They are given a second time through a select of
  // their own, whose register must not be merged with t2_forward_q, so that the forward of
  // the whole row does not lie in front of their loads.
  if (CopyWidth > 0) begin : g_copy
    (* keep *) logic t2_copy_forward_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        t2_copy_forward_q <= 1'b0;
      end else begin
        t2_copy_forward_q <= commit_i && write_i && commit_set_i == t2_set;
      end
    end

    assign copy_o = t2_copy_forward_q ? write_row_q[CopyWidth-1:0] : t2_row_q[CopyWidth-1:0];
  end else begin : g_no_copy
    assign copy_o = 1'b0;
  end

  logic unused_move;
  assign unused_move = stage_i.t2_move;

  // ASSERTIONS
`ifndef SYNTHESIS
  clear_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |-> !read_i && !commit_i && !write_valid_q);

  t2_forward_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t2_forward_q == (write_valid_q && write_set_q == t2_set_q));

  if (CopyWidth > 0) begin : g_copy_check
    copy_follows_row_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) copy_o === t2_row[CopyPorts-1:0]);
  end

  one_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(stage_i.hold_load));
`endif

endmodule
