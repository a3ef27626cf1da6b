// Monitors update the reference model with blocking calls on the clock edge.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
module cf_tb_slice_monitor
  import cf_pkg::*;
  import cf_ref_comp_pkg::*;
  import cf_tb_pkg::*;
#(
    parameter int unsigned Slice = 0,
    parameter type dcmd_t = logic,
    parameter type install_t = logic,
    parameter type install_done_t = logic,
    parameter type comp_in_t = logic,
    parameter type mshr_req_t = logic,
    parameter type mshr_data_t = logic,
    parameter type fwd_req_t = logic,
    parameter type wb_alloc_t = logic,
    parameter type wb_part_t = logic,
    parameter type wb_req_t = logic,
    parameter type tp_req_t = logic,
    localparam int unsigned WbAllocPorts = 2 * SuperLines + 1,
    localparam int unsigned WbAllocBits = $bits(wb_alloc_t)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // upstream port
    input logic [7:0] awid_i,
    input logic [TbAddrWidth-1:0] awaddr_i,
    input logic [7:0] awlen_i,
    input logic [2:0] awsize_i,
    input logic [1:0] awburst_i,
    input logic awvalid_i,
    input logic awready_i,
    input logic [BeatBits-1:0] wdata_i,
    input logic [BeatBytes-1:0] wstrb_i,
    input logic wlast_i,
    input logic wvalid_i,
    input logic wready_i,
    input logic [7:0] bid_i,
    input logic [1:0] bresp_i,
    input logic bvalid_i,
    input logic bready_i,
    input logic [7:0] arid_i,
    input logic [TbAddrWidth-1:0] araddr_i,
    input logic [7:0] arlen_i,
    input logic [2:0] arsize_i,
    input logic [1:0] arburst_i,
    input logic arvalid_i,
    input logic arready_i,
    input logic [7:0] rid_i,
    input logic [BeatBits-1:0] rdata_i,
    input logic [1:0] rresp_i,
    input logic rlast_i,
    input logic rvalid_i,
    input logic rready_i,

    // downstream port
    input logic [5:0] m_awid_i,
    input logic [TbAddrWidth-1:0] m_awaddr_i,
    input logic m_awvalid_i,
    input logic m_awready_i,
    input logic m_wvalid_i,
    input logic [5:0] m_bid_i,
    input logic m_bvalid_i,
    input logic m_bready_i,
    input logic [TbAddrWidth-1:0] m_araddr_i,
    input logic m_arvalid_i,
    input logic m_arready_i,
    input logic [5:0] m_rid_i,
    input logic [1:0] m_rresp_i,
    input logic m_rlast_i,
    input logic m_rvalid_i,
    input logic m_rready_i,

    // slice wiring
    input logic dcmd_valid_i,
    input logic dcmd_ready_i,
    input dcmd_t dcmd_i,
    input logic [index_width(TbCfg.CompEntries)-1:0] comp_rd_entry_i,
    input line_t comp_rd_stream_i,
    input line_t comp_rd_line_i,
    input logic comp_release_valid_i,
    input logic [index_width(TbCfg.CompEntries)-1:0] comp_release_entry_i,
    input logic tp_req_valid_i,
    input logic tp_req_ready_i,
    input tp_req_t tp_req_i,
    input logic install_valid_i,
    input logic install_ready_i,
    input install_t install_i,
    input logic install_done_valid_i,
    input install_done_t install_done_i,
    input logic ing_comp_valid_i,
    input logic ing_comp_ready_i,
    input logic mshr_comp_valid_i,
    input logic mshr_comp_ready_i,
    input comp_in_t mshr_comp_i,
    input logic mshr_req_valid_i,
    input mshr_req_t mshr_req_i,
    input logic fwd_req_valid_i,
    input fwd_req_t fwd_req_i,
    input logic wbuf_fwd_valid_i,
    input logic wbuf_fwd_ready_i,
    input mshr_data_t wbuf_fwd_i,
    input logic [WbAllocPorts-1:0] wb_alloc_valid_i,
    input logic [WbAllocPorts*WbAllocBits-1:0] wb_alloc_i,
    input logic wb_part_valid_i,
    input logic wb_part_ready_i,
    input wb_part_t wb_part_i,
    input logic wb_req_valid_i,
    input logic wb_req_ready_i,
    input wb_req_t wb_req_i,
    input logic wb_issue_valid_i,
    input logic [index_width(TbCfg.WbufEntries)-1:0] wb_issue_entry_i,
    input logic [index_width(TbCfg.WbufTrackers)-1:0] wb_issue_tracker_i,
    input logic [TbCfg.WbufEntries-1:0][line_addr_width(TbCfg)-1:0] wb_busy_laddr_i,
    input logic maint_op_valid_i,
    input logic maint_op_ready_i,
    input logic scrub_valid_i,
    input logic scrub_ready_i
);

  typedef struct {
    int unsigned entry;
    int unsigned size;
    key_t key;
    bit poison;
    int unsigned cycle;
    bit captured;
    bit prefetch;
    line_t stream;
    line_t line;
  } install_check_t;

  // An entry is live from its allocation until its issue, which takes a tracker, issued
  // until the master takes its line, and sent from then until the B of its tracker. A live
  // entry replaced by a newer one of its line is dropped.
  typedef enum int {
    EntryLive,
    EntryIssued,
    EntrySent,
    EntryDropped
  } wb_entry_state_e;

  typedef struct {
    int index;  // buffer entry, -1 for a partial line until its issue names it
    wb_entry_state_e state;
    int unsigned tracker;
    int unsigned cycle;  // of the last change of state
  } wb_entry_t;

  typedef struct {
    int unsigned tracker;
    key_t key;
  } wb_sent_t;

  localparam int unsigned ReleaseTimeout = 200;
  localparam int unsigned DownIds = 64;
  // T3 allocations are written into the buffer a cycle after the leave, and an entry picked
  // for issue in that cycle is not dropped. The buffer reports an issue one cycle after its
  // data read, so the report can come two cycles after the leave.
  localparam int unsigned DropLag = 2;
`ifdef CF_NETLIST
  localparam bit WiringVisible = 1'b0;
`else
  localparam bit WiringVisible = 1'b1;
`endif

  install_check_t installs[$];
  logic init_done_q;

  // MSHR, COMPRESSOR AND WRITE-BACK BUFFER SHADOW
  key_t mshr_line[TbCfg.Mshrs];
  bit mshr_open[TbCfg.Mshrs];
  bit mshr_failed[TbCfg.Mshrs];  // fill answered with an error
  bit fill_error[DownIds];
  key_t install_line[TbCfg.CompEntries];
  bit install_full[TbCfg.CompEntries];  // the install of a full write from ingress
  bit install_prefetch[TbCfg.CompEntries];
  bit mshr_prefetch[TbCfg.Mshrs];  // allocated by a prefetch pass, no target joined yet
  part_t mshr_part[TbCfg.Mshrs];
  bit handoff_prefetch[key_t][$];  // prefetch bit of each hand-off on its way to an install
  part_t handoff_part[key_t][$];
  int unsigned row_checks[$];  // leaves of prefetch passes, whose next cycle writes no row
  key_t buffer_checks[$];  // prefetch allocations of this cycle
  logic [Partitions-1:0] trigger_parts[key_t];  // per super-block, partitions of its triggers
  key_t wb_line[TbCfg.WbufEntries];
  bit wb_valid[TbCfg.WbufEntries];
  bit wb_used[TbCfg.WbufEntries];  // allocated since the reset
  wb_entry_t wb_entries[key_t][$];  // entries of each line, oldest first
  wb_sent_t wb_sent[$];  // lines taken by the master, AW not yet accepted
  bit tracker_busy[DownIds];  // from the take by the master to the B
  key_t tracker_line[DownIds];
  bit down_write_busy[DownIds];  // AWID from AW to B
  key_t down_write_line[DownIds];
  int unsigned damage_before[int unsigned];

  function automatic int unsigned popcount(region_mask_t mask);
    int unsigned count;
    count = 0;
    for (int unsigned region = 0; region < Regions; region++) begin
      count += int'(mask[region]);
    end
    return count;
  endfunction

  function automatic void finish_install(install_check_t install);
    ref_enc_t encoding;
    line_history entry;
    int unsigned bits;
    installs_checked[Slice]++;
    if (!install.captured) begin
      note_model_size(Slice, install.key, install.size);
      fail($sformatf(
           "slice %0d compressor entry %0d released without being read", Slice, install.entry));
      return;
    end
    entry = history(install.key);
    if (install.poison) begin
      note_model_size(Slice, install.key, RawSize);
      if (install.size != RawSize) begin
        fail($sformatf(
             "slice %0d poisoned install of %h has size %0d", Slice, install.key, install.size));
      end
      return;
    end
    encoding = cf_ref_encode(install.line);
    note_model_size(Slice, install.key, int'(encoding.size));
    if (install.prefetch) begin
      prefetch_region_writes[Slice] += int'(encoding.size);
    end
    if (int'(encoding.size) != install.size) begin
      fail($sformatf(
           "slice %0d install of %h has size %0d, reference %0d",
           Slice,
           install.key,
           install.size,
           encoding.size
           ));
    end else begin
      bits = install.size * SubBlockBits;
      for (int unsigned index = 0; index < bits; index++) begin
        if (install.stream[index] !== encoding.stored[index]) begin
          fail($sformatf(
               "slice %0d install of %h: stream bit %0d differs from the reference",
               Slice,
               install.key,
               index
               ));
          break;
        end
      end
    end
    if (entry.mode == ModeOkay && !entry.lost && !line_is_current(install.key, install.line)) begin
      fail($sformatf(
           "slice %0d install of %h holds %h, not a current value of the line",
           Slice,
           install.key,
           install.line
           ));
    end
  endfunction

  // MISSES AND MERGES
  // Each request that leaves T3 with an MSHR request is a miss, a partial write hit or a
  // merge. The tag shadow already holds every earlier pass of the set, because a pass of the
  // same set leaves T3 two cycles after the one before it at the earliest.
  function automatic void on_mshr_request(mshr_req_t request, bit forward_seen, fwd_req_t forward);
    key_t key;
    int unsigned index;
    bit cached;
    string kind;
    key   = key_of_laddr(Slice, tb_laddr_t'(request.laddr));
    index = int'(request.idx);
    kind  = request.prefetch ? "prefetch" : request.write ? "write" : "read";
    if (request.prefetch && (!request.alloc || request.write || request.dirty ||
                             request.src != SrcMemory)) begin
      fail($sformatf(
           "slice %0d prefetch MSHR request for %h with alloc %0d write %0d dirty %0d source %0d",
           Slice,
           key,
           request.alloc,
           request.write,
           request.dirty,
           request.src
           ));
    end
    if (!request.alloc) begin
      seen[Slice][request.write?SeenWriteMerge : SeenReadMerge]++;
      if (mshr_prefetch[index]) begin
        seen[Slice][SeenPfLate]++;
        mshr_prefetch[index] = 1'b0;
        if (mshr_failed[index]) begin
          seen[Slice][SeenPfFailedOpen]++;
        end
      end
      if (!mshr_open[index] || mshr_line[index] != key) begin
        fail($sformatf(
             "slice %0d %s of %h joined MSHR entry %0d, which holds no open miss of the line",
             Slice,
             kind,
             key,
             index
             ));
      end
      if (forward_seen) begin
        fail($sformatf("slice %0d forward request for a %s that joined an MSHR entry", Slice, kind
             ));
      end
      return;
    end
    cached = line_cached(Slice, key);
    if (request.write && request.src == SrcCache) begin
      seen[Slice][SeenWriteHit]++;
      if (!cached) begin
        fail($sformatf(
             "slice %0d write to %h sourced from the cache, which does not hold it", Slice, key));
      end
      prefetch_demand_hit(Slice, key);
    end else begin
      if (request.prefetch) begin
        seen[Slice][SeenPfIssued]++;
        prefetch_busy[Slice] = cycle;
        row_checks.push_back(cycle);
        buffer_checks.push_back(key);
      end else begin
        seen[Slice][request.write?SeenWriteMiss : SeenReadMiss]++;
        if (request.src == SrcMemory) begin
          seen[Slice][SeenPfTrigger]++;
          if (!trigger_parts.exists(key >> LineIndexWidth)) begin
            trigger_parts[key>>LineIndexWidth] = '0;
          end
          trigger_parts[key>>LineIndexWidth][request.part] = 1'b1;
        end
      end
      if (cached) begin
        fail($sformatf(
             "slice %0d %s of %h allocated MSHR entry %0d while the tags hold the line",
             Slice,
             kind,
             key,
             index
             ));
      end
    end
    // An entry whose fill failed with only read targets is freed without a hand-off, so a
    // new entry of its line closes it.
    for (int unsigned other = 0; other < TbCfg.Mshrs; other++) begin
      if (other != index && mshr_open[other] && mshr_line[other] == key && mshr_failed[other]) begin
        mshr_open[other] = 1'b0;
      end else if (other != index && mshr_open[other] && mshr_line[other] == key) begin
        fail($sformatf(
             "slice %0d %s of %h allocated MSHR entry %0d beside open entry %0d",
             Slice,
             kind,
             key,
             index,
             other
             ));
      end
    end
    if (request.src == SrcWbuf) begin
      seen[Slice][SeenForward]++;
      check_forward_source(key, int'(request.wbuf));
      if (!forward_seen || int'(forward.wbuf) != int'(request.wbuf) ||
          int'(forward.mshr) != index) begin
        fail($sformatf(
             "slice %0d MSHR entry %0d sourced from buffer entry %0d without its forward",
             Slice,
             index,
             request.wbuf
             ));
      end
    end else if (forward_seen) begin
      fail($sformatf(
           "slice %0d forward request for MSHR entry %0d, which reads %s",
           Slice,
           index,
           request.src == SrcCache ? "the cache" : "memory"
           ));
    end
    mshr_line[index] = key;
    mshr_open[index] = 1'b1;
    mshr_failed[index] = 1'b0;
    mshr_prefetch[index] = request.prefetch;
    mshr_part[index] = request.part;
  endfunction

  function automatic int close_mshr(key_t key, string how);
    for (int unsigned index = 0; index < TbCfg.Mshrs; index++) begin
      if (mshr_open[index] && mshr_line[index] == key) begin
        mshr_open[index] = 1'b0;
        return int'(index);
      end
    end
    fail($sformatf("slice %0d %s of %h from no open MSHR entry", Slice, how, key));
    return -1;
  endfunction

  // PREFETCHES
  // A prefetch stays inside the super-block of a trigger and takes the trigger's partition.
  function automatic void on_prefetch_pass(key_t key, part_t part, logic credit);
    seen[Slice][SeenPfPass]++;
    prefetch_busy[Slice] = cycle;
    downstream_busy = cycle;
    if (credit !== 1'b1) begin
      fail($sformatf("slice %0d prefetch pass of %h without a credit", Slice, key));
    end
    if (!trigger_parts.exists(
            key >> LineIndexWidth
        ) || trigger_parts[key>>LineIndexWidth][part] !== 1'b1) begin
      fail($sformatf(
           "slice %0d prefetch of %h in partition %0d, which no trigger of its super-block had",
           Slice,
           key,
           part
           ));
    end
  endfunction

  // A prefetch pass is dropped at T3 while its line has a write-back buffer entry or a busy
  // tracker, so an allocation must find none. The check follows the B of the same cycle.
  function automatic void check_prefetch_buffer(key_t key);
    if (tracker_of_line(key)) begin
      fail($sformatf(
           "slice %0d prefetch of %h allocated while a tracker of the line is busy", Slice, key));
    end
    if (wb_entries.exists(key)) begin
      for (int index = 0; index < wb_entries[key].size(); index++) begin
        if (wb_entries[key][index].state != EntryDropped) begin
          fail($sformatf(
               "slice %0d prefetch of %h allocated while the write-back buffer holds the line",
               Slice,
               key
               ));
          break;
        end
      end
    end
  endfunction

  // The hand-off carries the flag of its entry, which only a prefetch without a join still
  // has. A failed prefetch fill with no target hands nothing over.
  function automatic void on_handoff(comp_in_t handoff);
    key_t key;
    int   index;
    key   = key_of_laddr(Slice, tb_laddr_t'(handoff.laddr));
    index = close_mshr(key, "hand-off");
    if (index >= 0) begin
      if (handoff.prefetch !== mshr_prefetch[index]) begin
        fail($sformatf(
             "slice %0d hand-off of %h from MSHR entry %0d has prefetch bit %0d, expected %0d",
             Slice,
             key,
             index,
             handoff.prefetch,
             mshr_prefetch[index]
             ));
      end
      if (mshr_prefetch[index] && mshr_failed[index]) begin
        fail($sformatf("slice %0d failed prefetch fill of %h handed to the compressor", Slice, key
             ));
      end
      if (mshr_prefetch[index] && handoff.part != mshr_part[index]) begin
        fail($sformatf(
             "slice %0d prefetch hand-off of %h in partition %0d, allocated in %0d",
             Slice,
             key,
             handoff.part,
             mshr_part[index]
             ));
      end
      mshr_prefetch[index] = 1'b0;
    end
    if (handoff.prefetch === 1'b1) begin
      prefetch_busy[Slice] = cycle;
      if (handoff.dirty || handoff.poison || handoff.ack) begin
        fail($sformatf(
             "slice %0d prefetch hand-off of %h with dirty %0d poison %0d ack %0d",
             Slice,
             key,
             handoff.dirty,
             handoff.poison,
             handoff.ack
             ));
      end
    end
    handoff_prefetch[key].push_back(handoff.prefetch === 1'b1);
    handoff_part[key].push_back(handoff.part);
  endfunction

  // An install of a hand-off carries the hand-off's prefetch bit, and a full write never has
  // it. A prefetch install is clean.
  function automatic void on_install_header(key_t key, install_t install);
    bit expected;
    bit known;
    part_t part;
    known = 1'b1;
    expected = 1'b0;
    part = install.part;
    if (!install.ack) begin
      known = handoff_prefetch.exists(key);
      if (known) begin
        expected = handoff_prefetch[key].pop_front();
        part = handoff_part[key].pop_front();
        if (handoff_prefetch[key].size() == 0) begin
          handoff_prefetch.delete(key);
          handoff_part.delete(key);
        end
      end
    end
    if (expected && install.part != part) begin
      fail($sformatf(
           "slice %0d prefetch install of %h in partition %0d, handed off in %0d",
           Slice,
           key,
           install.part,
           part
           ));
    end
    if (known && install.prefetch !== expected) begin
      fail($sformatf(
           "slice %0d install of %h has prefetch bit %0d, expected %0d from its %s",
           Slice,
           key,
           install.prefetch,
           expected,
           install.ack ? "full write" : "hand-off"
           ));
    end
    if (install.prefetch === 1'b1) begin
      prefetch_busy[Slice] = cycle;
      if (install.dirty || install.poison) begin
        fail($sformatf(
             "slice %0d prefetch install of %h with dirty %0d poison %0d",
             Slice,
             key,
             install.dirty,
             install.poison
             ));
      end
    end
  endfunction

  // A prefetch pass writes no array row, so nothing is written in the cycle after its leave.
  function automatic void check_prefetch_rows();
    while (row_checks.size() != 0 && row_checks[0] + 2 <= cycle) begin
      int unsigned leave;
      leave = row_checks.pop_front();
      if (tagpipe_written[Slice].exists(leave + 1)) begin
        fail($sformatf(
             "slice %0d prefetch pass that left T3 in cycle %0d wrote a tagpipe row", Slice, leave
             ));
      end
    end
  endfunction

  function automatic int unsigned open_prefetches();
    int unsigned count;
    count = 0;
    for (int unsigned index = 0; index < TbCfg.Mshrs; index++) begin
      count += int'(mshr_open[index] && mshr_prefetch[index] && !mshr_failed[index]);
    end
    return count;
  endfunction

  // FORWARDS
  // A miss is sourced from the buffer only by the youngest entry of its line, and only when
  // that entry holds a full line.
  function automatic void check_forward_source(key_t key, int unsigned entry);
    if (!wb_valid[entry] || wb_line[entry] != key) begin
      fail($sformatf(
           "slice %0d miss of %h forwarded from buffer entry %0d, which holds %s",
           Slice,
           key,
           entry,
           wb_valid[entry] ? $sformatf(
               "%h", wb_line[entry]
           ) : "nothing"
           ));
    end else if (!wb_entries.exists(key) || wb_entries[key].size() == 0) begin
      fail($sformatf(
           "slice %0d miss of %h forwarded from buffer entry %0d, which the line no longer has",
           Slice,
           key,
           entry
           ));
    end else if (wb_entries[key][$].index != int'(entry)) begin
      fail($sformatf(
           "slice %0d miss of %h forwarded from buffer entry %0d, the youngest is %s",
           Slice,
           key,
           entry,
           wb_entries[key][$].index < 0 ? "a partial line" : $sformatf(
               "entry %0d", wb_entries[key][$].index
           )
           ));
    end else if (wb_entries[key][$].state == EntryIssued ||
                 wb_entries[key][$].state == EntrySent) begin
      fail($sformatf(
           "slice %0d miss of %h forwarded from buffer entry %0d, %s in cycle %0d",
           Slice,
           key,
           entry,
           wb_entries[key][$].state == EntryIssued ? "issued" : "taken by the master",
           wb_entries[key][$].cycle
           ));
    end else if (wb_entries[key][$].state == EntryDropped) begin
      fail($sformatf(
           "slice %0d miss of %h forwarded from dropped buffer entry %0d", Slice, key, entry));
    end
  endfunction

  function automatic void on_forward_data(mshr_data_t data);
    key_t key;
    line_history entry;
    seen[Slice][SeenForwardData]++;
    key   = mshr_line[int'(data.mshr)];
    entry = history(key);
    if (!data.error && entry.mode == ModeOkay && !entry.lost && !line_was_held(
            key, data.line
        )) begin
      fail($sformatf(
           "slice %0d line %h forwarded from the buffer holds %h, no version of the line",
           Slice,
           key,
           data.line
           ));
    end
  endfunction

  // WRITE-BACK BUFFER ENTRIES
  // An entry allocated again has been freed, so a dropped line that it held is gone. It must
  // not hold a line that the master has not taken.
  function automatic void forget_entry(int unsigned entry, key_t key);
    key_t old;
    if (!wb_used[entry]) begin
      return;
    end
    old = wb_line[entry];
    if (!wb_entries.exists(old)) begin
      return;
    end
    for (int index = wb_entries[old].size() - 1; index >= 0; index--) begin
      if (wb_entries[old][index].index == int'(entry)) begin
        if (wb_entries[old][index].state == EntryLive ||
            wb_entries[old][index].state == EntryIssued) begin
          fail($sformatf(
               "slice %0d entry %0d allocated for %h while it holds a line of %h",
               Slice,
               entry,
               key,
               old
               ));
        end
        if (wb_entries[old][index].state != EntrySent) begin
          wb_entries[old].delete(index);
        end
      end
    end
    if (wb_entries[old].size() == 0) begin
      wb_entries.delete(old);
    end
  endfunction

  // A new whole-line entry drops the older live entry of its line.
  function automatic void on_wb_alloc(wb_alloc_t alloc);
    key_t key;
    wb_entry_t entry;
    key = key_of_laddr(Slice, tb_laddr_t'(alloc.laddr));
    forget_entry(int'(alloc.idx), key);
    if (wb_entries.exists(key)) begin
      for (int index = 0; index < wb_entries[key].size(); index++) begin
        if (wb_entries[key][index].state == EntryLive) begin
          wb_entries[key][index].state = EntryDropped;
          wb_entries[key][index].cycle = cycle;
        end
      end
    end
    entry.index   = int'(alloc.idx);
    entry.state   = EntryLive;
    entry.tracker = 0;
    entry.cycle   = cycle;
    wb_entries[key].push_back(entry);
    wb_line[int'(alloc.idx)]  = key;
    wb_valid[int'(alloc.idx)] = 1'b1;
    wb_used[int'(alloc.idx)]  = 1'b1;
  endfunction

  function automatic void on_wb_part(key_t key);
    wb_entry_t entry;
    int index;
    entry.index   = -1;
    entry.state   = EntryLive;
    entry.tracker = 0;
    entry.cycle   = cycle;
    wb_entries[key].push_back(entry);
    index = close_mshr(key, "partial line of a failed fill");
    if (index >= 0 && mshr_prefetch[index]) begin
      fail($sformatf("slice %0d failed prefetch fill of %h sent a partial line", Slice, key));
      mshr_prefetch[index] = 1'b0;
    end
  endfunction

  function automatic bit tracker_of_line(key_t key);
    for (int unsigned tracker = 0; tracker < DownIds; tracker++) begin
      if (tracker_busy[tracker] && tracker_line[tracker] == key) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // An issue takes a free tracker, and only while no tracker of its line is busy. It names
  // the line's live entry, or a partial line, or an entry dropped in the cycle in which the
  // buffer picked it.
  function automatic void on_wb_issue(int unsigned entry, int unsigned tracker, key_t key);
    int found;
    if (tracker >= TbCfg.WbufTrackers) begin
      fail($sformatf(
           "slice %0d entry %0d of %h takes tracker %0d of %0d",
           Slice,
           entry,
           key,
           tracker,
           TbCfg.WbufTrackers
           ));
      return;
    end
    if (tracker_busy[tracker]) begin
      fail($sformatf(
           "slice %0d entry %0d of %h takes tracker %0d, still busy with %h without its B",
           Slice,
           entry,
           key,
           tracker,
           tracker_line[tracker]
           ));
    end
    if (tracker_of_line(key)) begin
      fail($sformatf(
           "slice %0d entry %0d of %h issued while a tracker of the line is busy", Slice, entry, key
           ));
    end
    tracker_busy[tracker] = 1'b1;
    tracker_line[tracker] = key;
    found = -1;
    if (wb_entries.exists(key)) begin
      foreach (wb_entries[key][index]) begin
        if (found < 0 && wb_entries[key][index].index == int'(entry) &&
            wb_entries[key][index].state == EntryLive) begin
          found = index;
        end
      end
      foreach (wb_entries[key][index]) begin
        if (found < 0 && wb_entries[key][index].index < 0 &&
            wb_entries[key][index].state == EntryLive) begin
          found = index;
        end
      end
      foreach (wb_entries[key][index]) begin
        if (found < 0 && wb_entries[key][index].index == int'(entry) &&
            wb_entries[key][index].state == EntryDropped) begin
          found = index;
          if (wb_entries[key][index].cycle + DropLag < cycle) begin
            fail($sformatf(
                 "slice %0d entry %0d of %h issued, dropped in cycle %0d",
                 Slice,
                 entry,
                 key,
                 wb_entries[key][index].cycle
                 ));
          end
        end
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "slice %0d issue of entry %0d of %h, which holds no queued line", Slice, entry, key));
      return;
    end
    wb_entries[key][found].index = int'(entry);
    wb_entries[key][found].state = EntryIssued;
    wb_entries[key][found].tracker = tracker;
    wb_entries[key][found].cycle = cycle;
    wb_valid[entry] = 1'b0;
  endfunction

  // The master takes the line of an issued entry with the tracker that the issue took.
  function automatic void on_wb_take(int unsigned tracker, key_t key);
    wb_sent_t sent;
    bit found;
    sent.tracker = tracker;
    sent.key = key;
    wb_sent.push_back(sent);
    if (tracker >= DownIds || !tracker_busy[tracker] || tracker_line[tracker] != key) begin
      fail($sformatf(
           "slice %0d master took %h with tracker %0d, which no issue of it took",
           Slice,
           key,
           tracker
           ));
      return;
    end
    found = 1'b0;
    if (wb_entries.exists(key)) begin
      foreach (wb_entries[key][index]) begin
        if (!found && wb_entries[key][index].state == EntryIssued &&
            wb_entries[key][index].tracker == tracker) begin
          wb_entries[key][index].state = EntrySent;
          wb_entries[key][index].cycle = cycle;
          found = 1'b1;
        end
      end
    end
    if (!found) begin
      fail($sformatf("slice %0d master took %h with tracker %0d twice", Slice, key, tracker));
    end
  endfunction

  // The AW names the tracker that the master's oldest line took.
  function automatic void on_down_aw(int unsigned id, key_t key);
    if (id >= TbCfg.WbufTrackers) begin
      fail($sformatf(
           "slice %0d AWID %0d on the write of %h, only %0d trackers",
           Slice,
           id,
           key,
           TbCfg.WbufTrackers
           ));
    end
    if (down_write_busy[id]) begin
      fail($sformatf(
           "slice %0d AWID %0d reused for %h before the B of its write of %h",
           Slice,
           id,
           key,
           down_write_line[id]
           ));
    end
    for (int unsigned other = 0; other < DownIds; other++) begin
      if (down_write_busy[other] && down_write_line[other] == key) begin
        fail($sformatf(
             "slice %0d AW of %h while its write with AWID %0d has no B", Slice, key, other));
      end
    end
    down_write_busy[id] = 1'b1;
    down_write_line[id] = key;
    if (!WiringVisible) begin
      return;
    end
    if (wb_sent.size() == 0) begin
      fail($sformatf("slice %0d AW of %h with no line taken by the master", Slice, key));
    end else begin
      wb_sent_t sent;
      sent = wb_sent.pop_front();
      if (sent.tracker != id || sent.key != key) begin
        fail($sformatf(
             "slice %0d AW of %h with AWID %0d, the master took %h with tracker %0d",
             Slice,
             key,
             id,
             sent.key,
             sent.tracker
             ));
      end
    end
  endfunction

  // A B frees its AWID and tracker, and the sent entry with them.
  function automatic void on_down_b(int unsigned id);
    key_t key;
    if (!down_write_busy[id]) begin
      fail($sformatf("slice %0d B with ID %0d, which has no outstanding write", Slice, id));
      return;
    end
    key = down_write_line[id];
    down_write_busy[id] = 1'b0;
    if (!WiringVisible) begin
      return;
    end
    tracker_busy[id] = 1'b0;
    if (!wb_entries.exists(key)) begin
      return;
    end
    for (int index = 0; index < wb_entries[key].size(); index++) begin
      if (wb_entries[key][index].state == EntrySent && wb_entries[key][index].tracker == id) begin
        wb_entries[key].delete(index);
        break;
      end
    end
    if (wb_entries[key].size() == 0) begin
      wb_entries.delete(key);
    end
  endfunction

  // No read of a line while the buffer holds a queued, issued or sent entry of it, a busy
  // tracker or a write without B.
  function automatic void on_down_ar(key_t key);
    for (int unsigned id = 0; id < DownIds; id++) begin
      if (down_write_busy[id] && down_write_line[id] == key) begin
        fail(
            $sformatf(
            "slice %0d AR of %h between the AW and the B of its write with AWID %0d", Slice, key, id
            ));
      end
    end
    if (tracker_of_line(key)) begin
      fail($sformatf("slice %0d AR of %h while a tracker of the line is busy", Slice, key));
    end
    if (wb_entries.exists(key)) begin
      foreach (wb_entries[key][index]) begin
        if (wb_entries[key][index].state == EntryLive) begin
          fail($sformatf(
               "slice %0d AR of %h while buffer entry %0d of the line is queued",
               Slice,
               key,
               wb_entries[key][index].index
               ));
        end
      end
    end
  endfunction

  // INSTALLS
  // A full write counts at its install, as a hit when the tags hold its line.
  // An install that needs no data command placed a zero line, or left a clean line out.
  function automatic void on_install_leave(int unsigned entry, bit data_needed);
    key_t key;
    int unsigned old;
    key = install_line[entry];
    prefetch_install_leave(Slice, key, install_prefetch[entry], install_full[entry], line_cached(
                           Slice, key));
    if (!data_needed) begin
      zero_installed[Slice][key] = cycle;
      if (line_is_current(key, '0)) begin
        model_size[Slice][key] = 0;
      end else begin
        model_size[Slice].delete(key);
      end
    end
    install_leaves[Slice][cycle] = key;
    while (install_leaves[Slice].first(
        old
    ) != 0 && old + 4 < cycle) begin
      install_leaves[Slice].delete(old);
    end
    if (install_full[entry]) begin
      seen[Slice][SeenFullInstall]++;
      seen[Slice][line_cached(Slice, key)?SeenWriteHit : SeenWriteMiss]++;
    end
  endfunction

  function automatic void clear_wiring_shadow();
    for (int unsigned index = 0; index < TbCfg.Mshrs; index++) begin
      mshr_open[index] = 1'b0;
      mshr_failed[index] = 1'b0;
      mshr_prefetch[index] = 1'b0;
    end
    for (int unsigned index = 0; index < DownIds; index++) begin
      fill_error[index] = 1'b0;
    end
    for (int unsigned index = 0; index < TbCfg.WbufEntries; index++) begin
      wb_valid[index] = 1'b0;
      wb_used[index]  = 1'b0;
    end
    for (int unsigned index = 0; index < TbCfg.CompEntries; index++) begin
      install_full[index] = 1'b0;
      install_prefetch[index] = 1'b0;
    end
    for (int unsigned index = 0; index < DownIds; index++) begin
      tracker_busy[index] = 1'b0;
      down_write_busy[index] = 1'b0;
    end
    wb_entries.delete();
    wb_sent.delete();
    install_leaves[Slice].delete();
    handoff_prefetch.delete();
    handoff_part.delete();
    row_checks.delete();
    buffer_checks.delete();
    trigger_parts.delete();
    forget_prefetch(Slice);
  endfunction

  // The damage before this edge, because the ECC prediction clears the words that a scrub
  // corrects at the same edge.
  always @(negedge clk_i) begin
    if (damage[Slice].num() != 0 || damage_before.num() != 0) begin
      damage_before = damage[Slice];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_wiring_shadow();
      model_size[Slice].delete();
      size_pending[Slice].delete();
      zero_installed[Slice].delete();
      installs.delete();
      placements[Slice].delete();
      recent_writes[Slice].delete();
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;

      // The reset walk rewrites every set, so rows written before it ends are not checked.
      if (init_done_i === 1'b1) begin
        check_written_sets(Slice);
      end else begin
        shadow_written[Slice].delete();
      end
      if (init_done_i === 1'b1 && init_done_q !== 1'b1) begin
        restart_activity(Slice);
      end

      // UPSTREAM
      if (awvalid_i === 1'b1 && awready_i === 1'b1) begin
        on_aw(Slice, int'(awid_i), awaddr_i, awlen_i, awsize_i, awburst_i);
        last_progress = cycle;
      end
      if (wvalid_i === 1'b1 && wready_i === 1'b1) begin
        on_w(Slice, wdata_i, wstrb_i, wlast_i);
        last_progress = cycle;
      end
      if (arvalid_i === 1'b1 && arready_i === 1'b1) begin
        on_ar(Slice, int'(arid_i), araddr_i, arlen_i, arsize_i, arburst_i);
        last_progress = cycle;
      end
      if (rvalid_i === 1'b1 && rready_i === 1'b1) begin
        on_r(Slice, int'(rid_i), rdata_i, rresp_i, rlast_i);
        last_progress = cycle;
      end
      if (bvalid_i === 1'b1 && bready_i === 1'b1) begin
        on_b(Slice, int'(bid_i), bresp_i);
        last_progress = cycle;
      end

      // TAGPIPE PASSES
      pass_kinds[Slice][0] += int'(tp_req_valid_i === 1'b1 && tp_req_ready_i === 1'b1);
      if (tp_req_valid_i === 1'b1 && tp_req_ready_i === 1'b1 && tp_req_i.kind == TpPrefetch) begin
        on_prefetch_pass(key_of_laddr(Slice, tb_laddr_t'(tp_req_i.laddr)), tp_req_i.part,
                         tp_req_i.credit);
      end
      pass_kinds[Slice][1] += int'(install_valid_i === 1'b1 && install_ready_i === 1'b1);
      pass_kinds[Slice][2] += int'(maint_op_valid_i === 1'b1 && maint_op_ready_i === 1'b1);
      pass_kinds[Slice][3] += int'(scrub_valid_i === 1'b1 && scrub_ready_i === 1'b1);
      tagpipe_passes[Slice] = pass_kinds[Slice][0] + pass_kinds[Slice][1] + pass_kinds[Slice][2] +
          pass_kinds[Slice][3];

      // MSHR AND WRITE-BACK BUFFER
      if (mshr_req_valid_i === 1'b1) begin
        on_mshr_request(mshr_req_i, fwd_req_valid_i === 1'b1, fwd_req_i);
      end else if (fwd_req_valid_i === 1'b1) begin
        fail($sformatf(
             "slice %0d forward request for MSHR entry %0d with no MSHR request",
             Slice,
             fwd_req_i.mshr
             ));
      end
      if (wbuf_fwd_valid_i === 1'b1 && wbuf_fwd_ready_i === 1'b1) begin
        on_forward_data(wbuf_fwd_i);
      end
      // issues and takes never name an entry allocated in the same cycle
      if (m_bvalid_i === 1'b1 && m_bready_i === 1'b1) begin
        on_down_b(int'(m_bid_i));
      end
      while (buffer_checks.size() != 0) begin
        check_prefetch_buffer(buffer_checks.pop_front());
      end
      if (wb_issue_valid_i === 1'b1) begin
        on_wb_issue(int'(wb_issue_entry_i), int'(wb_issue_tracker_i), key_of_laddr(
                    Slice, tb_laddr_t'(wb_busy_laddr_i[wb_issue_entry_i])));
      end
      if (wb_req_valid_i === 1'b1 && wb_req_ready_i === 1'b1) begin
        on_wb_take(int'(wb_req_i.tracker), key_of_laddr(Slice, tb_laddr_t'(wb_req_i.laddr)));
      end
      for (int unsigned port = 0; port < WbAllocPorts; port++) begin
        if (wb_alloc_valid_i[port] === 1'b1) begin
          on_wb_alloc(wb_alloc_t'(wb_alloc_i[port*WbAllocBits+:WbAllocBits]));
        end
      end
      if (wb_part_valid_i === 1'b1 && wb_part_ready_i === 1'b1) begin
        on_wb_part(key_of_laddr(Slice, tb_laddr_t'(wb_part_i.laddr)));
      end
      if (m_awvalid_i === 1'b1 && m_awready_i === 1'b1) begin
        on_down_aw(int'(m_awid_i), key_of(m_awaddr_i));
      end
      if (m_arvalid_i === 1'b1 && m_arready_i === 1'b1) begin
        on_down_ar(key_of(m_araddr_i));
      end
      if (m_rvalid_i === 1'b1 && m_rready_i === 1'b1) begin
        fill_error[m_rid_i] |= m_rresp_i != RespOkay;
        if (m_rlast_i === 1'b1) begin
          if (m_rid_i < TbCfg.Mshrs && fill_error[m_rid_i]) begin
            mshr_failed[m_rid_i] = 1'b1;
            if (mshr_open[m_rid_i] && mshr_prefetch[m_rid_i]) begin
              seen[Slice][SeenPfFailed]++;
            end
          end
          fill_error[m_rid_i] = 1'b0;
        end
      end
      if (m_awvalid_i === 1'b1 || m_wvalid_i === 1'b1 || m_bvalid_i === 1'b1 ||
          m_arvalid_i === 1'b1 || m_rvalid_i === 1'b1) begin
        downstream_busy = cycle;
      end

      // COMPRESSOR AND INSTALLS
      if (ing_comp_valid_i === 1'b1 && ing_comp_ready_i === 1'b1) begin
        seen[Slice][SeenFullWrite]++;
      end
      if (mshr_comp_valid_i === 1'b1 && mshr_comp_ready_i === 1'b1) begin
        on_handoff(mshr_comp_i);
      end
      if (install_valid_i === 1'b1 && install_ready_i === 1'b1) begin
        install_line[int'(install_i.entry)] = key_of_laddr(Slice, tb_laddr_t'(install_i.laddr));
        install_full[int'(install_i.entry)] = install_i.ack;
        install_prefetch[int'(install_i.entry)] = install_i.prefetch === 1'b1;
        on_install_header(install_line[int'(install_i.entry)], install_i);
      end
      if (install_done_valid_i === 1'b1) begin
        on_install_leave(int'(install_done_i.entry), install_done_i.data_needed);
      end

      // DATA COMMANDS
      if (dcmd_valid_i === 1'b1 && dcmd_ready_i === 1'b1) begin
        key_t key;
        int unsigned reads_before;
        int unsigned writes_before;
        key = key_of_laddr(Slice, tb_laddr_t'(dcmd_i.laddr));
        reads_before = model_region_reads[Slice];
        writes_before = model_region_writes[Slice];
        case (dcmd_i.kind)
          DcWrite: begin
            install_check_t install;
            recent_write_t recent;
            placement_t placement;
            if (int'(dcmd_i.size) != popcount(dcmd_i.mask)) begin
              fail($sformatf(
                   "slice %0d install of %h has size %0d and region mask %b",
                   Slice,
                   key,
                   dcmd_i.size,
                   dcmd_i.mask
                   ));
            end
            install.entry = int'(dcmd_i.entry);
            install.size = int'(dcmd_i.size);
            install.key = key;
            install.poison = dcmd_i.poison;
            install.cycle = cycle;
            install.captured = 1'b0;
            install.prefetch = install_prefetch[int'(dcmd_i.entry)];
            installs.push_back(install);
            placement.mask = dcmd_i.mask;
            placement.slots = dcmd_i.slots;
            placement.set = int'(dcmd_i.set);
            placement.size = int'(dcmd_i.size);
            placements[Slice][key] = placement;
            recent.cycle = cycle;
            recent.set = int'(dcmd_i.set);
            recent.mask = dcmd_i.mask;
            recent.slots = dcmd_i.slots;
            recent_writes[Slice].push_back(recent);
            if (recent_writes[Slice].size() > 8) begin
              void'(recent_writes[Slice].pop_front());
            end
            expected_region_writes[Slice] += popcount(dcmd_i.mask);
            size_pending[Slice][key] = size_pending[Slice].exists(key) ?
                size_pending[Slice][key] + 1 : 1;
          end
          DcRead: begin
            if (dcmd_i.sink == SinkReturn) begin
              seen[Slice][SeenReadHit]++;
              prefetch_demand_hit(Slice, key);
            end
            expected_region_reads[Slice] += popcount(dcmd_i.mask);
            note_line_read(Slice, key, popcount(dcmd_i.mask));
            if (int'(dcmd_i.size) != popcount(dcmd_i.mask)) begin
              fail($sformatf(
                   "slice %0d read of %h has size %0d and region mask %b",
                   Slice,
                   key,
                   dcmd_i.size,
                   dcmd_i.mask
                   ));
            end
            if (dcmd_i.size == '0 && dcmd_i.mask == '0) begin
              // zero line, no region to check
            end else if (!placements[Slice].exists(key)) begin
              fail($sformatf("slice %0d reads line %h, which was never installed", Slice, key));
            end else begin
              placement_t placement;
              placement = placements[Slice][key];
              if (placement.mask != dcmd_i.mask || placement.size != int'(dcmd_i.size) ||
                  placement.set != int'(dcmd_i.set)) begin
                fail($sformatf(
                     "slice %0d reads %h with mask %b size %0d, installed with %b size %0d",
                     Slice,
                     key,
                     dcmd_i.mask,
                     dcmd_i.size,
                     placement.mask,
                     placement.size
                     ));
              end
              for (int unsigned region = 0; region < Regions; region++) begin
                if (dcmd_i.mask[region] && dcmd_i.slots[region] != placement.slots[region]) begin
                  fail($sformatf(
                       "slice %0d reads %h from slot %0d of region %0d, installed in %0d",
                       Slice,
                       key,
                       dcmd_i.slots[region],
                       region,
                       placement.slots[region]
                       ));
                end
              end
            end
          end
          DcScrub: begin
            scrub_commands[Slice]++;
            expected_region_reads[Slice] += popcount(dcmd_i.mask);
            model_region_reads[Slice] += popcount(dcmd_i.mask);
            for (int unsigned region = 0; region < Regions; region++) begin
              int unsigned word;
              word = int'(dcmd_i.set) * RegionSlots + int'(dcmd_i.slots[region]);
              if (dcmd_i.mask[region] && damage_before.exists(
                      damage_key(region, word)
                  ) && damage_before[damage_key(
                      region, word
                  )] == 1) begin
                model_region_writes[Slice]++;
              end
            end
          end
          default: begin
          end
        endcase
        note_activity(Slice, model_region_reads[Slice] - reads_before,
                      model_region_writes[Slice] - writes_before);
      end

      // PREFETCH ROWS AND ENTRIES
      check_prefetch_rows();
      prefetch_open[Slice] = open_prefetches();

      // COMPRESSOR ENTRIES
      foreach (installs[index]) begin
        if (int'(comp_rd_entry_i) == installs[index].entry) begin
          installs[index].captured = 1'b1;
          installs[index].stream = comp_rd_stream_i;
          installs[index].line = comp_rd_line_i;
        end
      end
      if (comp_release_valid_i === 1'b1) begin
        int found;
        found = -1;
        foreach (installs[index]) begin
          if (found < 0 && installs[index].entry == int'(comp_release_entry_i)) begin
            found = index;
          end
        end
        if (found >= 0) begin
          finish_install(installs[found]);
          installs.delete(found);
        end
      end
      foreach (installs[index]) begin
        if (installs[index].cycle + ReleaseTimeout == cycle) begin
          fail($sformatf(
               "slice %0d compressor entry %0d not released %0d cycles after its install",
               Slice,
               installs[index].entry,
               ReleaseTimeout
               ));
        end
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{comp_release_entry_i, wlast_i};

endmodule
