// Original and mutated T3 leave side by side on the same inputs.
`include "cf_typedef.svh"

package cf_equiv_tagpipe_seq_pkg;
  import cf_pkg::*;

  localparam cf_cfg_t Cfg = CfDefaultCfg;
  localparam int unsigned WbufWidth = index_width(Cfg.WbufEntries);
  localparam int unsigned Items = 2 * SuperLines;

  `CF_TYPEDEF_ALL(Cfg)

  // SLICE TYPES
  typedef struct packed {
    region_mask_t         mask;
    region_slots_t        slots;
    size_t                size;
    logic [WbufWidth-1:0] wbuf;
    laddr_t               laddr;
  } victim_read_t;

  typedef struct packed {
    logic [Items-1:0]         reads;
    victim_read_t [Items-1:0] read;
    logic                     final_valid;
    dcmd_t                    final_cmd;
  } pass_t;
endpackage

module cf_equiv_tagpipe_seq
  import cf_pkg::*;
  import cf_equiv_tagpipe_seq_pkg::*;
#(
    localparam int unsigned FreeWidth = $clog2(Cfg.WbufEntries + 1),
    localparam int unsigned AllocPorts = Items + 1,
    localparam int unsigned RankWidth = $clog2(AllocPorts + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                 t3_load_i,
    input logic  [RankWidth-1:0]                bound_i,
    input logic  [    Items-1:0]                item_need_i,
    input dcmd_t [    Items-1:0]                item_cmd_i,
    input logic                                 final_valid_i,
    input logic                                 final_wbuf_i,
    input dcmd_t                                final_cmd_i,
    input logic  [FreeWidth-1:0]                free_count_i,
    input logic  [    Items-1:0][WbufWidth-1:0] free_list_i,
    input logic                                 cmd_room_i
);

  // OUTPUTS OF BOTH COPIES
  typedef struct packed {
    logic                       leave;
    logic                       committed;
    logic                       wbuf_waiting;
    logic      [ FreeWidth-1:0] alloc_limit;
    logic      [AllocPorts-1:0] wb_alloc_valid;
    wb_alloc_t [AllocPorts-1:0] wb_alloc;
    logic                       cmd_push;
    pass_t                      cmd;
  } outputs_t;

  outputs_t original, mutant;
  logic t3_valid_q;

  cf_tagpipe_seq #(
      .Cfg       (Cfg),
      .dcmd_t    (dcmd_t),
      .pass_t    (pass_t),
      .wb_alloc_t(wb_alloc_t)
  ) u_original (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .t3_load_i       (t3_load_i),
      .t3_valid_i      (t3_valid_q),
      .bound_i         (bound_i),
      .item_need_i     (item_need_i),
      .item_cmd_i      (item_cmd_i),
      .final_valid_i   (final_valid_i),
      .final_wbuf_i    (final_wbuf_i),
      .final_cmd_i     (final_cmd_i),
      .leave_o         (original.leave),
      .committed_o     (original.committed),
      .free_count_i    (free_count_i),
      .free_list_i     (free_list_i),
      .wbuf_waiting_o  (original.wbuf_waiting),
      .alloc_limit_o   (original.alloc_limit),
      .wb_alloc_valid_o(original.wb_alloc_valid),
      .wb_alloc_o      (original.wb_alloc),
      .cmd_room_i      (cmd_room_i),
      .cmd_push_o      (original.cmd_push),
      .cmd_o           (original.cmd)
  );

  cf_tagpipe_seq_mutant #(
      .Cfg       (Cfg),
      .dcmd_t    (dcmd_t),
      .pass_t    (pass_t),
      .wb_alloc_t(wb_alloc_t)
  ) u_mutant (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .t3_load_i       (t3_load_i),
      .t3_valid_i      (t3_valid_q),
      .bound_i         (bound_i),
      .item_need_i     (item_need_i),
      .item_cmd_i      (item_cmd_i),
      .final_valid_i   (final_valid_i),
      .final_wbuf_i    (final_wbuf_i),
      .final_cmd_i     (final_cmd_i),
      .leave_o         (mutant.leave),
      .committed_o     (mutant.committed),
      .free_count_i    (free_count_i),
      .free_list_i     (free_list_i),
      .wbuf_waiting_o  (mutant.wbuf_waiting),
      .alloc_limit_o   (mutant.alloc_limit),
      .wb_alloc_valid_o(mutant.wb_alloc_valid),
      .wb_alloc_o      (mutant.wb_alloc),
      .cmd_room_i      (cmd_room_i),
      .cmd_push_o      (mutant.cmd_push),
      .cmd_o           (mutant.cmd)
  );

  // T3 VALID
  // The stage register is rebuilt here as cf_tagpipe_flow holds it, because a free
  // t3_valid_i could fill T3 in the first cycle out of reset, which the slice never does.
  // Loads are otherwise free, even into a full stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_valid_q <= 1'b0;
    end else begin
      t3_valid_q <= t3_load_i || (t3_valid_q && !original.leave);
    end
  end

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // CHECK
  always_comb begin
    outputs_equal_a : assert (original == mutant);
  end

endmodule
