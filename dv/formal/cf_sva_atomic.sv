// Completions and return-slot writes of the MSHR's atomic targets, checked in simulation.
// The kind of an atomic is learnt from its write data. An AtomicStore owns no return slot, so
// a return written for it shows up as a return to a slot that no target owns.
module cf_sva_atomic #(
    parameter int unsigned Entries = 32,
    parameter int unsigned ReturnSlots = 64,
    parameter int unsigned WriteSlots = 64,
    localparam int unsigned MshrWidth = cf_pkg::index_width(Entries),
    localparam int unsigned RslotWidth = cf_pkg::index_width(ReturnSlots),
    localparam int unsigned WslotWidth = cf_pkg::index_width(WriteSlots)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic     [    Entries-1:0] valid_i,
    input logic                       req_valid_i,
    input logic                       req_target_i,
    input logic                       req_write_i,
    input logic                       req_atomic_i,
    input logic     [  MshrWidth-1:0] req_idx_i,
    input logic     [ RslotWidth-1:0] req_rslot_i,
    input logic     [ WslotWidth-1:0] req_wslot_i,
    input logic                       wdb_take_i,
    input logic     [ WslotWidth-1:0] wdb_wslot_i,
    input logic                       wdb_data_valid_i,
    input cf_pkg::atomic_kind_e       wdb_kind_i,
    input logic                       ret_take_i,
    input logic     [ RslotWidth-1:0] ret_rslot_i,
    input logic                       done_valid_i,
    input logic     [ WslotWidth-1:0] done_wslot_i
);

  import cf_pkg::*;

  // SHADOW STATE
  logic [WriteSlots-1:0] open_q;  // atomic target without its completion
  logic [WriteSlots-1:0] known_q;  // its write data has been read
  atomic_kind_e [WriteSlots-1:0] kind_q;
  logic [WriteSlots-1:0][RslotWidth-1:0] rslot_q;
  logic [WriteSlots-1:0][MshrWidth-1:0] entry_q;
  logic [WriteSlots-1:0] returned_q;
  logic [ReturnSlots-1:0] read_q;  // read target waiting for its return
  logic [Entries-1:0] valid_q;
  logic data_q;
  logic [WslotWidth-1:0] data_wslot_q;

  // KIND AND OWNER IN THIS CYCLE
  logic [WriteSlots-1:0] known;
  atomic_kind_e [WriteSlots-1:0] kind;
  logic ret_read;
  logic ret_atomic;
  logic [WslotWidth-1:0] ret_owner;
  logic freed_open;

  always_comb begin
    known = known_q;
    kind  = kind_q;
    if (wdb_data_valid_i && data_q) begin
      known[data_wslot_q] = 1'b1;
      kind[data_wslot_q]  = wdb_kind_i;
    end
    ret_read   = read_q[ret_rslot_i];
    ret_atomic = 1'b0;
    ret_owner  = '0;
    for (int unsigned slot = 0; slot < WriteSlots; slot++) begin
      if (open_q[slot] && known[slot] && kind[slot] != AtomicStore && !returned_q[slot] &&
          rslot_q[slot] == ret_rslot_i) begin
        ret_atomic = 1'b1;
        ret_owner  = WslotWidth'(slot);
      end
    end
    freed_open = 1'b0;
    for (int unsigned slot = 0; slot < WriteSlots; slot++) begin
      if (open_q[slot] && valid_q[entry_q[slot]] && !valid_i[entry_q[slot]]) freed_open = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= '0;
      known_q      <= '0;
      kind_q       <= '{default: AtomicStore};
      rslot_q      <= '0;
      entry_q      <= '0;
      returned_q   <= '0;
      read_q       <= '0;
      valid_q      <= '0;
      data_q       <= 1'b0;
      data_wslot_q <= '0;
    end else begin
      valid_q      <= valid_i;
      data_q       <= wdb_take_i;
      data_wslot_q <= wdb_wslot_i;
      known_q      <= known;
      kind_q       <= kind;
      if (ret_take_i && ret_atomic) returned_q[ret_owner] <= 1'b1;
      else if (ret_take_i && ret_read) read_q[ret_rslot_i] <= 1'b0;
      if (done_valid_i) open_q[done_wslot_i] <= 1'b0;
      if (req_valid_i && req_target_i) begin
        if (req_atomic_i) begin
          open_q[req_wslot_i]     <= 1'b1;
          known_q[req_wslot_i]    <= 1'b0;
          rslot_q[req_wslot_i]    <= req_rslot_i;
          entry_q[req_wslot_i]    <= req_idx_i;
          returned_q[req_wslot_i] <= 1'b0;
        end else if (!req_write_i) begin
          read_q[req_rslot_i] <= 1'b1;
        end
      end
    end
  end

  // One B per atomic target. One R for AtomicLoad, Swap and Compare, written by the cycle of
  // the completion, and none for AtomicStore. Every atomic target of an entry completes
  // before the entry is freed.
  atomic_b_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i |-> open_q[done_wslot_i]);

  atomic_r_once_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_i && known[done_wslot_i] && kind[done_wslot_i] != AtomicStore |->
      returned_q[done_wslot_i] || (ret_take_i && ret_atomic && ret_owner == done_wslot_i));

  atomic_kind_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i |-> known[done_wslot_i]);

  return_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ret_take_i |-> ret_read || ret_atomic);

  atomic_done_before_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !freed_open);

endmodule
