// Bound on the write-backs of a pass, from its T2 lookup.
module cf_tagpipe_bound
  import cf_pkg::*;
  import cf_tagpipe_pkg::*;
#(
    parameter type op_t = logic,
    parameter type lookup_t = logic,
    parameter type tag_row_t = logic,
    localparam int unsigned BoundWidth = $clog2(2 * SuperLines + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                          t2_move_i,
    input  op_t                           t2_op_i,
    input  lookup_t                       t2_look_i,
    input  tag_row_t                      t2_tags_i,
    input  way_t         [           1:0] t2_super_ways_i,     // without, at quota
    input  region_mask_t [           1:0] t2_dirty_victims_i,  // regions whose victim counts
    output logic         [BoundWidth-1:0] bound_o              // registered into T3
);

  // Every pass brings a bound on its write-backs from T2, so the leave of T3 and the limit
  // it gives the buffer start at registers. The bound counts the dirty lines of the group
  // that the pass may write back, the dirty victim candidates of the regions once per line,
  // and an install's own line. A super-block victim is only needed without a super-tag,
  // where the install is charged to its own partition and the quota check of the victims is
  // the one of the super-block choice.
  typedef logic [BoundWidth-1:0] bound_t;

  count_t [SuperTags-1:0] way_dirty;
  bound_t bound_next;
  bound_t bound_q;
  logic t2_install;
  logic t2_writeback;
  logic t2_super;
  logic t2_own_dirty;
  way_t t2_own_way;

  // Only a few fields of the T2 pass and its lookup are read here.
  logic unused_t2_fields;
  assign unused_t2_fields = ^{t2_op_i, t2_look_i};

  assign t2_install = t2_op_i.kind == TpInstall;
  assign t2_writeback = t2_op_i.kind == TpClean || t2_op_i.kind == TpCleanInvalidate ||
      t2_op_i.kind == TpEvictRegions;
  assign t2_super = !t2_look_i.match_found && !t2_look_i.free_tag;
  assign t2_own_dirty = t2_op_i.dirty || t2_look_i.line.dirty;
  assign t2_own_way = t2_op_i.walk ? t2_op_i.way : t2_look_i.match_way;

  // The super-block victim, the dirty victims, the tag match and the quota check all end
  // late, behind the cold group of the forwarded LRU row. Every sum of a super-tag's dirty
  // lines, a victim count and the own line is formed from the tag row ahead, and the late
  // results only select among them, the quota check last.
  bound_t [SuperTags-1:0][Regions:0][1:0] way_sum;  // way, victim count, own line
  logic [1:0][Regions:0] victims_are;  // one-hot count of the victim bits
  bound_t [1:0][1:0] super_sum;  // quota outcome, own line
  bound_t [1:0][1:0] plain_sum;
  bound_t [1:0] install_sum;

  always_comb begin
    for (int unsigned way = 0; way < SuperTags; way++) begin
      way_dirty[way] = '0;
      for (int unsigned line = 0; line < SuperLines; line++) begin
        way_dirty[way] = way_dirty[way] + count_t'(t2_tags_i[way].lines[line].dirty);
      end
      for (int unsigned count = 0; count <= Regions; count++) begin
        for (int unsigned own = 0; own < 2; own++) begin
          way_sum[way][count][own] = bound_t'(way_dirty[way]) + bound_t'(count + own);
        end
      end
    end

    for (int unsigned quota = 0; quota < 2; quota++) begin
      victims_are[quota] = '0;
      for (int unsigned value = 0; value < 2 ** Regions; value++) begin
        if (t2_dirty_victims_i[quota] == region_mask_t'(value)) begin
          victims_are[quota][$countones(value)] = 1'b1;
        end
      end
      for (int unsigned own = 0; own < 2; own++) begin
        super_sum[quota][own] = '0;
        plain_sum[quota][own] = '0;
        for (int unsigned count = 0; count <= Regions; count++) begin
          if (victims_are[quota][count]) begin
            super_sum[quota][own] |= way_sum[t2_super_ways_i[quota]][count][own];
            plain_sum[quota][own] |= bound_t'(count + own);
          end
        end
      end
      install_sum[quota] = t2_super ? super_sum[quota][t2_own_dirty] :
          plain_sum[quota][t2_own_dirty];
    end

    if (t2_install) begin
      bound_next = install_sum[t2_look_i.at_quota];
    end else if (t2_writeback) begin
      bound_next = bound_t'(way_dirty[t2_own_way]);
    end else begin
      bound_next = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= '0;
    end else if (t2_move_i) begin
      bound_q <= bound_next;
    end
  end

  assign bound_o = bound_q;

endmodule
