// Completions and return-slot writes of the MSHR's atomic targets under a free pipeline and port.
module cf_formal_atomic
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = '{
        Sets: 2,
        AddrWidth: 10,
        UpIdWidth: 2,
        DnIdWidth: 2,
        SliceLsb: 8,
        SliceWidth: 0,
        ReturnSlots: 2,
        WriteSlots: 2,
        Mshrs: 2,
        MshrTargets: 2,
        WbufEntries: 2,
        WbufTrackers: 2,
        ReadQueue: 2,
        CompEntries: 2,
        ScrubStarveLimit: 4,
        LeaderSets: 1
    },
    parameter int unsigned Passes = 2,  // passes on distinct lines in the pipeline
    parameter int unsigned Lines = 2,  // line addresses that passes may carry
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned MshrWidth = index_width(Cfg.Mshrs),
    localparam int unsigned RslotWidth = index_width(Cfg.ReturnSlots),
    localparam int unsigned WslotWidth = index_width(Cfg.WriteSlots)
) (
    input logic clk_i,
    input logic rst_ni,

    // pipeline choices
    input logic                                dispatch_i,
    input logic      [      LineAddrWidth-1:0] dispatch_laddr_i,
    input logic      [index_width(Passes)-1:0] pass_i,
    input logic                                lookup_i,
    input logic                                leave_i,
    input logic                                needs_mshr_i,
    input logic                                write_i,
    input logic                                atomic_i,
    input atomic_kind_e                        kind_i,
    input logic      [         RslotWidth-1:0] rslot_i,
    input logic      [         WslotWidth-1:0] wslot_i,
    input mshr_src_e                           src_i,
    input logic                                dirty_i,
    input logic                                prefetch_i,

    // downstream and data ports
    input logic                 rd_req_ready_i,
    input logic                 rd_beat_valid_i,
    input logic [MshrWidth-1:0] rd_beat_mshr_i,
    input logic                 rd_beat_error_i,
    input logic                 wbuf_lookup_hit_i,
    input logic                 fwd_valid_i,
    input logic [MshrWidth-1:0] fwd_mshr_i,
    input logic                 fwd_error_i,
    input logic                 cache_valid_i,
    input logic [MshrWidth-1:0] cache_mshr_i,
    input logic                 cache_error_i,
    input logic                 comp_ready_i,
    input logic                 fill_ret_ready_i,
    input logic                 wdb_rd_ready_i,
    input logic                 wdb_full_i,  // write data with every strobe set
    input logic                 wb_part_ready_i
);

  `include "cf_typedef.svh"
  `CF_TYPEDEF_ALL(Cfg)

  localparam int unsigned Entries = Cfg.Mshrs;
  localparam int unsigned Rslots = Cfg.ReturnSlots;
  localparam int unsigned Wslots = Cfg.WriteSlots;
  localparam int unsigned PassWidth = index_width(Passes);

  // DEVICE UNDER PROOF
  logic [Entries-1:0] lines_valid;
  laddr_t [Entries-1:0] lines_laddr;
  logic [Entries-1:0] lines_closing;
  logic [Entries-1:0] lines_full;
  laddr_t lookup_laddr;
  logic lookup_hit;
  mshr_idx_t lookup_idx;
  logic free_valid;
  mshr_idx_t free_idx;
  logic req_valid;
  mshr_req_t req;
  logic [TpStages-1:0] busy_valid;
  laddr_t [TpStages-1:0] busy_laddr;
  logic rd_req_valid;
  fill_req_t rd_req;
  logic rd_beat_ready;
  fill_beat_t rd_beat;
  logic fwd_ready;
  mshr_data_t fwd;
  mshr_data_t cache;
  logic fill_ret_valid;
  fill_ret_t fill_ret;
  logic wdb_rd_valid;
  wslot_t wdb_rd_wslot;
  logic wdb_data_valid_q;
  wdata_t wdb_data;
  logic wslot_release_valid;
  wslot_t wslot_release;
  logic atomic_done_valid;
  atomic_done_t atomic_done;

  cf_mshr #(
      .Cfg          (Cfg),
      .mshr_req_t   (mshr_req_t),
      .fill_req_t   (fill_req_t),
      .fill_beat_t  (fill_beat_t),
      .comp_in_t    (comp_in_t),
      .fill_ret_t   (fill_ret_t),
      .wdata_t      (wdata_t),
      .mshr_data_t  (mshr_data_t),
      .wb_part_t    (wb_part_t),
      .err_log_t    (err_log_t),
      .atomic_done_t(atomic_done_t)
  ) u_mshr (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .lines_valid_o        (lines_valid),
      .lines_laddr_o        (lines_laddr),
      .lines_closing_o      (lines_closing),
      .lines_full_o         (lines_full),
      .tp_lookup_laddr_i    (lookup_laddr),
      .tp_lookup_hit_o      (lookup_hit),
      .tp_lookup_idx_o      (lookup_idx),
      .free_valid_o         (free_valid),
      .free_idx_o           (free_idx),
      .req_valid_i          (req_valid),
      .req_i                (req),
      .tp_busy_valid_i      (busy_valid),
      .tp_busy_laddr_i      (busy_laddr),
      .credit_return_o      (),
      .rd_req_valid_o       (rd_req_valid),
      .rd_req_ready_i       (rd_req_ready_i),
      .rd_req_o             (rd_req),
      .rd_beat_valid_i      (rd_beat_valid_i),
      .rd_beat_ready_o      (rd_beat_ready),
      .rd_beat_i            (rd_beat),
      .read_issue_valid_o   (),
      .read_issue_laddr_o   (),
      .wbuf_lookup_valid_o  (),
      .wbuf_lookup_laddr_o  (),
      .wbuf_lookup_hit_i    (wbuf_lookup_hit_i),
      .fwd_valid_i          (fwd_valid_i),
      .fwd_ready_o          (fwd_ready),
      .fwd_i                (fwd),
      .cache_valid_i        (cache_valid_i),
      .cache_i              (cache),
      .comp_valid_o         (),
      .comp_ready_i         (comp_ready_i),
      .comp_o               (),
      .fill_ret_valid_o     (fill_ret_valid),
      .fill_ret_ready_i     (fill_ret_ready_i),
      .fill_ret_o           (fill_ret),
      .wdb_rd_valid_o       (wdb_rd_valid),
      .wdb_rd_ready_i       (wdb_rd_ready_i),
      .wdb_rd_wslot_o       (wdb_rd_wslot),
      .wdb_rd_data_valid_i  (wdb_data_valid_q),
      .wdb_rd_data_i        (wdb_data),
      .wslot_release_valid_o(wslot_release_valid),
      .wslot_release_o      (wslot_release),
      .atomic_done_valid_o  (atomic_done_valid),
      .atomic_done_o        (atomic_done),
      .wb_part_next_valid_o (),
      .wb_part_next_laddr_o (),
      .wb_part_valid_o      (),
      .wb_part_ready_i      (wb_part_ready_i),
      .wb_part_o            (),
      .busy_o               (),
      .err_valid_o          (),
      .err_o                (),
      .events_o             ()
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // PIPELINE MODEL
  // As in the line uniqueness proof: a pass is busy from the cycle after its dispatch until
  // the cycle after it leaves T3, looks its line up at T2 and uses that answer when it leaves.
  typedef enum logic [1:0] {
    PassIdle,
    PassFront,
    PassLooked,
    PassLeft
  } pass_state_e;

  pass_state_e [Passes-1:0] pass_state_q;
  laddr_t [Passes-1:0] pass_laddr_q;
  logic [Passes-1:0] pass_hit_q;
  mshr_idx_t [Passes-1:0] pass_idx_q;
  logic [Passes-1:0] pass_new_q;  // first cycle after the grant, the pass is in T1
  logic dispatch_held;
  logic line_in_pipe;
  logic do_leave;

  always_comb begin
    dispatch_held = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (lines_valid[entry] && lines_laddr[entry] == dispatch_laddr_i &&
          (lines_closing[entry] || lines_full[entry])) begin
        dispatch_held = 1'b1;
      end
    end
    line_in_pipe = 1'b0;
    for (int unsigned pass = 0; pass < Passes; pass++) begin
      if (pass_state_q[pass] != PassIdle && pass_laddr_q[pass] == dispatch_laddr_i) begin
        line_in_pipe = 1'b1;
      end
    end
  end

  assign do_leave = leave_i && pass_state_q[pass_i] == PassLooked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_state_q <= '{default: PassIdle};
      pass_new_q   <= '0;
      pass_laddr_q <= '0;
      pass_hit_q   <= '0;
      pass_idx_q   <= '0;
    end else begin
      pass_new_q <= '0;
      for (int unsigned pass = 0; pass < Passes; pass++) begin
        if (pass_state_q[pass] == PassLeft) pass_state_q[pass] <= PassIdle;
      end
      if (dispatch_i && pass_state_q[pass_i] == PassIdle) begin
        pass_new_q[pass_i] <= 1'b1;
        pass_state_q[pass_i] <= PassFront;
        pass_laddr_q[pass_i] <= dispatch_laddr_i;
      end
      if (lookup_i && pass_state_q[pass_i] == PassFront) begin
        pass_state_q[pass_i] <= PassLooked;
        pass_hit_q[pass_i]   <= lookup_hit;
        pass_idx_q[pass_i]   <= lookup_idx;
      end
      if (do_leave) pass_state_q[pass_i] <= PassLeft;
    end
  end

  // Stage 0 is T1, which holds the pass granted in the cycle before, as in the tag pipeline.
  // The later stages hold every pass until it has left, one stage a pass.
  always_comb begin
    busy_valid = '0;
    busy_laddr = '0;
    for (int unsigned pass = 0; pass < Passes; pass++) begin
      if (pass_new_q[pass]) begin
        busy_valid[0] = 1'b1;
        busy_laddr[0] = pass_laddr_q[pass];
      end
      busy_valid[pass+1] = pass_state_q[pass] != PassIdle;
      busy_laddr[pass+1] = pass_laddr_q[pass];
    end
  end

  assign lookup_laddr = pass_laddr_q[pass_i];

  always_comb begin
    if (dispatch_i) assume (!dispatch_held && !line_in_pipe && pass_state_q[pass_i] == PassIdle);
    assume (dispatch_laddr_i < Lines);
    if (lookup_i) assume (!dispatch_i && pass_state_q[pass_i] == PassFront && !pass_new_q[pass_i]);
    if (leave_i) begin
      assume (!dispatch_i && !lookup_i && pass_state_q[pass_i] == PassLooked);
      if (needs_mshr_i && !pass_hit_q[pass_i]) assume (free_valid);
    end
  end

  // SLOTS
  // Ingress names a write slot once per unacknowledged write and a return slot once per
  // outstanding read or atomic. A write slot comes back once its data is released and, for an
  // atomic, its completion has come, in either order. An AtomicStore has no return slot, so
  // it is given one that nothing else may use until it completes, and any return to it is a
  // fault.
  logic [Wslots-1:0] wslot_busy_q;
  logic [Wslots-1:0] wslot_released_q;
  logic [Wslots-1:0] wslot_atomic_q;  // completion still due
  atomic_kind_e [Wslots-1:0] wslot_kind_q;
  rslot_t [Wslots-1:0] wslot_rslot_q;
  mshr_idx_t [Wslots-1:0] wslot_entry_q;
  logic [Wslots-1:0] wslot_returned_q;  // R written for this atomic
  logic [Rslots-1:0] rslot_busy_q;
  logic [Rslots-1:0] rslot_atomic_q;  // held by an atomic, with or without R
  wslot_t [Rslots-1:0] rslot_owner_q;

  // T3 REQUEST
  logic req_read;
  logic req_takes_wslot;

  always_comb begin
    req = '0;
    req.alloc = !pass_hit_q[pass_i];
    req.idx = pass_hit_q[pass_i] ? pass_idx_q[pass_i] : free_idx;
    req.laddr = pass_laddr_q[pass_i];
    req.src = src_i;
    req.dirty = dirty_i;
    req.write = write_i;
    req.atomic = atomic_i;
    req.rslot = rslot_i;
    req.wslot = wslot_i;
    req.prefetch = prefetch_i && !pass_hit_q[pass_i];
  end

  assign req_valid = do_leave && needs_mshr_i;
  assign req_read = req_valid && !req.prefetch && !write_i;
  assign req_takes_wslot = req_valid && !req.prefetch && write_i;

  always_comb begin
    if (req_valid && req.alloc) assume (src_i inside {SrcMemory, SrcWbuf, SrcCache});
    if (req_valid && req.prefetch) assume (src_i == SrcMemory && !write_i && !atomic_i);
    if (atomic_i) assume (write_i);
    if (req_read || (req_takes_wslot && atomic_i)) assume (!rslot_busy_q[rslot_i]);
    if (req_takes_wslot) assume (!wslot_busy_q[wslot_i]);
  end

  logic ret_take;
  logic ret_to_atomic;
  wslot_t ret_owner;

  assign ret_take = fill_ret_valid && fill_ret_ready_i;
  assign ret_to_atomic = rslot_atomic_q[fill_ret.rslot];
  assign ret_owner = rslot_owner_q[fill_ret.rslot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wslot_busy_q     <= '0;
      wslot_released_q <= '0;
      wslot_atomic_q   <= '0;
      wslot_kind_q     <= '{default: AtomicStore};
      wslot_rslot_q    <= '0;
      wslot_entry_q    <= '0;
      wslot_returned_q <= '0;
      rslot_busy_q     <= '0;
      rslot_atomic_q   <= '0;
      rslot_owner_q    <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Wslots; slot++) begin
        if ((wslot_released_q[slot] || (wslot_release_valid && wslot_release == slot)) &&
            (!wslot_atomic_q[slot] || (atomic_done_valid && atomic_done.wslot == slot))) begin
          wslot_busy_q[slot] <= 1'b0;
        end
      end
      if (wslot_release_valid) wslot_released_q[wslot_release] <= 1'b1;
      if (ret_take && !ret_to_atomic) rslot_busy_q[fill_ret.rslot] <= 1'b0;
      if (ret_take && ret_to_atomic) wslot_returned_q[ret_owner] <= 1'b1;
      if (atomic_done_valid) begin
        wslot_atomic_q[atomic_done.wslot] <= 1'b0;
        rslot_busy_q[wslot_rslot_q[atomic_done.wslot]]   <= 1'b0;
        rslot_atomic_q[wslot_rslot_q[atomic_done.wslot]] <= 1'b0;
      end
      if (req_read) begin
        rslot_busy_q[rslot_i]   <= 1'b1;
        rslot_atomic_q[rslot_i] <= 1'b0;
      end
      if (req_takes_wslot) begin
        wslot_busy_q[wslot_i]     <= 1'b1;
        wslot_released_q[wslot_i] <= 1'b0;
        wslot_atomic_q[wslot_i]   <= atomic_i;
        wslot_kind_q[wslot_i]     <= kind_i;
        wslot_rslot_q[wslot_i]    <= rslot_i;
        wslot_entry_q[wslot_i]    <= req.idx;
        wslot_returned_q[wslot_i] <= 1'b0;
        if (atomic_i) begin
          rslot_busy_q[rslot_i]   <= 1'b1;
          rslot_atomic_q[rslot_i] <= 1'b1;
          rslot_owner_q[rslot_i]  <= wslot_i;
        end
      end
    end
  end

  // Write data comes one cycle after its read, with the atomic fields of its slot.
  wslot_t wdb_wslot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdb_data_valid_q <= 1'b0;
      wdb_wslot_q      <= '0;
    end else begin
      wdb_data_valid_q <= wdb_rd_valid && wdb_rd_ready_i;
      wdb_wslot_q      <= wdb_rd_wslot;
    end
  end

  always_comb begin
    wdb_data = '0;
    wdb_data.strb = wdb_full_i ? '1 : '0;
    wdb_data.atomic.kind = wslot_kind_q[wdb_wslot_q];
  end

  // DOWNSTREAM READS
  logic [Entries-1:0] read_open_q;
  logic [Entries-1:0] first_seen_q;
  logic beat_wait_q;
  mshr_idx_t beat_mshr_q;
  logic beat_error_q;

  assign rd_beat = '{
          mshr: rd_beat_mshr_i,
          data: '0,
          error: rd_beat_error_i,
          last: first_seen_q[rd_beat_mshr_i]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q  <= '0;
      first_seen_q <= '0;
      beat_wait_q  <= 1'b0;
      beat_mshr_q  <= '0;
      beat_error_q <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready_i) read_open_q[rd_req.mshr] <= 1'b1;
      if (rd_beat_valid_i && rd_beat_ready) begin
        if (first_seen_q[rd_beat_mshr_i]) begin
          read_open_q[rd_beat_mshr_i]  <= 1'b0;
          first_seen_q[rd_beat_mshr_i] <= 1'b0;
        end else begin
          first_seen_q[rd_beat_mshr_i] <= 1'b1;
        end
      end
      beat_wait_q  <= rd_beat_valid_i && !rd_beat_ready;
      beat_mshr_q  <= rd_beat_mshr_i;
      beat_error_q <= rd_beat_error_i;
    end
  end

  always_comb begin
    if (rd_beat_valid_i) assume (read_open_q[rd_beat_mshr_i]);
    if (beat_wait_q) begin
      assume (rd_beat_valid_i && rd_beat_mshr_i == beat_mshr_q && rd_beat_error_i == beat_error_q);
    end
  end

  // WRITE-BACK BUFFER AND CACHE SOURCES
  mshr_src_e [Entries-1:0] src_q;
  logic [Entries-1:0] delivered_q;
  logic fwd_wait_q;
  mshr_idx_t fwd_mshr_q;
  logic fwd_error_q;

  assign fwd   = '{mshr: fwd_mshr_i, line: '0, error: fwd_error_i};
  assign cache = '{mshr: cache_mshr_i, line: '0, error: cache_error_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_q       <= '{default: SrcMemory};
      delivered_q <= '0;
      fwd_wait_q  <= 1'b0;
      fwd_mshr_q  <= '0;
      fwd_error_q <= 1'b0;
    end else begin
      if (req_valid && req.alloc) begin
        src_q[req.idx]       <= req.src;
        delivered_q[req.idx] <= 1'b0;
      end
      if (fwd_valid_i && fwd_ready) delivered_q[fwd_mshr_i] <= 1'b1;
      if (cache_valid_i) delivered_q[cache_mshr_i] <= 1'b1;
      fwd_wait_q  <= fwd_valid_i && !fwd_ready;
      fwd_mshr_q  <= fwd_mshr_i;
      fwd_error_q <= fwd_error_i;
    end
  end

  always_comb begin
    if (fwd_valid_i) begin
      assume (lines_valid[fwd_mshr_i] && src_q[fwd_mshr_i] == SrcWbuf && !delivered_q[fwd_mshr_i]);
    end
    if (fwd_wait_q) begin
      assume (fwd_valid_i && fwd_mshr_i == fwd_mshr_q && fwd_error_i == fwd_error_q);
    end
    if (cache_valid_i) begin
      assume (lines_valid[cache_mshr_i] && src_q[cache_mshr_i] == SrcCache &&
              !delivered_q[cache_mshr_i]);
    end
  end

  // PROPERTIES
  // B: a completion names an atomic target that has none yet. R: the return slot of an
  // atomic with R is written once, by the cycle of its completion, and an AtomicStore's never.
  // Every atomic target of an entry has completed when the entry is freed.
  logic [Entries-1:0] valid_q;
  logic done_open;
  logic done_returned;
  logic ret_expected;
  logic freed_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= lines_valid;
  end

  always_comb begin
    done_open = wslot_atomic_q[atomic_done.wslot];
    done_returned = wslot_kind_q[atomic_done.wslot] == AtomicStore ?
        !wslot_returned_q[atomic_done.wslot] :
        wslot_returned_q[atomic_done.wslot] ||
        (ret_take && ret_to_atomic && ret_owner == atomic_done.wslot);
    ret_expected = rslot_busy_q[fill_ret.rslot] &&
        (!ret_to_atomic || (wslot_kind_q[ret_owner] != AtomicStore &&
                            !wslot_returned_q[ret_owner]));
    freed_open = 1'b0;
    for (int unsigned slot = 0; slot < Wslots; slot++) begin
      if (wslot_atomic_q[slot] && valid_q[wslot_entry_q[slot]] &&
          !lines_valid[wslot_entry_q[slot]]) begin
        freed_open = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (atomic_done_valid) begin
        atomic_b_once_a : assert (done_open);
        atomic_r_once_a : assert (done_returned);
      end
      if (ret_take) return_expected_a : assert (ret_expected);
      atomic_done_before_free_a : assert (!freed_open);
    end
  end

  // REACHABILITY
  // A second completion from one walk, and an entry freed after its last atomic completed.
  logic done_seen_q;
  mshr_idx_t done_entry_q;
  logic chained;
  logic freed_after_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_seen_q  <= 1'b0;
      done_entry_q <= '0;
    end else if (atomic_done_valid) begin
      done_seen_q  <= 1'b1;
      done_entry_q <= wslot_entry_q[atomic_done.wslot];
    end
  end

  assign chained = atomic_done_valid && done_seen_q &&
      wslot_entry_q[atomic_done.wslot] == done_entry_q && lines_valid[done_entry_q];
  assign freed_after_done = done_seen_q && valid_q[done_entry_q] && !lines_valid[done_entry_q];

  always_comb begin
    if (rst_ni) begin
      load_done_c : cover (atomic_done_valid && !atomic_done.error && done_open &&
                           wslot_kind_q[atomic_done.wslot] != AtomicStore);
      store_done_c : cover (atomic_done_valid && done_open &&
                            wslot_kind_q[atomic_done.wslot] == AtomicStore);
      failed_done_c : cover (atomic_done_valid && atomic_done.error);
      two_atomics_c : cover (atomic_done_valid && $countones(wslot_atomic_q) == 2);
      chained_c : cover (chained);
      freed_after_done_c : cover (freed_after_done);
    end
  end

endmodule
