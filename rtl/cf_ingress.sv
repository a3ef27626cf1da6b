// Upstream AXI4 slave, response ordering and dispatch.
module cf_ingress
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type tp_req_t = logic,
    parameter type comp_in_t = logic,
    parameter type maint_req_t = logic,
    parameter type ret_t = logic,
    parameter type fill_ret_t = logic,
    parameter type wdata_t = logic,
    parameter type pf_req_t = logic,
    parameter type atomic_done_t = logic,
    parameter int unsigned MshrViews = Cfg.Mshrs,  // MSHR lines compared with each request
    parameter int unsigned ReadCopies = 4,  // offer set copies, one per tag pipeline array
    localparam int unsigned UpIdWidth = Cfg.UpIdWidth,
    localparam int unsigned AddrWidth = Cfg.AddrWidth,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned SetWidth = set_width(Cfg),
    localparam int unsigned WslotWidth = index_width(Cfg.WriteSlots)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input logic [UpIdWidth-1:0] s_axi_awid_i,
    input logic [AddrWidth-1:0] s_axi_awaddr_i,
    input logic [7:0] s_axi_awlen_i,
    input logic [2:0] s_axi_awsize_i,
    input logic [1:0] s_axi_awburst_i,
    input logic s_axi_awlock_i,
    input logic [AxiUserWidth-1:0] s_axi_awuser_i,
    input logic [AtopWidth-1:0] s_axi_awatop_i,
    input logic s_axi_awvalid_i,
    output logic s_axi_awready_o,
    input logic [BeatBits-1:0] s_axi_wdata_i,
    input logic [BeatBytes-1:0] s_axi_wstrb_i,
    input logic s_axi_wlast_i,
    input logic s_axi_wvalid_i,
    output logic s_axi_wready_o,
    output logic [UpIdWidth-1:0] s_axi_bid_o,
    output logic [1:0] s_axi_bresp_o,
    output logic s_axi_bvalid_o,
    input logic s_axi_bready_i,
    input logic [UpIdWidth-1:0] s_axi_arid_i,
    input logic [AddrWidth-1:0] s_axi_araddr_i,
    input logic [7:0] s_axi_arlen_i,
    input logic [2:0] s_axi_arsize_i,
    input logic [1:0] s_axi_arburst_i,
    input logic s_axi_arlock_i,
    input logic [AxiUserWidth-1:0] s_axi_aruser_i,
    input logic s_axi_arvalid_i,
    output logic s_axi_arready_o,
    output logic [UpIdWidth-1:0] s_axi_rid_o,
    output logic [BeatBits-1:0] s_axi_rdata_o,
    output logic [1:0] s_axi_rresp_o,
    output logic s_axi_rlast_o,
    output logic s_axi_rvalid_o,
    input logic s_axi_rready_i,

    output logic                                   tp_req_valid_o,
    input  logic                                   tp_req_ready_i,
    output tp_req_t                                tp_req_o,
    output logic    [ReadCopies-1:0][SetWidth-1:0] tp_req_set_o,

    input logic [       TpStages-1:0]                    tp_busy_valid_i,
    input logic [       TpStages-1:0][LineAddrWidth-1:0] tp_busy_laddr_i,
    input logic                                          tp_grant_valid_i,   // line that T0 may
    input logic [  LineAddrWidth-1:0]                    tp_grant_laddr_i,   // grant elsewhere
    input logic [Cfg.CompEntries-1:0]                    comp_busy_valid_i,
    input logic [Cfg.CompEntries-1:0][LineAddrWidth-1:0] comp_busy_laddr_i,

    input logic [MshrViews-1:0]                    mshr_valid_i,
    input logic [MshrViews-1:0][LineAddrWidth-1:0] mshr_laddr_i,
    input logic [MshrViews-1:0]                    mshr_closing_i,
    input logic [MshrViews-1:0]                    mshr_full_i,

    output logic                              comp_valid_o,
    input  logic                              comp_ready_i,
    output comp_in_t                          comp_o,
    output logic     [1:0]                    write_path_valid_o,
    output logic     [1:0][LineAddrWidth-1:0] write_path_laddr_o,

    input logic                  wr_ack_valid_i,
    input logic [WslotWidth-1:0] wr_ack_wslot_i,
    input logic                  tp_credit_return_i,
    input logic [           1:0] mshr_credit_return_i,
    input logic                  tp_pf_credit_return_i, // from a register in the tag pipeline

    input logic         atomic_done_valid_i,  // walk completion of an atomic
    input atomic_done_t atomic_done_i,

    input logic ret_valid_i,
    input ret_t ret_i,

    input  logic      fill_ret_valid_i,
    output logic      fill_ret_ready_o,
    input  fill_ret_t fill_ret_i,

    input  logic                    wdb_rd_valid_i,
    output logic                    wdb_rd_ready_o,
    input  logic   [WslotWidth-1:0] wdb_rd_wslot_i,
    output logic                    wdb_rd_data_valid_o,
    output wdata_t                  wdb_rd_data_o,

    input logic                  wslot_release_valid_i,
    input logic [WslotWidth-1:0] wslot_release_i,

    input  logic       maint_req_valid_i,
    output logic       maint_req_ready_o,
    input  maint_req_t maint_req_i,

    input logic                                  hold_valid_i,  // no write through an MSHR entry
    input logic [    SetWidth-1:0]               hold_base_i,   // to the next sets from this

    input  logic    pf_valid_i,
    output logic    pf_ready_o,
    input  pf_req_t pf_i,

    output cf_events_t events_o
);

  localparam int unsigned QueueDepth = 16;
  localparam int unsigned EntryWidth = index_width(QueueDepth);
  localparam int unsigned RslotWidth = index_width(Cfg.ReturnSlots);
  localparam int unsigned IllegalCountWidth = 8;
  localparam int unsigned CountedWidth = QueueDepth > Cfg.ReturnSlots ? QueueDepth : Cfg.ReturnSlots;

  // At least two bits set, reduced as a tree of pairs. The form x & (x - 1) was once built
  // as a borrow chain across the 64 return slots, which made the readies miss the clock.
  function automatic logic two_set(input logic [CountedWidth-1:0] bits);
    logic [CountedWidth-1:0] any;
    logic [CountedWidth-1:0] two;
    any = bits;
    two = '0;
    for (int unsigned span = 1; span < CountedWidth; span = span * 2) begin
      for (int unsigned low = 0; low + span < CountedWidth; low = low + 2 * span) begin
        two[low] = two[low] | two[low+span] | (any[low] & any[low+span]);
        any[low] = any[low] | any[low+span];
      end
    end
    return two[0];
  endfunction

  typedef logic [LineAddrWidth-1:0] laddr_t;

  // Squeezes the slice-select bits out of a system address.
  function automatic laddr_t line_address(logic [AddrWidth-1:0] address);
    logic [AddrWidth-1:0] upper;
    logic [AddrWidth-1:0] lower;
    upper = address >> (Cfg.SliceLsb + Cfg.SliceWidth);
    lower = address & ((AddrWidth'(1) << Cfg.SliceLsb) - 1'b1);
    return LineAddrWidth'(((upper << Cfg.SliceLsb) | lower) >> LineOffsetWidth);
  endfunction

  // One or two full beats inside one line. A WRAP burst has two beats and starts on a
  // beat boundary, as AXI requires of wrapping bursts.
  function automatic logic legal_request(logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                         logic upper, logic [4:0] offset);
    logic two_beats;
    two_beats = len == 8'd1;
    return size == SizeBeat && len <= 8'd1 && burst != 2'b11
        && (burst != BurstWrap || (two_beats && offset == '0))
        && (!two_beats || (burst == BurstIncr && !upper) || burst == BurstWrap);
  endfunction

  // One beat and no lock. The location is aligned to its size, which is half the outbound
  // size for AtomicCompare, whose burst wraps when the outbound window starts below it.
  function automatic logic legal_atomic(logic [AtopWidth-1:0] atop, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst, logic lock,
                                        logic [LineOffsetWidth-1:0] offset);
    logic compare;
    logic known;
    logic [LineOffsetWidth-1:0] outbound_mask;
    logic [LineOffsetWidth-1:0] location_mask;
    compare = atop == 6'b110001;
    known = atop[5:4] == 2'b01 || atop[5:4] == 2'b10 || atop == 6'b110000 || compare;
    outbound_mask = LineOffsetWidth'((7'd1 << size) - 7'd1);
    location_mask = compare ? outbound_mask >> 1 : outbound_mask;
    return known && len == '0 && !lock && (offset & location_mask) == '0
        && (compare ? size >= 3'd1 && size <= 3'd5 : size <= 3'd3)
        && burst == ((compare && (offset & outbound_mask) != '0) ? BurstWrap : BurstIncr);
  endfunction

  function automatic atomic_t atomic_fields(logic [AtopWidth-1:0] atop, logic [2:0] size,
                                            logic [LineOffsetWidth-1:0] offset);
    atomic_t fields;
    case (atop[5:4])
      2'b01: fields.kind = AtomicStore;
      2'b10: fields.kind = AtomicLoad;
      default: fields.kind = atop[0] ? AtomicCompare : AtomicSwap;
    endcase
    fields.op = atomic_op_e'(atop[2:0]);
    fields.big_endian = atop[3];
    fields.size = size;
    fields.offset = offset;
    return fields;
  endfunction

  // R beats of an atomic's return slot less one. An illegal AtomicCompare answers half its
  // W beats, at least one, and every other illegal atomic one beat per W beat. A legal
  // atomic has one W beat and so gets one beat here without its check.
  function automatic logic [7:0] atomic_return_len(logic [AtopWidth-1:0] atop,
                                                   logic [7:0] len);
    if (atop == 6'b110001) begin
      return len == '0 ? '0 : (len - 8'd1) >> 1;
    end
    return len;
  endfunction

  logic                           accepting_q;  // out of reset and initialized
  logic                           running_q;  // out of reset
  logic                           fill_valid;
  logic                           fill_ready;
  logic                           wdb_read_valid;
  logic                           aw_fire;
  logic                           aw_legal;
  logic                           aw_atomic;
  logic                           aw_return;  // atomic with R, legal or not
  logic                           ar_fire;
  logic                           ar_legal;
  logic                           maint_fire;
  logic                           pf_fire;
  logic                           prefetch_room;
  laddr_t                         read_insert_laddr;
  logic                           read_insert_legal;
  part_t                          read_insert_part;

  logic   [       QueueDepth-1:0] queue_free;
  logic                           queue_one_free;
  logic                           queue_two_free;
  logic   [       EntryWidth-1:0] write_entry;
  logic   [       EntryWidth-1:0] read_entry;
  logic   [  Cfg.ReturnSlots-1:0] rslot_free;
  logic                           rslot_one_free;
  logic                           rslot_two_free;
  logic   [       RslotWidth-1:0] read_rslot;
  logic   [       RslotWidth-1:0] atomic_rslot;
  logic   [   Cfg.WriteSlots-1:0] wslot_free;
  logic   [       WslotWidth-1:0] wslot;

  logic                           done_valid;
  logic   [       EntryWidth-1:0] done_entry;
  logic                           done_full;
  logic                           own_read_valid;
  logic                           own_read_ready;
  logic   [       WslotWidth-1:0] own_read_slot;
  logic                           own_data_valid;
  wdata_t                         read_data;
  logic                           comp_release_valid;
  logic   [       WslotWidth-1:0] comp_release_slot;

  logic                           aw_illegal_q;
  logic                           ar_illegal_q;
  logic   [IllegalCountWidth-1:0] illegal_backlog_q;
  logic   [  IllegalCountWidth:0] illegal_total;

  // FREE SLOTS AND ENTRIES
  // Writes take the lowest free entry and reads or maintenance the highest, so both fit
  // in one cycle when two entries are free. Return slots are shared the same way, the
  // lowest to an atomic and the highest to a read.
  assign queue_one_free = |queue_free;
  assign queue_two_free = two_set(CountedWidth'(queue_free));
  assign rslot_one_free = |rslot_free;
  assign rslot_two_free = two_set(CountedWidth'(rslot_free));

  always_comb begin
    write_entry = '0;
    for (int entry = QueueDepth - 1; entry >= 0; entry--) begin
      if (queue_free[entry]) begin
        write_entry = EntryWidth'(entry);
      end
    end
    read_entry = '0;
    for (int entry = 0; entry < QueueDepth; entry++) begin
      if (queue_free[entry]) begin
        read_entry = EntryWidth'(entry);
      end
    end
    atomic_rslot = '0;
    for (int slot = Cfg.ReturnSlots - 1; slot >= 0; slot--) begin
      if (rslot_free[slot]) begin
        atomic_rslot = RslotWidth'(slot);
      end
    end
    read_rslot = '0;
    for (int slot = 0; slot < Cfg.ReturnSlots; slot++) begin
      if (rslot_free[slot]) begin
        read_rslot = RslotWidth'(slot);
      end
    end
    wslot = '0;
    for (int slot = Cfg.WriteSlots - 1; slot >= 0; slot--) begin
      if (wslot_free[slot]) begin
        wslot = WslotWidth'(slot);
      end
    end
  end

  // READY AFTER RESET
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q   <= 1'b0;
      accepting_q <= 1'b0;
    end else begin
      running_q   <= 1'b1;
      accepting_q <= init_done_i;
    end
  end

  assign fill_valid = fill_ret_valid_i && running_q;
  assign fill_ret_ready_o = fill_ready && running_q;
  assign wdb_read_valid = wdb_rd_valid_i && running_q;

  // ADDRESS CHANNELS
  // Maintenance requests take the read side of the queue, so AR waits while one is offered.
  // AW does not look at AWATOP, and AR keeps a return slot for an atomic of the same cycle.
  assign s_axi_awready_o = accepting_q && |wslot_free && queue_one_free && rslot_one_free;
  assign s_axi_arready_o = accepting_q && rslot_two_free && queue_two_free && !maint_req_valid_i;
  assign maint_req_ready_o = accepting_q && queue_two_free;

  // A prefetch takes the read insert port when neither AR nor maintenance does. Its room
  // comes from registers alone.
  assign pf_ready_o = accepting_q && prefetch_room && !maint_req_valid_i && !ar_fire;

  assign aw_fire = s_axi_awvalid_i && s_axi_awready_o;
  assign ar_fire = s_axi_arvalid_i && s_axi_arready_o;
  assign maint_fire = maint_req_valid_i && maint_req_ready_o;
  assign pf_fire = pf_valid_i && pf_ready_o;
  assign aw_atomic = s_axi_awatop_i != '0;
  assign aw_return = aw_fire && s_axi_awatop_i[5];
  assign aw_legal = aw_atomic ? legal_atomic(
      s_axi_awatop_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i, s_axi_awlock_i,
      s_axi_awaddr_i[LineOffsetWidth-1:0]
  ) : legal_request(
      s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i, s_axi_awaddr_i[5], s_axi_awaddr_i[4:0]
  );
  assign ar_legal = legal_request(
      s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i, s_axi_araddr_i[5], s_axi_araddr_i[4:0]
  );

  // REQUEST QUEUE AND DISPATCH
  // The AR address is the outer choice of the read insert mux and keeps a single level on
  // the bypass path. A prefetch is refused while maintenance is valid, so the inner choice
  // needs no handshake. Maintenance requests and prefetches are always legal.
  assign read_insert_legal = ar_legal || !ar_fire;

  always_comb begin
    if (ar_fire) begin
      read_insert_laddr = line_address(s_axi_araddr_i);
      read_insert_part  = s_axi_aruser_i;
    end else if (maint_req_valid_i) begin
      read_insert_laddr = maint_req_i.laddr;
      read_insert_part  = '0;
    end else begin
      read_insert_laddr = pf_i.laddr;
      read_insert_part  = pf_i.part;
    end
  end

  cf_ingress_queue #(
      .Cfg       (Cfg),
      .tp_req_t  (tp_req_t),
      .comp_in_t (comp_in_t),
      .Depth     (QueueDepth),
      .MshrViews (MshrViews),
      .ReadCopies(ReadCopies)
  ) u_queue (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .write_insert_valid_i   (aw_fire),
      .write_insert_legal_i   (aw_legal),
      .write_insert_entry_i   (write_entry),
      .write_insert_laddr_i   (line_address(s_axi_awaddr_i)),
      .write_insert_part_i    (s_axi_awuser_i),
      .write_insert_slot_i    (wslot),
      .write_insert_atomic_i  (aw_atomic),
      .write_insert_rslot_i   (atomic_rslot),
      .read_insert_valid_i    (ar_fire || maint_fire),
      .read_insert_legal_i    (read_insert_legal),
      .read_insert_entry_i    (read_entry),
      .read_insert_maint_i    (maint_fire),
      .read_insert_op_i       (maint_req_i.op),
      .read_insert_laddr_i    (read_insert_laddr),
      .read_insert_part_i     (read_insert_part),
      .read_insert_slot_i     (read_rslot),
      .prefetch_insert_valid_i(pf_fire),
      .free_o                 (queue_free),
      .prefetch_room_o        (prefetch_room),
      .done_valid_i           (done_valid),
      .done_entry_i           (done_entry),
      .done_full_i            (done_full),
      .tp_busy_valid_i        (tp_busy_valid_i),
      .tp_busy_laddr_i        (tp_busy_laddr_i),
      .tp_grant_valid_i       (tp_grant_valid_i),
      .tp_grant_laddr_i       (tp_grant_laddr_i),
      .hold_valid_i           (hold_valid_i),
      .hold_base_i            (hold_base_i),
      .comp_busy_valid_i      (comp_busy_valid_i),
      .comp_busy_laddr_i      (comp_busy_laddr_i),
      .mshr_valid_i           (mshr_valid_i),
      .mshr_laddr_i           (mshr_laddr_i),
      .mshr_closing_i         (mshr_closing_i),
      .mshr_full_i            (mshr_full_i),
      .tp_req_valid_o         (tp_req_valid_o),
      .tp_req_ready_i         (tp_req_ready_i),
      .tp_req_o               (tp_req_o),
      .tp_req_set_o           (tp_req_set_o),
      .tp_credit_return_i     (tp_credit_return_i),
      .mshr_credit_return_i   (mshr_credit_return_i),
      .tp_pf_credit_return_i  (tp_pf_credit_return_i),
      .own_read_valid_o       (own_read_valid),
      .own_read_ready_i       (own_read_ready),
      .own_read_slot_o        (own_read_slot),
      .own_data_valid_i       (own_data_valid),
      .own_data_line_i        (read_data.line),
      .comp_valid_o           (comp_valid_o),
      .comp_ready_i           (comp_ready_i),
      .comp_o                 (comp_o),
      .write_path_valid_o     (write_path_valid_o),
      .write_path_laddr_o     (write_path_laddr_o),
      .comp_release_valid_o   (comp_release_valid),
      .comp_release_slot_o    (comp_release_slot)
  );

  // WRITE DATA AND B
  cf_ingress_wbuf #(
      .Cfg       (Cfg),
      .wdata_t   (wdata_t),
      .QueueDepth(QueueDepth)
  ) u_wbuf (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .alloc_valid_i       (aw_fire),
      .alloc_slot_i        (wslot),
      .alloc_id_i          (s_axi_awid_i),
      .alloc_len_i         (s_axi_awlen_i),
      .alloc_upper_i       (s_axi_awaddr_i[5]),
      .alloc_illegal_i     (!aw_legal),
      .alloc_entry_i       (write_entry),
      .alloc_atomic_i      (aw_atomic),
      .alloc_fields_i      (atomic_fields(
          s_axi_awatop_i, s_axi_awsize_i, s_axi_awaddr_i[LineOffsetWidth-1:0]
      )),
      .free_o              (wslot_free),
      .wdata_i             (s_axi_wdata_i),
      .wstrb_i             (s_axi_wstrb_i),
      .wlast_i             (s_axi_wlast_i),
      .wvalid_i            (s_axi_wvalid_i),
      .wready_o            (s_axi_wready_o),
      .done_valid_o        (done_valid),
      .done_entry_o        (done_entry),
      .done_full_o         (done_full),
      .wr_ack_valid_i      (wr_ack_valid_i),
      .wr_ack_slot_i       (wr_ack_wslot_i),
      .atomic_done_valid_i (atomic_done_valid_i),
      .atomic_done_slot_i  (atomic_done_i.wslot),
      .atomic_done_error_i (atomic_done_i.error),
      .release_valid_i     (wslot_release_valid_i),
      .release_slot_i      (wslot_release_i),
      .comp_release_valid_i(comp_release_valid),
      .comp_release_slot_i (comp_release_slot),
      .mshr_read_valid_i   (wdb_read_valid),
      .mshr_read_slot_i    (wdb_rd_wslot_i),
      .mshr_data_valid_o   (wdb_rd_data_valid_o),
      .own_read_valid_i    (own_read_valid),
      .own_read_ready_o    (own_read_ready),
      .own_read_slot_i     (own_read_slot),
      .own_data_valid_o    (own_data_valid),
      .read_data_o         (read_data),
      .bid_o               (s_axi_bid_o),
      .bresp_o             (s_axi_bresp_o),
      .bvalid_o            (s_axi_bvalid_o),
      .bready_i            (s_axi_bready_i)
  );

  assign wdb_rd_ready_o = running_q;
  assign wdb_rd_data_o  = read_data;

  // READ RETURN AND R
  cf_ingress_rbuf #(
      .Cfg       (Cfg),
      .ret_t     (ret_t),
      .fill_ret_t(fill_ret_t)
  ) u_rbuf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_valid_i   ({aw_return, ar_fire}),
      .alloc_slot_i    ({atomic_rslot, read_rslot}),
      .alloc_id_i      ({s_axi_awid_i, s_axi_arid_i}),
      .alloc_len_i     ({atomic_return_len(s_axi_awatop_i, s_axi_awlen_i), s_axi_arlen_i}),
      .alloc_upper_i   ({s_axi_awaddr_i[5], s_axi_araddr_i[5]}),
      .alloc_illegal_i ({!aw_legal, !ar_legal}),
      .free_o          (rslot_free),
      .ret_valid_i     (ret_valid_i),
      .ret_i           (ret_i),
      .fill_ret_valid_i(fill_valid),
      .fill_ret_ready_o(fill_ready),
      .fill_ret_i      (fill_ret_i),
      .rid_o           (s_axi_rid_o),
      .rdata_o         (s_axi_rdata_o),
      .rresp_o         (s_axi_rresp_o),
      .rlast_o         (s_axi_rlast_o),
      .rvalid_o        (s_axi_rvalid_o),
      .rready_i        (s_axi_rready_i)
  );

  // ILLEGAL REQUEST EVENTS
  // The field checks are registered before the count, to keep the AR and AW ports off the
  // backlog adder. An illegal AW and AR can arrive together, so the second pulse is sent a
  // cycle later.
  assign illegal_total = {1'b0, illegal_backlog_q} + (IllegalCountWidth + 1)'(aw_illegal_q)
      + (IllegalCountWidth + 1)'(ar_illegal_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_illegal_q      <= 1'b0;
      ar_illegal_q      <= 1'b0;
      illegal_backlog_q <= '0;
    end else begin
      aw_illegal_q <= aw_fire && !aw_legal;
      ar_illegal_q <= ar_fire && !ar_legal;
      if (illegal_total != '0) begin
        illegal_backlog_q <= IllegalCountWidth'(illegal_total - 1'b1);
      end
    end
  end

  always_comb begin
    events_o = '0;
    events_o.illegal_request = illegal_total != '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_awvalid_i && !s_axi_awready_o |=> s_axi_awvalid_i && $stable(
      {s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i,
       s_axi_awlock_i, s_axi_awuser_i, s_axi_awatop_i}
  ));

  w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_wvalid_i && !s_axi_wready_o |=> s_axi_wvalid_i && $stable(
      {s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i}
  ));

  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s_axi_arvalid_i && !s_axi_arready_o |=> s_axi_arvalid_i && $stable(
      {s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i,
       s_axi_arlock_i, s_axi_aruser_i}
  ));

  maint_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    maint_req_valid_i && !maint_req_ready_o |=> maint_req_valid_i && $stable(
      maint_req_i
  ));

  fill_ret_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_ret_valid_i && !fill_ret_ready_o |=> fill_ret_valid_i && $stable(
      fill_ret_i
  ));

  wdb_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wdb_rd_valid_i && !wdb_rd_ready_o |=> wdb_rd_valid_i && $stable(
      wdb_rd_wslot_i
  ));

  nothing_accepted_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !accepting_q |-> !s_axi_awready_o && !s_axi_arready_o && !maint_req_ready_o && !pf_ready_o);

  prefetch_alone_on_read_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_fire |-> !ar_fire && !maint_fire);

  atomic_and_read_slots_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_return && ar_fire |-> atomic_rslot != read_rslot);

  return_slot_for_atomic :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_return |-> rslot_free[atomic_rslot]);

  illegal_backlog_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) illegal_backlog_q != '1);
`endif

endmodule
