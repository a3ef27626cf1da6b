`include "cf_typedef.svh"

// Testbench code runs on clock edges with blocking updates of its own state,
// reads structs field by field, uses the reset as a checker enable and mixes
// integer counters with slot and address vectors.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
module tb_cf_ingress;
  import cf_pkg::*;

  localparam cf_cfg_t Cfg = CfTestCfg;
  `CF_TYPEDEF_ALL(Cfg)

  localparam int unsigned UpIdWidth = Cfg.UpIdWidth;
  localparam int unsigned AddrWidth = Cfg.AddrWidth;
  localparam int unsigned LineAddrWidth = line_addr_width(Cfg);
  localparam int unsigned SetWidth = set_width(Cfg);
  localparam int unsigned WslotWidth = index_width(Cfg.WriteSlots);
  localparam int unsigned CompEntries = Cfg.CompEntries;
  localparam int unsigned ForeignMshrs = 2;
  localparam int unsigned VisMshrs = Cfg.Mshrs + 8;
  localparam int unsigned PipeSlots = 4;  // busy slots of ingress ops, one more for foreign ops
  localparam int unsigned ForeignSlot = TpStages - 1;
  localparam int unsigned BusyCycles = 4;  // cycles after the T0 handshake an op shows in busy
  localparam int unsigned T3Offset = 3;
  localparam int unsigned RawRetOffset = 5;  // T0 handshake to ret, raw or zero line
  localparam int unsigned CompRetOffset = 8;  // T0 handshake to the lower half, compressed
  localparam int unsigned RawLatency = 7;
  localparam int unsigned CompLatency = 10;
  localparam int unsigned CompUpperLatency = 11;
  localparam int unsigned UtilizationTarget = 90;
  localparam int unsigned WatchdogCycles = 10000;
  localparam int unsigned MessageLimit = 10;
  localparam int unsigned DefaultOps = 4000;
  localparam int unsigned QueueEntries = 16;  // request queue of the unit
  localparam int unsigned WalkHoldCycles = 300;
  localparam int unsigned HoldSpan = Cfg.Sets / 2 < 16 ? Cfg.Sets / 2 : 16;  // sets in the window
  localparam realtime ClockPeriod = 3.125ns;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [UpIdWidth-1:0] id_t;

  typedef enum int {
    CheckHandshake,
    CheckReady,
    CheckWready,
    CheckROrder,
    CheckRData,
    CheckRErrorData,
    CheckRResp,
    CheckRLast,
    CheckRInterleave,
    CheckBOrder,
    CheckBResp,
    CheckBEarly,
    CheckDispatchOrder,
    CheckDispatchField,
    CheckIllegalDispatch,
    CheckHold,
    CheckCredit,
    CheckSlot,
    CheckCompData,
    CheckMergeData,
    CheckWdbPort,
    CheckLatency,
    CheckUtilization,
    CheckInit,
    CheckReset,
    CheckEvents,
    CheckPrefetchReady,
    CheckPrefetchCase,
    CheckUnknown,
    CheckWatchdog,
    CheckAtomicDispatch,
    CheckAtomicFields,
    CheckAtomicData,
    CheckAtomicCase,
    CheckWalkHold,
    CheckCount
  } check_e;

  typedef enum int {
    OpRead,
    OpWrite,
    OpMaint,
    OpPrefetch
  } op_kind_e;

  typedef enum int {
    LineRaw,
    LineCompressed,
    LineRandom
  } line_kind_e;

  typedef enum int {
    EntryFilling,
    EntryClosing,
    EntryWalking,
    EntryHandoff
  } entry_state_e;

  typedef enum int {
    ForeignBusy,
    ForeignComp,
    ForeignMshr
  } foreign_kind_e;

  // Request as the master presents it
  typedef struct {
    id_t id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    part_t user;
    logic [AtopWidth-1:0] atop;
    int unsigned strobe_mode;  // 0 all set, 1 random, 2 none
  } axi_req_t;

  typedef struct {
    beat_t data;
    logic [BeatBytes-1:0] strb;
    logic last;
  } w_beat_t;

  typedef struct {
    maint_op_e op;
    laddr_t laddr;
  } maint_item_t;

  typedef struct {
    laddr_t laddr;
    part_t  part;
  } pf_item_t;

  // Reference record of one accepted request
  typedef struct {
    op_kind_e kind;
    id_t id;
    addr_t addr;
    int unsigned len;
    logic [1:0] burst;
    part_t user;
    bit legal;
    laddr_t laddr;
    maint_op_e maint;
    longint unsigned accept_cycle;
    int unsigned beats_in;
    bit data_done;
    bit full;
    line_t data;
    strb_t strb;
    bit dispatched;
    longint unsigned dispatch_cycle;
    int unsigned slot;
    bit via_comp;
    bit acked;
    line_t rdata;
    logic [1:0] have;
    logic [1:0] err;
    bit from_fill;
    int unsigned beats_out;
    longint unsigned first_r_cycle;
    bit done;
    logic [AtopWidth-1:0] atop;
    logic [2:0] size;
    bit atomic;  // legal atomic
    int unsigned rlen;  // R beats less one
    int unsigned rslot;
    int unsigned owed;  // responses still to come, R and B
    bit b_error;
  } op_t;

  typedef struct {
    int seq;
    laddr_t laddr;
    tp_kind_e kind;
    longint unsigned handshake;
    int unsigned slot;
    logic full;
  } pipe_op_t;

  typedef struct {
    int id;
    laddr_t laddr;
    entry_state_e state;
    longint unsigned fill_cycle;
    longint unsigned close_cycle;
    bit error;
    int unsigned count;
    int unsigned pending;
    int unsigned view;  // row of the MSHR table, fixed for the entry's life as in cf_mshr
  } entry_t;

  typedef struct {
    int entry;
    int seq;
    bit write;
    int unsigned slot;
  } target_t;

  typedef struct {
    int seq;
    int entry;
    int unsigned slot;
    line_t line;
    bit error;
  } port_item_t;

  typedef struct {
    laddr_t laddr;
    longint unsigned end_cycle;
    bit ack;
    int seq;
  } comp_entry_t;

  typedef struct {
    int seq;
    logic [1:0] halves;
    line_t line;
    bit error;
    int unsigned slot;
  } ret_plan_t;

  typedef struct {
    foreign_kind_e kind;
    laddr_t laddr;
    bit closing;
    bit full;
    longint unsigned end_cycle;
  } foreign_t;

  typedef struct packed {
    logic valid;
    logic [SetWidth-1:0] base;
  } window_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n = 1'b1;  // falls at time 0, so the asynchronous reset sees an edge from any start
  logic init_done;
  longint unsigned cycle;
  longint unsigned last_progress;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // DUT SIGNALS
  id_t awid;
  addr_t awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  part_t awuser;
  logic [AtopWidth-1:0] awatop;
  logic awvalid;
  logic awready;
  beat_t wdata;
  logic [BeatBytes-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  id_t bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  id_t arid;
  addr_t araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  part_t aruser;
  logic arvalid;
  logic arready;
  id_t rid;
  beat_t rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  logic tp_req_valid;
  logic tp_req_ready;
  tp_req_t tp_req;
  logic [TpStages-1:0] tp_busy_valid;
  logic [TpStages-1:0][LineAddrWidth-1:0] tp_busy_laddr;
  logic [CompEntries-1:0] comp_busy_valid;
  logic [CompEntries-1:0][LineAddrWidth-1:0] comp_busy_laddr;
  localparam int unsigned LookupLines = VisMshrs + ForeignMshrs;
  logic [LookupLines-1:0] lookup_valid;
  logic [LookupLines-1:0][LineAddrWidth-1:0] lookup_laddr;
  logic [LookupLines-1:0] lookup_closing;
  logic [LookupLines-1:0] lookup_full;
  logic comp_valid;
  logic comp_ready;
  comp_in_t comp_data;
  logic wr_ack_valid;
  logic [WslotWidth-1:0] wr_ack_wslot;
  logic tp_credit_return;
  logic [1:0] mshr_credit_return;
  logic ret_valid;
  ret_t ret;
  logic fill_ret_valid;
  logic fill_ret_ready;
  fill_ret_t fill_ret;
  logic wdb_rd_valid;
  logic wdb_rd_ready;
  logic [WslotWidth-1:0] wdb_rd_wslot;
  logic wdb_rd_data_valid;
  wdata_t wdb_rd_data;
  logic wslot_release_valid;
  logic [WslotWidth-1:0] wslot_release;
  logic maint_valid;
  logic maint_ready;
  maint_req_t maint_req;
  logic pf_valid;
  logic pf_ready;
  pf_req_t pf_req;
  logic tp_pf_credit_return;
  logic atomic_done_valid;
  atomic_done_t atomic_done;
  cf_events_t events;
  logic hold_valid;
  logic [SetWidth-1:0] hold_base;

  cf_ingress #(
      .Cfg        (Cfg),
      .tp_req_t   (tp_req_t),
      .comp_in_t  (comp_in_t),
      .maint_req_t(maint_req_t),
      .ret_t      (ret_t),
      .fill_ret_t (fill_ret_t),
      .wdata_t    (wdata_t),
      .pf_req_t     (pf_req_t),
      .atomic_done_t(atomic_done_t),
      .MshrViews    (LookupLines)
  ) u_ingress (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .init_done_i          (init_done),
      .s_axi_awid_i         (awid),
      .s_axi_awaddr_i       (awaddr),
      .s_axi_awlen_i        (awlen),
      .s_axi_awsize_i       (awsize),
      .s_axi_awburst_i      (awburst),
      .s_axi_awlock_i       (awlock),
      .s_axi_awuser_i       (awuser),
      .s_axi_awatop_i       (awatop),
      .s_axi_awvalid_i      (awvalid),
      .s_axi_awready_o      (awready),
      .s_axi_wdata_i        (wdata),
      .s_axi_wstrb_i        (wstrb),
      .s_axi_wlast_i        (wlast),
      .s_axi_wvalid_i       (wvalid),
      .s_axi_wready_o       (wready),
      .s_axi_bid_o          (bid),
      .s_axi_bresp_o        (bresp),
      .s_axi_bvalid_o       (bvalid),
      .s_axi_bready_i       (bready),
      .s_axi_arid_i         (arid),
      .s_axi_araddr_i       (araddr),
      .s_axi_arlen_i        (arlen),
      .s_axi_arsize_i       (arsize),
      .s_axi_arburst_i      (arburst),
      .s_axi_arlock_i       (arlock),
      .s_axi_aruser_i       (aruser),
      .s_axi_arvalid_i      (arvalid),
      .s_axi_arready_o      (arready),
      .s_axi_rid_o          (rid),
      .s_axi_rdata_o        (rdata),
      .s_axi_rresp_o        (rresp),
      .s_axi_rlast_o        (rlast),
      .s_axi_rvalid_o       (rvalid),
      .s_axi_rready_i       (rready),
      .tp_req_valid_o       (tp_req_valid),
      .tp_req_ready_i       (tp_req_ready),
      .tp_req_o             (tp_req),
      .tp_busy_valid_i      (tp_busy_valid),
      .tp_busy_laddr_i      (tp_busy_laddr),
      .tp_grant_valid_i     (1'b0),
      .tp_grant_laddr_i     ('0),
      .comp_busy_valid_i    (comp_busy_valid),
      .comp_busy_laddr_i    (comp_busy_laddr),
      .mshr_valid_i         (lookup_valid),
      .mshr_laddr_i         (lookup_laddr),
      .mshr_closing_i       (lookup_closing),
      .mshr_full_i          (lookup_full),
      .comp_valid_o         (comp_valid),
      .comp_ready_i         (comp_ready),
      .comp_o               (comp_data),
      .wr_ack_valid_i       (wr_ack_valid),
      .wr_ack_wslot_i       (wr_ack_wslot),
      .tp_credit_return_i   (tp_credit_return),
      .mshr_credit_return_i (mshr_credit_return),
      .tp_pf_credit_return_i(tp_pf_credit_return),
      .atomic_done_valid_i  (atomic_done_valid),
      .atomic_done_i        (atomic_done),
      .ret_valid_i          (ret_valid),
      .ret_i                (ret),
      .fill_ret_valid_i     (fill_ret_valid),
      .fill_ret_ready_o     (fill_ret_ready),
      .fill_ret_i           (fill_ret),
      .wdb_rd_valid_i       (wdb_rd_valid),
      .wdb_rd_ready_o       (wdb_rd_ready),
      .wdb_rd_wslot_i       (wdb_rd_wslot),
      .wdb_rd_data_valid_o  (wdb_rd_data_valid),
      .wdb_rd_data_o        (wdb_rd_data),
      .wslot_release_valid_i(wslot_release_valid),
      .wslot_release_i      (wslot_release),
      .maint_req_valid_i    (maint_valid),
      .maint_req_ready_o    (maint_ready),
      .maint_req_i          (maint_req),
      .hold_valid_i         (hold_valid),
      .hold_base_i          (hold_base),
      .pf_valid_i           (pf_valid),
      .pf_ready_o           (pf_ready),
      .pf_i                 (pf_req),
      .events_o             (events)
  );

  // MSHR LOOKUP
  // The table is written with nonblocking assignments only, so the answer seen by the
  // unit at a clock edge is the one of the cycle that ends there.
  logic [VisMshrs-1:0] vis_valid;
  logic [VisMshrs-1:0] vis_closing;
  logic [VisMshrs-1:0] vis_full;
  laddr_t vis_laddr[VisMshrs];
  logic [ForeignMshrs-1:0] fvis_valid;
  logic [ForeignMshrs-1:0] fvis_closing;
  logic [ForeignMshrs-1:0] fvis_full;
  laddr_t fvis_laddr[ForeignMshrs];

  // The unit compares its requests with every line of the table.
  always_comb begin
    for (int i = 0; i < VisMshrs; i++) begin
      lookup_valid[i] = vis_valid[i];
      lookup_laddr[i] = vis_laddr[i];
      lookup_closing[i] = vis_closing[i];
      lookup_full[i] = vis_full[i];
    end
    for (int i = 0; i < ForeignMshrs; i++) begin
      lookup_valid[VisMshrs+i] = fvis_valid[i];
      lookup_laddr[VisMshrs+i] = fvis_laddr[i];
      lookup_closing[VisMshrs+i] = fvis_closing[i];
      lookup_full[VisMshrs+i] = fvis_full[i];
    end
  end

  // KNOBS
  int unsigned ar_valid_percent;
  int unsigned aw_valid_percent;
  int unsigned w_valid_percent;
  int unsigned r_ready_percent;
  int unsigned b_ready_percent;
  int unsigned maint_valid_percent;
  int unsigned pf_valid_percent;
  int unsigned pf_withdraw_percent;  // a waiting prefetch is taken back, as on a quiet input
  int unsigned prefetch_percent;  // share of prefetches in the random phases
  int unsigned tp_ready_percent;
  int unsigned comp_ready_percent;
  int unsigned fill_valid_percent;
  int unsigned wdb_valid_percent;
  int unsigned hit_percent;
  int unsigned ret_error_percent;
  int unsigned fill_error_percent;
  int unsigned atomic_percent;  // share of atomics among the writes of the random phases
  int unsigned fill_delay_min;
  int unsigned fill_delay_max;
  int unsigned comp_delay_min;
  int unsigned comp_delay_max;
  line_kind_e line_kind;
  longint unsigned w_block_until;
  longint unsigned credit_hold_until;  // credit returns are held back before this cycle

  // STIMULUS QUEUES
  axi_req_t ar_todo[$];
  axi_req_t aw_todo[$];
  w_beat_t w_todo[$];
  maint_item_t maint_todo[$];
  pf_item_t pf_todo[$];

  // REFERENCE STATE
  op_t ops[$];
  int undispatched[$];  // legal requests in acceptance order
  int read_order[$];
  int write_order[$];
  int w_owed[$];
  line_t image[laddr_t];
  int wslot_owner[Cfg.WriteSlots];
  int r_burst_seq;
  int unsigned ops_open;
  int unsigned credits_out;
  int unsigned credits_max;
  int unsigned illegal_accepted;
  int unsigned illegal_events;
  int unsigned illegal_pairs;  // illegal AW and AR accepted together
  longint unsigned init_cycle;
  longint unsigned first_ar_cycle;
  longint unsigned first_aw_cycle;

  // PREVIOUS-CYCLE OUTPUTS
  logic prev_rvalid;
  logic prev_rready;
  id_t prev_rid;
  beat_t prev_rdata;
  logic [1:0] prev_rresp;
  logic prev_rlast;
  logic prev_bvalid;
  logic prev_bready;
  id_t prev_bid;
  logic [1:0] prev_bresp;
  logic prev_comp_valid;
  logic prev_comp_ready;
  comp_in_t prev_comp;

  // MODEL STATE
  pipe_op_t pipe[$];
  entry_t entries[$];
  target_t targets[$];
  port_item_t fill_todo[$];
  port_item_t wdb_todo[$];
  comp_entry_t comp_q[$];
  foreign_t foreign_q[$];
  ret_plan_t ret_plan[longint unsigned];
  int ack_todo[$];
  int atomic_done_todo[$];
  int unsigned release_todo[$];
  int unsigned tp_credit_todo;
  int unsigned mshr_credit_todo;
  int unsigned pf_credit_todo;
  int unsigned returns_before;  // tp and MSHR credits returned in the cycle before
  bit accepting_model;
  int next_entry_id;
  int wdb_expect_seq;
  bit wdb_expect;
  window_t window_seen[2];  // hold inputs one and two cycles back
  window_t hold_history[longint unsigned];  // by cycle, while the window moves
  bit keep_history;
  bit window_moving;  // static, so that the forked mover sees the change
  bit window_stopped;

  // COUNTERS
  int unsigned error_count[CheckCount];
  int unsigned total_errors;
  longint unsigned rng_state;
  int unsigned reads_checked;
  int unsigned writes_checked;
  int unsigned illegal_checked;
  int unsigned maint_checked;
  int unsigned merges_checked;
  int unsigned comp_writes;
  int unsigned full_merges;
  int unsigned held_cycles;
  int unsigned hold_seen[5];
  int unsigned same_line_pairs;
  int unsigned r_beats;
  int unsigned b_count;
  bit measure;
  longint unsigned measure_first;
  longint unsigned measure_last;
  int unsigned measure_beats;
  int unsigned utilization_x10;
  int unsigned pf_checked;
  int unsigned pf_dropped;
  int unsigned pf_allocated;
  int unsigned pf_refused_ar;
  int unsigned pf_refused_maint;
  int unsigned pf_refused_entries;
  int unsigned pf_refused_queued;
  int unsigned pf_refused_credits;
  int unsigned pf_taken_at_entries;
  int unsigned pf_taken_at_queued;
  int unsigned pf_taken_at_credits;
  int unsigned returns_together;
  int unsigned atomics_accepted;
  int unsigned atomics_illegal;
  int unsigned atomic_fields_checked;
  int unsigned atomic_r_checked;
  int unsigned atomic_b_checked;
  int unsigned atomic_illegal_r_checked;
  int unsigned atomic_done_with_ack;
  int unsigned atomic_ar_pairs;
  int unsigned atomic_ar_pairs_same_id;
  int unsigned aw_held_on_return;  // cycles AW waited for a return slot alone
  int unsigned ar_held_on_return;  // cycles AR waited with one return slot free
  int unsigned walk_hold_others;  // write offers of other sets while a window was valid
  int unsigned walk_hold_released;  // writes held by the window and let go by its moves
  int unsigned walk_hold_moves;

  // REPORTING
  function automatic void fail(check_e kind, string text);
    error_count[kind]++;
    total_errors++;
    if (error_count[kind] <= MessageLimit) begin
      $error("%s at cycle %0d: %s", kind.name(), cycle, text);
    end
  endfunction

  function automatic void progress();
    last_progress = cycle;
  endfunction

  // RANDOM NUMBERS
  function automatic logic [31:0] rand32();
    logic [63:0] product;
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    product = rng_state * 64'h2545_f491_4f6c_dd1d;
    return product[63:32];
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    if (limit == 0) begin
      return 0;
    end
    return rand32() % limit;
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + rand_below(high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int unsigned i = 0; i < BeatBits / 32; i++) begin
      value[i*32+:32] = rand32();
    end
    return value;
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int unsigned i = 0; i < LineWords; i++) begin
      value[i*WordBits+:WordBits] = rand32();
    end
    return value;
  endfunction

  // ADDRESSES
  function automatic laddr_t line_of(addr_t addr);
    logic [63:0] wide;
    logic [63:0] low;
    logic [63:0] high;
    wide = 64'(addr);
    low  = (wide & ((64'd1 << Cfg.SliceLsb) - 1)) >> LineOffsetWidth;
    high = wide >> (Cfg.SliceLsb + Cfg.SliceWidth);
    return laddr_t'((high << (Cfg.SliceLsb - LineOffsetWidth)) | low);
  endfunction

  function automatic addr_t addr_of(laddr_t laddr, logic upper, logic [4:0] offset);
    logic [63:0] wide;
    logic [63:0] low;
    logic [63:0] high;
    logic [63:0] slice;
    wide  = 64'(laddr);
    low   = wide & ((64'd1 << (Cfg.SliceLsb - LineOffsetWidth)) - 1);
    high  = wide >> (Cfg.SliceLsb - LineOffsetWidth);
    slice = 64'(rand_below(1 << Cfg.SliceWidth));
    return addr_t'((high << (Cfg.SliceLsb + Cfg.SliceWidth)) | (slice << Cfg.SliceLsb) |
                   (low << LineOffsetWidth) | (64'(upper) << 5) | 64'(offset));
  endfunction

  function automatic bit is_legal(addr_t addr, int unsigned len, logic [2:0] size,
                                  logic [1:0] burst);
    if (size != SizeBeat) return 1'b0;
    if (len > 1) return 1'b0;
    if (burst == 2'b11) return 1'b0;
    if (burst == BurstFixed && len == 1) return 1'b0;
    if (burst == BurstIncr && len == 1 && addr[5]) return 1'b0;
    if (burst == BurstWrap && (len != 1 || addr[4:0] != '0)) return 1'b0;
    return 1'b1;
  endfunction

  // Legal atomic forms, as the interface note gives them
  function automatic bit atomic_legal(axi_req_t req);
    int unsigned bytes;
    int unsigned offset;
    bytes  = 1 << req.size;
    offset = req.addr[5:0];
    if (req.len != 0 || req.lock) return 1'b0;
    if (req.atop[5:4] == 2'b01 || req.atop[5:4] == 2'b10 || req.atop == 6'b110000) begin
      return bytes <= 8 && offset % bytes == 0 && req.burst == BurstIncr;
    end
    if (req.atop == 6'b110001) begin
      if (bytes < 2 || bytes > 32 || offset % (bytes / 2) != 0) return 1'b0;
      return req.burst == (offset % bytes == 0 ? BurstIncr : BurstWrap);
    end
    return 1'b0;
  endfunction

  function automatic bit write_legal(axi_req_t req);
    if (req.atop == 0) return is_legal(req.addr, req.len, req.size, req.burst);
    return atomic_legal(req);
  endfunction

  // R beats of an atomic with AWATOP[5] set
  function automatic int unsigned atomic_r_beats(axi_req_t req, bit legal);
    if (legal) return 1;
    if (req.atop == 6'b110001) return (req.len + 1) / 2 == 0 ? 1 : (req.len + 1) / 2;
    return req.len + 1;
  endfunction

  function automatic int unsigned half_of(op_t op, int unsigned beat);
    if (op.len == 0) return op.addr[5];
    if (op.burst == BurstWrap) return op.addr[5] ^ beat[0];
    return beat;
  endfunction

  // LINE POOL
  laddr_t pool[$];

  function automatic void make_pool(int unsigned size);
    laddr_t base;
    pool = {};
    base = rand32();
    for (int unsigned i = 0; i < size; i++) begin
      // Neighbours share a super-block and some lines differ only in the tag.
      if (i % 4 != 0) pool.push_back(base + laddr_t'(i % 4));
      else if (i % 8 == 4) pool.push_back(base ^ (laddr_t'(1) << (LineAddrWidth - 1)));
      else begin
        base = rand32();
        pool.push_back(base);
      end
    end
  endfunction

  function automatic laddr_t pool_line();
    return pool[rand_below(pool.size())];
  endfunction

  function automatic line_t line_image(laddr_t laddr);
    if (!image.exists(laddr)) image[laddr] = random_line();
    return image[laddr];
  endfunction

  // REQUEST GENERATORS
  function automatic axi_req_t legal_req(laddr_t laddr, int unsigned len);
    axi_req_t req;
    logic upper;
    req.id = id_t'(rand_below(16));
    req.len = 8'(len);
    req.size = SizeBeat;
    req.lock = chance(10);
    req.user = part_t'(rand_below(Partitions));
    req.strobe_mode = 1;
    req.atop = '0;
    upper = rand_below(2);
    if (len == 0) begin
      req.burst = chance(50) ? BurstFixed : BurstIncr;
    end else if (chance(50)) begin
      req.burst = BurstIncr;
      upper = 1'b0;
    end else begin
      req.burst = BurstWrap;
    end
    // a wrapping burst starts on a beat boundary
    req.addr = addr_of(laddr, upper, req.burst == BurstWrap ? 5'd0 : 5'(rand_below(32)));
    return req;
  endfunction

  function automatic axi_req_t illegal_req(laddr_t laddr);
    axi_req_t req;
    req = legal_req(laddr, rand_below(2));
    case (rand_below(
        4
    ))
      0: begin
        req.size = 3'(rand_below(5));
        if (chance(30)) req.size = 3'(6 + rand_below(2));
      end
      1: begin
        req.len   = chance(80) ? 8'(rand_range(2, 7)) : 8'(rand_range(8, 255));
        req.burst = chance(50) ? BurstIncr : BurstWrap;
      end
      2: begin
        req.len = 8'd1;
        req.burst = BurstIncr;
        req.addr[5] = 1'b1;
      end
      default: begin
        req.len   = 8'd1;
        req.burst = BurstFixed;
      end
    endcase
    return req;
  endfunction

  // Kind 0 AtomicStore, 1 AtomicLoad, 2 AtomicSwap, 3 AtomicCompare
  function automatic logic [AtopWidth-1:0] atop_of(int unsigned kind);
    case (kind)
      0: return {2'b01, 4'(rand_below(16))};
      1: return {2'b10, 4'(rand_below(16))};
      2: return 6'b110000;
      default: return 6'b110001;
    endcase
  endfunction

  // An atomic with the burst that its size and offset call for, legal when the size and
  // offset are.
  function automatic axi_req_t atomic_req(laddr_t laddr, logic [AtopWidth-1:0] atop,
                                          int unsigned size, int unsigned offset);
    axi_req_t req;
    req.id = id_t'(rand_below(16));
    req.len = 8'd0;
    req.size = 3'(size);
    req.lock = 1'b0;
    req.user = part_t'(rand_below(Partitions));
    req.atop = atop;
    req.strobe_mode = chance(50) ? 1 : 2;
    req.addr = addr_of(laddr, offset[5], offset[4:0]);
    req.burst = atop == 6'b110001 && offset % (1 << size) != 0 ? BurstWrap : BurstIncr;
    return req;
  endfunction

  function automatic axi_req_t legal_atomic_req(laddr_t laddr);
    int unsigned kind;
    int unsigned size;
    int unsigned location;
    kind = rand_below(4);
    size = kind == 3 ? rand_range(1, 5) : rand_below(4);
    location = kind == 3 ? (1 << size) / 2 : 1 << size;
    return atomic_req(laddr, atop_of(kind), size, rand_below(64) / location * location);
  endfunction

  // One field of a legal atomic made wrong
  function automatic axi_req_t illegal_atomic_req(laddr_t laddr);
    axi_req_t req;
    req = legal_atomic_req(laddr);
    case (rand_below(
        6
    ))
      0: req.len = chance(70) ? 8'(rand_range(1, 3)) : 8'(rand_range(4, 255));
      1: req.lock = 1'b1;
      2: req.burst = chance(50) ? BurstFixed : 2'b11;
      3: req.size = req.atop == 6'b110001 ? (chance(50) ? 3'd0 : 3'(rand_range(6, 7)))
          : 3'(rand_range(4, 7));
      4: req.addr[0] = 1'b1;
      default: begin
        req.atop = 6'(rand_range(1, 63));
        while (req.atop[5:4] == 2'b01 || req.atop[5:4] == 2'b10 || req.atop == 6'b110000
               || req.atop == 6'b110001) begin
          req.atop = 6'(rand_range(1, 63));
        end
      end
    endcase
    return req;
  endfunction

  task automatic push_read(axi_req_t req);
    ar_todo.push_back(req);
  endtask

  task automatic push_write(axi_req_t req);
    aw_todo.push_back(req);
  endtask

  task automatic push_maint(laddr_t laddr);
    maint_item_t item;
    item.laddr = laddr;
    case (rand_below(
        3
    ))
      0: item.op = MaintClean;
      1: item.op = MaintInvalidate;
      default: item.op = MaintCleanInvalidate;
    endcase
    maint_todo.push_back(item);
  endtask

  task automatic push_prefetch(laddr_t laddr);
    pf_item_t item;
    item.laddr = laddr;
    item.part  = part_t'(rand_below(Partitions));
    pf_todo.push_back(item);
  endtask

  // W beats follow the order in which the AWs are presented.
  function automatic void queue_w_beats(axi_req_t req);
    w_beat_t beat;
    for (int unsigned b = 0; b <= req.len; b++) begin
      beat.data = random_beat();
      case (req.strobe_mode)
        0: beat.strb = '1;
        2: beat.strb = '0;
        default: begin
          beat.strb = rand32();
          if (chance(20)) beat.strb = '1;
        end
      endcase
      beat.last = (b == req.len);
      w_todo.push_back(beat);
    end
  endfunction

  // REFERENCE MODEL
  function automatic int new_op(op_kind_e kind, axi_req_t req);
    op_t op;
    op.kind = kind;
    op.id = req.id;
    op.addr = req.addr;
    op.len = req.len;
    op.burst = req.burst;
    op.user = req.user;
    op.atop = kind == OpWrite ? req.atop : '0;
    op.size = req.size;
    if (kind == OpMaint || kind == OpPrefetch) op.legal = 1'b1;
    else if (kind == OpWrite) op.legal = write_legal(req);
    else op.legal = is_legal(req.addr, req.len, req.size, req.burst);
    op.atomic = op.legal && op.atop != 0;
    op.rlen = req.len;
    if (op.atop != 0) op.rlen = atomic_r_beats(req, op.legal) - 1;
    op.rslot = 0;
    op.owed = kind == OpWrite && op.atop[5] ? 2 : 1;
    op.b_error = 1'b0;
    op.laddr = line_of(req.addr);
    op.maint = MaintClean;
    op.accept_cycle = cycle;
    op.beats_in = 0;
    op.data_done = 1'b0;
    op.full = 1'b0;
    op.data = '0;
    op.strb = '0;
    op.dispatched = 1'b0;
    op.dispatch_cycle = 0;
    op.slot = 0;
    op.via_comp = 1'b0;
    op.acked = 1'b0;
    op.rdata = '0;
    op.have = 2'b00;
    op.err = 2'b00;
    op.from_fill = 1'b0;
    op.beats_out = 0;
    op.first_r_cycle = 0;
    op.done = 1'b0;
    ops.push_back(op);
    ops_open++;
    if (op.legal) undispatched.push_back(ops.size() - 1);
    else illegal_accepted++;
    return ops.size() - 1;
  endfunction

  // A legal request answered without a dispatch has been reported by the R or B check. It
  // leaves the dispatch order so that later requests to its line still match.
  // The R and the B of an atomic close it together.
  function automatic void answered(int seq);
    ops[seq].owed--;
    if (ops[seq].owed == 0) close_op(seq);
  endfunction

  function automatic void close_op(int seq);
    if (ops[seq].legal && !ops[seq].dispatched) begin
      foreach (undispatched[i]) begin
        if (undispatched[i] == seq) begin
          undispatched.delete(i);
          break;
        end
      end
    end
    ops[seq].done = 1'b1;
    ops_open--;
    progress();
  endfunction

  function automatic bit line_busy_in_cycle(laddr_t laddr);
    for (int i = 0; i < TpStages; i++) begin
      if (tp_busy_valid[i] && tp_busy_laddr[i] == laddr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit comp_busy_in_cycle(laddr_t laddr);
    for (int i = 0; i < CompEntries; i++) begin
      if (comp_busy_valid[i] && comp_busy_laddr[i] == laddr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [2:0] mshr_in_cycle(laddr_t laddr);
    logic [2:0] result;  // hit, closing, full
    result = 3'b000;
    for (int i = 0; i < VisMshrs; i++) begin
      if (vis_valid[i] && vis_laddr[i] == laddr) begin
        result = result | {1'b1, vis_closing[i], vis_full[i]};
      end
    end
    for (int i = 0; i < ForeignMshrs; i++) begin
      if (fvis_valid[i] && fvis_laddr[i] == laddr) begin
        result = result | {1'b1, fvis_closing[i], fvis_full[i]};
      end
    end
    return result;
  endfunction

  // A prefetch goes after every demand request of its line that was in ingress before the
  // offer register could see it, which is two cycles before the dispatch. Prefetches of one
  // line may go in any order.
  function automatic int find_prefetch_dispatch(laddr_t laddr, part_t part);
    int found;
    found = -1;
    foreach (undispatched[i]) begin
      int seq;
      seq = undispatched[i];
      if (ops[seq].laddr != laddr) continue;
      if (ops[seq].kind == OpPrefetch) begin
        if (found < 0 || (ops[undispatched[found]].user != part && ops[seq].user == part)) begin
          found = i;
        end
      end else if (ops[seq].accept_cycle + 2 <= cycle) begin
        fail(CheckDispatchOrder, $sformatf(
             "prefetch of line %h dispatched while %s seq %0d of its line waits since cycle %0d",
             laddr,
             ops[seq].kind.name(),
             seq,
             ops[seq].accept_cycle
             ));
      end
    end
    return found;
  endfunction

  // Same-line requests dispatch in acceptance order. A maintenance request accepted in
  // the same cycle as an upstream request to its line may go either side of it. Prefetches
  // are not in that order.
  function automatic int find_dispatch(laddr_t laddr, op_kind_e kind);
    int head;
    head = -1;
    foreach (undispatched[i]) begin
      int seq;
      seq = undispatched[i];
      if (ops[seq].laddr != laddr || ops[seq].kind == OpPrefetch) continue;
      if (head < 0) begin
        head = seq;
        if (ops[seq].kind == kind) return i;
      end else begin
        if (ops[seq].accept_cycle != ops[head].accept_cycle) break;
        if (ops[seq].kind == kind && (kind == OpMaint || ops[head].kind == OpMaint)) return i;
      end
    end
    if (head >= 0) begin
      fail(CheckDispatchOrder, $sformatf(
           "line %h dispatched as %s, but its oldest request in ingress is %s (seq %0d)",
           laddr,
           kind.name(),
           ops[head].kind.name(),
           head
           ));
      foreach (undispatched[i]) begin
        if (ops[undispatched[i]].laddr == laddr && ops[undispatched[i]].kind == kind) return i;
      end
    end
    return -1;
  endfunction

  function automatic void check_hold(laddr_t laddr, bit maint, string what);
    logic [2:0] mshr;
    mshr = mshr_in_cycle(laddr);
    if (line_busy_in_cycle(laddr)) begin
      fail(CheckHold, $sformatf("%s of line %h while the line is in tp_busy", what, laddr));
    end
    if (comp_busy_in_cycle(laddr)) begin
      fail(CheckHold, $sformatf("%s of line %h while the line is in comp_busy", what, laddr));
    end
    if (mshr[1]) begin
      fail(CheckHold, $sformatf("%s of line %h while its MSHR entry is closing", what, laddr));
    end
    if (mshr[0]) begin
      fail(CheckHold, $sformatf("%s of line %h while its MSHR target list is full", what, laddr));
    end
    if (maint && mshr[2]) begin
      fail(CheckHold, $sformatf("%s of line %h while the line has an MSHR entry", what, laddr));
    end
  endfunction

  // WALK HOLD RULE
  // A write through an MSHR entry goes to the tag pipeline as TpWrite. Each queue entry
  // registers its window flag from the hold inputs, and the offer register is picked a cycle
  // ahead from that flag, so an offer is compared with the window of two cycles before it.
  function automatic bit in_window(window_t window, laddr_t laddr);
    int unsigned set;
    set = laddr[LineIndexWidth+:SetWidth];
    return window.valid && (set + Cfg.Sets - window.base) % Cfg.Sets < HoldSpan;
  endfunction

  function automatic void check_walk_hold();
    if (tp_req_valid && tp_req.kind == TpWrite && window_seen[1].valid) begin
      if (in_window(window_seen[1], tp_req.laddr)) begin
        fail(CheckWalkHold, $sformatf(
             "write to line %h offered at cycle %0d, with set %0d in the window from base %0d two cycles before",
             tp_req.laddr, cycle, tp_req.laddr[LineIndexWidth+:SetWidth], window_seen[1].base));
      end else begin
        walk_hold_others++;
      end
    end
    window_seen[1] = window_seen[0];
    window_seen[0] = '{valid: hold_valid, base: hold_base};
    if (keep_history) hold_history[cycle] = window_seen[0];
  endfunction

  function automatic void take_credit(string what);
    credits_out++;
    if (credits_out > credits_max) credits_max = credits_out;
    if (credits_out > Cfg.Mshrs) begin
      fail(CheckCredit, $sformatf(
           "%s makes %0d credits outstanding, above %0d", what, credits_out, Cfg.Mshrs));
    end
  endfunction

  // Cycles in which some request in ingress met each hold
  function automatic void count_holds();
    bit   [4:0] seen;
    logic [2:0] mshr;
    seen = '0;
    foreach (undispatched[i]) begin
      laddr_t laddr;
      laddr = ops[undispatched[i]].laddr;
      mshr  = mshr_in_cycle(laddr);
      seen[0] |= line_busy_in_cycle(laddr);
      seen[1] |= comp_busy_in_cycle(laddr);
      seen[2] |= mshr[1];
      seen[3] |= mshr[0];
      seen[4] |= mshr[2] && ops[undispatched[i]].kind == OpMaint;
    end
    for (int k = 0; k < 5; k++) hold_seen[k] += seen[k];
  endfunction

  // TAGPIPE DISPATCH
  task automatic on_tp_dispatch();
    op_kind_e kind;
    int index;
    int seq;
    logic [2:0] mshr;
    pipe_op_t item;
    string what;

    case (tp_req.kind)
      TpRead: kind = OpRead;
      TpWrite: kind = OpWrite;
      TpClean, TpInvalidate, TpCleanInvalidate: kind = OpMaint;
      TpPrefetch: kind = OpPrefetch;
      default: begin
        fail(CheckDispatchField, $sformatf("tp_req kind %s", tp_req.kind.name()));
        return;
      end
    endcase
    what = $sformatf("dispatch of %s", tp_req.kind.name());
    check_hold(tp_req.laddr, kind == OpMaint, what);
    mshr = mshr_in_cycle(tp_req.laddr);
    index = kind == OpPrefetch ? find_prefetch_dispatch(tp_req.laddr, tp_req.part) :
        find_dispatch(tp_req.laddr, kind);
    if (index < 0) begin
      fail(CheckIllegalDispatch, $sformatf(
           "%s to line %h with no request of that kind pending", what, tp_req.laddr));
      return;
    end
    seq = undispatched[index];
    undispatched.delete(index);
    ops[seq].dispatched = 1'b1;
    ops[seq].dispatch_cycle = cycle;
    progress();

    if (tp_req.atomic != ops[seq].atomic) begin
      fail(CheckAtomicDispatch, $sformatf(
           "%s seq %0d AWATOP %b dispatched with atomic %0d", what, seq, ops[seq].atop,
           tp_req.atomic));
    end
    if (ops[seq].atomic && ops[seq].atop[5]) ops[seq].rslot = tp_req.rslot;

    if (kind == OpMaint) begin
      tp_kind_e expected;
      case (ops[seq].maint)
        MaintClean: expected = TpClean;
        MaintInvalidate: expected = TpInvalidate;
        default: expected = TpCleanInvalidate;
      endcase
      if (tp_req.kind != expected) begin
        fail(CheckDispatchField, $sformatf(
             "maintenance %s dispatched as %s", ops[seq].maint.name(), tp_req.kind.name()));
      end
      if (tp_req.credit) fail(CheckDispatchField, "maintenance request takes a credit");
      maint_checked++;
      close_op(seq);
    end else begin
      if (tp_req.part != ops[seq].user) begin
        fail(CheckDispatchField, $sformatf(
             "seq %0d partition %0d, expected %0d", seq, tp_req.part, ops[seq].user));
      end
      if (!tp_req.credit) fail(CheckDispatchField, $sformatf("%s without a credit", what));
      else take_credit(what);
    end

    // A prefetch has no response, so it is done once it leaves ingress.
    if (kind == OpPrefetch) begin
      pf_checked++;
      close_op(seq);
    end

    if (kind == OpRead) begin
      ops[seq].slot = tp_req.rslot;
      // Return slots are not checked for reuse, because the unit may stage a line ahead of
      // the R register. A slot reused too early shows as wrong R data.
    end

    if (kind == OpWrite) begin
      ops[seq].slot = tp_req.wslot;
      if (!ops[seq].data_done) begin
        fail(CheckDispatchOrder, $sformatf("write seq %0d dispatched before its last W beat", seq));
      end
      if (ops[seq].full && !mshr[2]) begin
        fail(CheckDispatchField, $sformatf(
             "full write seq %0d sent to the tagpipe while its line has no MSHR entry", seq));
      end
      if (wslot_owner[tp_req.wslot] >= 0) begin
        fail(CheckSlot, $sformatf(
             "write seq %0d given write slot %0d, still held by seq %0d",
             seq,
             tp_req.wslot,
             wslot_owner[tp_req.wslot]
             ));
      end
      wslot_owner[tp_req.wslot] = seq;
      if (ops[seq].full) full_merges++;
    end

    item.seq = seq;
    item.laddr = tp_req.laddr;
    item.kind = tp_req.kind;
    item.handshake = cycle;
    item.slot = (kind == OpRead) ? tp_req.rslot : tp_req.wslot;
    item.full = ops[seq].full;
    pipe.push_back(item);
  endtask

  task automatic on_comp_dispatch();
    int index;
    int seq;
    logic [2:0] mshr;
    comp_entry_t entry;

    check_hold(comp_data.laddr, 1'b0, "full write to cf_comp");
    mshr  = mshr_in_cycle(comp_data.laddr);
    index = find_dispatch(comp_data.laddr, OpWrite);
    if (index < 0) begin
      fail(CheckIllegalDispatch, $sformatf(
           "full write to cf_comp for line %h with no write pending", comp_data.laddr));
      return;
    end
    seq = undispatched[index];
    undispatched.delete(index);
    ops[seq].dispatched = 1'b1;
    ops[seq].dispatch_cycle = cycle;
    ops[seq].via_comp = 1'b1;
    ops[seq].slot = comp_data.wslot;
    progress();
    comp_writes++;

    if (!ops[seq].full)
      fail(CheckDispatchField, $sformatf("partial write seq %0d sent to cf_comp", seq));
    if (ops[seq].atomic)
      fail(CheckAtomicDispatch, $sformatf("atomic seq %0d sent to cf_comp", seq));
    if (mshr[2]) begin
      fail(CheckDispatchField, $sformatf(
           "full write seq %0d sent to cf_comp while its line has an MSHR entry", seq));
    end
    if (comp_data.line != ops[seq].data) begin
      fail(CheckCompData, $sformatf("full write seq %0d line differs from its W data", seq));
    end
    if (comp_data.part != ops[seq].user || !comp_data.dirty || comp_data.poison ||
        !comp_data.ack) begin
      fail(CheckCompData, $sformatf(
           "full write seq %0d header part %0d dirty %0d poison %0d ack %0d",
           seq,
           comp_data.part,
           comp_data.dirty,
           comp_data.poison,
           comp_data.ack
           ));
    end
    if (wslot_owner[comp_data.wslot] >= 0) begin
      fail(CheckSlot, $sformatf(
           "write seq %0d given write slot %0d, still held by seq %0d",
           seq,
           comp_data.wslot,
           wslot_owner[comp_data.wslot]
           ));
    end
    apply_write(seq);

    entry.laddr = comp_data.laddr;
    entry.end_cycle = cycle + rand_range(comp_delay_min, comp_delay_max);
    entry.ack = 1'b1;
    entry.seq = seq;
    comp_q.push_back(entry);
  endtask

  function automatic void apply_write(int seq);
    line_t line;
    line = line_image(ops[seq].laddr);
    for (int unsigned i = 0; i < LineBytes; i++) begin
      if (ops[seq].strb[i]) line[i*8+:8] = ops[seq].data[i*8+:8];
    end
    image[ops[seq].laddr] = line;
  endfunction

  // UPSTREAM MONITOR
  task automatic on_aw();
    axi_req_t req;
    int seq;
    req.id = awid;
    req.addr = awaddr;
    req.len = awlen;
    req.size = awsize;
    req.burst = awburst;
    req.lock = awlock;
    req.user = awuser;
    req.atop = awatop;
    req.strobe_mode = 0;
    seq = new_op(OpWrite, req);
    write_order.push_back(seq);
    w_owed.push_back(seq);
    // An atomic with R joins the reads of its ID ahead of an AR of the same cycle.
    if (awatop[5]) read_order.push_back(seq);
    if (awatop != 0) begin
      atomics_accepted++;
      if (!ops[seq].legal) atomics_illegal++;
    end
    if (first_aw_cycle == 0) first_aw_cycle = cycle;
    progress();
  endtask

  task automatic on_ar();
    axi_req_t req;
    int seq;
    req.id = arid;
    req.addr = araddr;
    req.len = arlen;
    req.size = arsize;
    req.burst = arburst;
    req.lock = arlock;
    req.user = aruser;
    req.atop = '0;
    req.strobe_mode = 0;
    seq = new_op(OpRead, req);
    read_order.push_back(seq);
    if (first_ar_cycle == 0) first_ar_cycle = cycle;
    progress();
  endtask

  task automatic on_maint();
    axi_req_t req;
    int seq;
    req.id = '0;
    req.addr = '0;
    req.len = 0;
    req.size = SizeBeat;
    req.burst = BurstIncr;
    req.lock = 1'b0;
    req.user = '0;
    req.atop = '0;
    req.strobe_mode = 0;
    seq = new_op(OpMaint, req);
    ops[seq].laddr = maint_req.laddr;
    ops[seq].maint = maint_req.op;
    progress();
  endtask

  task automatic on_prefetch();
    axi_req_t req;
    int seq;
    req.id = '0;
    req.addr = '0;
    req.len = 0;
    req.size = SizeBeat;
    req.burst = BurstIncr;
    req.lock = 1'b0;
    req.user = pf_req.part;
    req.atop = '0;
    req.strobe_mode = 0;
    seq = new_op(OpPrefetch, req);
    ops[seq].laddr = pf_req.laddr;
    progress();
  endtask

  // PREFETCH INSERT RULE
  // A prefetch may take the read insert port only when no AR handshake and no maintenance
  // request uses it, at least 8 queue entries are free, fewer than 4 prefetches are queued
  // and at least 9 MSHR credits are free. Returned credits reach the count of the unit
  // through a register, so the free credits are known here only between a low bound, without
  // the returns of this cycle and the one before, and a high bound with them.
  task automatic check_prefetch_ready();
    int unsigned free_entries;
    int unsigned queued;
    int unsigned credits_high;
    int unsigned credits_low;
    int unsigned returning;
    bit ar_now;
    bit base;
    bit must;
    bit may;

    free_entries = QueueEntries - undispatched.size();
    queued = 0;
    foreach (undispatched[i]) if (ops[undispatched[i]].kind == OpPrefetch) queued++;
    returning = tp_credit_return + mshr_credit_return + tp_pf_credit_return;
    credits_high = Cfg.Mshrs - credits_out;
    credits_low = credits_high >= returning + returns_before ?
        credits_high - returning - returns_before : 0;
    ar_now = arvalid && arready;
    base = accepting_model && !ar_now && !maint_valid && free_entries >= PrefetchMinFree
        && queued < PrefetchMaxQueued;
    must = base && credits_low >= PrefetchMinCredits;
    may = base && credits_high >= PrefetchMinCredits;

    if ($isunknown(pf_ready)) begin
      fail(CheckUnknown, "pf_ready is unknown");
    end else if (pf_ready && !may) begin
      fail(CheckPrefetchReady, $sformatf(
           "pf_ready with init %0d AR %0d maintenance %0d, %0d entries free, %0d prefetches queued, %0d to %0d credits",
           accepting_model,
           ar_now,
           maint_valid,
           free_entries,
           queued,
           credits_low,
           credits_high
           ));
    end else if (!pf_ready && must) begin
      fail(CheckPrefetchReady, $sformatf(
           "pf_ready low with %0d entries free, %0d prefetches queued, %0d credits",
           free_entries,
           queued,
           credits_low
           ));
    end

    if (pf_valid && !pf_ready) begin
      if (ar_now) pf_refused_ar++;
      if (maint_valid && !ar_now) pf_refused_maint++;
      if (free_entries == PrefetchMinFree - 1) pf_refused_entries++;
      if (queued == PrefetchMaxQueued && free_entries >= PrefetchMinFree) pf_refused_queued++;
      if (credits_high == PrefetchMinCredits - 1 && credits_low == credits_high) begin
        pf_refused_credits++;
      end
    end
    if (pf_valid && pf_ready) begin
      if (free_entries == PrefetchMinFree) pf_taken_at_entries++;
      if (queued == PrefetchMaxQueued - 1) pf_taken_at_queued++;
      if (credits_low == PrefetchMinCredits) pf_taken_at_credits++;
    end
    if (tp_credit_return && mshr_credit_return != 0 && tp_pf_credit_return) returns_together++;
    returns_before = tp_credit_return + mshr_credit_return;
  endtask

  task automatic on_w(bit aw_now);
    int seq;
    int unsigned half;
    if (w_owed.size() == 0 || (aw_now && w_owed.size() == 1)) begin
      fail(CheckWready, "W beat accepted before the AW of its write");
      return;
    end
    seq = w_owed[0];
    if (ops[seq].legal) begin
      half = half_of(ops[seq], ops[seq].beats_in);
      ops[seq].data[half*BeatBits+:BeatBits] = wdata;
      ops[seq].strb[half*BeatBytes+:BeatBytes] = wstrb;
    end
    ops[seq].beats_in++;
    if (ops[seq].beats_in == ops[seq].len + 1) begin
      ops[seq].data_done = 1'b1;
      ops[seq].full = ops[seq].legal && ops[seq].len == 1 && &ops[seq].strb;
      void'(w_owed.pop_front());
    end
    progress();
  endtask

  function automatic int oldest_read(id_t id);
    foreach (read_order[i]) begin
      if (ops[read_order[i]].id == id) return i;
    end
    return -1;
  endfunction

  function automatic int oldest_write(id_t id);
    foreach (write_order[i]) begin
      if (ops[write_order[i]].id == id) return i;
    end
    return -1;
  endfunction

  task automatic on_r();
    int index;
    int seq;
    int unsigned half;
    beat_t expected;
    logic [1:0] resp;
    bit last;

    r_beats++;
    if (measure) begin
      if (measure_beats == 0) measure_first = cycle;
      measure_last = cycle;
      measure_beats++;
    end
    index = oldest_read(rid);
    if (index < 0) begin
      fail(CheckROrder, $sformatf("R beat for ID %0d with no read outstanding", rid));
      return;
    end
    seq = read_order[index];
    if (r_burst_seq >= 0 && r_burst_seq != seq) begin
      fail(CheckRInterleave, $sformatf(
           "R beat of seq %0d inside the burst of seq %0d", seq, r_burst_seq));
    end
    last = (ops[seq].beats_out == ops[seq].rlen);
    if (!ops[seq].legal) begin
      expected = '0;
      resp = RespSlvErr;
    end else begin
      half = half_of(ops[seq], ops[seq].beats_out);
      if (!ops[seq].have[half]) begin
        fail(CheckRData, $sformatf(
             "R beat of seq %0d half %0d before its data was returned", seq, half));
      end
      resp = ops[seq].err[half] ? RespSlvErr : RespOkay;
      expected = ops[seq].err[half] ? '0 : ops[seq].rdata[half*BeatBits+:BeatBits];
    end
    if (rresp != resp) begin
      fail(CheckRResp, $sformatf(
           "seq %0d ID %0d beat %0d RRESP %0d, expected %0d",
           seq,
           rid,
           ops[seq].beats_out,
           rresp,
           resp
           ));
    end
    // Data of an error beat is undefined, except for an illegal request, which returns zeros.
    if (ops[seq].legal && resp == RespSlvErr && rresp == RespSlvErr) begin
      // not compared
    end else if (rdata != expected && resp == RespSlvErr && rresp == RespSlvErr) begin
      fail(CheckRErrorData, $sformatf(
           "seq %0d ID %0d beat %0d addr %h len %0d legal %0d from %s: SLVERR beat carries data %h",
           seq,
           rid,
           ops[seq].beats_out,
           ops[seq].addr,
           ops[seq].len,
           ops[seq].legal,
           ops[seq].from_fill ? "fill_ret" : "ret",
           rdata[63:0]
           ));
    end else if (rdata != expected) begin
      fail(CheckRData, $sformatf(
           "seq %0d ID %0d beat %0d addr %h len %0d legal %0d errors %b RRESP %0d: data %h, expected %h",
           seq,
           rid,
           ops[seq].beats_out,
           ops[seq].addr,
           ops[seq].len,
           ops[seq].legal,
           ops[seq].err,
           rresp,
           rdata[63:0],
           expected[63:0]
           ));
    end
    if (rlast != last) begin
      fail(CheckRLast, $sformatf(
           "seq %0d beat %0d of %0d RLAST %0d", seq, ops[seq].beats_out, ops[seq].rlen + 1, rlast));
    end
    ops[seq].beats_out++;
    r_burst_seq = seq;
    if (ops[seq].beats_out == ops[seq].rlen + 1) begin
      r_burst_seq = -1;
      read_order.delete(index);
      if (ops[seq].atomic) begin
        atomic_r_checked++;
      end else if (ops[seq].kind == OpWrite) begin
        atomic_illegal_r_checked++;
      end else if (ops[seq].legal) begin
        reads_checked++;
      end else begin
        illegal_checked++;
      end
      answered(seq);
    end
    progress();
  endtask

  task automatic on_b();
    int index;
    int seq;
    logic [1:0] resp;
    b_count++;
    index = oldest_write(bid);
    if (index < 0) begin
      fail(CheckBOrder, $sformatf("B for ID %0d with no write outstanding", bid));
      return;
    end
    seq = write_order[index];
    if (!ops[seq].data_done) begin
      fail(CheckBEarly, $sformatf("B of seq %0d before its last W beat", seq));
    end
    if (ops[seq].legal && !ops[seq].acked) begin
      fail(CheckBEarly, $sformatf("B of write seq %0d before its wr_ack", seq));
    end
    resp = ops[seq].legal && !ops[seq].b_error ? RespOkay : RespSlvErr;
    if (bresp != resp) begin
      fail(CheckBResp, $sformatf(
           "seq %0d ID %0d AWATOP %b BRESP %0d, expected %0d", seq, bid, ops[seq].atop, bresp,
           resp));
    end
    write_order.delete(index);
    if (ops[seq].atomic) atomic_b_checked++;
    else if (ops[seq].legal) writes_checked++;
    else illegal_checked++;
    answered(seq);
  endtask

  // AW needs a write slot, a queue entry and a return slot free, and AR two return slots and
  // two queue entries and no maintenance request. The free sets are read from the unit.
  task automatic check_address_readies();
    int unsigned return_free;
    int unsigned write_free;
    int unsigned queue_free;
    bit aw_expected;
    bit ar_expected;
    return_free = $countones(u_ingress.rslot_free);
    write_free = $countones(u_ingress.wslot_free);
    queue_free = $countones(u_ingress.queue_free);
    aw_expected = accepting_model && write_free >= 1 && queue_free >= 1 && return_free >= 1;
    ar_expected = accepting_model && return_free >= 2 && queue_free >= 2 && !maint_valid;
    if (awready !== aw_expected || arready !== ar_expected) begin
      fail(CheckReady, $sformatf(
           "AWREADY %0d ARREADY %0d with %0d write slots, %0d return slots, %0d entries free, maintenance %0d",
           awready,
           arready,
           write_free,
           return_free,
           queue_free,
           maint_valid
           ));
    end
    if (awvalid && !awready && return_free == 0 && write_free > 0 && queue_free > 0) begin
      aw_held_on_return++;
    end
    if (arvalid && !arready && return_free == 1 && queue_free >= 2) ar_held_on_return++;
  endtask

  // HANDSHAKE RULES
  task automatic check_upstream_rules();
    if (prev_rvalid && !prev_rready) begin
      if (!rvalid || rid != prev_rid || rdata != prev_rdata || rresp != prev_rresp ||
          rlast != prev_rlast) begin
        fail(CheckHandshake, "R changed or dropped before RREADY");
      end
    end
    if (prev_bvalid && !prev_bready) begin
      if (!bvalid || bid != prev_bid || bresp != prev_bresp) begin
        fail(CheckHandshake, "B changed or dropped before BREADY");
      end
    end
    if (prev_comp_valid && !prev_comp_ready) begin
      if (!comp_valid || comp_data != prev_comp) begin
        fail(CheckHandshake, "comp_o changed or dropped before comp_ready");
      end
    end
    if ($isunknown(
            {
              awready,
              arready,
              wready,
              rvalid,
              bvalid,
              tp_req_valid,
              comp_valid,
              fill_ret_ready,
              wdb_rd_ready,
              wdb_rd_data_valid,
              maint_ready
            }
        )) begin
      fail(CheckUnknown, "a handshake output is unknown");
    end
    if (rvalid && $isunknown({rid, rdata, rresp, rlast})) fail(CheckUnknown, "R payload unknown");
    if (bvalid && $isunknown({bid, bresp})) fail(CheckUnknown, "B payload unknown");
    if (tp_req_valid && $isunknown(tp_req)) fail(CheckUnknown, "tp_req payload unknown");
    if (!init_done && (awready || arready)) begin
      fail(CheckInit, $sformatf("AWREADY %0d ARREADY %0d before init_done", awready, arready));
    end
    if (wdb_rd_valid && !wdb_rd_ready) begin
      fail(CheckWdbPort, "the write-buffer read port refused the MSHR");
    end
    prev_rvalid = rvalid;
    prev_rready = rready;
    prev_rid = rid;
    prev_rdata = rdata;
    prev_rresp = rresp;
    prev_rlast = rlast;
    prev_bvalid = bvalid;
    prev_bready = bready;
    prev_bid = bid;
    prev_bresp = bresp;
    prev_comp_valid = comp_valid;
    prev_comp_ready = comp_ready;
    prev_comp = comp_data;
  endtask

  // TAGPIPE MODEL
  function automatic int find_entry(laddr_t laddr);
    foreach (entries[i]) begin
      if (entries[i].laddr == laddr) return i;
    end
    return -1;
  endfunction

  function automatic void add_target(int index, int seq, bit write, int unsigned slot);
    target_t target;
    port_item_t item;
    target.entry = entries[index].id;
    target.seq   = seq;
    target.write = write;
    target.slot  = slot;
    entries[index].count++;
    if (entries[index].state == EntryWalking || entries[index].state == EntryHandoff) begin
      // A target that joins a walking entry is served at once. The hold check reports it.
      item.seq   = seq;
      item.entry = entries[index].id;
      item.slot  = slot;
      item.line  = ops[seq].rdata;
      item.error = entries[index].error;
      if (write) wdb_todo.push_back(item);
      else fill_todo.push_back(item);
      entries[index].pending++;
      entries[index].state = EntryWalking;
    end else begin
      targets.push_back(target);
    end
  endfunction

  function automatic int new_entry(laddr_t laddr);
    entry_t entry;
    entry.id = next_entry_id++;
    entry.laddr = laddr;
    entry.state = EntryFilling;
    entry.fill_cycle = cycle + rand_range(fill_delay_min, fill_delay_max);
    entry.close_cycle = 0;
    entry.error = chance(fill_error_percent);
    entry.count = 0;
    entry.pending = 0;
    entry.view = 0;
    for (int unsigned view = 0; view < VisMshrs; view++) begin
      bit used;
      used = 1'b0;
      foreach (entries[i]) if (entries[i].view == view) used = 1'b1;
      if (!used) begin
        entry.view = view;
        break;
      end
    end
    entries.push_back(entry);
    return entries.size() - 1;
  endfunction

  function automatic bit ret_free(longint unsigned at);
    return !ret_plan.exists(at);
  endfunction

  function automatic void plan_hit(pipe_op_t item);
    ret_plan_t plan;
    longint unsigned at;
    bit compressed;
    line_t line;
    compressed = (line_kind == LineCompressed) || (line_kind == LineRandom && chance(40));
    line = ops[item.seq].rdata;
    plan.seq = item.seq;
    plan.slot = item.slot;
    if (!compressed) begin
      at = item.handshake + RawRetOffset;
      while (!ret_free(at)) at++;
      plan.halves = 2'b11;
      plan.line = line;
      plan.error = chance(ret_error_percent);
      ret_plan[at] = plan;
    end else begin
      at = item.handshake + CompRetOffset;
      while (!ret_free(at) || !ret_free(at + 1)) at++;
      // The half that is not valid carries other data, so it must not reach R.
      plan.halves = 2'b01;
      plan.line = {random_beat(), line[BeatBits-1:0]};
      plan.error = chance(ret_error_percent);
      ret_plan[at] = plan;
      plan.halves = 2'b10;
      plan.line = {line[LineBits-1:BeatBits], random_beat()};
      plan.error = chance(ret_error_percent);
      ret_plan[at+1] = plan;
    end
  endfunction

  task automatic tagpipe_t3(pipe_op_t item);
    int index;
    index = find_entry(item.laddr);
    case (item.kind)
      TpRead: begin
        ops[item.seq].rdata = line_image(item.laddr);
        if (index >= 0) begin
          add_target(index, item.seq, 1'b0, item.slot);
          tp_credit_todo++;
        end else if (chance(hit_percent)) begin
          plan_hit(item);
          tp_credit_todo++;
        end else begin
          index = new_entry(item.laddr);
          add_target(index, item.seq, 1'b0, item.slot);
        end
      end
      // An atomic is a partial write whose walk reads the old line and answers it, with no
      // acknowledge at T3.
      TpWrite: begin
        if (ops[item.seq].atomic) ops[item.seq].rdata = line_image(item.laddr);
        else apply_write(item.seq);
        if (index >= 0) begin
          add_target(index, item.seq, 1'b1, item.slot);
          tp_credit_todo++;
        end else begin
          index = new_entry(item.laddr);
          add_target(index, item.seq, 1'b1, item.slot);
        end
        if (!ops[item.seq].atomic) ack_todo.push_back(item.seq);
      end
      // A prefetch pass is dropped when its line is cached or has an MSHR entry, and its
      // credit comes back from a register in the next cycle. Otherwise it allocates an entry
      // with no target.
      TpPrefetch: begin
        if (index >= 0 || chance(hit_percent)) begin
          pf_credit_todo++;
          pf_dropped++;
        end else begin
          void'(new_entry(item.laddr));
          pf_allocated++;
        end
      end
      default: begin
      end
    endcase
  endtask

  function automatic bit line_in_pipe(laddr_t laddr);
    foreach (pipe[i]) begin
      if (pipe[i].laddr == laddr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit comp_has_room();
    return comp_q.size() < CompEntries;
  endfunction

  task automatic mshr_step();
    int unsigned freed;
    freed = 0;
    for (int i = 0; i < entries.size(); i++) begin
      case (entries[i].state)
        EntryFilling: begin
          if (cycle >= entries[i].fill_cycle) begin
            entries[i].state = EntryClosing;
            entries[i].close_cycle = cycle;
          end
        end
        EntryClosing: begin
          if (cycle > entries[i].close_cycle && !line_in_pipe(entries[i].laddr)) begin
            for (int t = 0; t < targets.size(); t++) begin
              if (targets[t].entry == entries[i].id) begin
                port_item_t item;
                item.seq   = targets[t].seq;
                item.entry = entries[i].id;
                item.slot  = targets[t].slot;
                item.line  = ops[targets[t].seq].rdata;
                item.error = entries[i].error;
                if (targets[t].write) wdb_todo.push_back(item);
                else fill_todo.push_back(item);
                entries[i].pending++;
                targets.delete(t);
                t--;
              end
            end
            entries[i].state = EntryWalking;
          end
        end
        EntryWalking: begin
          if (entries[i].pending == 0) entries[i].state = EntryHandoff;
        end
        default: begin
          if (entries[i].error || comp_has_room()) begin
            if (!entries[i].error) begin
              comp_entry_t entry;
              entry.laddr = entries[i].laddr;
              entry.end_cycle = cycle + rand_range(comp_delay_min, comp_delay_max);
              entry.ack = 1'b0;
              entry.seq = -1;
              comp_q.push_back(entry);
            end
            entries.delete(i);
            i--;
            mshr_credit_todo++;
          end
        end
      endcase
    end
  endtask

  task automatic comp_step();
    for (int i = 0; i < comp_q.size(); i++) begin
      if (cycle >= comp_q[i].end_cycle) begin
        if (comp_q[i].ack) ack_todo.push_back(comp_q[i].seq);
        comp_q.delete(i);
        i--;
      end
    end
  endtask

  // An acknowledge names only the write slot, so a slot reused by a younger write is
  // acknowledged after the older one.
  function automatic int pick_ack();
    foreach (ack_todo[i]) begin
      bit blocked;
      int seq;
      seq = ack_todo[i];
      blocked = 1'b0;
      foreach (ack_todo[j]) begin
        if (j != i && ops[ack_todo[j]].slot == ops[seq].slot &&
            ops[ack_todo[j]].dispatch_cycle < ops[seq].dispatch_cycle) begin
          blocked = 1'b1;
        end
      end
      if (!blocked) return i;
    end
    return -1;
  endfunction

  // DRIVERS
  task automatic drive_upstream();
    axi_req_t req;
    maint_item_t item;

    if (!arvalid || arready) begin
      arvalid <= 1'b0;
      if (ar_todo.size() > 0 && chance(ar_valid_percent)) begin
        req = ar_todo.pop_front();
        arvalid <= 1'b1;
        arid <= req.id;
        araddr <= req.addr;
        arlen <= req.len;
        arsize <= req.size;
        arburst <= req.burst;
        arlock <= req.lock;
        aruser <= req.user;
      end
    end

    if (!awvalid || awready) begin
      awvalid <= 1'b0;
      if (aw_todo.size() > 0 && chance(aw_valid_percent)) begin
        req = aw_todo.pop_front();
        awvalid <= 1'b1;
        awid <= req.id;
        awaddr <= req.addr;
        awlen <= req.len;
        awsize <= req.size;
        awburst <= req.burst;
        awlock <= req.lock;
        awuser <= req.user;
        awatop <= req.atop;
        queue_w_beats(req);
      end
    end

    if (!wvalid || wready) begin
      wvalid <= 1'b0;
      if (w_todo.size() > 0 && chance(w_valid_percent) && cycle >= w_block_until) begin
        w_beat_t beat;
        beat = w_todo.pop_front();
        wvalid <= 1'b1;
        wdata  <= beat.data;
        wstrb  <= beat.strb;
        wlast  <= beat.last;
      end
    end

    if (!maint_valid || maint_ready) begin
      maint_valid <= 1'b0;
      if (maint_todo.size() > 0 && chance(maint_valid_percent)) begin
        item = maint_todo.pop_front();
        maint_valid <= 1'b1;
        maint_req.op <= item.op;
        maint_req.laddr <= item.laddr;
      end
    end

    if (pf_valid && !pf_ready && pf_withdraw_percent > 0 && chance(pf_withdraw_percent)) begin
      pf_item_t back;
      back.laddr = pf_req.laddr;
      back.part  = pf_req.part;
      pf_todo.push_front(back);
      pf_valid <= 1'b0;
    end else if (!pf_valid || pf_ready) begin
      pf_valid <= 1'b0;
      if (pf_todo.size() > 0 && chance(pf_valid_percent)) begin
        pf_item_t pf;
        pf = pf_todo.pop_front();
        pf_valid <= 1'b1;
        pf_req.laddr <= pf.laddr;
        pf_req.part <= pf.part;
      end
    end

    rready <= chance(r_ready_percent);
    bready <= chance(b_ready_percent);
  endtask

  task automatic drive_models();
    int index;
    int unsigned credits;

    // tagpipe ready and busy
    tp_req_ready <= chance(tp_ready_percent);
    for (int s = 0; s < PipeSlots; s++) begin
      tp_busy_valid[s] <= 1'b0;
    end
    foreach (pipe[i]) begin
      // T1, T2, T3 and the cycle after T3 take busy slots 0 to 3 in turn, as in the tagpipe.
      if (cycle >= pipe[i].handshake && cycle + 1 <= pipe[i].handshake + BusyCycles) begin
        tp_busy_valid[cycle-pipe[i].handshake] <= 1'b1;
        tp_busy_laddr[cycle-pipe[i].handshake] <= pipe[i].laddr;
      end
    end
    tp_busy_valid[ForeignSlot] <= 1'b0;
    for (int f = 0; f < CompEntries; f++) begin
      comp_busy_valid[f] <= 1'b0;
    end
    begin
      int unsigned used;
      int unsigned mshr_used;
      used = 0;
      mshr_used = 0;
      for (int f = 0; f < ForeignMshrs; f++) begin
        fvis_valid[f] <= 1'b0;
      end
      foreach (foreign_q[i]) begin
        case (foreign_q[i].kind)
          ForeignBusy: begin
            tp_busy_valid[ForeignSlot] <= 1'b1;
            tp_busy_laddr[ForeignSlot] <= foreign_q[i].laddr;
          end
          ForeignComp: begin
            comp_busy_valid[CompEntries-1] <= 1'b1;
            comp_busy_laddr[CompEntries-1] <= foreign_q[i].laddr;
          end
          default: begin
            if (mshr_used < ForeignMshrs) begin
              fvis_valid[mshr_used] <= 1'b1;
              fvis_laddr[mshr_used] <= foreign_q[i].laddr;
              fvis_closing[mshr_used] <= foreign_q[i].closing;
              fvis_full[mshr_used] <= foreign_q[i].full;
              mshr_used++;
            end
          end
        endcase
      end
      foreach (comp_q[i]) begin
        if (used < CompEntries - 1) begin
          comp_busy_valid[used] <= 1'b1;
          comp_busy_laddr[used] <= comp_q[i].laddr;
        end
        used++;
      end
    end

    // cf_comp takes a write only with an entry to spare for MSHR hand-offs
    comp_ready <= (comp_q.size() + 2 < CompEntries) && chance(comp_ready_percent);

    // MSHR table
    for (int i = 0; i < VisMshrs; i++) begin
      vis_valid[i] <= 1'b0;
    end
    foreach (entries[i]) begin
      vis_valid[entries[i].view] <= 1'b1;
      vis_laddr[entries[i].view] <= entries[i].laddr;
      vis_closing[entries[i].view] <= entries[i].state != EntryFilling;
      vis_full[entries[i].view] <= entries[i].count >= Cfg.MshrTargets;
    end

    // return data
    if (ret_plan.exists(cycle + 1)) begin
      ret_plan_t plan;
      plan = ret_plan[cycle+1];
      ret_plan.delete(cycle + 1);
      ret_valid  <= 1'b1;
      ret.rslot  <= plan.slot;
      ret.halves <= plan.halves;
      ret.line   <= plan.line;
      ret.error  <= plan.error;
      ops[plan.seq].have = ops[plan.seq].have | plan.halves;
      if (plan.error) ops[plan.seq].err = ops[plan.seq].err | plan.halves;
    end else begin
      ret_valid <= 1'b0;
      ret <= ret_t'(random_line());
    end

    // fill returns
    if (!fill_ret_valid || fill_ret_ready) begin
      fill_ret_valid <= 1'b0;
      if (fill_todo.size() > 0 && chance(fill_valid_percent)) begin
        fill_ret_valid <= 1'b1;
        fill_ret.rslot <= fill_todo[0].slot;
        fill_ret.line  <= fill_todo[0].line;
        fill_ret.error <= fill_todo[0].error;
      end
    end

    // write-buffer reads
    if (!wdb_rd_valid || wdb_rd_ready) begin
      wdb_rd_valid <= 1'b0;
      if (wdb_todo.size() > 0 && chance(wdb_valid_percent)) begin
        wdb_rd_valid <= 1'b1;
        wdb_rd_wslot <= wdb_todo[0].slot;
      end
    end

    // acknowledges, releases and credits
    index = pick_ack();
    wr_ack_valid <= 1'b0;
    if (index >= 0) begin
      int seq;
      seq = ack_todo[index];
      ack_todo.delete(index);
      wr_ack_valid <= 1'b1;
      wr_ack_wslot <= ops[seq].slot;
      ops[seq].acked = 1'b1;
    end
    atomic_done_valid <= 1'b0;
    if (atomic_done_todo.size() > 0 && chance(wdb_valid_percent)) begin
      int seq;
      seq = atomic_done_todo.pop_front();
      atomic_done_valid <= 1'b1;
      atomic_done.wslot <= ops[seq].slot;
      atomic_done.error <= ops[seq].b_error;
      ops[seq].acked = 1'b1;
      if (index >= 0) atomic_done_with_ack++;
    end
    wslot_release_valid <= 1'b0;
    if (release_todo.size() > 0) begin
      int unsigned slot;
      slot = release_todo.pop_front();
      wslot_release_valid <= 1'b1;
      wslot_release <= slot;
      wslot_owner[slot] = -1;
    end
    tp_credit_return <= 1'b0;
    tp_pf_credit_return <= 1'b0;
    mshr_credit_return <= '0;
    if (cycle + 1 >= credit_hold_until) begin
      if (tp_credit_todo > 0) begin
        tp_credit_return <= 1'b1;
        tp_credit_todo--;
        credits_out--;
      end
      if (pf_credit_todo > 0) begin
        tp_pf_credit_return <= 1'b1;
        pf_credit_todo--;
        credits_out--;
      end
      credits = (mshr_credit_todo > 2) ? 2 : mshr_credit_todo;
      mshr_credit_return <= 2'(credits);
      mshr_credit_todo -= credits;
      credits_out -= credits;
    end
  endtask

  // MODEL PORT MONITOR
  task automatic on_model_ports();
    int index;
    if (wdb_expect) begin
      int seq;
      seq = wdb_expect_seq;
      wdb_expect = 1'b0;
      if (!wdb_rd_data_valid) begin
        fail(CheckWdbPort, $sformatf("no wdb_rd data one cycle after the read of seq %0d", seq));
      end else if (ops[seq].atomic) begin
        check_atomic_read(seq);
      end else begin
        if (wdb_rd_data.strb != ops[seq].strb) begin
          fail(CheckMergeData, $sformatf(
               "write seq %0d strobes %h, expected %h", seq, wdb_rd_data.strb, ops[seq].strb));
        end
        for (int unsigned i = 0; i < LineBytes; i++) begin
          if (ops[seq].strb[i] && wdb_rd_data.line[i*8+:8] != ops[seq].data[i*8+:8]) begin
            fail(CheckMergeData, $sformatf(
                 "write seq %0d byte %0d is %h, expected %h",
                 seq,
                 i,
                 wdb_rd_data.line[i*8+:8],
                 ops[seq].data[i*8+:8]
                 ));
            break;
          end
        end
        merges_checked++;
      end
    end else if (wdb_rd_data_valid) begin
      fail(CheckWdbPort, "wdb_rd data without a read");
    end

    if (wdb_rd_valid && wdb_rd_ready) begin
      port_item_t item;
      item = wdb_todo.pop_front();
      wdb_expect = 1'b1;
      wdb_expect_seq = item.seq;
      release_todo.push_back(item.slot);
      // The walk answers an atomic from the line as it stood, with the fill's error.
      if (ops[item.seq].atomic) begin
        ops[item.seq].b_error = item.error;
        atomic_done_todo.push_back(item.seq);
        if (ops[item.seq].atop[5]) begin
          port_item_t answer;
          answer.seq = item.seq;
          answer.entry = -1;
          answer.slot = ops[item.seq].rslot;
          answer.line = ops[item.seq].rdata;
          answer.error = item.error;
          fill_todo.push_back(answer);
        end
      end
      index = -1;
      foreach (entries[i]) if (entries[i].id == item.entry) index = i;
      if (index >= 0) entries[index].pending--;
      progress();
    end

    if (fill_ret_valid && fill_ret_ready) begin
      port_item_t item;
      item = fill_todo.pop_front();
      ops[item.seq].have = 2'b11;
      ops[item.seq].from_fill = 1'b1;
      if (item.error) ops[item.seq].err = 2'b11;
      index = -1;
      foreach (entries[i]) if (entries[i].id == item.entry) index = i;
      if (index >= 0) entries[index].pending--;
      progress();
    end
  endtask

  // The write data read port carries the whole half of a legal atomic, whatever its strobes,
  // and the fields of its AW.
  function automatic void check_atomic_read(int seq);
    int unsigned half;
    atomic_kind_e kind;
    half = ops[seq].addr[5];
    if (wdb_rd_data.line[half*BeatBits+:BeatBits] != ops[seq].data[half*BeatBits+:BeatBits]) begin
      fail(CheckAtomicData, $sformatf(
           "atomic seq %0d half %0d is %h, expected %h",
           seq,
           half,
           wdb_rd_data.line[half*BeatBits+:64],
           ops[seq].data[half*BeatBits+:64]
           ));
    end
    case (ops[seq].atop[5:4])
      2'b01: kind = AtomicStore;
      2'b10: kind = AtomicLoad;
      default: kind = ops[seq].atop[0] ? AtomicCompare : AtomicSwap;
    endcase
    if (wdb_rd_data.atomic.kind != kind || wdb_rd_data.atomic.size != ops[seq].size
        || wdb_rd_data.atomic.offset != ops[seq].addr[5:0]
        || ((kind == AtomicStore || kind == AtomicLoad)
            && (wdb_rd_data.atomic.op != atomic_op_e'(ops[seq].atop[2:0])
                || wdb_rd_data.atomic.big_endian != ops[seq].atop[3]))) begin
      fail(CheckAtomicFields, $sformatf(
           "atomic seq %0d AWATOP %b size %0d offset %0d read as kind %s op %s big %0d size %0d offset %0d",
           seq,
           ops[seq].atop,
           ops[seq].size,
           ops[seq].addr[5:0],
           wdb_rd_data.atomic.kind.name(),
           wdb_rd_data.atomic.op.name(),
           wdb_rd_data.atomic.big_endian,
           wdb_rd_data.atomic.size,
           wdb_rd_data.atomic.offset
           ));
    end
    atomic_fields_checked++;
  endfunction

  // CYCLE STEP
  function automatic void clear_models();
    ar_todo = {};
    aw_todo = {};
    w_todo = {};
    maint_todo = {};
    pf_todo = {};
    ops = {};
    undispatched = {};
    read_order = {};
    write_order = {};
    w_owed = {};
    pipe = {};
    entries = {};
    targets = {};
    fill_todo = {};
    wdb_todo = {};
    comp_q = {};
    foreign_q = {};
    ret_plan.delete();
    ack_todo = {};
    atomic_done_todo = {};
    release_todo = {};
    tp_credit_todo = 0;
    mshr_credit_todo = 0;
    pf_credit_todo = 0;
    returns_before = 0;
    credits_out = 0;
    ops_open = 0;
    r_burst_seq = -1;
    wdb_expect = 1'b0;
    illegal_accepted = 0;
    illegal_events = 0;
    for (int i = 0; i < Cfg.WriteSlots; i++) wslot_owner[i] = -1;
    prev_rvalid = 1'b0;
    prev_bvalid = 1'b0;
    prev_comp_valid = 1'b0;
    window_seen = '{default: '0};
  endfunction

  task automatic drive_idle();
    wlast <= 1'b0;
    maint_req <= '0;
    arvalid <= 1'b0;
    awvalid <= 1'b0;
    wvalid <= 1'b0;
    maint_valid <= 1'b0;
    pf_valid <= 1'b0;
    pf_req <= '0;
    rready <= 1'b0;
    bready <= 1'b0;
    tp_req_ready <= 1'b0;
    tp_busy_valid <= '0;
    comp_busy_valid <= '0;
    comp_ready <= 1'b0;
    vis_valid <= '0;
    fvis_valid <= '0;
    ret_valid <= 1'b0;
    fill_ret_valid <= 1'b0;
    wdb_rd_valid <= 1'b0;
    wr_ack_valid <= 1'b0;
    atomic_done_valid <= 1'b0;
    atomic_done <= '0;
    awatop <= '0;
    wslot_release_valid <= 1'b0;
    tp_credit_return <= 1'b0;
    tp_pf_credit_return <= 1'b0;
    mshr_credit_return <= '0;
  endtask

  task automatic check_reset_outputs();
    if (awready || arready || wready || rvalid || bvalid || tp_req_valid || comp_valid ||
        maint_ready || wdb_rd_data_valid || pf_ready) begin
      fail(CheckReset, $sformatf(
           "in reset: awready %0d arready %0d wready %0d rvalid %0d bvalid %0d tp %0d comp %0d",
           awready,
           arready,
           wready,
           rvalid,
           bvalid,
           tp_req_valid,
           comp_valid
           ));
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  task automatic step();
    bit aw_now;
    if (!rst_n) begin
      check_reset_outputs();
      clear_models();
      drive_idle();
      progress();
      accepting_model = 1'b0;
      return;
    end

    check_upstream_rules();
    check_address_readies();
    check_prefetch_ready();
    if (events.illegal_request) illegal_events++;
    begin
      cf_events_t others;
      others = events;
      others.illegal_request = 1'b0;
      if (others != '0)
        fail(CheckEvents, $sformatf("events other than illegal_request: %h", others));
    end

    aw_now = awvalid && awready;
    if (aw_now) on_aw();
    if (arvalid && arready) on_ar();
    if (maint_valid && maint_ready) on_maint();
    if (pf_valid && pf_ready) on_prefetch();
    if (aw_now && arvalid && arready && !ops[write_order[write_order.size()-1]].legal
        && !is_legal(araddr, arlen, arsize, arburst)) begin
      illegal_pairs++;
    end
    if (aw_now && arvalid && arready && awatop[5]) begin
      atomic_ar_pairs++;
      if (awid == arid) atomic_ar_pairs_same_id++;
    end
    if (aw_now && arvalid && arready && line_of(awaddr) == line_of(araddr)) same_line_pairs++;
    if (wvalid && wready) on_w(aw_now);
    if (rvalid) begin
      int index;
      index = oldest_read(rid);
      if (index >= 0 && ops[read_order[index]].first_r_cycle == 0) begin
        ops[read_order[index]].first_r_cycle = cycle;
      end
    end
    if (rvalid && rready) on_r();
    if (bvalid && bready) on_b();
    if (tp_req_valid && tp_req_ready) on_tp_dispatch();
    if (comp_valid && comp_ready) on_comp_dispatch();
    check_walk_hold();
    if (undispatched.size() > 0) held_cycles++;
    count_holds();

    on_model_ports();

    // T3 of the ops handed over three cycles ago
    foreach (pipe[i]) begin
      if (pipe[i].handshake + T3Offset == cycle) tagpipe_t3(pipe[i]);
    end
    while (pipe.size() > 0 && pipe[0].handshake + BusyCycles <= cycle) void'(pipe.pop_front());
    for (int i = 0; i < foreign_q.size(); i++) begin
      if (cycle >= foreign_q[i].end_cycle) begin
        foreign_q.delete(i);
        i--;
      end
    end
    mshr_step();
    comp_step();

    drive_upstream();
    drive_models();
    accepting_model = init_done;

    if (!model_idle() && cycle > last_progress + WatchdogCycles) begin
      fail(CheckWatchdog, $sformatf(
           "no progress for %0d cycles, %0d requests open", WatchdogCycles, ops_open));
      print_summary();
      $finish;
    end
  endtask

  always @(posedge clk) step();

  // TEST CONTROL
  task automatic set_traffic_knobs(int unsigned upstream, int unsigned others);
    ar_valid_percent = upstream;
    aw_valid_percent = upstream;
    w_valid_percent = upstream;
    maint_valid_percent = upstream;
    pf_valid_percent = upstream;
    r_ready_percent = upstream;
    b_ready_percent = upstream;
    tp_ready_percent = others;
    comp_ready_percent = others;
    fill_valid_percent = others;
    wdb_valid_percent = others;
  endtask

  task automatic default_knobs();
    set_traffic_knobs(70, 70);
    hit_percent = 60;
    ret_error_percent = 5;
    fill_error_percent = 5;
    fill_delay_min = 5;
    fill_delay_max = 40;
    comp_delay_min = 2;
    comp_delay_max = 12;
    line_kind = LineRandom;
    w_block_until = 0;
    credit_hold_until = 0;
    pf_withdraw_percent = 0;
    prefetch_percent = 0;
    atomic_percent = 0;
  endtask

  function automatic bit model_idle();
    return ops_open == 0 && !arvalid && !awvalid && !wvalid && !maint_valid &&
        ar_todo.size() == 0 && aw_todo.size() == 0 && w_todo.size() == 0 &&
        maint_todo.size() == 0 && pipe.size() == 0 && entries.size() == 0 &&
        comp_q.size() == 0 && ack_todo.size() == 0 && release_todo.size() == 0 &&
        atomic_done_todo.size() == 0 &&
        tp_credit_todo == 0 && mshr_credit_todo == 0 && foreign_q.size() == 0 &&
        ret_plan.size() == 0 && pf_todo.size() == 0 && !pf_valid && pf_credit_todo == 0;
  endfunction

  task automatic wait_idle(string phase);
    do @(negedge clk); while (!model_idle());
    repeat (4) @(negedge clk);
    if (credits_out != 0) begin
      fail(CheckCredit, $sformatf("%s: %0d credits still outstanding when idle", phase, credits_out
           ));
    end
    if (undispatched.size() != 0) begin
      fail(CheckDispatchOrder, $sformatf(
           "%s: %0d requests never dispatched", phase, undispatched.size()));
    end
    if (illegal_events != illegal_accepted) begin
      fail(CheckEvents, $sformatf(
           "%s: %0d illegal_request events for %0d illegal requests",
           phase,
           illegal_events,
           illegal_accepted
           ));
    end
    $display("tb_cf_ingress: %s done at cycle %0d, %0d errors so far", phase, cycle, total_errors);
  endtask

  // Reset is asserted between clock edges, as an asynchronous reset may be.
  task automatic enter_reset();
    #(ClockPeriod / 4);
    rst_n = 1'b0;
    init_done = 1'b0;
    #1;
    check_reset_outputs();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    progress();
  endtask

  task automatic finish_init(int unsigned init_cycles);
    repeat (init_cycles) @(negedge clk);
    first_ar_cycle = 0;
    first_aw_cycle = 0;
    init_done = 1'b1;
    init_cycle = cycle;
  endtask

  // AR and AW wait before init_done and must be taken as soon as it rises.
  task automatic run_first_access();
    laddr_t   laddr;
    axi_req_t req;
    default_knobs();
    set_traffic_knobs(100, 100);
    enter_reset();
    make_pool(8);
    laddr = pool_line();
    req   = legal_req(laddr, 1);
    push_read(req);
    laddr = pool[3];
    req = legal_req(laddr, 1);
    req.strobe_mode = 0;
    push_write(req);
    finish_init(40);
    wait_idle("first access");
    $display("tb_cf_ingress: AR taken %0d and AW %0d cycles after init_done rose",
             first_ar_cycle - init_cycle, first_aw_cycle - init_cycle);
    if (first_ar_cycle == 0 || first_ar_cycle > init_cycle + 1) begin
      fail(CheckInit, $sformatf(
           "AR presented before init_done taken at cycle %0d, init_done at %0d",
           first_ar_cycle,
           init_cycle
           ));
    end
    if (first_aw_cycle == 0 || first_aw_cycle > init_cycle + 1) begin
      fail(CheckInit, $sformatf(
           "AW presented before init_done taken at cycle %0d, init_done at %0d",
           first_aw_cycle,
           init_cycle
           ));
    end
  endtask

  // Illegal and legal requests alternating
  task automatic run_legality();
    axi_req_t req;
    default_knobs();
    make_pool(16);
    for (int i = 0; i < 120; i++) begin
      req = (i % 2 == 0) ? illegal_req(pool_line()) : legal_req(pool_line(), rand_below(2));
      if (i == 40) begin
        req.len   = 8'd255;
        req.burst = BurstIncr;
      end
      if (chance(50)) push_read(req);
      else push_write(req);
    end
    // One-beat WRAP with an unaligned address
    req = legal_req(pool_line(), 0);
    req.burst = BurstWrap;
    req.addr[4:0] = 5'h13;
    push_read(req);
    push_write(req);
    wait_idle("legality");
  endtask

  task automatic measure_latency(line_kind_e kind, bit upper, int unsigned expected);
    axi_req_t req;
    int seq;
    line_kind = kind;
    req = legal_req(pool_line(), upper ? 0 : 1);
    if (upper) begin
      req.len = 8'd0;
      req.addr[5] = 1'b1;
    end else begin
      req.burst   = BurstIncr;
      req.addr[5] = 1'b0;
    end
    seq = ops.size();
    push_read(req);
    wait_idle("latency read");
    if (ops[seq].first_r_cycle - ops[seq].accept_cycle != expected) begin
      fail(CheckLatency, $sformatf(
           "%s read, upper first %0d: first R beat %0d cycles after AR, expected %0d",
           kind.name(),
           upper,
           ops[seq].first_r_cycle - ops[seq].accept_cycle,
           expected
           ));
    end else begin
      $display("tb_cf_ingress: %s read, upper first %0d: first R beat after %0d cycles",
               kind.name(), upper, expected);
    end
  endtask

  task automatic run_latency();
    default_knobs();
    set_traffic_knobs(100, 100);
    hit_percent = 100;
    ret_error_percent = 0;
    make_pool(64);
    measure_latency(LineRaw, 1'b0, RawLatency);
    measure_latency(LineRaw, 1'b1, RawLatency);
    measure_latency(LineCompressed, 1'b0, CompLatency);
    measure_latency(LineCompressed, 1'b1, CompUpperLatency);
  endtask

  task automatic hold_case(foreign_kind_e kind, bit closing, bit full, bit maint, string name);
    foreign_t item;
    laddr_t   laddr;
    axi_req_t req;
    laddr = pool_line();
    @(negedge clk);
    item.kind = kind;
    item.laddr = laddr;
    item.closing = closing;
    item.full = full;
    item.end_cycle = cycle + 60;
    foreign_q.push_back(item);
    repeat (2) @(negedge clk);
    if (maint) push_maint(laddr);
    push_read(legal_req(laddr, 1));
    req = legal_req(laddr, 1);
    req.burst = BurstIncr;
    req.addr[5] = 1'b0;
    req.strobe_mode = kind == ForeignMshr && !closing && !full ? 0 : 1;
    push_write(req);
    push_read(legal_req(laddr, 0));
    wait_idle(name);
  endtask

  task automatic run_holds();
    axi_req_t req;
    laddr_t   laddr;
    default_knobs();
    set_traffic_knobs(100, 80);
    make_pool(32);
    hold_case(ForeignBusy, 1'b0, 1'b0, 1'b0, "hold on tp_busy");
    hold_case(ForeignComp, 1'b0, 1'b0, 1'b0, "hold on comp_busy");
    hold_case(ForeignMshr, 1'b1, 1'b0, 1'b0, "hold on MSHR closing");
    hold_case(ForeignMshr, 1'b0, 1'b1, 1'b0, "hold on MSHR full");
    hold_case(ForeignMshr, 1'b0, 1'b0, 1'b1, "maintenance held on MSHR hit");
    hold_case(ForeignBusy, 1'b0, 1'b0, 1'b1, "maintenance held on tp_busy");

    // A read behind a write whose W beats are late must wait for them.
    laddr = pool_line();
    w_block_until = cycle + 80;
    req = legal_req(laddr, 1);
    req.burst = BurstIncr;
    req.addr[5] = 1'b0;
    push_write(req);
    repeat (4) @(negedge clk);
    push_read(legal_req(laddr, 1));
    push_read(legal_req(pool_line(), 1));
    wait_idle("read behind a write waiting for W");

    // AW and AR to one line in the same cycle, the write ordered first
    set_traffic_knobs(100, 80);
    for (int i = 0; i < 8; i++) begin
      laddr = pool_line();
      req = legal_req(laddr, 1);
      req.burst = BurstIncr;
      req.addr[5] = 1'b0;
      req.strobe_mode = i % 2;
      push_write(req);
      push_read(legal_req(laddr, 1));
      wait_idle("AW and AR to one line together");
    end

    // Many requests to one line
    laddr = pool_line();
    for (int i = 0; i < 40; i++) begin
      req = legal_req(laddr, rand_below(2));
      case (rand_below(
          5
      ))
        0, 1: push_read(req);
        2, 3: push_write(req);
        default: push_maint(laddr);
      endcase
    end
    wait_idle("one hot line");
  endtask

  task automatic run_random(int unsigned count, int unsigned pool_size, string name);
    axi_req_t req;
    int unsigned pick;
    make_pool(pool_size);
    for (int unsigned i = 0; i < count; i++) begin
      pick = rand_below(100);
      req  = chance(8) ? illegal_req(pool_line()) : legal_req(pool_line(), rand_below(2));
      if (chance(30)) req.strobe_mode = 0;
      if (chance(3)) req.strobe_mode = 2;
      if (pick >= 50 && pick < 95 && chance(atomic_percent)) begin
        req = chance(10) ? illegal_atomic_req(pool_line()) : legal_atomic_req(pool_line());
      end
      if (pick < 50) push_read(req);
      else if (pick < 95) push_write(req);
      else push_maint(pool_line());
      if (prefetch_percent > 0 && chance(prefetch_percent)) push_prefetch(pool_line());
      // A foreign hold starts only on a line with no request in ingress, because a real one
      // always follows a dispatch on its line.
      if (chance(2)) begin
        foreign_t item;
        bit pending;
        item.laddr = pool_line();
        pending = 1'b0;
        foreach (undispatched[j]) if (ops[undispatched[j]].laddr == item.laddr) pending = 1'b1;
        foreach (ar_todo[j]) if (line_of(ar_todo[j].addr) == item.laddr) pending = 1'b1;
        foreach (aw_todo[j]) if (line_of(aw_todo[j].addr) == item.laddr) pending = 1'b1;
        foreach (maint_todo[j]) if (maint_todo[j].laddr == item.laddr) pending = 1'b1;
        foreach (pf_todo[j]) if (pf_todo[j].laddr == item.laddr) pending = 1'b1;
        if (awvalid || arvalid || maint_valid || pf_valid) pending = 1'b1;
        if (!pending && foreign_q.size() == 0) begin
          item.kind = foreign_kind_e'(rand_below(3));
          item.closing = chance(50);
          item.full = !item.closing;
          item.end_cycle = cycle + rand_range(5, 40);
          foreign_q.push_back(item);
        end
      end
      if (ar_todo.size() + aw_todo.size() > 24) begin
        do @(negedge clk); while (ar_todo.size() + aw_todo.size() > 8);
      end
    end
    wait_idle(name);
  endtask

  task automatic run_credits();
    default_knobs();
    set_traffic_knobs(100, 100);
    hit_percent = 0;
    fill_error_percent = 0;
    fill_delay_min = 300;
    fill_delay_max = 400;
    make_pool(512);
    credits_max = 0;
    for (int i = 0; i < 90; i++) begin
      if (i % 3 == 2) begin
        axi_req_t req;
        req = legal_req(pool[i], 0);
        req.strobe_mode = 1;
        push_write(req);
      end else begin
        push_read(legal_req(pool[i], rand_below(2)));
      end
    end
    wait_idle("credits exhausted");
    $display("tb_cf_ingress: at most %0d credits outstanding of %0d", credits_max, Cfg.Mshrs);
    if (credits_max != Cfg.Mshrs) begin
      fail(CheckCredit, $sformatf(
           "at most %0d credits were used, expected all %0d", credits_max, Cfg.Mshrs));
    end
  endtask

  task automatic run_utilization(int unsigned count);
    axi_req_t req;
    default_knobs();
    set_traffic_knobs(100, 100);
    hit_percent = 100;
    ret_error_percent = 0;
    line_kind = LineRandom;
    make_pool(4096);
    measure = 1'b1;
    measure_beats = 0;
    for (int unsigned i = 0; i < count; i++) begin
      req = legal_req(pool_line(), 1);
      push_read(req);
    end
    wait_idle("utilization");
    measure = 1'b0;
    utilization_x10 = measure_beats * 1000 / (measure_last - measure_first + 1);
    $display("tb_cf_ingress: R utilization %0d.%0d%% (%0d beats in %0d cycles), target %0d%%",
             utilization_x10 / 10, utilization_x10 % 10, measure_beats,
             measure_last - measure_first + 1, UtilizationTarget);
    if (utilization_x10 < UtilizationTarget * 10) begin
      fail(CheckUtilization, $sformatf(
           "R utilization %0d.%0d%% below %0d%%",
           utilization_x10 / 10,
           utilization_x10 % 10,
           UtilizationTarget
           ));
    end
  endtask

  task automatic run_reset_mid_traffic();
    axi_req_t req;
    default_knobs();
    make_pool(16);
    for (int i = 0; i < 60; i++) begin
      req = legal_req(pool_line(), rand_below(2));
      if (chance(50)) push_read(req);
      else push_write(req);
    end
    repeat (150) @(negedge clk);
    enter_reset();
    default_knobs();
    set_traffic_knobs(100, 100);
    req = legal_req(pool_line(), 1);
    push_read(req);
    req = legal_req(pool_line(), 1);
    req.strobe_mode = 0;
    push_write(req);
    finish_init(30);
    wait_idle("reset in mid-traffic");
    if (first_ar_cycle == 0 || first_ar_cycle > init_cycle + 1) begin
      fail(CheckInit, $sformatf(
           "AR after reset taken at cycle %0d, init_done at %0d", first_ar_cycle, init_cycle));
    end
  endtask

  // ATOMIC CASES
  task automatic throttle();
    if (aw_todo.size() + ar_todo.size() > 24) begin
      do @(negedge clk); while (aw_todo.size() + ar_todo.size() > 8);
    end
  endtask

  // Every AWATOP code, and every kind with every size, offset and burst, with AWLEN and
  // AWLOCK set apart
  task automatic run_atomic_decode();
    axi_req_t req;
    int unsigned legal_seen;
    int unsigned illegal_seen;
    default_knobs();
    set_traffic_knobs(100, 80);
    make_pool(32);
    legal_seen = 0;
    illegal_seen = 0;
    for (int unsigned code = 1; code < 64; code++) begin
      for (int unsigned size = 0; size < 4; size++) begin
        req = atomic_req(pool_line(), 6'(code), size, 8);
        if (write_legal(req)) legal_seen++;
        else illegal_seen++;
        push_write(req);
        throttle();
      end
    end
    for (int unsigned kind = 0; kind < 4; kind++) begin
      for (int unsigned size = 0; size < 8; size++) begin
        for (int unsigned offset = 0; offset < 64; offset++) begin
          req = atomic_req(pool_line(), atop_of(kind), size, offset);
          if (write_legal(req)) legal_seen++;
          else illegal_seen++;
          push_write(req);
          // the other bursts, and the one-beat WRAP outside AtomicCompare
          if (offset % 8 == 0 || (kind == 3 && offset % 4 == 2)) begin
            for (int unsigned burst = 0; burst < 4; burst++) begin
              if (2'(burst) == req.burst) continue;
              req.burst = 2'(burst);
              req.id = id_t'(rand_below(16));
              push_write(req);
              illegal_seen++;
            end
          end
          throttle();
        end
        req = atomic_req(pool_line(), atop_of(kind), size, 0);
        req.len = 8'(rand_range(1, 3));
        push_write(req);
        req = atomic_req(pool_line(), atop_of(kind), size, 0);
        req.lock = 1'b1;
        push_write(req);
        illegal_seen += 2;
      end
    end
    wait_idle("atomic decode");
    $display("tb_cf_ingress: atomic decode with %0d legal and %0d illegal forms", legal_seen,
             illegal_seen);
  endtask

  // Illegal atomics answer every W beat and, with AWATOP[5], the R beats of the AT2 rule.
  task automatic run_atomic_beats();
    axi_req_t req;
    int unsigned lengths[9] = '{0, 1, 2, 3, 4, 5, 8, 254, 255};
    logic [AtopWidth-1:0] codes[7] = '{6'b110001, 6'b100000, 6'b101111, 6'b110000, 6'b111010,
                                         6'b010101, 6'b000110};
    int unsigned start;
    default_knobs();
    set_traffic_knobs(100, 80);
    make_pool(16);
    start = atomic_illegal_r_checked;
    foreach (codes[c]) begin
      foreach (lengths[l]) begin
        req = atomic_req(pool_line(), codes[c], 2, 0);
        req.len = 8'(lengths[l]);
        if (req.len == 0) req.lock = 1'b1;
        push_write(req);
        if (chance(50)) push_read(legal_req(pool_line(), rand_below(2)));
        throttle();
      end
    end
    wait_idle("illegal atomic beats");
    // five of the codes have AWATOP[5] set
    if (atomic_illegal_r_checked - start != 5 * 9) begin
      fail(CheckAtomicCase, $sformatf(
           "%0d illegal atomics answered on R, expected 45", atomic_illegal_r_checked - start));
    end
  endtask

  // AR and an atomic with R in one cycle, of one ID and of two
  task automatic run_atomic_with_read();
    axi_req_t atomic;
    axi_req_t read;
    int unsigned start;
    int unsigned same_id_start;
    default_knobs();
    set_traffic_knobs(100, 100);
    make_pool(32);
    start = atomic_ar_pairs;
    same_id_start = atomic_ar_pairs_same_id;
    for (int i = 0; i < 24; i++) begin
      atomic = atomic_req(pool_line(), atop_of(1 + rand_below(3)), 2, 4 * rand_below(16));
      read = legal_req(chance(30) ? line_of(atomic.addr) : pool_line(), rand_below(2));
      if (i % 4 != 3) read.id = atomic.id;
      hit_percent = i % 2 == 0 ? 100 : 0;
      push_write(atomic);
      push_read(read);
      wait_idle("AR and atomic together");
    end
    if (atomic_ar_pairs_same_id - same_id_start < 18 || atomic_ar_pairs - start < 24) begin
      fail(CheckAtomicCase, $sformatf(
           "%0d AR and atomic pairs accepted together, %0d of one ID, expected 24 and 18",
           atomic_ar_pairs - start,
           atomic_ar_pairs_same_id - same_id_start
           ));
    end
    // back to back, with reads of the same IDs around them
    set_traffic_knobs(100, 60);
    hit_percent = 60;
    for (int i = 0; i < 200; i++) begin
      atomic = legal_atomic_req(pool_line());
      atomic.id = id_t'(rand_below(4));
      read = legal_req(pool_line(), rand_below(2));
      read.id = id_t'(rand_below(4));
      push_write(atomic);
      push_read(read);
      throttle();
    end
    wait_idle("atomics among reads of few IDs");

    // R stalled, so the reads and atomics fill every return slot
    set_traffic_knobs(100, 100);
    r_ready_percent = 0;
    hit_percent = 100;
    for (int i = 0; i < 70; i++) push_read(legal_req(pool_line(), rand_below(2)));
    repeat (300) @(negedge clk);
    for (int i = 0; i < 12; i++) begin
      push_write(atomic_req(pool_line(), atop_of(1 + rand_below(3)), 3, 8 * rand_below(8)));
    end
    repeat (300) @(negedge clk);
    r_ready_percent = 100;
    wait_idle("return slots exhausted");
    if (aw_held_on_return == 0 || ar_held_on_return == 0) begin
      fail(CheckAtomicCase, $sformatf(
           "AW held for a return slot in %0d cycles and AR with one slot free in %0d",
           aw_held_on_return,
           ar_held_on_return
           ));
    end
  endtask

  task automatic run_atomics(int unsigned count);
    run_atomic_decode();
    run_atomic_beats();
    run_atomic_with_read();
    default_knobs();
    atomic_percent = 40;
    run_random(count, 24, "random with atomics");
    default_knobs();
    set_traffic_knobs(90, 40);
    atomic_percent = 60;
    fill_delay_max = 120;
    run_random(count / 2, 64, "random with atomics, slow units");
    if (atomic_fields_checked == 0 || atomic_done_with_ack == 0 || atomic_b_checked == 0
        || atomic_r_checked == 0) begin
      fail(CheckAtomicCase, $sformatf(
           "atomic coverage: %0d fields read, %0d B, %0d R, %0d completions beside a T3 acknowledge",
           atomic_fields_checked,
           atomic_b_checked,
           atomic_r_checked,
           atomic_done_with_ack
           ));
    end
  endtask

  // PREFETCH CASES
  bit fresh_used[laddr_t];

  // A line that no earlier case has used
  function automatic laddr_t fresh_line();
    laddr_t laddr;
    do laddr = laddr_t'({rand32(), rand32()}); while (fresh_used.exists(laddr));
    fresh_used[laddr] = 1'b1;
    return laddr;
  endfunction

  task automatic wait_until_credits(int unsigned count, string what);
    longint unsigned limit;
    limit = cycle + 2000;
    do @(negedge clk); while (credits_out != count && cycle < limit);
    if (credits_out != count) begin
      fail(CheckPrefetchCase, $sformatf(
           "%s: %0d credits outstanding, expected %0d", what, credits_out, count));
    end
  endtask

  function automatic int last_op(op_kind_e kind, laddr_t laddr);
    for (int i = ops.size() - 1; i >= 0; i--) begin
      if (ops[i].kind == kind && ops[i].laddr == laddr) return i;
    end
    return -1;
  endfunction

  // The demand read must leave ingress ahead of the prefetch that was queued before it.
  function automatic void check_demand_first(laddr_t laddr, string what);
    int demand;
    int prefetch;
    demand   = last_op(OpRead, laddr);
    prefetch = last_op(OpPrefetch, laddr);
    if (demand < 0 || prefetch < 0 || prefetch > demand) begin
      fail(CheckPrefetchCase, $sformatf(
           "%s: prefetch and read of line %h not accepted in order", what, laddr));
    end else if (!ops[demand].dispatched || !ops[prefetch].dispatched ||
                 ops[demand].dispatch_cycle >= ops[prefetch].dispatch_cycle) begin
      fail(CheckPrefetchCase, $sformatf(
           "%s: read seq %0d dispatched at cycle %0d, the prefetch queued before it at %0d",
           what,
           demand,
           ops[demand].dispatch_cycle,
           ops[prefetch].dispatch_cycle
           ));
    end else begin
      $display("tb_cf_ingress: %s: read dispatched at cycle %0d, prefetch at %0d", what,
               ops[demand].dispatch_cycle, ops[prefetch].dispatch_cycle);
    end
  endfunction

  function automatic void expect_seen(int unsigned count, string what);
    if (count == 0) fail(CheckPrefetchCase, $sformatf("no %s", what));
  endfunction

  // Prefetches presented together with AR handshakes and maintenance requests
  task automatic run_prefetch_port();
    default_knobs();
    set_traffic_knobs(100, 100);
    pf_refused_ar = 0;
    pf_refused_maint = 0;
    for (int i = 0; i < 8; i++) begin
      push_read(legal_req(fresh_line(), 1));
      push_prefetch(fresh_line());
    end
    wait_idle("prefetches beside AR");
    for (int i = 0; i < 8; i++) begin
      push_maint(fresh_line());
      push_prefetch(fresh_line());
    end
    wait_idle("prefetches beside maintenance");
    expect_seen(pf_refused_ar, "prefetch refused in an AR handshake cycle");
    expect_seen(pf_refused_maint, "prefetch refused beside a maintenance request");
  endtask

  // Nine requests held in the queue leave seven entries free.
  task automatic run_prefetch_entries();
    default_knobs();
    set_traffic_knobs(100, 100);
    hit_percent = 100;
    pf_refused_entries = 0;
    pf_taken_at_entries = 0;
    tp_ready_percent = 0;
    for (int i = 0; i < 9; i++) push_read(legal_req(fresh_line(), 1));
    repeat (30) @(negedge clk);
    if (undispatched.size() != 9) begin
      fail(CheckPrefetchCase, $sformatf("%0d requests held, expected 9", undispatched.size()));
    end
    push_prefetch(fresh_line());
    repeat (20) @(negedge clk);
    tp_ready_percent = 100;
    wait_idle("prefetch with seven entries free");
    expect_seen(pf_refused_entries, "prefetch refused with seven entries free");
    expect_seen(pf_taken_at_entries, "prefetch taken with eight entries free");
  endtask

  task automatic run_prefetch_queued();
    default_knobs();
    set_traffic_knobs(100, 100);
    pf_refused_queued  = 0;
    pf_taken_at_queued = 0;
    tp_ready_percent   = 0;
    for (int i = 0; i < 6; i++) push_prefetch(fresh_line());
    repeat (30) @(negedge clk);
    if (undispatched.size() != PrefetchMaxQueued) begin
      fail(CheckPrefetchCase, $sformatf(
           "%0d prefetches queued, expected %0d", undispatched.size(), PrefetchMaxQueued));
    end
    tp_ready_percent = 100;
    wait_idle("prefetch with four queued");
    expect_seen(pf_refused_queued, "prefetch refused with four queued");
    expect_seen(pf_taken_at_queued, "prefetch taken with three queued");
  endtask

  // Twenty-four misses leave eight credits. The last one fills first and frees the ninth.
  task automatic run_prefetch_credits();
    default_knobs();
    set_traffic_knobs(100, 100);
    hit_percent = 0;
    fill_error_percent = 0;
    pf_refused_credits = 0;
    pf_taken_at_credits = 0;
    fill_delay_min = 400;
    fill_delay_max = 400;
    for (int i = 0; i < 23; i++) push_read(legal_req(fresh_line(), 1));
    wait_until_credits(23, "misses before the prefetch");
    fill_delay_min = 40;
    fill_delay_max = 40;
    push_read(legal_req(fresh_line(), 1));
    wait_until_credits(24, "misses before the prefetch");
    push_prefetch(fresh_line());
    wait_idle("prefetch with eight credits");
    expect_seen(pf_refused_credits, "prefetch refused with eight credits");
    expect_seen(pf_taken_at_credits, "prefetch taken with nine credits");
  endtask

  // A read of a queued prefetch's line goes first, whether the two wait for T0, for a busy
  // line or for a credit.
  task automatic run_prefetch_demand_first();
    laddr_t   laddr;
    foreign_t item;
    default_knobs();
    set_traffic_knobs(100, 100);
    hit_percent = 100;

    laddr = fresh_line();
    tp_ready_percent = 0;
    push_prefetch(laddr);
    repeat (10) @(negedge clk);
    push_read(legal_req(laddr, 1));
    repeat (10) @(negedge clk);
    tp_ready_percent = 100;
    wait_idle("read after a prefetch held by T0");
    check_demand_first(laddr, "held by T0");

    laddr = fresh_line();
    item.kind = ForeignBusy;
    item.laddr = laddr;
    item.closing = 1'b0;
    item.full = 1'b0;
    item.end_cycle = cycle + 40;
    foreign_q.push_back(item);
    repeat (2) @(negedge clk);
    push_prefetch(laddr);
    repeat (10) @(negedge clk);
    push_read(legal_req(laddr, 0));
    wait_idle("read after a prefetch held by a busy line");
    check_demand_first(laddr, "held by a busy line");

    // The prefetch is inserted with every credit free and held by a busy line while 32
    // misses take the credits.
    hit_percent = 0;
    fill_error_percent = 0;
    fill_delay_min = 200;
    fill_delay_max = 260;
    laddr = fresh_line();
    item.laddr = laddr;
    item.end_cycle = cycle + 100;
    foreign_q.push_back(item);
    repeat (2) @(negedge clk);
    push_prefetch(laddr);
    repeat (4) @(negedge clk);
    for (int i = 0; i < 32; i++) push_read(legal_req(fresh_line(), 1));
    wait_until_credits(Cfg.Mshrs, "misses that take every credit");
    while (foreign_q.size() > 0) @(negedge clk);
    repeat (4) @(negedge clk);
    push_read(legal_req(laddr, 1));
    wait_idle("read after a prefetch waiting for a credit");
    check_demand_first(laddr, "waiting for a credit");
  endtask

  // Dropped prefetch passes return their credits in the same cycles as the other returns,
  // and afterwards every credit can still be used.
  task automatic run_prefetch_returns();
    default_knobs();
    set_traffic_knobs(100, 100);
    hit_percent = 50;
    fill_error_percent = 0;
    fill_delay_min = 10;
    fill_delay_max = 60;
    make_pool(32);
    returns_together = 0;
    for (int round = 0; round < 4; round++) begin
      credit_hold_until = cycle + 150;
      for (int i = 0; i < 16; i++) push_prefetch(pool_line());
      repeat (30) @(negedge clk);
      for (int i = 0; i < 40; i++) begin
        if (chance(50)) begin
          push_read(legal_req(pool_line(), rand_below(2)));
        end else begin
          axi_req_t req;
          req = legal_req(pool_line(), rand_below(2));
          req.strobe_mode = 1;
          push_write(req);
        end
        if (chance(30)) push_prefetch(pool_line());
      end
      wait_idle("prefetch credits returned with the others");
    end
    credit_hold_until = 0;
    expect_seen(returns_together, "cycle with tp, MSHR and prefetch credit returns together");

    hit_percent = 0;
    fill_delay_min = 300;
    fill_delay_max = 400;
    credits_max = 0;
    for (int i = 0; i < 48; i++) push_read(legal_req(fresh_line(), 1));
    wait_idle("credits after prefetch returns");
    if (credits_max != Cfg.Mshrs) begin
      fail(CheckCredit, $sformatf(
           "after prefetch returns at most %0d credits were used, expected all %0d",
           credits_max,
           Cfg.Mshrs
           ));
    end
  endtask

  task automatic run_prefetch();
    run_prefetch_port();
    run_prefetch_entries();
    run_prefetch_queued();
    run_prefetch_credits();
    run_prefetch_demand_first();
    run_prefetch_returns();
  endtask

  // WALK HOLD CASES
  function automatic laddr_t line_in_set(int unsigned set);
    laddr_t laddr;
    laddr = fresh_line();
    laddr[LineIndexWidth+:SetWidth] = SetWidth'(set % Cfg.Sets);
    return laddr;
  endfunction

  task automatic set_window(bit valid, int unsigned base);
    @(negedge clk);
    hold_valid = valid;
    hold_base  = SetWidth'(base % Cfg.Sets);
  endtask

  task automatic wait_accepted();
    do @(negedge clk);
    while (ar_todo.size() != 0 || aw_todo.size() != 0 || w_todo.size() != 0 || arvalid ||
           awvalid || wvalid);
  endtask

  function automatic void expect_dispatch(int seq, bit dispatched, string what);
    if (seq < 0) begin
      fail(CheckWalkHold, $sformatf("%s: request never accepted", what));
    end else if (ops[seq].dispatched != dispatched) begin
      fail(CheckWalkHold, $sformatf("%s: seq %0d to line %h %s", what, seq, ops[seq].laddr,
                                    dispatched ? "not dispatched" : "dispatched"));
    end
  endfunction

  function automatic axi_req_t full_write_req(laddr_t laddr);
    axi_req_t req;
    req = legal_req(laddr, 1);
    req.burst = BurstIncr;
    req.addr[5] = 1'b0;
    req.strobe_mode = 0;
    return req;
  endfunction

  // The window from the base holds a partial write at its first set, a full write that joins
  // an MSHR entry in its middle and an atomic at its last set. A full write to the
  // compressor, reads of held sets and writes of the set just past the window and the set
  // just behind the base are dispatched while the window stays. Every write is pushed after
  // the window is set, so each held write is held from its insertion.
  task automatic run_walk_hold_sets(int unsigned base, string name);
    laddr_t lines[8];
    int unsigned offsets[8];  // set of each line from the base
    int held[$];
    int free[$];
    foreign_t item;
    longint unsigned release_cycle;
    offsets = '{0, HoldSpan / 2, HoldSpan - 1, 0, 0, HoldSpan - 1, HoldSpan, Cfg.Sets - 1};
    default_knobs();
    set_traffic_knobs(100, 80);
    foreach (lines[i]) lines[i] = line_in_set(base + offsets[i]);
    item.kind = ForeignMshr;
    item.laddr = lines[1];
    item.closing = 1'b0;
    item.full = 1'b0;
    item.end_cycle = cycle + 2 * WalkHoldCycles;
    foreign_q.push_back(item);
    set_window(1'b1, base);
    repeat (2) @(negedge clk);

    push_write(legal_req(lines[0], 0));
    push_write(full_write_req(lines[1]));
    push_write(legal_atomic_req(lines[2]));
    push_write(full_write_req(lines[3]));
    push_read(legal_req(lines[4], 1));
    push_read(legal_req(lines[5], 0));
    push_write(legal_req(lines[6], 0));
    push_write(legal_atomic_req(lines[7]));
    wait_accepted();
    held = {last_op(OpWrite, lines[0]), last_op(OpWrite, lines[1]), last_op(OpWrite, lines[2])};
    free = {last_op(OpWrite, lines[3]), last_op(OpRead, lines[4]), last_op(OpRead, lines[5]),
            last_op(OpWrite, lines[6]), last_op(OpWrite, lines[7])};
    repeat (WalkHoldCycles) @(negedge clk);

    foreach (held[i]) expect_dispatch(held[i], 1'b0, $sformatf("%s, held write", name));
    foreach (free[i]) expect_dispatch(free[i], 1'b1, $sformatf("%s, request beside it", name));
    if (free[0] >= 0 && !ops[free[0]].via_comp) begin
      fail(CheckWalkHold, $sformatf(
           "%s: full write of a held set with no MSHR entry not sent to cf_comp", name));
    end
    release_cycle = cycle;
    set_window(1'b0, 0);
    wait_idle(name);
    foreach (held[i]) begin
      if (held[i] >= 0 && ops[held[i]].dispatch_cycle <= release_cycle) begin
        fail(CheckWalkHold, $sformatf(
             "%s: held write seq %0d dispatched at cycle %0d, before the release at %0d",
             name, held[i], ops[held[i]].dispatch_cycle, release_cycle));
      end
    end
  endtask

  // A write waits in the offer register while the tag pipeline is not ready. Its set then
  // enters the window, either as the base when the window opens or as the last set when the
  // window moves on by one. The offer may stay in the cycle after that and must be gone in
  // the one after, and the write waits for the release.
  task automatic run_walk_hold_offer(bit move);
    laddr_t laddr;
    int seq;
    bit offered;
    int unsigned set;
    string name;
    name = move ? "walk hold, offer at the set that a move adds" :
        "walk hold, offer at the base of a new window";
    default_knobs();
    set_traffic_knobs(100, 80);
    tp_ready_percent = 0;
    set = rand_below(Cfg.Sets);
    set_window(move, set + Cfg.Sets - HoldSpan);
    repeat (2) @(negedge clk);
    laddr = line_in_set(set);
    push_write(legal_req(laddr, 0));
    offered = 1'b0;
    for (int i = 0; i < 200 && !offered; i++) begin
      @(negedge clk);
      offered = tp_req_valid && tp_req.kind == TpWrite && tp_req.laddr == laddr;
    end
    if (!offered) fail(CheckWalkHold, $sformatf("%s: write to line %h never offered", name, laddr));
    seq = last_op(OpWrite, laddr);

    set_window(1'b1, move ? set + Cfg.Sets - HoldSpan + 1 : set);
    repeat (2) @(negedge clk);
    if (tp_req_valid && tp_req.laddr == laddr) begin
      fail(CheckWalkHold, $sformatf("%s: offer of line %h stays after its set is held", name,
                                    laddr));
    end
    tp_ready_percent = 100;
    repeat (100) @(negedge clk);
    expect_dispatch(seq, 1'b0, name);
    set_window(1'b0, 0);
    wait_idle(name);
  endtask

  // The window moves on like a walk, one set at a time with gaps of 1 to 12 cycles, over
  // random traffic with atomics on lines of every set. The per-cycle rule checks each offer,
  // and writes held by the window must be let go by its moves while it is still valid.
  task automatic run_walk_hold_moves(int unsigned count, string name);
    int unsigned base;
    int first_seq;
    default_knobs();
    atomic_percent = 40;
    first_seq = ops.size();
    hold_history.delete();
    keep_history = 1'b1;
    base = rand_below(Cfg.Sets);
    set_window(1'b1, base);
    window_moving  = 1'b1;
    window_stopped = 1'b0;
    fork
      begin
        while (window_moving) begin
          repeat (rand_range(1, 12)) @(negedge clk);
          base++;
          walk_hold_moves++;
          set_window(1'b1, base);
        end
        window_stopped = 1'b1;
      end
    join_none
    run_random(count, 32, name);
    window_moving = 1'b0;
    wait (window_stopped);
    set_window(1'b0, 0);
    keep_history = 1'b0;

    for (int seq = first_seq; seq < ops.size(); seq++) begin
      bit was_held;
      if (ops[seq].kind != OpWrite || !ops[seq].dispatched || ops[seq].via_comp) continue;
      if (!hold_history.exists(ops[seq].dispatch_cycle)) continue;
      if (!hold_history[ops[seq].dispatch_cycle].valid) continue;
      was_held = 1'b0;
      for (longint unsigned at = ops[seq].accept_cycle; at < ops[seq].dispatch_cycle; at++) begin
        if (hold_history.exists(at) && in_window(hold_history[at], ops[seq].laddr)) was_held = 1'b1;
      end
      if (was_held) walk_hold_released++;
    end
    hold_history.delete();
  endtask

  task automatic run_walk_hold();
    walk_hold_others = 0;
    walk_hold_released = 0;
    walk_hold_moves = 0;
    run_walk_hold_sets(rand_below(Cfg.Sets), "walk hold, window from a random set");
    run_walk_hold_sets(Cfg.Sets - HoldSpan / 2, "walk hold, window across the last set");
    run_walk_hold_offer(1'b0);
    run_walk_hold_offer(1'b1);
    run_walk_hold_moves(1000, "walk hold, moving window");
    if (walk_hold_others == 0) begin
      fail(CheckWalkHold, "no write of another set offered while a window was valid");
    end
    if (walk_hold_released == 0) begin
      fail(CheckWalkHold, "no held write let go by a move of the window");
    end
  endtask

  function automatic void print_summary();
    $display(
        "tb_cf_ingress: %0d reads, %0d writes (%0d to cf_comp, %0d full merges, %0d merges read), %0d illegal, %0d maintenance checked",
        reads_checked, writes_checked, comp_writes, full_merges, merges_checked, illegal_checked,
        maint_checked);
    $display("tb_cf_ingress: %0d R beats, %0d B, %0d cycles with a request waiting in ingress",
             r_beats, b_count, held_cycles);
    $display(
        "tb_cf_ingress: hold cycles: tp_busy %0d, comp_busy %0d, closing %0d, full %0d, maintenance on MSHR hit %0d",
        hold_seen[0], hold_seen[1], hold_seen[2], hold_seen[3], hold_seen[4]);
    $display("tb_cf_ingress: %0d AW and AR pairs to one line accepted in the same cycle",
             same_line_pairs);
    $display("tb_cf_ingress: %0d illegal AW and AR pairs accepted in the same cycle",
             illegal_pairs);
    $display(
        "tb_cf_ingress: %0d atomics accepted (%0d illegal), %0d B and %0d R of legal ones, %0d illegal R bursts, %0d fields read",
        atomics_accepted, atomics_illegal, atomic_b_checked, atomic_r_checked,
        atomic_illegal_r_checked, atomic_fields_checked);
    $display(
        "tb_cf_ingress: %0d atomics with R accepted beside an AR, %0d of the same ID, %0d completions beside a T3 acknowledge",
        atomic_ar_pairs, atomic_ar_pairs_same_id, atomic_done_with_ack);
    $display(
        "tb_cf_ingress: %0d cycles of AW held for a return slot alone, %0d of AR held with one return slot free",
        aw_held_on_return, ar_held_on_return);
    $display(
        "tb_cf_ingress: %0d write offers of other sets while a walk window was valid, %0d held writes let go by %0d moves",
        walk_hold_others, walk_hold_released, walk_hold_moves);
    $display(
        "tb_cf_ingress: %0d prefetches dispatched (%0d dropped at T3, %0d allocated), refused beside AR %0d, maintenance %0d, at 7 entries %0d, 4 queued %0d, 8 credits %0d",
        pf_checked, pf_dropped, pf_allocated, pf_refused_ar, pf_refused_maint, pf_refused_entries,
        pf_refused_queued, pf_refused_credits);
    $display(
        "tb_cf_ingress: prefetches taken at 8 entries %0d, 3 queued %0d, 9 credits %0d; %0d cycles with all three credit returns",
        pf_taken_at_entries, pf_taken_at_queued, pf_taken_at_credits, returns_together);
    for (int k = 0; k < CheckCount; k++) begin
      check_e kind;
      kind = check_e'(k);
      if (error_count[k] > 0) begin
        $display("tb_cf_ingress: %0d failures of %s", error_count[k], kind.name());
      end
    end
    $display("tb_cf_ingress: %0d errors in %0d cycles", total_errors, cycle);
    if (total_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
  endfunction

  // MAIN
  initial begin
    int unsigned count;
    int unsigned seed;
    if (!$value$plusargs("ops=%d", count)) count = DefaultOps;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = {32'h9e37_79b9, seed} ^ 64'h0123_4567_89ab_cdef;
    $display("tb_cf_ingress: seed %0d, %0d random requests", seed, count);

    cycle = 0;
    last_progress = 0;
    measure = 1'b0;
    illegal_pairs = 0;
    clear_models();
    default_knobs();
    rst_n = 1'b0;
    init_done = 1'b0;
    next_entry_id = 0;
    hold_valid = 1'b0;
    hold_base = '0;
    keep_history = 1'b0;

    run_first_access();
    run_legality();
    run_latency();
    run_holds();
    default_knobs();
    run_random(count, 24, "random, few lines");
    default_knobs();
    set_traffic_knobs(90, 40);
    fill_delay_max = 120;
    run_random(count / 2, 64, "random, slow units");
    run_credits();
    run_utilization(1000);
    run_reset_mid_traffic();
    default_knobs();
    run_random(count / 4, 16, "random after reset");
    run_prefetch();
    default_knobs();
    prefetch_percent = 20;
    pf_withdraw_percent = 10;
    run_random(count / 2, 24, "random with prefetches");
    default_knobs();
    set_traffic_knobs(90, 40);
    prefetch_percent = 40;
    fill_delay_max   = 120;
    run_random(count / 4, 64, "random with prefetches, slow units");
    run_atomics(count / 2);
    run_walk_hold();

    print_summary();
    $finish;
  end

endmodule
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
