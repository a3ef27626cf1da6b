// Request queue with the same-line hold, MSHR credits and dispatch.
module cf_ingress_queue
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type tp_req_t = logic,
    parameter type comp_in_t = logic,
    parameter int unsigned Depth = 16,
    parameter int unsigned MshrViews = Cfg.Mshrs,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned RslotWidth = index_width(Cfg.ReturnSlots),
    localparam int unsigned WslotWidth = index_width(Cfg.WriteSlots),
    localparam int unsigned EntryWidth = index_width(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // writes are inserted ahead of a read or maintenance request of the same cycle
    input  logic                          write_insert_valid_i,
    input  logic      [   EntryWidth-1:0] write_insert_entry_i,
    input  logic      [LineAddrWidth-1:0] write_insert_laddr_i,
    input  part_t                         write_insert_part_i,
    input  logic      [   WslotWidth-1:0] write_insert_slot_i,
    input  logic                          read_insert_valid_i,
    input  logic      [   EntryWidth-1:0] read_insert_entry_i,
    input  logic                          read_insert_maint_i,
    input  maint_op_e                     read_insert_op_i,
    input  logic      [LineAddrWidth-1:0] read_insert_laddr_i,
    input  part_t                         read_insert_part_i,
    input  logic      [   RslotWidth-1:0] read_insert_slot_i,
    output logic      [        Depth-1:0] free_o,

    input logic                  done_valid_i,
    input logic [EntryWidth-1:0] done_entry_i,
    input logic                  done_full_i,

    input logic [       TpStages-1:0]                    tp_busy_valid_i,
    input logic [       TpStages-1:0][LineAddrWidth-1:0] tp_busy_laddr_i,
    input logic [Cfg.CompEntries-1:0]                    comp_busy_valid_i,
    input logic [Cfg.CompEntries-1:0][LineAddrWidth-1:0] comp_busy_laddr_i,

    input logic [MshrViews-1:0]                    mshr_valid_i,
    input logic [MshrViews-1:0][LineAddrWidth-1:0] mshr_laddr_i,
    input logic [MshrViews-1:0]                    mshr_closing_i,
    input logic [MshrViews-1:0]                    mshr_full_i,

    output logic    tp_req_valid_o,
    input  logic    tp_req_ready_i,
    output tp_req_t tp_req_o,

    input logic       tp_credit_return_i,
    input logic [1:0] mshr_credit_return_i,

    output logic                   own_read_valid_o,
    input  logic                   own_read_ready_i,
    output logic  [WslotWidth-1:0] own_read_slot_o,
    input  logic                   own_data_valid_i,
    input  line_t                  own_data_line_i,

    output logic     comp_valid_o,
    input  logic     comp_ready_i,
    output comp_in_t comp_o,

    output logic                  comp_release_valid_o,
    output logic [WslotWidth-1:0] comp_release_slot_o
);

  localparam int unsigned CreditWidth = $clog2(Cfg.Mshrs + 1);
  localparam logic [CreditWidth-1:0] AllCredits = CreditWidth'(Cfg.Mshrs);

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [LineAddrWidth-1:0] laddr_t;

  typedef enum logic [1:0] {
    EntryRead,
    EntryWrite,
    EntryMaint
  } entry_kind_e;

  function automatic tp_kind_e maint_kind(maint_op_e op);
    case (op)
      MaintClean: return TpClean;
      MaintInvalidate: return TpInvalidate;
      default: return TpCleanInvalidate;
    endcase
  endfunction

  // ENTRIES
  logic [Depth-1:0] valid_q;
  entry_kind_e kind_q[Depth];
  maint_op_e op_q[Depth];
  laddr_t laddr_q[Depth];
  part_t part_q[Depth];
  logic [RslotWidth-1:0] rslot_q[Depth];
  logic [WslotWidth-1:0] wslot_q[Depth];
  logic [Depth-1:0] done_q;  // every W beat has arrived
  logic [Depth-1:0] full_q;  // two beats, every strobe set
  logic [Depth-1:0] sent_q;  // on its way to the compressor
  logic [Depth-1:0] older_q[Depth];  // older entries of the same line

  logic [Depth-1:0] tp_busy_hit;
  logic [Depth-1:0] comp_busy_hit;
  logic [Depth-1:0] mshr_hit;
  logic [Depth-1:0] mshr_closing;
  logic [Depth-1:0] mshr_full;
  logic [Depth-1:0] mshr_hold;
  logic [Depth-1:0] route_comp;
  logic [Depth-1:0] eligible;
  logic [Depth-1:0] grant;
  logic [Depth-1:0] remove;
  logic [Depth-1:0] write_older;
  logic [Depth-1:0] read_older;

  logic candidate_valid;
  entry_t candidate;
  entry_t picked;
  logic offered_q;
  entry_t offered_entry_q;
  logic keep_offer;
  entry_kind_e candidate_kind;
  logic candidate_full;
  logic to_comp;
  logic takes_credit;
  logic tp_fire;

  logic [CreditWidth-1:0] credit_q;
  logic [CreditWidth:0] credit_next;

  // COMPRESSOR STAGE
  logic comp_read_q;
  logic comp_valid_q;
  entry_t comp_entry_q;
  laddr_t comp_laddr_q;
  part_t comp_part_q;
  logic [WslotWidth-1:0] comp_wslot_q;
  line_t comp_line_q;
  logic comp_stage_free;
  logic comp_start;
  logic comp_fire;

  assign free_o = ~valid_q;
  assign comp_stage_free = !comp_read_q && !comp_valid_q;

  // LINE BUSY IN THE PIPELINE OR COMPRESSOR
  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      tp_busy_hit[entry]   = 1'b0;
      comp_busy_hit[entry] = 1'b0;
      for (int unsigned stage = 0; stage < TpStages; stage++) begin
        if (tp_busy_valid_i[stage] && tp_busy_laddr_i[stage] == laddr_q[entry]) begin
          tp_busy_hit[entry] = 1'b1;
        end
      end
      for (int unsigned line = 0; line < Cfg.CompEntries; line++) begin
        if (comp_busy_valid_i[line] && comp_busy_laddr_i[line] == laddr_q[entry]) begin
          comp_busy_hit[entry] = 1'b1;
        end
      end
    end
  end

  // LINE IN AN MSHR
  // Every entry is compared with every MSHR line, so the hold is known before the choice
  // and no line multiplexer or lookup lies between the arbiter and the pipeline.
  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      mshr_hit[entry] = 1'b0;
      mshr_closing[entry] = 1'b0;
      mshr_full[entry] = 1'b0;
      for (int unsigned line = 0; line < MshrViews; line++) begin
        if (mshr_valid_i[line] && mshr_laddr_i[line] == laddr_q[entry]) begin
          mshr_hit[entry] = 1'b1;
          mshr_closing[entry] |= mshr_closing_i[line];
          mshr_full[entry] |= mshr_full_i[line];
        end
      end
    end
  end

  // CANDIDATES
  // A maintenance request waits for the line's MSHR to go, and a read or write waits only
  // while the MSHR can take no target. A full write without an MSHR goes to the compressor
  // and needs no credit.
  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      logic full_write;
      full_write = kind_q[entry] == EntryWrite && full_q[entry];
      route_comp[entry] = full_write && !mshr_hit[entry];
      mshr_hold[entry] = kind_q[entry] == EntryMaint ? mshr_hit[entry]
          : mshr_closing[entry] || mshr_full[entry];
      eligible[entry] = valid_q[entry] && !sent_q[entry] && done_q[entry]
          && older_q[entry] == '0 && !tp_busy_hit[entry] && !comp_busy_hit[entry]
          && !mshr_hold[entry] && (route_comp[entry] ? comp_stage_free
          : kind_q[entry] == EntryMaint || credit_q != '0);
    end
  end

  cf_rr_arbiter #(
      .N(Depth)
  ) u_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (eligible),
      .gnt_o   (grant),
      .accept_i(candidate_valid && !keep_offer)
  );

  always_comb begin
    picked = '0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (grant[entry]) begin
        picked = picked | EntryWidth'(entry);
      end
    end
  end

  // An offer that the pipeline did not take stays the candidate while it is eligible.
  assign keep_offer = offered_q && eligible[offered_entry_q];
  assign candidate  = keep_offer ? offered_entry_q : picked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_q       <= 1'b0;
      offered_entry_q <= '0;
    end else begin
      offered_q       <= tp_req_valid_o && !tp_req_ready_i;
      offered_entry_q <= candidate;
    end
  end

  assign candidate_valid = |eligible;
  assign candidate_kind = kind_q[candidate];
  assign candidate_full = candidate_kind == EntryWrite && full_q[candidate];

  // ROUTE
  assign to_comp = route_comp[candidate];
  assign takes_credit = candidate_kind != EntryMaint;

  // The request is offered afresh every cycle, so a hold that starts while the pipeline
  // is not ready withdraws it.
  assign tp_req_valid_o = candidate_valid && !to_comp;
  assign tp_fire = tp_req_valid_o && tp_req_ready_i;

  always_comb begin
    tp_req_o        = '0;
    tp_req_o.laddr  = laddr_q[candidate];
    tp_req_o.part   = part_q[candidate];
    tp_req_o.rslot  = rslot_q[candidate];
    tp_req_o.wslot  = wslot_q[candidate];
    tp_req_o.full   = candidate_full;
    tp_req_o.credit = takes_credit;
    case (candidate_kind)
      EntryRead: tp_req_o.kind = TpRead;
      EntryWrite: tp_req_o.kind = TpWrite;
      default: tp_req_o.kind = maint_kind(op_q[candidate]);
    endcase
  end

  assign own_read_valid_o = candidate_valid && to_comp;
  assign own_read_slot_o = wslot_q[candidate];
  assign comp_start = own_read_valid_o && own_read_ready_i;

  // CREDITS
  // Returned credits are registered before they count, because both sources decide them
  // late in the cycle. A credit that comes back one cycle late only delays a request.
  logic       tp_credit_return_q;
  logic [1:0] mshr_credit_return_q;

  assign credit_next = {1'b0, credit_q} - (CreditWidth + 1)'(tp_fire && takes_credit)
      + (CreditWidth + 1)'(tp_credit_return_q) + (CreditWidth + 1)'(mshr_credit_return_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tp_credit_return_q <= 1'b0;
      mshr_credit_return_q <= '0;
      credit_q <= AllCredits;
    end else begin
      tp_credit_return_q <= tp_credit_return_i;
      mshr_credit_return_q <= mshr_credit_return_i;
      credit_q <= credit_next[CreditWidth-1:0];
    end
  end

  // COMPRESSOR STAGE
  assign comp_fire = comp_valid_q && comp_ready_i;
  assign comp_valid_o = comp_valid_q;
  assign comp_release_valid_o = comp_fire;
  assign comp_release_slot_o = comp_wslot_q;

  always_comb begin
    comp_o        = '0;
    comp_o.laddr  = comp_laddr_q;
    comp_o.part   = comp_part_q;
    comp_o.line   = comp_line_q;
    comp_o.dirty  = 1'b1;
    comp_o.poison = 1'b0;
    comp_o.ack    = 1'b1;
    comp_o.wslot  = comp_wslot_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comp_read_q  <= 1'b0;
      comp_valid_q <= 1'b0;
      comp_entry_q <= '0;
      comp_laddr_q <= '0;
      comp_part_q  <= '0;
      comp_wslot_q <= '0;
    end else begin
      if (comp_start) begin
        comp_read_q  <= 1'b1;
        comp_entry_q <= candidate;
        comp_laddr_q <= laddr_q[candidate];
        comp_part_q  <= part_q[candidate];
        comp_wslot_q <= wslot_q[candidate];
      end else if (own_data_valid_i) begin
        comp_read_q  <= 1'b0;
        comp_valid_q <= 1'b1;
      end else if (comp_fire) begin
        comp_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (own_data_valid_i) begin
      comp_line_q <= own_data_line_i;
    end
  end

  // INSERT AND REMOVE
  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      remove[entry] = (tp_fire && candidate == EntryWidth'(entry))
          || (comp_fire && comp_entry_q == EntryWidth'(entry));
      write_older[entry] = valid_q[entry] && !remove[entry]
          && laddr_q[entry] == write_insert_laddr_i;
      read_older[entry] = (valid_q[entry] && !remove[entry]
          && laddr_q[entry] == read_insert_laddr_i)
          || (write_insert_valid_i && write_insert_entry_i == EntryWidth'(entry)
          && write_insert_laddr_i == read_insert_laddr_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      done_q  <= '0;
      full_q  <= '0;
      sent_q  <= '0;
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        older_q[entry] <= '0;
      end
    end else begin
      valid_q <= valid_q & ~remove;
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        older_q[entry] <= older_q[entry] & ~remove;
      end
      if (comp_start) begin
        sent_q[candidate] <= 1'b1;
      end
      if (done_valid_i) begin
        done_q[done_entry_i] <= 1'b1;
        full_q[done_entry_i] <= done_full_i;
      end
      if (write_insert_valid_i) begin
        valid_q[write_insert_entry_i] <= 1'b1;
        done_q[write_insert_entry_i]  <= 1'b0;
        full_q[write_insert_entry_i]  <= 1'b0;
        sent_q[write_insert_entry_i]  <= 1'b0;
        older_q[write_insert_entry_i] <= write_older;
      end
      if (read_insert_valid_i) begin
        valid_q[read_insert_entry_i] <= 1'b1;
        done_q[read_insert_entry_i]  <= 1'b1;
        full_q[read_insert_entry_i]  <= 1'b0;
        sent_q[read_insert_entry_i]  <= 1'b0;
        older_q[read_insert_entry_i] <= read_older;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_insert_valid_i) begin
      kind_q[write_insert_entry_i]  <= EntryWrite;
      op_q[write_insert_entry_i]    <= MaintClean;
      laddr_q[write_insert_entry_i] <= write_insert_laddr_i;
      part_q[write_insert_entry_i]  <= write_insert_part_i;
      rslot_q[write_insert_entry_i] <= '0;
      wslot_q[write_insert_entry_i] <= write_insert_slot_i;
    end
    if (read_insert_valid_i) begin
      kind_q[read_insert_entry_i]  <= read_insert_maint_i ? EntryMaint : EntryRead;
      op_q[read_insert_entry_i]    <= read_insert_op_i;
      laddr_q[read_insert_entry_i] <= read_insert_laddr_i;
      part_q[read_insert_entry_i]  <= read_insert_part_i;
      rslot_q[read_insert_entry_i] <= read_insert_slot_i;
      wslot_q[read_insert_entry_i] <= '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Shadow age of every entry, to check the hold without the dependency matrix.
  int unsigned age_q          [Depth];
  int unsigned age_count_q;
  logic        dispatch_held;
  logic        dispatch;
  laddr_t      dispatch_laddr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_count_q <= 0;
    end else begin
      if (write_insert_valid_i) begin
        age_q[write_insert_entry_i] <= age_count_q;
      end
      if (read_insert_valid_i) begin
        age_q[read_insert_entry_i] <= age_count_q + (write_insert_valid_i ? 1 : 0);
      end
      age_count_q <= age_count_q + (write_insert_valid_i ? 1 : 0) + (read_insert_valid_i ? 1 : 0);
    end
  end

  assign dispatch = tp_fire || comp_start;
  assign dispatch_laddr = laddr_q[candidate];

  logic lookup_hit;
  logic lookup_closing;
  logic lookup_full;

  always_comb begin
    lookup_hit = 1'b0;
    lookup_closing = 1'b0;
    lookup_full = 1'b0;
    for (int unsigned line = 0; line < MshrViews; line++) begin
      if (mshr_valid_i[line] && mshr_laddr_i[line] == dispatch_laddr) begin
        lookup_hit = 1'b1;
        lookup_closing |= mshr_closing_i[line];
        lookup_full |= mshr_full_i[line];
      end
    end
  end

  always_comb begin
    dispatch_held = lookup_closing;
    if (candidate_kind == EntryMaint && lookup_hit) begin
      dispatch_held = 1'b1;
    end
    if (candidate_kind != EntryMaint && lookup_hit && lookup_full) begin
      dispatch_held = 1'b1;
    end
    if (candidate_kind == EntryWrite && !done_q[candidate]) begin
      dispatch_held = 1'b1;
    end
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (valid_q[entry] && entry != 32'(candidate) && laddr_q[entry] == dispatch_laddr
          && age_q[entry] < age_q[candidate]) begin
        dispatch_held = 1'b1;
      end
    end
    for (int unsigned stage = 0; stage < TpStages; stage++) begin
      if (tp_busy_valid_i[stage] && tp_busy_laddr_i[stage] == dispatch_laddr) begin
        dispatch_held = 1'b1;
      end
    end
    for (int unsigned line = 0; line < Cfg.CompEntries; line++) begin
      if (comp_busy_valid_i[line] && comp_busy_laddr_i[line] == dispatch_laddr) begin
        dispatch_held = 1'b1;
      end
    end
  end

  no_dispatch_when_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch |-> !dispatch_held);

  compressor_only_without_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) comp_start |-> !lookup_hit);

  credit_for_pipeline :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tp_req_valid_o && takes_credit |-> credit_q != '0);

  credit_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_q <= AllCredits && credit_next <= {1'b0, AllCredits});

  credit_taken_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tp_fire && takes_credit |-> credit_q != '0);

  inserts_into_free_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (write_insert_valid_i |-> !valid_q[write_insert_entry_i])
      and (read_insert_valid_i |-> !valid_q[read_insert_entry_i])
      and (write_insert_valid_i && read_insert_valid_i |->
           write_insert_entry_i != read_insert_entry_i));

  done_for_waiting_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_i |-> valid_q[done_entry_i] && kind_q[done_entry_i] == EntryWrite
      && !done_q[done_entry_i]);

  own_read_returns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_data_valid_i == comp_read_q);

  comp_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    comp_valid_o && !comp_ready_i |=> comp_valid_o && $stable(
      comp_o
  ));
`endif

endmodule
