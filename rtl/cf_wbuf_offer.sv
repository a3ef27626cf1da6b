// Registered offer of free write-back buffer entries to T3 and the pick of a reserved entry.
module cf_wbuf_offer
  import cf_pkg::*;
#(
    parameter int unsigned Entries = 16,
    parameter int unsigned Writebacks = 8,
    localparam int unsigned IdxWidth = index_width(Entries),
    localparam int unsigned CountWidth = $clog2(Entries + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [   Entries-1:0] open_next_i,    // free in the next cycle and not reserved
    input logic [CountWidth-1:0] alloc_limit_i,
    input logic                  reserve_i,

    output logic [   Entries-1:0]               free_o,
    output logic [   Entries-1:0][CountWidth-1:0] rank_o,           // offered entries below each
    output logic [CountWidth-1:0]               count_o,
    output logic [Writebacks-1:0][IdxWidth-1:0] list_o,
    output logic [   Entries-1:0]               claimed_o,        // offered and inside the limit
    output logic                                reserved_o,
    output logic [   Entries-1:0]               reserve_entry_o,
    output logic [  IdxWidth-1:0]               reserve_idx_o
);

  typedef logic [Entries-1:0] entry_mask_t;
  typedef logic [IdxWidth-1:0] idx_t;

  function automatic idx_t encode(entry_mask_t mask);
    idx_t index;
    index = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (mask[entry]) begin
        index |= idx_t'(entry);
      end
    end
    return index;
  endfunction

  function automatic entry_mask_t highest(entry_mask_t mask);
    entry_mask_t pick;
    pick = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (mask[entry] && pick == '0) begin
        pick[entry] = 1'b1;
      end
    end
    return pick;
  endfunction

  // Ones of a mask, added as a tree so that no carry ripples through all entries.
  function automatic logic [CountWidth-1:0] count_ones(entry_mask_t mask);
    logic [Entries-1:0][CountWidth-1:0] sum;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      sum[entry] = CountWidth'(mask[entry]);
    end
    for (int unsigned step = 1; step < Entries; step = 2 * step) begin
      for (int unsigned entry = 0; entry + step < Entries; entry += 2 * step) begin
        sum[entry] = sum[entry] + sum[entry+step];
      end
    end
    return sum[0];
  endfunction

  // An empty buffer offers every entry.
  function automatic logic [Entries-1:0][CountWidth-1:0] ranks_in_order();
    logic [Entries-1:0][CountWidth-1:0] ranks;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      ranks[entry] = CountWidth'(entry);
    end
    return ranks;
  endfunction

  function automatic idx_t [Writebacks-1:0] lowest_entries();
    idx_t [Writebacks-1:0] list;
    list = '0;
    for (int unsigned rank = 0; rank < Writebacks && rank < Entries; rank++) begin
      list[rank] = idx_t'(rank);
    end
    return list;
  endfunction

  localparam logic [Entries-1:0][CountWidth-1:0] ResetRanks = ranks_in_order();
  localparam idx_t [Writebacks-1:0] ResetList = lowest_entries();

  // OFFER REGISTERS
  entry_mask_t free_q;
  logic [Entries-1:0][CountWidth-1:0] free_rank_q;  // offered entries below each entry
  idx_t [Writebacks-1:0] free_list_q;
  logic [CountWidth-1:0] offer_count_q;
  entry_mask_t under_limit;  // fewer offered entries below it than the limit
  entry_mask_t claimed;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      under_limit[entry] = 32'(free_rank_q[entry]) < 32'(alloc_limit_i);
      claimed[entry] = free_q[entry] && under_limit[entry];
    end
  end

  // NEXT OFFER
  // The limit ends late, so the entries are ranked among the open ones alone and the limit
  // only corrects the ranks. It withholds exactly its number of the lowest offered entries,
  // all of them still open, so the rank of an entry drops by its own offered rank or by the
  // limit, whichever is less. Both cases are matched apart and the limit selects.
  entry_mask_t free_next;
  logic [Entries-1:0][CountWidth-1:0] open_below;  // open entries below each entry
  logic [Entries-1:0][CountWidth-1:0] free_rank_next;
  idx_t [Writebacks-1:0] free_list_next;
  logic [CountWidth-1:0] open_total;
  logic [CountWidth-1:0] open_short;  // one fewer, for a new reservation
  entry_mask_t reserve_pick;
  logic reserve_now;

  assign free_next  = open_next_i & ~claimed;
  assign open_short = open_total - 1'b1;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      open_below[entry] = count_ones(open_next_i & entry_mask_t'((64'(1) << entry) - 1));
    end
    open_total = count_ones(open_next_i);
  end

  always_comb begin
    free_list_next = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      free_rank_next[entry] = open_below[entry] -
          (under_limit[entry] ? free_rank_q[entry] : alloc_limit_i);
      for (int unsigned rank = 0; rank < Writebacks; rank++) begin
        if (free_next[entry] && (under_limit[entry] ?
            32'(open_below[entry]) == 32'(free_rank_q[entry]) + rank :
            32'(open_below[entry]) == 32'(alloc_limit_i) + rank)) begin
          free_list_next[rank] |= idx_t'(entry);
        end
      end
    end
  end

  // RESERVATION
  // The highest entry open in the next cycle is reserved, unless the limit withholds it,
  // which leaves it for the next cycle. No open entry lies above it, so the ranks below stay
  // exact and only the count and the mask leave it out. Its own slot of the list lies at
  // the count and is never taken. The limit meets the choice in one compare.
  entry_mask_t open_top;

  assign open_top = highest(open_next_i);
  assign reserve_now = reserve_i && open_top != '0 && (open_top & claimed) == '0;
  assign reserve_pick = open_top;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q        <= '1;
      free_rank_q   <= ResetRanks;
      free_list_q   <= ResetList;
      offer_count_q <= CountWidth'(Entries);
    end else begin
      free_q <= reserve_now ? free_next & ~reserve_pick : free_next;
      free_rank_q <= free_rank_next;
      free_list_q <= free_list_next;
      offer_count_q <= reserve_now ? open_short - alloc_limit_i : open_total - alloc_limit_i;
    end
  end

  assign free_o = free_q;
  assign rank_o = free_rank_q;
  assign count_o = offer_count_q;
  assign list_o = free_list_q;
  assign claimed_o = claimed;
  assign reserved_o = reserve_now;
  assign reserve_entry_o = reserve_pick;
  assign reserve_idx_o = encode(reserve_pick);

  // ASSERTIONS
`ifndef SYNTHESIS
  // Entries above a new reservation keep a rank one too high until the next cycle. They are
  // above every offered entry, where only the limit matters, and the limit never exceeds
  // the count.
  for (genvar entry = 0; entry < Entries; entry++) begin : g_offered_rank
    offered_rank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_rank_q[entry]) == $countones(
        free_q & entry_mask_t'((64'(1) << entry) - 1)
    ) || (32'(offer_count_q) == $countones(
        free_q & entry_mask_t'((64'(1) << entry) - 1)
    ) && 32'(free_rank_q[entry]) == 32'(offer_count_q) + 1));
  end

  for (genvar rank = 0; rank < Writebacks; rank++) begin : g_offered_list
    offered_list :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rank < $countones(
        free_q
    ) |-> free_q[free_list_q[rank]] && 32'(free_rank_q[free_list_q[rank]]) == rank);
  end

  withheld_free_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (claimed & ~open_next_i) == '0);

  offer_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(offer_count_q) == 32'($countones(
      free_q
  )));

  limit_within_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_limit_i <= offer_count_q);

  reservation_not_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserve_now |-> (reserve_pick & claimed) == '0 && reserve_pick != '0);
`endif

endmodule
