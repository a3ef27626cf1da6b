// MSHR line uniqueness under the tag pipeline's hold rules and a free downstream port.
module cf_formal_mshr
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
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned MshrWidth = index_width(Cfg.Mshrs)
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
    input mshr_src_e                           src_i,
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
    input logic                 cache_dirty_i,
    input logic                 comp_ready_i,
    input logic                 fill_ret_ready_i,
    input logic                 wdb_rd_ready_i,
    input logic                 wb_part_ready_i
);

  `include "cf_typedef.svh"
  `CF_TYPEDEF_ALL(Cfg)

  localparam int unsigned Entries = Cfg.Mshrs;
  localparam int unsigned PassWidth = index_width(Passes);

  typedef logic [PassWidth-1:0] pass_idx_t;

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
  logic wdb_rd_valid;
  logic wdb_data_valid_q;
  logic fwd_ready;
  mshr_data_t fwd;
  mshr_data_t cache;
  logic comp_valid;
  comp_in_t comp;
  cf_events_t events;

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
      .comp_valid_o         (comp_valid),
      .comp_ready_i         (comp_ready_i),
      .comp_o               (comp),
      .fill_ret_valid_o     (),
      .fill_ret_ready_i     (fill_ret_ready_i),
      .fill_ret_o           (),
      .wdb_rd_valid_o       (wdb_rd_valid),
      .wdb_rd_ready_i       (wdb_rd_ready_i),
      .wdb_rd_wslot_o       (),
      .wdb_rd_data_valid_i  (wdb_data_valid_q),
      .wdb_rd_data_i        ('0),
      .wslot_release_valid_o(),
      .wslot_release_o      (),
      .atomic_done_valid_o  (),
      .atomic_done_o        (),
      .wb_part_next_valid_o (),
      .wb_part_next_laddr_o (),
      .wb_part_valid_o      (),
      .wb_part_ready_i      (wb_part_ready_i),
      .wb_part_o            (),
      .busy_o               (),
      .err_valid_o          (),
      .err_o                (),
      .events_o             (events)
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
  // A pass is listed as busy from the cycle after its dispatch until the cycle after it
  // leaves T3. It looks its line up at T2 and uses that answer when it leaves.
  typedef enum logic [1:0] {
    PassIdle,
    PassFront,   // dispatched, not yet looked up
    PassLooked,  // T2 answer held
    PassLeft     // left T3 in the previous cycle
  } pass_state_e;

  pass_state_e [Passes-1:0] pass_state_q;
  laddr_t [Passes-1:0] pass_laddr_q;
  logic [Passes-1:0] pass_hit_q;
  mshr_idx_t [Passes-1:0] pass_idx_q;
  logic [Passes-1:0] pass_new_q;  // first cycle after the grant, the pass is in T1
  logic dispatch_held;
  logic line_in_pipe;
  logic do_dispatch;
  logic do_lookup;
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

  assign do_dispatch = dispatch_i && pass_state_q[pass_i] == PassIdle;
  assign do_lookup = lookup_i && pass_state_q[pass_i] == PassFront;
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
      if (do_dispatch) begin
        pass_new_q[pass_i] <= 1'b1;
        pass_state_q[pass_i] <= PassFront;
        pass_laddr_q[pass_i] <= dispatch_laddr_i;
      end
      if (do_lookup) begin
        pass_state_q[pass_i] <= PassLooked;
        pass_hit_q[pass_i]   <= lookup_hit;
        pass_idx_q[pass_i]   <= lookup_idx;
      end
      if (do_leave) begin
        pass_state_q[pass_i] <= PassLeft;
      end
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

  // One pass on a line at a time, and none while its entry is closing or its list is full.
  always_comb begin
    if (dispatch_i) assume (!dispatch_held && !line_in_pipe && pass_state_q[pass_i] == PassIdle);
    if (lookup_i) assume (!dispatch_i && pass_state_q[pass_i] == PassFront && !pass_new_q[pass_i]);
    if (leave_i) begin
      assume (!dispatch_i && !lookup_i && pass_state_q[pass_i] == PassLooked);
      if (needs_mshr_i && !pass_hit_q[pass_i]) assume (free_valid);
    end
  end

  // T3 REQUEST
  always_comb begin
    req = '0;
    req.alloc = !pass_hit_q[pass_i];
    req.idx = pass_hit_q[pass_i] ? pass_idx_q[pass_i] : free_idx;
    req.laddr = pass_laddr_q[pass_i];
    req.src = src_i;
    req.write = write_i;
    req.prefetch = prefetch_i && !pass_hit_q[pass_i];
  end

  assign req_valid = do_leave && needs_mshr_i;

  always_comb begin
    if (req_valid && req.alloc) assume (src_i inside {SrcMemory, SrcWbuf, SrcCache});
    if (req_valid && req.prefetch) assume (src_i == SrcMemory);
  end

  // DOWNSTREAM READS
  // A beat answers a read that was sent, lower half first, and is held while not taken.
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
  // Each entry gets its line once, from the source that its allocation named.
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

  // Write data comes one cycle after its read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wdb_data_valid_q <= 1'b0;
    else wdb_data_valid_q <= wdb_rd_valid && wdb_rd_ready_i;
  end

  logic unused_inputs;
  assign unused_inputs = cache_dirty_i;

  // PROPERTIES
  logic entries_unique;
  logic alloc_unique;

  always_comb begin
    entries_unique = 1'b1;
    for (int unsigned first = 0; first < Entries; first++) begin
      for (int unsigned second = first + 1; second < Entries; second++) begin
        if (lines_valid[first] && lines_valid[second] && lines_laddr[first] == lines_laddr[second]) begin
          entries_unique = 1'b0;
        end
      end
    end
    alloc_unique = 1'b1;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (req_valid && req.alloc && lines_valid[entry] && lines_laddr[entry] == req.laddr) begin
        alloc_unique = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      one_entry_per_line_a : assert (entries_unique);
      no_second_entry_a : assert (alloc_unique);
    end
  end

  // An entry allocated by a prefetch keeps its flag until the first join. Only a hand-off
  // of a flagged entry carries the prefetch bit, and only the first join is late.
  logic [Entries-1:0] flag_q;
  logic late_expected_q;
  logic handoff_flag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q <= '0;
      late_expected_q <= 1'b0;
    end else begin
      if (req_valid) flag_q[req.idx] <= req.prefetch;
      late_expected_q <= req_valid && !req.alloc && flag_q[req.idx];
    end
  end

  always_comb begin
    handoff_flag = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (lines_valid[entry] && lines_laddr[entry] == comp.laddr) handoff_flag = flag_q[entry];
    end
  end

  always_comb begin
    if (rst_ni) begin
      prefetch_flag_a : assert (!comp_valid || comp.prefetch == handoff_flag);
      late_event_a : assert (events.pf_late == late_expected_q);
    end
  end

  // REACHABILITY
  // A line whose entry was freed is allocated again, with a second line open meanwhile.
  logic [Entries-1:0] valid_q;
  laddr_t [Entries-1:0] laddr_q;
  logic freed_seen_q;
  laddr_t freed_laddr_q;
  logic reallocated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      laddr_q       <= '0;
      freed_seen_q  <= 1'b0;
      freed_laddr_q <= '0;
    end else begin
      valid_q <= lines_valid;
      laddr_q <= lines_laddr;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (valid_q[entry] && !lines_valid[entry]) begin
          freed_seen_q  <= 1'b1;
          freed_laddr_q <= laddr_q[entry];
        end
      end
    end
  end

  assign reallocated = freed_seen_q && req_valid && req.alloc && req.laddr == freed_laddr_q;

  always_comb begin
    if (rst_ni) begin
      reallocated_c : cover (reallocated);
      both_open_c : cover (&lines_valid && lines_closing != '0);
      prefetch_handoff_c : cover (comp_valid && comp.prefetch && comp_ready_i);
      late_join_c : cover (events.pf_late);
    end
  end

endmodule
