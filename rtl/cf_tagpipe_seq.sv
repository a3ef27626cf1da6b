// T3 leave: the pass's command queue entry and its write-back buffer entries.
module cf_tagpipe_seq
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type dcmd_t = logic,
    parameter type pass_t = logic,
    parameter type wb_alloc_t = logic,
    localparam int unsigned WbufWidth = index_width(Cfg.WbufEntries),
    localparam int unsigned FreeWidth = $clog2(Cfg.WbufEntries + 1),
    localparam int unsigned Items = 2 * SuperLines,
    localparam int unsigned AllocPorts = Items + 1,
    localparam int unsigned RankWidth = $clog2(AllocPorts + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  t3_load_i,      // a pass enters T3
    input logic                  t3_valid_i,
    input logic  [RankWidth-1:0] bound_i,        // write-backs at most, registered at T2
    input logic  [    Items-1:0] item_need_i,
    input dcmd_t [    Items-1:0] item_cmd_i,
    input logic                  final_valid_i,
    input logic                  final_wbuf_i,
    input dcmd_t                 final_cmd_i,

    output logic leave_o,
    output logic committed_o,

    // WRITE-BACK BUFFER, REGISTERED STATE
    input  logic      [ FreeWidth-1:0]                free_count_i,
    input  logic      [     Items-1:0][WbufWidth-1:0] free_list_i,
    output logic                                      wbuf_waiting_o,
    output logic      [ FreeWidth-1:0]                alloc_limit_o,     // most entries taken now
    output logic      [AllocPorts-1:0]                wb_alloc_valid_o,
    output wb_alloc_t [AllocPorts-1:0]                wb_alloc_o,

    input  logic  cmd_room_i,  // registered, a command queue entry is free
    output logic  cmd_push_o,
    output pass_t cmd_o
);

  localparam int unsigned ListWidth = $clog2(Items);

  typedef logic [RankWidth-1:0] rank_t;
  typedef logic [WbufWidth-1:0] wbuf_idx_t;

  // WRITE-BACK COUNT
  // Write-backs take the lowest free entries in item order.
  logic [AllocPorts-1:0] need;
  rank_t [AllocPorts-1:0] rank;
  rank_t needed;
  logic wbuf_room;

  assign need = {final_valid_i && final_wbuf_i, item_need_i};

  always_comb begin
    needed = '0;
    for (int unsigned port = 0; port < AllocPorts; port++) begin
      rank[port] = needed;
      needed += rank_t'(need[port]);
    end
  end

  // A pass whose bound fits leaves in its first cycle. Any other pass registers its exact
  // count in the first cycle and compares it from the second, with the inputs of its
  // decision held, so the allocator never reaches the leave.
  logic  first_q;
  rank_t needed_q;

  assign wbuf_room = 32'(bound_i) <= 32'(free_count_i) ||
      (!first_q && 32'(needed_q) <= 32'(free_count_i));
  assign committed_o = t3_valid_i && first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= 1'b0;
      needed_q <= '0;
    end else begin
      first_q  <= t3_load_i;
      needed_q <= needed;
    end
  end

  // LEAVE
  logic has_cmd;

  assign has_cmd = final_valid_i || item_need_i != '0;
  assign leave_o = t3_valid_i && cmd_room_i && wbuf_room;
  assign cmd_push_o = leave_o && has_cmd;
  assign wbuf_waiting_o = t3_valid_i && !wbuf_room;

  // The buffer registers its next offer without the entries that a leaving pass may take.
  // The bound covers a first-cycle leave and the registered count a later one, and either
  // fits the count offered, so the allocator stays off the buffer's registers.
  always_comb begin
    alloc_limit_o = '0;
    if (leave_o) begin
      alloc_limit_o = first_q ? FreeWidth'(bound_i) : FreeWidth'(needed_q);
    end
  end

  // ENTRY INDICES
  // The copy of a line that is not installed never comes with victims, so it takes the
  // lowest free entry.
  wbuf_idx_t [AllocPorts-1:0] entry;

  always_comb begin
    for (int unsigned item = 0; item < Items; item++) begin
      entry[item] = free_list_i[rank[item][ListWidth-1:0]];
    end
    entry[Items] = free_list_i[0];
  end

  always_comb begin
    for (int unsigned port = 0; port < AllocPorts; port++) begin
      wb_alloc_valid_o[port] = leave_o && need[port];
      wb_alloc_o[port].idx   = entry[port];
      if (port < Items) begin
        wb_alloc_o[port].laddr = item_cmd_i[port].laddr;
        wb_alloc_o[port].part  = item_cmd_i[port].part;
      end else begin
        wb_alloc_o[port].laddr = final_cmd_i.laddr;
        wb_alloc_o[port].part  = final_cmd_i.part;
      end
    end
  end

  // QUEUE ENTRY
  always_comb begin
    cmd_o = '0;
    cmd_o.reads = item_need_i;
    for (int unsigned item = 0; item < Items; item++) begin
      cmd_o.read[item].mask  = item_cmd_i[item].mask;
      cmd_o.read[item].slots = item_cmd_i[item].slots;
      cmd_o.read[item].size  = item_cmd_i[item].size;
      cmd_o.read[item].wbuf  = entry[item];
      cmd_o.read[item].laddr = item_cmd_i[item].laddr;
    end
    cmd_o.final_valid = final_valid_i;
    cmd_o.final_cmd   = final_cmd_i;
    if (final_wbuf_i) begin
      cmd_o.final_cmd.wbuf = entry[Items];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  copy_alone_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t3_valid_i && final_valid_i && final_wbuf_i |-> item_need_i == '0);

  push_with_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_push_o |-> cmd_room_i);

  bound_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t3_valid_i |-> 32'(needed) <= 32'(bound_i));

  count_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t3_valid_i && !first_q |-> needed == needed_q);

  limit_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leave_o |-> 32'(needed) <= 32'(alloc_limit_o) && alloc_limit_o <= free_count_i);

  entries_left_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leave_o |-> 32'(needed) <= 32'(free_count_i));
`endif

endmodule
