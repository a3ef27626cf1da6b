// Request queue with the same-line hold, MSHR credits and the offer register.
module cf_ingress_queue
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type tp_req_t = logic,
    parameter type comp_in_t = logic,
    parameter int unsigned Depth = 16,
    parameter int unsigned MshrViews = Cfg.Mshrs,
    parameter int unsigned ReadCopies = 4,  // one offer set per tag pipeline array
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned SetWidth = set_width(Cfg),
    localparam int unsigned RslotWidth = index_width(Cfg.ReturnSlots),
    localparam int unsigned WslotWidth = index_width(Cfg.WriteSlots),
    localparam int unsigned EntryWidth = index_width(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // writes are inserted ahead of a read or maintenance request of the same cycle
    input  logic                          write_insert_valid_i,
    input  logic                          write_insert_legal_i,     // an illegal AW takes no entry
    input  logic      [   EntryWidth-1:0] write_insert_entry_i,
    input  logic      [LineAddrWidth-1:0] write_insert_laddr_i,
    input  part_t                         write_insert_part_i,
    input  logic      [   WslotWidth-1:0] write_insert_slot_i,
    input  logic                          write_insert_atomic_i,
    input  logic      [   RslotWidth-1:0] write_insert_rslot_i,     // return slot of an atomic
    input  logic                          read_insert_valid_i,
    input  logic                          read_insert_legal_i,      // an illegal AR takes no entry
    input  logic      [   EntryWidth-1:0] read_insert_entry_i,
    input  logic                          read_insert_maint_i,
    input  maint_op_e                     read_insert_op_i,
    input  logic      [LineAddrWidth-1:0] read_insert_laddr_i,
    input  part_t                         read_insert_part_i,
    input  logic      [   RslotWidth-1:0] read_insert_slot_i,
    input  logic                          prefetch_insert_valid_i,  // on the read insert port
    output logic      [        Depth-1:0] free_o,
    output logic                          prefetch_room_o,

    input logic                  done_valid_i,
    input logic [EntryWidth-1:0] done_entry_i,
    input logic                  done_full_i,

    input logic [       TpStages-1:0]                    tp_busy_valid_i,
    input logic [       TpStages-1:0][LineAddrWidth-1:0] tp_busy_laddr_i,
    input logic                                          tp_grant_valid_i,
    input logic [  LineAddrWidth-1:0]                    tp_grant_laddr_i,
    input logic [Cfg.CompEntries-1:0]                    comp_busy_valid_i,
    input logic [Cfg.CompEntries-1:0][LineAddrWidth-1:0] comp_busy_laddr_i,

    input logic                                   hold_valid_i,  // no write through an MSHR entry
    input logic [    SetWidth-1:0]               hold_base_i,   // to the next sets from this

    input logic [MshrViews-1:0]                    mshr_valid_i,
    input logic [MshrViews-1:0][LineAddrWidth-1:0] mshr_laddr_i,
    input logic [MshrViews-1:0]                    mshr_closing_i,
    input logic [MshrViews-1:0]                    mshr_full_i,

    output logic                                   tp_req_valid_o,
    input  logic                                   tp_req_ready_i,
    output tp_req_t                                tp_req_o,
    output logic    [ReadCopies-1:0][SetWidth-1:0] tp_req_set_o,

    input logic       tp_credit_return_i,
    input logic [1:0] mshr_credit_return_i,
    input logic       tp_pf_credit_return_i,

    output logic                   own_read_valid_o,
    input  logic                   own_read_ready_i,
    output logic  [WslotWidth-1:0] own_read_slot_o,
    input  logic                   own_data_valid_i,
    input  line_t                  own_data_line_i,

    output logic     comp_valid_o,
    input  logic     comp_ready_i,
    output comp_in_t comp_o,

    output logic [1:0]                    write_path_valid_o,  // full writes bound for the
    output logic [1:0][LineAddrWidth-1:0] write_path_laddr_o,  // compressor, not yet at it

    output logic                  comp_release_valid_o,
    output logic [WslotWidth-1:0] comp_release_slot_o
);

  localparam int unsigned CreditWidth = $clog2(Cfg.Mshrs + 1);
  localparam logic [CreditWidth-1:0] AllCredits = CreditWidth'(Cfg.Mshrs);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [LineAddrWidth-1:0] laddr_t;

  typedef enum logic [1:0] {
    EntryRead,
    EntryWrite,
    EntryMaint,
    EntryPrefetch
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
  logic [Depth-1:0] atomic_q;
  logic [Depth-1:0] done_q;  // every W beat has arrived
  logic [Depth-1:0] full_q;  // two beats, every strobe set
  logic [Depth-1:0] sent_q;  // on its way to the compressor
  logic [Depth-1:0] older_q[Depth];  // entries of the same line to wait for
  logic [Depth-1:0] line_prefetch_q[Depth];  // other prefetches of the same line
  logic [Depth-1:0] prefetch;

  logic [Depth-1:0] remove;
  logic [Depth-1:0] write_older;
  logic [Depth-1:0] read_older;
  logic [Depth-1:0] read_same_line;
  logic [Depth-1:0] read_older_prefetch;
  logic [Depth-1:0] write_older_prefetch;

  logic tp_fire;
  logic withdraw;
  logic offer_valid_q;
  entry_t offer_entry_q;
  logic [Depth-1:0] offer_select_q;  // offer_entry_q, one-hot
  logic offer_comp_q;  // to the compressor stage
  logic [MshrViews-1:0] offer_mshr_q;  // MSHR entries of the line
  tp_req_t offer_q;

  logic [CreditWidth-1:0] credit_q;
  logic [CreditWidth:0] credit_next;
  logic tp_credit_return_q;
  logic [1:0] mshr_credit_return_q;

  // COMPRESSOR STAGE
  logic comp_read_q;
  logic comp_valid_q;
  entry_t comp_entry_q;
  laddr_t comp_laddr_q;
  part_t comp_part_q;
  logic [WslotWidth-1:0] comp_wslot_q;
  line_t comp_line_q;
  logic comp_start;
  logic comp_fire;

  assign free_o = ~valid_q;

  // NEXT-CYCLE HOLDS
  // The queue entries and the incoming read are compared with the lines that will be busy
  // in the next cycle. The incoming read takes the last position.
  localparam int unsigned Lines = Depth + 1;
  localparam int unsigned Incoming = Depth;

  logic [Lines-1:0][LineAddrWidth-1:0] check_laddr;
  logic [Lines-1:0] line_busy;
  logic [Lines-1:0][MshrViews-1:0] line_mshr;
  logic [Lines-1:0] mshr_hit;
  logic [Lines-1:0] mshr_closing;
  logic [Lines-1:0] mshr_full;

  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      check_laddr[entry] = laddr_q[entry];
    end
    check_laddr[Incoming] = read_insert_laddr_i;
  end

  cf_ingress_hold #(
      .Cfg      (Cfg),
      .Lines    (Lines),
      .MshrViews(MshrViews)
  ) u_hold (
      .laddr_i          (check_laddr),
      .tp_busy_valid_i  (tp_busy_valid_i),
      .tp_busy_laddr_i  (tp_busy_laddr_i),
      .grant_valid_i    (tp_grant_valid_i),
      .grant_laddr_i    (tp_grant_laddr_i),
      .comp_busy_valid_i(comp_busy_valid_i),
      .comp_busy_laddr_i(comp_busy_laddr_i),
      .mshr_valid_i     (mshr_valid_i),
      .mshr_laddr_i     (mshr_laddr_i),
      .mshr_closing_i   (mshr_closing_i),
      .mshr_full_i      (mshr_full_i),
      .busy_o           (line_busy),
      .mshr_mask_o      (line_mshr),
      .mshr_hit_o       (mshr_hit),
      .mshr_closing_o   (mshr_closing),
      .mshr_full_o      (mshr_full)
  );

  // NEXT-CYCLE ELIGIBILITY
  // Older entries are counted before this cycle's removals, because a removed line is in
  // T1 or in the compressor in the next cycle. A maintenance request waits for the line's
  // MSHR to go, and a read or write waits only while the MSHR can take no target. A full
  // write without an MSHR goes to the compressor and needs no credit. A last W beat counts
  // from the cycle after it, because the W port arrives late in the cycle.
  //
  // Whether T0 takes the offer is known late, so two cases are prepared. If the offer stays,
  // only its own entry is checked. Otherwise a new entry is picked, and that pick leaves out
  // the offered entry and counts its credit and compressor stage as used.
  //
  // A prefetch is in no older set, so an entry of its line is held while the prefetch is the
  // offer, which the pick takes as gone to T1. The mask comes from registers only.
  logic [Depth-1:0] route_comp;
  logic [Depth-1:0] ready;
  logic [Depth-1:0] eligible;
  logic [Depth-1:0] stay_ready;
  logic [CreditWidth:0] credit_free;
  logic credit_left;
  logic stay_credit_left;
  logic comp_stage_free;
  logic comp_left;
  logic stay_comp_left;
  logic [Depth-1:0] offer_select_valid;

  assign offer_select_valid = offer_valid_q ? offer_select_q : '0;

  assign credit_free = {1'b0, credit_q} + (CreditWidth + 1)'(tp_credit_return_q)
      + (CreditWidth + 1)'(mshr_credit_return_q);
  assign stay_credit_left = credit_free != '0;
  assign credit_left = credit_free > (CreditWidth + 1)'(offer_valid_q && offer_q.credit);
  assign comp_stage_free = !comp_read_q && (!comp_valid_q || comp_fire);
  assign stay_comp_left = comp_stage_free;
  assign comp_left = comp_stage_free && !(offer_valid_q && offer_comp_q);

  // Sets held ahead of an invalidate walk, counted on from the set of its next pass and
  // wrapping at the last set. Each entry registers whether its set is in the window, so the
  // distance compares stay off the pick, and the hold follows a move of the window one
  // cycle late. A new write compares its own line in its insert cycle.
  localparam int unsigned HoldSpan = walk_hold_span(Cfg);

  logic [Depth-1:0] set_held;

  function automatic logic in_window(logic [SetWidth-1:0] set);
    logic [SetWidth-1:0] ahead;
    ahead = set - hold_base_i;
    return hold_valid_i && 32'(ahead) < HoldSpan;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_held <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        if (write_insert_valid_i && write_insert_entry_i == entry_t'(entry)) begin
          set_held[entry] <= in_window(write_insert_laddr_i[LineIndexWidth+:SetWidth]);
        end else begin
          set_held[entry] <= in_window(laddr_q[entry][LineIndexWidth+:SetWidth]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      logic held;
      logic maint;
      maint = kind_q[entry] == EntryMaint;
      route_comp[entry] = kind_q[entry] == EntryWrite && full_q[entry] && !mshr_hit[entry];
      held = maint ? mshr_hit[entry] : mshr_closing[entry] || mshr_full[entry] ||
          (set_held[entry] && kind_q[entry] == EntryWrite && !route_comp[entry]);
      ready[entry] = valid_q[entry] && !sent_q[entry] && done_q[entry] && older_q[entry] == '0
          && (line_prefetch_q[entry] & offer_select_valid) == '0 && !line_busy[entry] && !held;
      eligible[entry] = ready[entry] && !(offer_valid_q && offer_select_q[entry])
          && (route_comp[entry] ? comp_left : maint || credit_left);
      stay_ready[entry] = ready[entry]
          && (route_comp[entry] ? stay_comp_left : maint || stay_credit_left);
    end
  end

  // BYPASS
  // A read or maintenance request accepted in this cycle is offered in the next one when
  // nothing in the queue is. Every queue entry of its line counts as older here, except a
  // prefetch that is not the offer. Prefetches never bypass.
  logic incoming_older;
  logic incoming_held;
  logic incoming_eligible;
  logic write_pairs_line;  // write and read side inserts of one line together
  logic write_pairs_read;  // the same, with a legal write

  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      read_same_line[entry] = valid_q[entry] && laddr_q[entry] == read_insert_laddr_i;
    end
  end

  // The write's field checks stay off the bypass, so an illegal write of the line also
  // sends the read through the queue. The legal bit reaches only the older set as data.
  assign write_pairs_line = write_insert_valid_i && write_insert_laddr_i == read_insert_laddr_i;
  assign write_pairs_read = write_pairs_line && write_insert_legal_i;
  assign incoming_older = (read_same_line & (~prefetch | offer_select_valid)) != '0
      || write_pairs_line;
  assign incoming_held = read_insert_maint_i ? mshr_hit[Incoming]
      : mshr_closing[Incoming] || mshr_full[Incoming];
  assign incoming_eligible = read_insert_valid_i && read_insert_legal_i && !incoming_older && !line_busy[Incoming]
      && !incoming_held && (read_insert_maint_i || credit_left);

  // PICK
  logic [Depth-1:0] grant;
  logic offer_hold;
  logic stay;
  logic pick;
  logic bypass;

  cf_rr_arbiter #(
      .N(Depth)
  ) u_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (eligible),
      .gnt_o   (grant),
      .accept_i(pick)
  );

  assign offer_hold = offer_valid_q && !tp_fire && !comp_start;
  assign stay = offer_hold && (stay_ready & offer_select_q) != '0;
  assign pick = !stay && eligible != '0;
  assign bypass = !stay && eligible == '0 && incoming_eligible;

  // NEXT OFFER
  // The picked entry is read through a one-hot multiplexer and the bypass takes the fields
  // of the incoming request. A staying offer keeps its fields and refreshes its MSHR mask.
  tp_req_t picked;
  entry_t picked_entry;
  logic picked_comp;
  logic [MshrViews-1:0] picked_mshr;
  logic [MshrViews-1:0] stay_mshr;

  always_comb begin
    picked = '0;
    picked_entry = '0;
    picked_comp = 1'b0;
    picked_mshr = '0;
    stay_mshr = '0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (grant[entry]) begin
        tp_req_t fields;
        fields = '0;
        fields.laddr = laddr_q[entry];
        fields.part = part_q[entry];
        fields.rslot = rslot_q[entry];
        fields.wslot = wslot_q[entry];
        fields.atomic = atomic_q[entry];
        fields.credit = kind_q[entry] != EntryMaint;
        case (kind_q[entry])
          EntryRead: fields.kind = TpRead;
          EntryWrite: fields.kind = TpWrite;
          EntryPrefetch: fields.kind = TpPrefetch;
          default: fields.kind = maint_kind(op_q[entry]);
        endcase
        picked = picked | fields;
        picked_entry = picked_entry | EntryWidth'(entry);
        picked_comp = picked_comp | route_comp[entry];
        picked_mshr = picked_mshr | line_mshr[entry];
      end
      if (offer_select_q[entry]) begin
        stay_mshr = stay_mshr | line_mshr[entry];
      end
    end
  end

  tp_req_t offer_next;
  entry_t offer_entry_next;
  logic [Depth-1:0] offer_select_next;
  logic offer_comp_next;
  logic [MshrViews-1:0] offer_mshr_next;

  always_comb begin
    offer_next = '0;
    offer_next.laddr = read_insert_laddr_i;
    offer_next.part = read_insert_maint_i ? '0 : read_insert_part_i;
    offer_next.rslot = read_insert_slot_i;
    offer_next.credit = !read_insert_maint_i;
    offer_next.kind = read_insert_maint_i ? maint_kind(read_insert_op_i) : TpRead;
    offer_entry_next = read_insert_entry_i;
    offer_select_next = Depth'(1) << read_insert_entry_i;
    offer_comp_next = 1'b0;
    offer_mshr_next = line_mshr[Incoming];
    if (stay) begin
      offer_next = offer_q;
      offer_entry_next = offer_entry_q;
      offer_select_next = offer_select_q;
      offer_comp_next = offer_comp_q;
      offer_mshr_next = stay_mshr;
    end else if (pick) begin
      offer_next = picked;
      offer_entry_next = picked_entry;
      offer_select_next = grant;
      offer_comp_next = picked_comp;
      offer_mshr_next = picked_mshr;
    end
  end

  // OFFER REGISTER
  // Each array of the tag pipeline reads its set from a copy of its own, so that no
  // select fans out to the macros of all four. The copies must not be merged.
  (* keep *) logic [ReadCopies-1:0][SetWidth-1:0] offer_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q  <= 1'b0;
      offer_entry_q  <= '0;
      offer_select_q <= '0;
      offer_comp_q   <= 1'b0;
      offer_mshr_q   <= '0;
    end else begin
      offer_valid_q  <= stay || pick || bypass;
      offer_entry_q  <= offer_entry_next;
      offer_select_q <= offer_select_next;
      offer_comp_q   <= offer_comp_next;
      offer_mshr_q   <= offer_mshr_next;
    end
  end

  always_ff @(posedge clk_i) begin
    offer_q <= offer_next;
    for (int unsigned copy = 0; copy < ReadCopies; copy++) begin
      offer_set_q[copy] <= offer_next.laddr[LineIndexWidth+:SetWidth];
    end
  end

  // OFFER
  // The closing bit of an MSHR entry of the line is set at the end of the cycle of the
  // first fill beat, so it cannot be seen a cycle ahead. It withdraws the offer from two
  // registers and no line compare.
  assign withdraw = (offer_mshr_q & mshr_closing_i) != '0;
  assign tp_req_valid_o = offer_valid_q && !offer_comp_q && !withdraw;
  assign tp_req_o = offer_q;
  assign tp_req_set_o = offer_set_q;
  assign tp_fire = tp_req_valid_o && tp_req_ready_i;

  assign own_read_valid_o = offer_valid_q && offer_comp_q;
  assign own_read_slot_o = offer_q.wslot;
  assign comp_start = own_read_valid_o && own_read_ready_i;

  // CREDITS
  // Returned credits are registered before they count, because both sources decide them
  // late in the cycle. A credit that comes back one cycle late only delays a request.
  // The credit of a dropped prefetch pass already leaves a register in the tag pipeline, so
  // it goes straight into the count and stays out of credit_free and the pick.

  assign credit_next = {1'b0, credit_q} - (CreditWidth + 1)'(tp_fire && offer_q.credit)
      + (CreditWidth + 1)'(tp_credit_return_q) + (CreditWidth + 1)'(mshr_credit_return_q)
      + (CreditWidth + 1)'(tp_pf_credit_return_i);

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

  // PREFETCH ROOM
  // A prefetch is taken only while the queue, the prefetches queued and the credits leave
  // room for demand requests. Every count is of registers.
  logic [CountWidth-1:0] free_count;
  logic [CountWidth-1:0] prefetch_count;

  always_comb begin
    free_count = '0;
    prefetch_count = '0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      prefetch[entry] = kind_q[entry] == EntryPrefetch;
      free_count += CountWidth'(!valid_q[entry]);
      prefetch_count += CountWidth'(valid_q[entry] && prefetch[entry]);
    end
  end

  assign prefetch_room_o = free_count >= CountWidth'(PrefetchMinFree)
      && prefetch_count < CountWidth'(PrefetchMaxQueued)
      && credit_q >= CreditWidth'(PrefetchMinCredits);

  // COMPRESSOR STAGE
  assign comp_fire = comp_valid_q && comp_ready_i;

  // A full write in the offer register or in its data read can wait there for the shared
  // read port, so the ECC line check sees both stages, not a fixed number of cycles.
  assign write_path_valid_o = {comp_read_q, offer_valid_q && offer_comp_q};
  assign write_path_laddr_o = {comp_laddr_q, offer_q.laddr};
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
        comp_entry_q <= offer_entry_q;
        comp_laddr_q <= offer_q.laddr;
        comp_part_q  <= offer_q.part;
        comp_wslot_q <= offer_q.wslot;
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
  // A demand entry waits for the older demand entries of its line. A prefetch waits for every
  // demand entry of its line, older or younger, so a new demand request is added to the
  // prefetches of its line and is offered first. Only entries that stay past this cycle count.
  //
  // Every accepted request is written into its free entry, and an illegal one leaves the
  // entry invalid. The field checks of AR and AW arrive late, so they reach only the valid
  // and same-line bits as data and never the write enables of the entry fields.
  logic read_insert;

  assign read_insert = read_insert_valid_i || prefetch_insert_valid_i;

  always_comb begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      logic write_same;
      logic read_same;
      remove[entry] = (tp_fire && offer_select_q[entry])
          || (comp_fire && comp_entry_q == EntryWidth'(entry));
      write_same = valid_q[entry] && !remove[entry] && laddr_q[entry] == write_insert_laddr_i;
      read_same = read_same_line[entry] && !remove[entry];
      write_older[entry] = write_same && !prefetch[entry];
      write_older_prefetch[entry] = write_same && prefetch[entry];
      read_older[entry] = (read_same && !prefetch[entry])
          || (write_pairs_read && write_insert_entry_i == EntryWidth'(entry));
      read_older_prefetch[entry] = read_same && prefetch[entry];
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
        line_prefetch_q[entry] <= '0;
      end
    end else begin
      valid_q <= valid_q & ~remove;
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        older_q[entry] <= older_q[entry] & ~remove;
        line_prefetch_q[entry] <= line_prefetch_q[entry] & ~remove;
      end
      if (comp_start) begin
        sent_q[offer_entry_q] <= 1'b1;
      end
      if (done_valid_i) begin
        done_q[done_entry_i] <= 1'b1;
        full_q[done_entry_i] <= done_full_i;
      end

      // write side
      if (write_insert_valid_i) begin
        valid_q[write_insert_entry_i] <= write_insert_legal_i;
        done_q[write_insert_entry_i] <= 1'b0;
        full_q[write_insert_entry_i] <= 1'b0;
        sent_q[write_insert_entry_i] <= 1'b0;
        older_q[write_insert_entry_i] <= write_older;
        line_prefetch_q[write_insert_entry_i] <= write_older_prefetch;
        for (int unsigned entry = 0; entry < Depth; entry++) begin
          if (write_older_prefetch[entry]) begin
            older_q[entry][write_insert_entry_i] <= write_insert_legal_i;
          end
        end
      end

      // read side, after the write of the same cycle
      if (read_insert) begin
        valid_q[read_insert_entry_i] <= read_insert_legal_i;
        done_q[read_insert_entry_i] <= 1'b1;
        full_q[read_insert_entry_i] <= 1'b0;
        sent_q[read_insert_entry_i] <= 1'b0;
        older_q[read_insert_entry_i] <= read_older;
        line_prefetch_q[read_insert_entry_i] <= read_older_prefetch;
        for (int unsigned entry = 0; entry < Depth; entry++) begin
          if (prefetch_insert_valid_i && (read_older[entry] || read_older_prefetch[entry])) begin
            line_prefetch_q[entry][read_insert_entry_i] <= 1'b1;
          end
          if (!prefetch_insert_valid_i && read_older_prefetch[entry]) begin
            older_q[entry][read_insert_entry_i] <= read_insert_legal_i;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_insert_valid_i) begin
      kind_q[write_insert_entry_i]  <= EntryWrite;
      op_q[write_insert_entry_i]    <= MaintClean;
      laddr_q[write_insert_entry_i] <= write_insert_laddr_i;
      part_q[write_insert_entry_i]  <= write_insert_part_i;
      rslot_q[write_insert_entry_i] <= write_insert_rslot_i;
      wslot_q[write_insert_entry_i] <= write_insert_slot_i;
      atomic_q[write_insert_entry_i] <= write_insert_atomic_i;
    end
    if (read_insert) begin
      if (prefetch_insert_valid_i) begin
        kind_q[read_insert_entry_i] <= EntryPrefetch;
      end else begin
        kind_q[read_insert_entry_i] <= read_insert_maint_i ? EntryMaint : EntryRead;
      end
      op_q[read_insert_entry_i]    <= read_insert_op_i;
      laddr_q[read_insert_entry_i] <= read_insert_laddr_i;
      part_q[read_insert_entry_i]  <= read_insert_part_i;
      rslot_q[read_insert_entry_i] <= prefetch_insert_valid_i ? '0 : read_insert_slot_i;
      wslot_q[read_insert_entry_i] <= '0;
      atomic_q[read_insert_entry_i] <= 1'b0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A walk checks the set of its next pass and the one after, and the hold here follows the
  // window one cycle late, so the window must lead the walk by four sets at least.
  initial begin
    assert (HoldSpan >= 4)
    else $fatal(1, "the invalidate window must lead the walk by at least four sets");
  end

  // Shadow age of every entry, to check the hold without the dependency matrix.
  // A prefetch offer may still be taken in the cycle after a demand request of its line was
  // inserted, so its check counts only the entries that were in the queue when it was loaded.
  int unsigned age_q          [Depth];
  int unsigned age_count_q;
  int unsigned offer_age_q;
  logic        dispatch_held;
  logic        dispatch;
  laddr_t      dispatch_laddr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_count_q <= 0;
      offer_age_q <= 0;
    end else begin
      if (write_insert_valid_i) begin
        age_q[write_insert_entry_i] <= age_count_q;
      end
      if (read_insert) begin
        age_q[read_insert_entry_i] <= age_count_q + (write_insert_valid_i ? 1 : 0);
      end
      age_count_q <= age_count_q + (write_insert_valid_i ? 1 : 0) + (read_insert ? 1 : 0);
      if (stay || pick) begin
        offer_age_q <= age_count_q;
      end
    end
  end

  assign dispatch = tp_fire || comp_start;
  assign dispatch_laddr = offer_q.laddr;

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

  entry_kind_e offer_kind;

  assign offer_kind = kind_q[offer_entry_q];

  always_comb begin
    dispatch_held = lookup_closing;
    if (offer_kind == EntryMaint && lookup_hit) begin
      dispatch_held = 1'b1;
    end
    if (offer_kind != EntryMaint && lookup_hit && lookup_full) begin
      dispatch_held = 1'b1;
    end
    if (offer_kind == EntryWrite && !done_q[offer_entry_q]) begin
      dispatch_held = 1'b1;
    end
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (valid_q[entry] && entry != 32'(offer_entry_q) && laddr_q[entry] == dispatch_laddr
          && !prefetch[entry]) begin
        if (offer_kind == EntryPrefetch ? age_q[entry] < offer_age_q
            : age_q[entry] < age_q[offer_entry_q]) begin
          dispatch_held = 1'b1;
        end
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

  // Same-line sets rebuilt from the shadow ages
  logic [Depth-1:0] older_expected        [Depth];
  logic [Depth-1:0] line_prefetch_expected[Depth];
  logic             line_sets_exact;
  logic             prefetch_waited_on;

  always_comb begin
    line_sets_exact = 1'b1;
    prefetch_waited_on = 1'b0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      for (int unsigned other = 0; other < Depth; other++) begin
        logic mate;
        mate = valid_q[other] && other != entry && laddr_q[other] == laddr_q[entry];
        older_expected[entry][other] = mate && !prefetch[other]
            && (prefetch[entry] || age_q[other] < age_q[entry]);
        line_prefetch_expected[entry][other] = mate && prefetch[other];
      end
      if (valid_q[entry]) begin
        if (older_q[entry] != older_expected[entry]
            || line_prefetch_q[entry] != line_prefetch_expected[entry]) begin
          line_sets_exact = 1'b0;
        end
        if ((older_q[entry] & valid_q & prefetch) != '0) begin
          prefetch_waited_on = 1'b1;
        end
      end
    end
  end

  same_line_sets_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_sets_exact);

  prefetch_in_no_older_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !prefetch_waited_on);

  prefetches_queued_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prefetch_count <= CountWidth'(PrefetchMaxQueued));

  prefetch_insert_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prefetch_insert_valid_i |-> free_count >= CountWidth'(PrefetchMinFree)
      && prefetch_count < CountWidth'(PrefetchMaxQueued)
      && credit_q >= CreditWidth'(PrefetchMinCredits));

  one_read_side_insert :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(read_insert_valid_i && prefetch_insert_valid_i));

  prefetch_insert_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prefetch_insert_valid_i |-> read_insert_legal_i);

  prefetch_leaves_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    offer_valid_q && kind_q[offer_entry_q] == EntryPrefetch |->
      offer_q.kind == TpPrefetch && offer_q.credit && !offer_comp_q);

  compressor_only_without_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) comp_start |-> !lookup_hit);

  credit_for_pipeline :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tp_req_valid_o && offer_q.credit |-> credit_q != '0);

  credit_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    credit_q <= AllCredits && credit_next <= {1'b0, AllCredits});

  credit_taken_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tp_fire && offer_q.credit |-> credit_q != '0);

  offer_names_its_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    offer_valid_q |-> valid_q[offer_entry_q] && laddr_q[offer_entry_q] == offer_q.laddr
      && !sent_q[offer_entry_q]);

  offer_select_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    offer_valid_q |-> offer_select_q == Depth'(1) << offer_entry_q);

  offer_copies_equal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    offer_valid_q |-> offer_set_q == {ReadCopies{offer_q.laddr[LineIndexWidth+:SetWidth]}});

  compressor_offer_without_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    own_read_valid_o |-> offer_mshr_q == '0 && !withdraw);

  inserts_into_free_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (write_insert_valid_i |-> !valid_q[write_insert_entry_i])
      and (read_insert |-> !valid_q[read_insert_entry_i])
      and (write_insert_valid_i && read_insert |->
           write_insert_entry_i != read_insert_entry_i));

  atomic_never_to_compressor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    offer_valid_q && offer_comp_q |-> !atomic_q[offer_entry_q]);

  atomic_only_as_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tp_req_valid_o && tp_req_o.atomic |-> tp_req_o.kind == TpWrite && tp_req_o.credit
      && kind_q[offer_entry_q] == EntryWrite);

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
