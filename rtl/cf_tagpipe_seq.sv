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

    input logic              t3_load_i,        // a pass enters T3
    input logic              t3_valid_i,
    input logic              may_writeback_i,  // registered at T2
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

  // FIRST CYCLE
  // A pass that cannot need the write-back buffer issues its command and leaves in its
  // first T3 cycle, as soon as the queue has room. Any other pass spends its first cycle
  // deciding and showing its first lookup, and the outcome is registered. The leave thus
  // never waits for the allocator.
  logic first_q;
  logic quick;
  logic first_lookup;
  item_mask_t first_items;

  assign quick = t3_valid_i && first_q && !may_writeback_i;
  assign first_lookup = t3_valid_i && first_q && may_writeback_i;
  assign first_items = first_lookup ? item_need_i : '0;

  // ITEM ORDER
  item_mask_t pending_q;
  logic final_valid_q;
  logic final_wbuf_q;
  logic looked_q;  // the item or final command now due was looked up in the last cycle
  logic later_cycle;
  item_mask_t pending;
  item_mask_t later;
  logic have_item;
  logic have_later;
  item_t current;
  item_t following;
  item_t first_item;

  assign later_cycle = t3_valid_i && !first_q;

  always_comb begin
    pending   = later_cycle ? pending_q : '0;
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
    first_item = '0;
    for (int item = Items - 1; item >= 0; item--) begin
      if (first_items[item]) first_item = item_t'(item);
    end
  end

  // ISSUE
  logic final_lookup;
  logic entry_ready;
  logic item_fire;
  logic final_fire;
  logic quick_fire;

  assign final_lookup = later_cycle && final_valid_q && final_wbuf_q;
  assign entry_ready = looked_q && wbuf_ok_i && !wbuf_wait_i;
  assign item_fire = have_item && entry_ready && cmd_room_i;
  assign final_fire = later_cycle && !have_item && final_valid_q && cmd_room_i &&
      (!final_wbuf_q || entry_ready);
  assign quick_fire = quick && final_valid_i && cmd_room_i;
  assign cmd_push_o = item_fire || final_fire || quick_fire;
  assign leave_o = (quick && cmd_room_i) ||
      (later_cycle && !have_item && (!final_valid_q || final_fire)) ||
      (item_fire && !have_later && !final_valid_q);

  always_comb begin
    cmd_o = final_cmd_i;
    if (have_item) begin
      cmd_o = item_cmd_i[current];
      cmd_o.wbuf = wbuf_idx_i;
    end else if (final_lookup) begin
      cmd_o.wbuf = wbuf_idx_i;
    end
  end

  assign wbuf_waiting_o   = later_cycle && (have_item || final_lookup) && !entry_ready;
  assign wb_alloc_valid_o = item_fire || (final_fire && final_lookup);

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
    if (first_lookup) begin
      wbuf_lookup_valid_o = first_items != '0 || (final_valid_i && final_wbuf_i);
      if (first_items != '0) begin
        wbuf_lookup_laddr_o = item_cmd_i[first_item].laddr;
      end
    end else if (have_item && !item_fire) begin
      wbuf_lookup_valid_o = 1'b1;
      wbuf_lookup_laddr_o = item_cmd_i[current].laddr;
    end else if (have_item && have_later) begin
      wbuf_lookup_valid_o = 1'b1;
      wbuf_lookup_laddr_o = item_cmd_i[following].laddr;
    end else if (have_item || (final_lookup && !final_fire)) begin
      wbuf_lookup_valid_o = final_lookup;
    end
  end

  // Inputs that the decision reads are held from the end of the first cycle.
  assign committed_o = t3_valid_i && first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q       <= 1'b0;
      pending_q     <= '0;
      final_valid_q <= 1'b0;
      final_wbuf_q  <= 1'b0;
      looked_q      <= 1'b0;
    end else begin
      first_q  <= t3_load_i || (quick && !leave_o);
      looked_q <= wbuf_lookup_valid_o;
      if (first_lookup) begin
        pending_q     <= item_need_i;
        final_valid_q <= final_valid_i;
        final_wbuf_q  <= final_wbuf_i;
      end else if (item_fire) begin
        pending_q[current] <= 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  quick_needs_no_buffer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quick |-> item_need_i == '0 && !(final_valid_i && final_wbuf_i));

  no_lookup_when_leaving_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave_o |-> !wbuf_lookup_valid_o);

  alloc_with_command_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_alloc_valid_o |-> cmd_push_o);

  push_with_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_push_o |-> cmd_room_i);

  load_after_leave_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t3_load_i |-> !t3_valid_i || leave_o);

  decision_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) later_cycle |-> $stable(
      item_need_i
  ) && $stable(
      final_valid_i
  ) && $stable(
      final_wbuf_i
  ));
`endif

endmodule
