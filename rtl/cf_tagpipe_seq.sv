// T3 output sequence: write-back lookups, one data command per cycle and the leave.
module cf_tagpipe_seq
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type dcmd_t = logic,
    parameter type wb_alloc_t = logic,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned WbufWidth = index_width(Cfg.WbufEntries),
    localparam int unsigned Items = 2 * SuperLines
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              t3_valid_i,
    input logic  [Items-1:0] item_need_i,
    input dcmd_t [Items-1:0] item_cmd_i,
    input logic              final_valid_i,
    input logic              final_wbuf_i,
    input dcmd_t             final_cmd_i,

    output logic leave_o,
    output logic committed_o,

    // WRITE-BACK BUFFER LOOKUP, ANSWERED IN THE NEXT CYCLE
    output logic                          wbuf_lookup_valid_o,
    output logic      [LineAddrWidth-1:0] wbuf_lookup_laddr_o,
    input  logic                          wbuf_ok_i,
    input  logic                          wbuf_wait_i,
    input  logic                          wbuf_overwrite_i,
    input  logic      [    WbufWidth-1:0] wbuf_idx_i,
    output logic                          wbuf_waiting_o,
    output logic                          wb_alloc_valid_o,
    output wb_alloc_t                     wb_alloc_o,

    input  logic  cmd_room_i,  // registered, a command queue entry is free
    output logic  cmd_push_o,
    output dcmd_t cmd_o
);

  localparam int unsigned ItemWidth = $clog2(Items);

  typedef logic [ItemWidth-1:0] item_t;
  typedef logic [Items-1:0] item_mask_t;

  // ITEM ORDER
  item_mask_t issued_q;
  logic looked_q;  // the item or final command now due was looked up in the last cycle
  item_mask_t pending;
  item_mask_t later;
  logic have_item;
  logic have_later;
  item_t current;
  item_t following;

  always_comb begin
    pending   = t3_valid_i ? (item_need_i & ~issued_q) : '0;
    have_item = |pending;
    current   = '0;
    for (int item = Items - 1; item >= 0; item--) begin
      if (pending[item]) current = item_t'(item);
    end
    later = pending & ~(item_mask_t'(1) << current);
    have_later = |later;
    following = '0;
    for (int item = Items - 1; item >= 0; item--) begin
      if (later[item]) following = item_t'(item);
    end
  end

  // ISSUE
  logic final_lookup;
  logic entry_ready;
  logic item_fire;
  logic final_fire;

  assign final_lookup = final_valid_i && final_wbuf_i;
  assign entry_ready = looked_q && wbuf_ok_i && !wbuf_wait_i;
  assign item_fire = have_item && entry_ready && cmd_room_i;
  assign final_fire = !have_item && final_valid_i && cmd_room_i && (!final_wbuf_i || entry_ready);
  assign cmd_push_o = item_fire || final_fire;
  assign leave_o = t3_valid_i && ((!have_item && (!final_valid_i || final_fire)) ||
      (item_fire && !have_later && !final_valid_i));

  always_comb begin
    cmd_o = final_cmd_i;
    if (have_item) begin
      cmd_o = item_cmd_i[current];
      cmd_o.wbuf = wbuf_idx_i;
    end else if (final_wbuf_i) begin
      cmd_o.wbuf = wbuf_idx_i;
    end
  end

  assign wbuf_waiting_o   = t3_valid_i && (have_item || final_lookup) && !entry_ready;
  assign wb_alloc_valid_o = item_fire || (final_fire && final_wbuf_i);

  always_comb begin
    wb_alloc_o = '0;
    wb_alloc_o.idx = wbuf_idx_i;
    wb_alloc_o.overwrite = wbuf_overwrite_i;
    wb_alloc_o.laddr = have_item ? item_cmd_i[current].laddr : final_cmd_i.laddr;
    wb_alloc_o.part = have_item ? item_cmd_i[current].part : final_cmd_i.part;
  end

  // LOOKUPS
  // While an entry is taken, the address of the next write-back is already shown, so
  // each write-back costs one cycle after the first lookup.
  always_comb begin
    wbuf_lookup_valid_o = 1'b0;
    wbuf_lookup_laddr_o = final_cmd_i.laddr;
    if (have_item && !item_fire) begin
      wbuf_lookup_valid_o = 1'b1;
      wbuf_lookup_laddr_o = item_cmd_i[current].laddr;
    end else if (have_item && have_later) begin
      wbuf_lookup_valid_o = 1'b1;
      wbuf_lookup_laddr_o = item_cmd_i[following].laddr;
    end else if (have_item || (final_lookup && !final_fire)) begin
      wbuf_lookup_valid_o = final_lookup;
    end
  end

  assign committed_o = wbuf_lookup_valid_o || cmd_push_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      looked_q <= 1'b0;
    end else begin
      looked_q <= wbuf_lookup_valid_o;
      if (leave_o) begin
        issued_q <= '0;
      end else if (item_fire) begin
        issued_q[current] <= 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  no_lookup_when_leaving_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave_o |-> !wbuf_lookup_valid_o);

  alloc_with_command_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_alloc_valid_o |-> cmd_push_o);

  push_with_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_push_o |-> cmd_room_i);

  items_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t3_valid_i && looked_q |-> $stable(
      item_need_i
  ));
`endif

endmodule
