/* verilator lint_off DECLFILENAME */
// Atomic decode, shared with the cover points
package cf_tb_atomic_pkg;
  import cf_pkg::*;
  import cf_tb_pkg::*;

  // Illegal atomics by the first rule they break, in this order.
  typedef enum int {
    IllegalNone,
    IllegalReserved,  // reserved AWATOP
    IllegalLength,  // AWLEN not 0
    IllegalLock,
    IllegalSize,
    IllegalAlign,
    IllegalBurst
  } atomic_illegal_e;

  typedef enum int {
    OutcomeWritten,
    OutcomeMismatch,
    OutcomeFailed,  // SLVERR after dispatch
    OutcomeIllegal
  } atomic_outcome_e;

  typedef struct {
    bit atomic;  // AWATOP not zero
    bit legal;
    atomic_illegal_e reason;
    atomic_kind_e kind;
    atomic_op_e op;
    bit big_endian;
    int unsigned size_code;  // AWSIZE
    int unsigned size;  // bytes, the outbound size of AtomicCompare
    int unsigned length;  // bytes of the location
    int unsigned offset;  // AWADDR[5:0]
    int unsigned window;  // first byte of the outbound window
    bit has_r;  // AWATOP[5]
    int unsigned r_beats;
  } atomic_decode_t;

  function automatic atomic_decode_t decode_atomic(logic [AtopWidth-1:0] atop, addr_t address,
                                                   logic [7:0] len, logic [2:0] size,
                                                   logic [1:0] burst, logic lock);
    atomic_decode_t op;
    bit reserved;
    bit compare;
    op.atomic = atop != '0;
    op.legal = 1'b0;
    op.reason = IllegalNone;
    op.kind = AtomicStore;
    op.op = atomic_op_e'(atop[2:0]);
    op.big_endian = atop[3];
    op.size_code = int'(size);
    op.size = 1 << size;
    op.length = op.size;
    op.offset = int'(address[LineOffsetWidth-1:0]);
    op.window = op.offset;
    op.has_r = atop[5];
    op.r_beats = 0;
    if (!op.atomic) begin
      return op;
    end

    // type
    reserved = 1'b0;
    case (atop[5:4])
      2'b01: op.kind = AtomicStore;
      2'b10: op.kind = AtomicLoad;
      2'b11: begin
        if (atop[3:0] == 4'b0000) begin
          op.kind = AtomicSwap;
        end else if (atop[3:0] == 4'b0001) begin
          op.kind = AtomicCompare;
        end else begin
          reserved = 1'b1;
        end
      end
      default: reserved = 1'b1;
    endcase
    compare = !reserved && op.kind == AtomicCompare;
    if (op.has_r) begin
      op.r_beats = atop == 6'b110001 ? (int'(len) + 1) / 2 : int'(len) + 1;
      op.r_beats = op.r_beats == 0 ? 1 : op.r_beats;
    end

    // legal forms
    if (reserved) begin
      op.reason = IllegalReserved;
    end else if (len != 8'd0) begin
      op.reason = IllegalLength;
    end else if (lock !== 1'b0) begin
      op.reason = IllegalLock;
    end else if (compare ? (size < 3'd1 || size > 3'd5) : size > 3'd3) begin
      op.reason = IllegalSize;
    end else begin
      if (compare) begin
        op.length = op.size / 2;
        op.window = op.offset - op.offset % op.size;
      end
      if (op.offset % op.length != 0) begin
        op.reason = IllegalAlign;
      end else if (burst != (op.offset != op.window ? BurstWrap : BurstIncr)) begin
        op.reason = IllegalBurst;
      end
    end
    op.legal = op.reason == IllegalNone;
    return op;
  endfunction

  // Byte i of the line travels in byte i mod 32 of its beat.
  function automatic logic [7:0] beat_byte(beat_t beat, int unsigned line_byte);
    return beat[(line_byte%BeatBytes)*8+:8];
  endfunction

  // The compare of AtomicCompare is byte by byte, so endianness does not matter.
  function automatic bit compare_matches(atomic_decode_t op, beat_t old_half, beat_t wdata);
    for (int unsigned index = 0; index < op.length; index++) begin
      if (beat_byte(old_half, op.offset + index) !== beat_byte(wdata, op.offset + index)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

endpackage

// Monitors update the reference model with blocking calls on the clock edge.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
module cf_tb_slice_monitor
  import cf_pkg::*;
  import cf_ref_comp_pkg::*;
  import cf_tb_pkg::*;
  import cf_tb_atomic_pkg::*;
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
    parameter type wdata_t = logic,
    parameter type fill_ret_t = logic,
    parameter type atomic_done_t = logic,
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
    input logic awlock_i,
    input logic [AtopWidth-1:0] awatop_i,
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
    input logic [5:0] m_arid_i,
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
    input logic read_issue_valid_i,
    input logic [line_addr_width(TbCfg)-1:0] read_issue_laddr_i,
    input logic maint_op_valid_i,
    input logic maint_op_ready_i,
    input logic scrub_valid_i,
    input logic scrub_ready_i,
    input logic wr_ack_valid_i,
    input logic [index_width(TbCfg.WriteSlots)-1:0] wr_ack_wslot_i,
    input logic wdb_rd_valid_i,
    input logic wdb_rd_ready_i,
    input logic [index_width(TbCfg.WriteSlots)-1:0] wdb_rd_wslot_i,
    input logic wdb_rd_data_valid_i,
    input wdata_t wdb_rd_data_i,
    input logic fill_ret_valid_i,
    input logic fill_ret_ready_i,
    input fill_ret_t fill_ret_i,
    input logic atomic_done_valid_i,
    input atomic_done_t atomic_done_i,
    input logic data_mshr_valid_i,
    input mshr_data_t data_mshr_i,

    // registers and region power
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAddrWidth-1:0] paddr_i,
    input logic [ApbDataWidth-1:0] pwdata_i,
    input logic pready_i,
    input region_mask_t pd_req_i,
    input region_mask_t pd_ack_i,
    input region_mask_t region_alloc_i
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

  // BYPASS STATE
  localparam int unsigned PowerSettle = 8;
  localparam int unsigned AllocHistory = 4096;

  typedef struct {
    key_t key;
    int unsigned index;
    int unsigned cycle;
  } read_report_t;

  bit mshr_from_prefetch[TbCfg.Mshrs];  // allocated by a prefetch pass
  bit mshr_wrote[TbCfg.Mshrs];  // a write allocated or joined the entry
  mshr_src_e mshr_src[TbCfg.Mshrs];
  bit mshr_read_sent[TbCfg.Mshrs];  // its downstream read has had its AR
  bit mshr_reported[TbCfg.Mshrs];  // its read was reported to the selector
  bit mshr_joined[TbCfg.Mshrs];  // a request joined the entry
  int unsigned mshr_join_cycle[TbCfg.Mshrs];  // of the first join
  read_report_t read_reports[$];  // reported reads without their AR, in order
  read_report_t read_landing[$];  // reports that reach the selector at the end of this cycle
  int unsigned last_report_cycle;  // of the last report that met its AR
  region_mask_t alloc_seen[int unsigned];  // allocatable regions of recent cycles
  int unsigned install_accept[TbCfg.CompEntries];  // cycle of the install's T0
  bit handoff_clean[key_t][$];  // clean fill from memory, by the testbench's rule
  int unsigned handoff_size[key_t][$];  // reference size of the handed-off line
  bit install_clean[TbCfg.CompEntries];
  int unsigned install_size[TbCfg.CompEntries];
  part_t install_part[TbCfg.CompEntries];
  bit t3_decided;  // the pass in T3 moved as a candidate
  bypass_move_t t3_move;
  int unsigned t3_low;  // selector values that its decision may have seen
  int unsigned t3_high;
  int unsigned bypass_row_checks[$];  // leaves of bypassed installs
  key_t bypass_row_lines[$];
  int unsigned lru_checks[$];  // leaves of low-priority installs
  int unsigned lru_samples[$];  // leaves of other placed installs
  int unsigned bypassed_lines[key_t];  // leave of the bypass that left the line out
  logic [QuotaWidth-1:0] quota[Partitions];
  int unsigned quota_cycle;
  region_mask_t power_requested;
  int unsigned power_busy_cycle;  // last cycle with a region requested, powered or acknowledged

  // ATOMIC STATE
  // An atomic is tracked from its AW until its B and, with AWATOP[5] set, its R beat. Its
  // write slot and return slot are learnt from its pass at T0, the oldest legal atomic of the
  // line that has not yet been dispatched.
  typedef struct {
    int unsigned id;
    key_t key;
    atomic_decode_t op;
    beat_t wdata;
    bit w_seen;
    bit dispatched;
    int unsigned wslot;
    int unsigned rslot;
    bit at_t3;
    int unsigned entry;
    bit data_read;
    int unsigned fill_rets;
    line_t old_line;
    bit ret_error;
    bit done;
    bit error;
    bit b_seen;
    bit r_seen;
    bit slot_passed;  // a younger read or atomic owns the return slot
  } atomic_rec_t;

  typedef struct {
    int serial;  // -1 for a plain request
    int unsigned beats;
    int unsigned seen;
  } port_txn_t;

  atomic_rec_t atomics[int unsigned];
  int unsigned atomic_serial;
  int unsigned atomics_completed;
  port_txn_t w_txns[$];
  int b_txns[UpIds][$];
  port_txn_t r_txns[UpIds][$];
  int unsigned wdb_reads[$];  // write slots read by the walker, data not yet returned
  int unsigned install_wslot[TbCfg.CompEntries];
  bit entry_atomic[TbCfg.Mshrs];  // an atomic allocated or joined the entry
  bit entry_plain_write[TbCfg.Mshrs];
  bit entry_performed[TbCfg.Mshrs];  // an atomic of the entry completed without error
  bit entry_cached_atomic[TbCfg.Mshrs];  // atomic on an entry sourced from the cache
  bit entry_bad_data[TbCfg.Mshrs];  // cache or forward data arrived with an error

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
      if (request.write) begin
        mshr_wrote[index] = 1'b1;
      end
      if (!mshr_joined[index]) begin
        mshr_joined[index] = 1'b1;
        mshr_join_cycle[index] = cycle;
      end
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
    clear_entry(index);
    mshr_prefetch[index] = request.prefetch;
    mshr_part[index] = request.part;
    mshr_from_prefetch[index] = request.prefetch;
    mshr_wrote[index] = request.write;
    mshr_src[index] = request.src;
    mshr_read_sent[index] = 1'b0;
    mshr_reported[index] = 1'b0;
    mshr_joined[index] = 1'b0;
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
    bit   clean;
    key   = key_of_laddr(Slice, tb_laddr_t'(handoff.laddr));
    index = close_mshr(key, "hand-off");
    check_atomic_handoff(index, handoff);
    clean = 1'b0;
    if (index >= 0) begin
      clean = mshr_src[index] == SrcMemory && !mshr_wrote[index] && !mshr_failed[index] &&
          handoff.poison !== 1'b1;
      if (handoff.clean_fill !== clean) begin
        fail($sformatf(
             "slice %0d hand-off of %h from MSHR entry %0d has clean_fill %b, expected %0d (source %0d, write %0d, failed %0d, poison %b)",
             Slice,
             key,
             index,
             handoff.clean_fill,
             clean,
             mshr_src[index],
             mshr_wrote[index],
             mshr_failed[index],
             handoff.poison
             ));
      end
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
    handoff_clean[key].push_back(clean);
    handoff_size[key].push_back(ref_size(handoff.line));
  endfunction

  // An install of a hand-off carries the hand-off's prefetch bit, and a full write never has
  // it. A prefetch install is clean.
  function automatic void on_install_header(key_t key, install_t install);
    bit expected;
    bit known;
    bit clean;
    int unsigned size;
    part_t part;
    known = 1'b1;
    expected = 1'b0;
    clean = 1'b0;
    size = RawSize;
    part = install.part;
    if (!install.ack) begin
      known = handoff_prefetch.exists(key);
      if (known) begin
        expected = handoff_prefetch[key].pop_front();
        part = handoff_part[key].pop_front();
        clean = handoff_clean[key].pop_front();
        size = handoff_size[key].pop_front();
        if (handoff_prefetch[key].size() == 0) begin
          handoff_prefetch.delete(key);
          handoff_part.delete(key);
          handoff_clean.delete(key);
          handoff_size.delete(key);
        end
      end
    end
    check_install_clean(key, install, known, clean, size);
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

  // BYPASS
  // The clean-fill bit follows the testbench's own record of each MSHR entry. A full write
  // never has it, and a clean fill carries the reference size of its line.
  function automatic void check_install_clean(key_t key, install_t install, bit known, bit clean,
                                              int unsigned size);
    int unsigned entry;
    entry = int'(install.entry);
    install_clean[entry] = known && clean;
    install_size[entry] = size;
    install_part[entry] = install.part;
    if (known && install.clean_fill !== clean) begin
      fail($sformatf(
           "slice %0d install of %h has clean_fill %b, expected %0d from its %s",
           Slice,
           key,
           install.clean_fill,
           clean,
           install.ack ? "full write" : "hand-off"
           ));
    end
    if (known && clean && int'(install.size) != size) begin
      fail($sformatf(
           "slice %0d clean fill of %h installs size %0d, the reference gives %0d",
           Slice,
           key,
           install.size,
           size
           ));
    end
  endfunction

  // SELECTOR READS
  // cf_mshr reports each read one cycle after it hands the read to the queue, and the selector
  // takes the report at the end of that cycle. The read counts under the mode of its hand-over.
  // A report that lands after a mode write made in its hand-over cycle may count under either
  // mode, and one that lands in mode off is lost, because mode off holds the midpoint.
  function automatic tb_bypass_mode_e mode_in(int unsigned when);
    return bypass_ctrl_cycle[Slice] >= when ? bypass_mode_before[Slice] : bypass_mode[Slice];
  endfunction

  function automatic void land_reports();
    while (read_landing.size() != 0) begin
      read_report_t report;
      tb_bypass_mode_e handover;
      tb_bypass_mode_e landing;
      report = read_landing.pop_front();
      handover = mode_in(report.cycle - 1);
      landing = mode_in(report.cycle);
      if (bypass_mode[Slice] == ModeOff || landing == ModeOff) begin
        continue;
      end
      if (handover == landing) begin
        selector_count(Slice, report.key, handover, 1'b1);
      end else if (handover == ModeDueling || landing == ModeDueling) begin
        selector_count(Slice, report.key, ModeDueling, 1'b0);
      end
    end
  endfunction

  // A report names an open entry whose read has had no AR and no report yet. The read of a
  // prefetch entry is reported only when a demand joined it before the hand-over.
  function automatic void on_read_report(key_t key);
    int found;
    read_report_t report;
    found = -1;
    for (int unsigned index = 0; index < TbCfg.Mshrs; index++) begin
      if (mshr_open[index] && mshr_line[index] == key && !mshr_read_sent[index] &&
          !mshr_reported[index] && mshr_src[index] != SrcWbuf) begin
        found = int'(index);
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "slice %0d read of %h reported to the selector with no open MSHR entry waiting for it",
           Slice,
           key
           ));
      return;
    end
    if (mshr_from_prefetch[found] && !(mshr_joined[found] && mshr_join_cycle[found] + 2 <= cycle))
    begin
      fail($sformatf(
           "slice %0d read of prefetch entry %0d (%h) reported in cycle %0d, %s",
           Slice,
           found,
           key,
           cycle,
           mshr_joined[found] ? $sformatf("joined in cycle %0d", mshr_join_cycle[found]) :
               "never joined"
           ));
    end
    mshr_reported[found] = 1'b1;
    report.key = key;
    report.index = int'(found);
    report.cycle = cycle;
    read_reports.push_back(report);
    read_landing.push_back(report);
  endfunction

  // Reads leave the queue in hand-over order, so the reports must meet the ARs in order. An AR
  // without a report reads a prefetch entry that no demand had joined at its hand-over, which
  // came after the hand-over of the last reported read before it.
  function automatic void match_read_report(key_t key, int unsigned id);
    if (read_reports.size() != 0 && read_reports[0].key == key) begin
      read_report_t report;
      report = read_reports.pop_front();
      last_report_cycle = report.cycle;
      if (report.index != id) begin
        fail($sformatf(
             "slice %0d AR of %h with ARID %0d, reported for MSHR entry %0d",
             Slice,
             key,
             id,
             report.index
             ));
      end
      return;
    end
    foreach (read_reports[index]) begin
      if (read_reports[index].key == key) begin
        fail($sformatf(
             "slice %0d AR of %h ahead of %0d reads reported before it",
             Slice,
             key,
             index
             ));
        read_reports.delete(index);
        return;
      end
    end
    if (id >= TbCfg.Mshrs || !mshr_from_prefetch[id]) begin
      fail($sformatf("slice %0d AR of %h (ARID %0d) whose hand-over was not reported", Slice, key,
                     id));
    end else if (mshr_joined[id] && mshr_join_cycle[id] < last_report_cycle) begin
      fail($sformatf(
           "slice %0d unreported read of prefetch entry %0d (%h), joined in cycle %0d before its hand-over",
           Slice,
           id,
           key,
           mshr_join_cycle[id]
           ));
    end
  endfunction

  // A move reported at an earlier edge belongs to the next pass that leaves T3, because T3
  // holds one pass and the pass ahead leaves no later than the cycle of the move.
  function automatic void take_bypass_moves();
    while (bypass_moves[Slice].size() != 0 && bypass_moves[Slice][0].cycle < cycle) begin
      bypass_move_t move;
      move = bypass_moves[Slice].pop_front();
      if (t3_decided) begin
        fail($sformatf(
             "slice %0d candidates moved into T3 in cycles %0d and %0d with no leave between",
             Slice,
             t3_move.cycle,
             move.cycle
             ));
      end
      t3_decided = 1'b1;
      t3_move = move;
      t3_low = selector_low[Slice];
      t3_high = selector_high[Slice];
    end
  endfunction

  function automatic bit regions_settled();
    return power_requested == '0 && cycle > power_busy_cycle + PowerSettle;
  endfunction

  // Victim reasons from the shadows: regions with a free slot, a super-tag for the super-block
  // or a free one, and the partition's occupancy against its quota.
  function automatic int unsigned free_regions(int unsigned set, region_mask_t allocatable);
    int unsigned count;
    count = 0;
    for (int unsigned region = 0; region < Regions; region++) begin
      bit free;
      if (!allocatable[region]) begin
        continue;
      end
      free = 1'b0;
      for (int unsigned slot = 0; slot < RegionSlots; slot++) begin
        free |= bptr_shadow[Slice][set][region*RegionSlots+slot].valid !== 1'b1;
      end
      count += int'(free);
    end
    return count;
  endfunction

  function automatic bit tag_needed(key_t key);
    tb_laddr_t laddr;
    int unsigned set;
    bit found;
    laddr = {key[KeyWidth-1:SliceBits+LineIndexWidth], key[LineIndexWidth-1:0]};
    set   = set_of_line(key);
    found = 1'b0;
    for (int unsigned way = 0; way < SuperTags; way++) begin
      bit used;
      used = 1'b0;
      for (int unsigned line = 0; line < SuperLines; line++) begin
        used |= tag_shadow[Slice][set][way].state[line].valid === 1'b1;
      end
      if (!used || tag_shadow[Slice][set][way].tag === laddr[TbLineAddrWidth-1-:TagBits]) begin
        found = 1'b1;
      end
    end
    return !found;
  endfunction

  function automatic int unsigned occupancy(part_t part);
    int unsigned total;
    total = 0;
    for (int unsigned set = 0; set < TbSets; set++) begin
      for (int unsigned way = 0; way < SuperTags; way++) begin
        for (int unsigned line = 0; line < SuperLines; line++) begin
          cf_tagpipe_pkg::line_state_t state;
          state = tag_shadow[Slice][set][way].state[line];
          if (state.valid === 1'b1 && state.part === part) begin
            total += int'(state.size);
          end
        end
      end
    end
    return total;
  endfunction

  // The testbench's rule: a clean fill from memory of at least the minimum size whose line
  // the tags do not hold.
  function automatic bit is_candidate(int unsigned entry, key_t key, int unsigned min_size);
    return install_clean[entry] && install_size[entry] >= min_size && !line_cached(Slice, key);
  endfunction

  // A candidate also fits the regions that are allocatable in its last T2 cycle. Where that
  // cycle is known only to lie in a window, the answer is 1 or 0 when every cycle of the window
  // gives it, and -1 otherwise.
  function automatic int fits_regions(int unsigned size, int unsigned first, int unsigned last);
    bit fit;
    bit short;
    fit   = 1'b0;
    short = 1'b0;
    for (int unsigned when = first; when <= last; when++) begin
      if (!alloc_seen.exists(when)) begin
        return -1;
      end
      if (popcount(alloc_seen[when]) >= size) begin
        fit = 1'b1;
      end else begin
        short = 1'b1;
      end
    end
    if (fit == short) begin
      return -1;
    end
    return int'(fit);
  endfunction

  // A region takes allocations only while its request and acknowledge are low. The converse is
  // not checked, because a POWER_CTRL write made while a sequence runs waits for its end, and a
  // walk that powers a region down shows nothing on the handshake. The acknowledge of region 0
  // is ignored by the slice, so it may be high while region 0 allocates.
  function automatic void check_allocatable();
    if ((region_alloc_i & (pd_req_i | (pd_ack_i & ~region_mask_t'(1)))) !== '0) begin
      fail($sformatf(
           "slice %0d regions %b allocatable with power request %b and acknowledge %b",
           Slice,
           region_alloc_i,
           pd_req_i,
           pd_ack_i
           ));
    end
  endfunction

  function automatic void check_decision(int unsigned entry, key_t key, bypass_move_t move);
    set_kind_e kind;
    int policy;
    bit need;
    bit expect_bypass;
    bit expect_low;
    bit settled;
    bit quota_known;
    bit expect_quota;
    bit expect_free;
    bit expect_tag;
    tb_bypass_mode_e mode;
    int unsigned set;
    region_mask_t allocatable;
    set = set_of_line(key);
    kind = set_kind(set);
    allocatable = alloc_seen.exists(move.cycle) ? alloc_seen[move.cycle] : '1;
    settled = move.cycle > bypass_ctrl_cycle[Slice] + BypassSettle;
    mode = bypass_mode[Slice];
    if (move.bypass && move.low_priority) begin
      fail($sformatf("slice %0d install of %h both bypassed and at low priority", Slice, key));
    end
    if (move.leader_normal != (kind == SetNormalLeader) ||
        move.leader_aware != (kind == SetAwareLeader)) begin
      fail($sformatf(
           "slice %0d set %0d reported as normal leader %0d aware leader %0d, the leader rule gives %s",
           Slice,
           set,
           move.leader_normal,
           move.leader_aware,
           kind.name()
           ));
    end

    // victim reasons
    // The quota check selects last, so the other two reasons are compared only where the
    // partition is known to be below its quota.
    quota_known = cycle > quota_cycle + BypassSettle && move.cycle > quota_cycle + BypassSettle;
    expect_quota = occupancy(install_part[entry]) + install_size[entry] >
        int'(quota[install_part[entry]]);
    expect_free = free_regions(set, allocatable) < install_size[entry];
    expect_tag = tag_needed(key);
    if (quota_known && move.need_quota != expect_quota) begin
      fail($sformatf(
           "slice %0d candidate %h of size %0d in partition %0d: need_quota %0d, occupancy %0d and quota %0d",
           Slice,
           key,
           install_size[entry],
           install_part[entry],
           move.need_quota,
           occupancy(
               install_part[entry]
           ),
           quota[install_part[entry]]
           ));
    end
    if (quota_known && !expect_quota && regions_settled() && move.need_free != expect_free) begin
      fail($sformatf(
           "slice %0d candidate %h of size %0d in set %0d: need_free %0d with %0d regions free",
           Slice,
           key,
           install_size[entry],
           set,
           move.need_free,
           free_regions(
               set, allocatable
           )
           ));
    end
    if (quota_known && !expect_quota && move.need_tag != expect_tag) begin
      fail($sformatf(
           "slice %0d candidate %h in set %0d: need_tag %0d, the tag shadow gives %0d",
           Slice,
           key,
           set,
           move.need_tag,
           expect_tag
           ));
    end
    need = move.need_free || move.need_tag || move.need_quota;
    if (quota_known && regions_settled() && need != (expect_free || expect_tag || expect_quota))
    begin
      fail($sformatf(
           "slice %0d candidate %h in set %0d: needs a victim %0d, the shadows give %0d",
           Slice,
           key,
           set,
           need,
           expect_free || expect_tag || expect_quota
           ));
    end
    if (move.need_free) begin
      bypass_cover[Slice].push_back(BypassCoverFree);
    end
    if (move.need_tag) begin
      bypass_cover[Slice].push_back(BypassCoverTag);
    end
    if (move.need_quota) begin
      bypass_cover[Slice].push_back(BypassCoverQuota);
    end

    // policy of the set
    if (!settled) begin
      policy = -1;
    end else if (mode == ModeDueling && kind != SetFollower) begin
      policy = kind == SetAwareLeader;
    end else begin
      policy = follower_aware(mode, t3_low, t3_high);
    end
    if (policy >= 0 && move.aware != policy) begin
      fail($sformatf(
           "slice %0d candidate %h in %s set %0d under mode %s: aware %0d, expected %0d (selector %0d to %0d)",
           Slice,
           key,
           kind.name(),
           set,
           mode.name(),
           move.aware,
           policy,
           t3_low,
           t3_high
           ));
    end
    // The outcome and the count follow the unit's policy, checked above, so that a wrong
    // policy is not reported again at every later candidate.
    policy = move.aware;

    // outcome, with the testbench's own count of candidates that needed a victim
    if (!settled) begin
      // either setting may apply, so the count follows the unit
      if (move.bypass) begin
        install_count[Slice] = (install_count[Slice] + 1) % InstallEvery;
      end else if (move.low_priority && need) begin
        install_count[Slice] = 0;
      end
      return;
    end
    expect_bypass = 1'b0;
    expect_low = 1'b0;
    if (policy == 1 && need && install_count[Slice] == InstallEvery - 1) begin
      expect_low = 1'b1;
      seen[Slice][SeenBypassPeriod]++;
      bypass_cover[Slice].push_back(BypassCoverPeriod);
    end else if (policy == 1) begin
      expect_bypass = need;
      expect_low = !need;
    end
    if (move.bypass != expect_bypass || move.low_priority != expect_low) begin
      fail($sformatf(
           "slice %0d candidate %h (set %0d, need %0d, count %0d, unit count %0d): bypass %0d low priority %0d, expected %0d and %0d",
           Slice,
           key,
           set,
           need,
           install_count[Slice],
           move.count,
           move.bypass,
           move.low_priority,
           expect_bypass,
           expect_low
           ));
    end
    if (policy == 1 && need) begin
      install_count[Slice] = (install_count[Slice] + 1) % InstallEvery;
    end
  endfunction

  // The leave of an install. A candidate must have its decision from T2 in mode 1 or 2, and a
  // decision is made only for a candidate. Returns whether the install was bypassed.
  function automatic bit on_bypass_leave(int unsigned entry, key_t key, bit data_needed);
    bit decided;
    bit candidate;
    int fits;
    bypass_move_t move;
    decided = t3_decided && t3_move.cycle < cycle;
    move = t3_move;
    if (decided) begin
      t3_decided = 1'b0;
      fits = fits_regions(install_size[entry], move.cycle, move.cycle);
    end else begin
      fits = fits_regions(install_size[entry], install_accept[entry] + 1, cycle - 1);
    end
    candidate = is_candidate(entry, key, bypass_min_size[Slice]);
    if (decided && !bypass_settled(Slice)) begin
      candidate = candidate || is_candidate(entry, key, bypass_min_before[Slice]);
    end
    if (candidate && fits < 0) begin
      // the allocatable regions changed while the pass may have been in T2
      seen[Slice][SeenCandidateUnsure]++;
      candidate = decided;
    end else begin
      candidate = candidate && fits == 1;
    end
    if (candidate) begin
      seen[Slice][SeenCandidate]++;
    end
    if (!decided) begin
      if (candidate && bypass_mode[Slice] != ModeOff && bypass_settled(Slice)) begin
        fail($sformatf(
             "slice %0d candidate %h of size %0d left T3 in mode %s with no decision at T2%s",
             Slice,
             key,
             install_size[entry],
             bypass_mode[Slice].name(),
             bypass_probes[Slice] == 0 ? " (no bypass unit found)" : ""
             ));
      end
      bypassed_lines.delete(key);
      note_lru_sample(data_needed);
      return 1'b0;
    end
    if (!candidate) begin
      fail($sformatf(
           "slice %0d install of %h (clean %0d, reference size %0d, cached %0d, %0d regions allocatable) decided at T2 as a candidate",
           Slice,
           key,
           install_clean[entry],
           install_size[entry],
           line_cached(
               Slice, key
           ),
           popcount(
               alloc_seen.exists(move.cycle) ? alloc_seen[move.cycle] : '0
           )
           ));
    end
    seen[Slice][SeenDecision]++;
    check_decision(entry, key, move);
    if (move.bypass) begin
      seen[Slice][SeenBypass]++;
      bypass_cover[Slice].push_back(BypassCoverBypass);
      if (install_prefetch[entry]) begin
        seen[Slice][SeenBypassPrefetch]++;
        bypass_cover[Slice].push_back(BypassCoverPrefetch);
      end
      if (data_needed) begin
        fail($sformatf("slice %0d bypassed install of %h has data due", Slice, key));
      end
      if (wb_alloc_valid_i != '0) begin
        fail($sformatf("slice %0d bypassed install of %h took write-back entries", Slice, key));
      end
      bypass_row_checks.push_back(cycle);
      bypass_row_lines.push_back(key);
      bypassed_lines[key] = cycle;
      return 1'b1;
    end
    bypassed_lines.delete(key);
    if (move.low_priority && data_needed) begin
      seen[Slice][SeenLowPriority]++;
      bypass_cover[Slice].push_back(BypassCoverLowPriority);
      lru_checks.push_back(cycle);
    end else begin
      note_lru_sample(data_needed);
    end
    return 1'b0;
  endfunction

  function automatic void note_lru_sample(bit placed);
    if (placed) begin
      lru_samples.push_back(cycle);
    end
  endfunction

  // Rows are written in the cycle after the leave. A bypassed install writes none and leaves
  // its line out, and a low-priority one writes no LRU row.
  function automatic void check_bypass_rows();
    while (bypass_row_checks.size() != 0 && bypass_row_checks[0] + 2 <= cycle) begin
      int unsigned leave;
      key_t key;
      leave = bypass_row_checks.pop_front();
      key   = bypass_row_lines.pop_front();
      if (tagpipe_written[Slice].exists(leave + 1)) begin
        fail($sformatf(
             "slice %0d bypassed install of %h that left T3 in cycle %0d wrote a tagpipe row",
             Slice,
             key,
             leave
             ));
      end
      if (line_cached(Slice, key)) begin
        fail($sformatf("slice %0d bypassed line %h is held by the tags", Slice, key));
      end
    end
    while (lru_checks.size() != 0 && lru_checks[0] + 2 <= cycle) begin
      int unsigned leave;
      leave = lru_checks.pop_front();
      if (lru_written[Slice].exists(leave + 1)) begin
        fail($sformatf(
             "slice %0d low-priority install that left T3 in cycle %0d wrote the LRU row",
             Slice,
             leave
             ));
      end
    end
    while (lru_samples.size() != 0 && lru_samples[0] + 2 <= cycle) begin
      int unsigned leave;
      leave = lru_samples.pop_front();
      seen[Slice][SeenPlacedInstall]++;
      seen[Slice][SeenLruAfterInstall] += int'(lru_written[Slice].exists(leave + 1));
    end
  endfunction

  // A bypassed line is absent, so no read hit and no data write of it may follow until another
  // install of the line leaves T3.
  function automatic void check_bypassed_line(key_t key, string what);
    if (bypassed_lines.exists(key)) begin
      fail($sformatf(
           "slice %0d %s of %h, which an install bypassed in cycle %0d",
           Slice,
           what,
           key,
           bypassed_lines[key]
           ));
      bypassed_lines.delete(key);
    end
  endfunction

  function automatic void on_register_write(logic [ApbAddrWidth-1:0] address, logic [31:0] data);
    case (address & 12'hFFC)
      RegBypassCtrl: bypass_ctrl_write(Slice, data);
      RegPowerCtrl: power_requested = region_mask_t'(data & 32'hE);
      default: begin
        if ((address & 12'hFF0) == RegQuota0) begin
          quota[int'(address[3:2])] = data[QuotaWidth-1:0];
          quota_cycle = cycle;
        end
      end
    endcase
  endfunction

  function automatic void clear_bypass_shadow();
    t3_decided = 1'b0;
    bypass_row_checks.delete();
    bypass_row_lines.delete();
    lru_checks.delete();
    lru_samples.delete();
    bypassed_lines.delete();
    for (int unsigned part = 0; part < Partitions; part++) begin
      quota[part] = QuotaWidth'(SetSlots * TbSets);
    end
    quota_cycle = cycle;
    power_requested = '0;
    power_busy_cycle = cycle;
    bypass_reset(Slice);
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
    check_atomic_part(index, key);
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
  function automatic void on_down_ar(key_t key, int unsigned id);
    if (WiringVisible) begin
      match_read_report(key, id);
    end
    if (id < TbCfg.Mshrs) begin
      mshr_read_sent[id] = 1'b1;
    end
    check_atomic_ar(key, id);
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
    if (on_bypass_leave(entry, key, data_needed)) begin
      if (install_prefetch[entry]) begin
        seen[Slice][SeenPfUseless]++;
        prefetch_busy[Slice] = cycle;
      end
    end else begin
      prefetch_install_leave(Slice, key, install_prefetch[entry], install_full[entry], line_cached(
                             Slice, key));
    end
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
      mshr_from_prefetch[index] = 1'b0;
      mshr_wrote[index] = 1'b0;
      mshr_read_sent[index] = 1'b0;
      mshr_reported[index] = 1'b0;
      mshr_joined[index] = 1'b0;
    end
    read_reports.delete();
    read_landing.delete();
    last_report_cycle = 0;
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
    handoff_clean.delete();
    handoff_size.delete();
    clear_bypass_shadow();
    row_checks.delete();
    buffer_checks.delete();
    trigger_parts.delete();
    forget_prefetch(Slice);
    clear_atomics();
  endfunction

  // ATOMICS
  function automatic void clear_atomics();
    atomics.delete();
    w_txns.delete();
    wdb_reads.delete();
    for (int unsigned id = 0; id < UpIds; id++) begin
      b_txns[id].delete();
      r_txns[id].delete();
    end
    for (int unsigned index = 0; index < TbCfg.Mshrs; index++) begin
      clear_entry(index);
    end
  endfunction

  function automatic void clear_entry(int unsigned index);
    entry_atomic[index] = 1'b0;
    entry_plain_write[index] = 1'b0;
    entry_performed[index] = 1'b0;
    entry_cached_atomic[index] = 1'b0;
    entry_bad_data[index] = 1'b0;
  endfunction

  function automatic string atomic_name(int unsigned serial);
    atomic_rec_t atomic;
    atomic = atomics[serial];
    return $sformatf(
        "%s of %h (ID %0d, size %0d, offset %0d)",
        atomic.op.kind.name(),
        atomic.key,
        atomic.id,
        atomic.op.size,
        atomic.op.offset
    );
  endfunction

  function automatic void retire_atomic(int unsigned serial);
    if (atomics[serial].b_seen && (atomics[serial].r_seen || !atomics[serial].op.has_r)) begin
      atomics.delete(serial);
    end
  endfunction

  function automatic int find_dispatched(int unsigned wslot);
    foreach (atomics[serial]) begin
      if (atomics[serial].dispatched && !atomics[serial].done && atomics[serial].wslot == wslot)
      begin
        return int'(serial);
      end
    end
    return -1;
  endfunction

  // Every AW takes its place in the W order and in the B order of its ID, and an atomic with
  // AWATOP[5] set also in the R order of its ID. The monitor takes AW before AR in a cycle, so
  // an AR of the same ID queues behind the atomic.
  function automatic void on_atomic_aw(int unsigned id, addr_t address, logic [7:0] len,
                                       logic [2:0] size, logic [1:0] burst, logic lock,
                                       logic [AtopWidth-1:0] atop);
    atomic_decode_t op;
    port_txn_t txn;
    op = decode_atomic(atop, address, len, size, burst, lock);
    txn.serial = -1;
    txn.beats = int'(len) + 1;
    txn.seen = 0;
    if (op.atomic) begin
      atomic_rec_t atomic;
      atomic.id = id;
      atomic.key = key_of(address);
      atomic.op = op;
      atomic.wdata = '0;
      atomic.w_seen = 1'b0;
      atomic.dispatched = 1'b0;
      atomic.wslot = 0;
      atomic.rslot = 0;
      atomic.at_t3 = 1'b0;
      atomic.entry = 0;
      atomic.data_read = 1'b0;
      atomic.fill_rets = 0;
      atomic.old_line = '0;
      atomic.ret_error = 1'b0;
      atomic.done = 1'b0;
      atomic.error = 1'b0;
      atomic.b_seen = 1'b0;
      atomic.r_seen = 1'b0;
      atomic.slot_passed = 1'b0;
      atomics[atomic_serial] = atomic;
      txn.serial = int'(atomic_serial);
      if (op.has_r) begin
        port_txn_t read;
        read.serial = int'(atomic_serial);
        read.beats = op.r_beats;
        read.seen = 0;
        r_txns[id].push_back(read);
      end
      atomic_serial++;
    end
    w_txns.push_back(txn);
    b_txns[id].push_back(txn.serial);
  endfunction

  function automatic void on_atomic_w(beat_t data);
    if (w_txns.size() == 0) begin
      return;
    end
    if (w_txns[0].serial >= 0 && w_txns[0].seen == 0 && atomics.exists(w_txns[0].serial)) begin
      atomics[w_txns[0].serial].wdata  = data;
      atomics[w_txns[0].serial].w_seen = 1'b1;
    end
    w_txns[0].seen++;
    if (w_txns[0].seen >= w_txns[0].beats) begin
      void'(w_txns.pop_front());
    end
  endfunction

  function automatic void on_atomic_ar(int unsigned id, logic [7:0] len);
    port_txn_t read;
    read.serial = -1;
    read.beats = int'(len) + 1;
    read.seen = 0;
    r_txns[id].push_back(read);
  endfunction

  // The R beat of a legal atomic is the half of the old line at A[5], as written to its return
  // slot. An illegal one answers SLVERR beats with zero data.
  function automatic void on_atomic_r(int unsigned id, beat_t data, logic [1:0] resp, logic last);
    int serial;
    bit final_beat;
    if (r_txns[id].size() == 0) begin
      return;
    end
    r_txns[id][0].seen++;
    serial = r_txns[id][0].serial;
    final_beat = r_txns[id][0].seen >= r_txns[id][0].beats;
    if (final_beat || (serial < 0 && last === 1'b1)) begin
      void'(r_txns[id].pop_front());
    end
    if (serial < 0 || !atomics.exists(serial)) begin
      return;
    end
    if (last !== final_beat) begin
      fail($sformatf("slice %0d R beat of %s with RLAST %b, expected %0d", Slice, atomic_name(
                     serial), last, final_beat));
    end
    if (!atomics[serial].op.legal) begin
      if (resp !== RespSlvErr || data !== '0) begin
        fail($sformatf(
             "slice %0d R beat of illegal %s with RRESP %0d and data %h",
             Slice,
             atomic_name(
                 serial
             ),
             resp,
             data
             ));
      end
    end else if (WiringVisible) begin
      logic [1:0] expected;
      beat_t old_half;
      if (atomics[serial].fill_rets != 1) begin
        fail($sformatf(
             "slice %0d R beat of %s after %0d writes to its return slot %0d",
             Slice,
             atomic_name(
                 serial
             ),
             atomics[serial].fill_rets,
             atomics[serial].rslot
             ));
      end
      expected = atomics[serial].ret_error ? RespSlvErr : RespOkay;
      old_half = atomics[serial].old_line[atomics[serial].op.offset[5]*BeatBits+:BeatBits];
      if (resp !== expected) begin
        fail($sformatf(
             "slice %0d R beat of %s with RRESP %0d, its return slot has error %0d",
             Slice,
             atomic_name(
                 serial
             ),
             resp,
             atomics[serial].ret_error
             ));
      end else if (resp == RespOkay && data !== old_half) begin
        fail($sformatf(
             "slice %0d R beat of %s returns %h, its return slot holds %h",
             Slice,
             atomic_name(
                 serial
             ),
             data,
             old_half
             ));
      end
    end
    if (final_beat) begin
      atomics[serial].r_seen = 1'b1;
      retire_atomic(serial);
    end
  endfunction

  // A legal atomic is acknowledged only after its completion, with the completion's error.
  function automatic void on_atomic_b(int unsigned id, logic [1:0] resp);
    int serial;
    if (b_txns[id].size() == 0) begin
      return;
    end
    serial = b_txns[id].pop_front();
    if (serial < 0 || !atomics.exists(serial)) begin
      return;
    end
    if (!atomics[serial].op.legal) begin
      if (resp !== RespSlvErr) begin
        fail($sformatf("slice %0d B of illegal %s with BRESP %0d", Slice, atomic_name(serial), resp
             ));
      end
    end else if (!WiringVisible) begin
      // A netlist shows no completion, so the model alone judges the response.
    end else if (!atomics[serial].done) begin
      fail($sformatf("slice %0d B of %s before its completion", Slice, atomic_name(serial)));
    end else if (resp !== (atomics[serial].error ? RespSlvErr : RespOkay)) begin
      fail($sformatf(
           "slice %0d B of %s with BRESP %0d, completed with error %0d",
           Slice,
           atomic_name(
               serial
           ),
           resp,
           atomics[serial].error
           ));
    end
    atomics[serial].b_seen = 1'b1;
    retire_atomic(serial);
  endfunction

  // An atomic pass is a partial write of the oldest legal atomic of its line not yet
  // dispatched. Illegal atomics never reach the tag pipeline.
  function automatic void on_atomic_pass(tp_req_t request);
    key_t key;
    int found;
    key = key_of_laddr(Slice, tb_laddr_t'(request.laddr));
    if (request.kind != TpWrite) begin
      fail($sformatf("slice %0d atomic pass of %h with kind %s", Slice, key, request.kind.name()));
    end
    found = -1;
    foreach (atomics[serial]) begin
      if (found < 0 && atomics[serial].key == key && atomics[serial].op.legal &&
          !atomics[serial].dispatched) begin
        found = int'(serial);
      end
    end
    if (found < 0) begin
      fail($sformatf("slice %0d atomic pass of %h with no legal atomic of the line waiting", Slice,
                     key));
      return;
    end
    if (find_dispatched(int'(request.wslot)) >= 0) begin
      fail($sformatf(
           "slice %0d atomic pass of %h takes write slot %0d of %s",
           Slice,
           key,
           request.wslot,
           atomic_name(
               find_dispatched(int'(request.wslot))
           )
           ));
    end
    if (atomics[found].op.has_r) begin
      pass_return_slot(int'(request.rslot));
    end
    atomics[found].dispatched = 1'b1;
    atomics[found].wslot = int'(request.wslot);
    atomics[found].rslot = int'(request.rslot);
  endfunction

  // At T3 an atomic joins or allocates an entry as a partial write with its own slots.
  function automatic void on_atomic_t3(mshr_req_t request);
    int serial;
    int unsigned index;
    index  = int'(request.idx);
    serial = find_dispatched(int'(request.wslot));
    if (serial < 0 || atomics[serial].at_t3) begin
      fail($sformatf(
           "slice %0d atomic MSHR request for write slot %0d, which holds no atomic pass",
           Slice,
           request.wslot
           ));
      return;
    end
    if (request.write !== 1'b1 || request.prefetch !== 1'b0 ||
        key_of_laddr(Slice, tb_laddr_t'(request.laddr)) != atomics[serial].key) begin
      fail($sformatf(
           "slice %0d MSHR request of %s for %h with write %b prefetch %b",
           Slice,
           atomic_name(
               serial
           ),
           key_of_laddr(
               Slice, tb_laddr_t'(request.laddr)
           ),
           request.write,
           request.prefetch
           ));
    end
    if (atomics[serial].op.has_r && int'(request.rslot) != atomics[serial].rslot) begin
      fail($sformatf(
           "slice %0d MSHR request of %s names return slot %0d, its pass had %0d",
           Slice,
           atomic_name(
               serial
           ),
           request.rslot,
           atomics[serial].rslot
           ));
    end
    atomics[serial].at_t3 = 1'b1;
    atomics[serial].entry = index;
    entry_atomic[index] = 1'b1;
    if (mshr_src[index] == SrcCache) begin
      entry_cached_atomic[index] = 1'b1;
    end
  endfunction

  // A partial write is acknowledged when it leaves T3 with its MSHR request, and a full write
  // when its install leaves T3. An atomic pass is never acknowledged there.
  function automatic void check_write_ack(bit expected, int unsigned wslot);
    int serial;
    serial = wr_ack_valid_i === 1'b1 ? find_dispatched(int'(wr_ack_wslot_i)) : -1;
    if (serial >= 0) begin
      fail($sformatf(
           "slice %0d T3 acknowledge of write slot %0d, which holds %s",
           Slice,
           wr_ack_wslot_i,
           atomic_name(
               serial
           )
           ));
    end else if (expected && (wr_ack_valid_i !== 1'b1 || int'(wr_ack_wslot_i) != wslot)) begin
      fail($sformatf(
           "slice %0d write of slot %0d left T3 with acknowledge %b of slot %0d",
           Slice,
           wslot,
           wr_ack_valid_i,
           wr_ack_wslot_i
           ));
    end else if (!expected && wr_ack_valid_i === 1'b1) begin
      fail($sformatf(
           "slice %0d acknowledge of write slot %0d with no write leaving T3", Slice, wr_ack_wslot_i
           ));
    end
  endfunction

  // The walker reads the atomic's write slot, which holds its fields and its W beat in the
  // half of the line at A[5].
  function automatic void on_wdb_data(wdata_t data);
    int serial;
    atomic_decode_t op;
    int unsigned first;
    int unsigned count;
    if (wdb_reads.size() == 0) begin
      fail($sformatf("slice %0d write slot data with no read", Slice));
      return;
    end
    serial = find_dispatched(wdb_reads.pop_front());
    if (serial < 0) begin
      return;
    end
    op = atomics[serial].op;
    if (!atomics[serial].at_t3) begin
      fail($sformatf("slice %0d write slot of %s read before its pass left T3", Slice, atomic_name(
                     serial)));
    end
    if (data.atomic.kind != op.kind || int'(data.atomic.size) != op.size_code ||
        int'(data.atomic.offset) != op.offset || ((op.kind == AtomicStore ||
        op.kind == AtomicLoad) && (data.atomic.op != op.op ||
        data.atomic.big_endian != op.big_endian))) begin
      fail($sformatf(
           "slice %0d write slot of %s holds %s op %0d endian %0d size %0d offset %0d",
           Slice,
           atomic_name(
               serial
           ),
           data.atomic.kind.name(),
           data.atomic.op,
           data.atomic.big_endian,
           data.atomic.size,
           data.atomic.offset
           ));
    end
    first = op.kind == AtomicCompare ? op.window : op.offset;
    count = op.kind == AtomicCompare ? op.size : op.length;
    for (int unsigned index = first; index < first + count && atomics[serial].w_seen; index++) begin
      if (data.line[index*8+:8] !== beat_byte(atomics[serial].wdata, index)) begin
        fail($sformatf(
             "slice %0d write slot of %s holds %h in byte %0d, W carried %h",
             Slice,
             atomic_name(
                 serial
             ),
             data.line[index*8+:8],
             index,
             beat_byte(
                 atomics[serial].wdata, index
             )
             ));
        break;
      end
    end
    atomics[serial].data_read = 1'b1;
  endfunction

  // A return slot is free again once its beat has been issued to the R output queue, so a
  // younger read or atomic can take it while the old beat still waits for RREADY. The new
  // owner shows at T0 before anything can write the slot for it.
  function automatic void pass_return_slot(int unsigned rslot);
    foreach (atomics[serial]) begin
      if (atomics[serial].dispatched && atomics[serial].op.has_r &&
          atomics[serial].rslot == rslot) begin
        atomics[serial].slot_passed = 1'b1;
      end
    end
  endfunction

  // The return slot of an atomic with R is written once, before or with its completion.
  function automatic void on_fill_ret(fill_ret_t data);
    foreach (atomics[serial]) begin
      if (atomics[serial].dispatched && atomics[serial].op.has_r && !atomics[serial].r_seen &&
          !atomics[serial].slot_passed && atomics[serial].rslot == int'(data.rslot)) begin
        if (atomics[serial].done) begin
          fail($sformatf(
               "slice %0d return slot %0d of %s written after its completion",
               Slice,
               data.rslot,
               atomic_name(
                   serial
               )
               ));
        end
        atomics[serial].fill_rets++;
        atomics[serial].old_line  = data.line;
        atomics[serial].ret_error = data.error;
      end
    end
  endfunction

  // One completion per dispatched atomic, after its write slot was read. A failed fill must
  // fail the atomic, and an error needs a failed fill or bad data from the cache or a forward.
  function automatic void on_atomic_done(atomic_done_t done, bit ret_now);
    int serial;
    int unsigned index;
    atomic_rec_t atomic;
    serial = find_dispatched(int'(done.wslot));
    if (serial < 0) begin
      fail($sformatf("slice %0d atomic completion of write slot %0d, which holds no atomic pass",
                     Slice, done.wslot));
      return;
    end
    atomic = atomics[serial];
    index  = atomic.entry;
    if (!atomic.at_t3 || !atomic.data_read) begin
      fail($sformatf(
           "slice %0d completion of %s with T3 %0d and write slot read %0d",
           Slice,
           atomic_name(
               serial
           ),
           atomic.at_t3,
           atomic.data_read
           ));
    end
    if (atomic.op.has_r && atomic.fill_rets != 1) begin
      fail($sformatf(
           "slice %0d completion of %s after %0d writes to its return slot %0d",
           Slice,
           atomic_name(
               serial
           ),
           atomic.fill_rets,
           atomic.rslot
           ));
    end else if (atomic.op.has_r && atomic.ret_error !== done.error) begin
      fail($sformatf(
           "slice %0d completion of %s with error %0d, its return slot has %0d",
           Slice,
           atomic_name(
               serial
           ),
           done.error,
           atomic.ret_error
           ));
    end
    if (!atomic.op.has_r && ret_now) begin
      fail($sformatf("slice %0d completion of %s with a return slot write", Slice, atomic_name(
                     serial)));
    end
    if (atomic.at_t3 && mshr_failed[index] && done.error !== 1'b1) begin
      fail($sformatf("slice %0d %s performed on a failed fill", Slice, atomic_name(serial)));
    end else if (atomic.at_t3 && done.error === 1'b1 && !mshr_failed[index] &&
                 !entry_bad_data[index]) begin
      fail($sformatf(
           "slice %0d %s failed with no fill error and no bad line", Slice, atomic_name(serial)));
    end
    atomics[serial].done  = 1'b1;
    atomics[serial].error = done.error === 1'b1;
    atomics_completed++;
    if (done.error !== 1'b1) begin
      entry_performed[index] = 1'b1;
    end
  endfunction

  // A performed atomic hands its line over dirty, and a failed fill whose write targets are
  // all atomics sends no partial line.
  function automatic void check_atomic_handoff(int index, comp_in_t handoff);
    if (index < 0) begin
      return;
    end
    if (entry_performed[index] && handoff.dirty !== 1'b1) begin
      fail($sformatf(
           "slice %0d hand-off of %h from MSHR entry %0d is clean after an atomic",
           Slice,
           key_of_laddr(
               Slice, tb_laddr_t'(handoff.laddr)
           ),
           index
           ));
    end
    entry_cached_atomic[index] = 1'b0;
  endfunction

  function automatic void check_atomic_part(int index, key_t key);
    if (index >= 0 && entry_atomic[index] && !entry_plain_write[index]) begin
      fail($sformatf(
           "slice %0d partial line of %h from MSHR entry %0d, whose writes were all atomics",
           Slice,
           key,
           index
           ));
    end
  endfunction

  // A line that the cache held when the atomic's pass reached T3 is not read from memory,
  // unless its cached copy came with an uncorrectable error.
  function automatic void check_atomic_ar(key_t key, int unsigned id);
    if (id < TbCfg.Mshrs && entry_cached_atomic[id] && !entry_bad_data[id]) begin
      fail($sformatf(
           "slice %0d AR of %h for MSHR entry %0d, which holds an atomic on a cached line",
           Slice,
           key,
           id
           ));
    end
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
      take_bypass_moves();
      land_reports();

      // REGISTERS AND REGION POWER
      if (psel_i === 1'b1 && penable_i === 1'b1 && pwrite_i === 1'b1 && pready_i === 1'b1) begin
        on_register_write(paddr_i, pwdata_i);
      end
      if (pd_req_i !== '0 || pd_ack_i[Regions-1:1] !== '0 || power_requested != '0) begin
        power_busy_cycle = cycle;
      end
      if (init_done_i === 1'b1 && WiringVisible) begin
        int unsigned old;
        alloc_seen[cycle] = region_alloc_i;
        check_allocatable();
        while (alloc_seen.first(
            old
        ) != 0 && old + AllocHistory < cycle) begin
          alloc_seen.delete(old);
        end
      end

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
        on_atomic_aw(int'(awid_i), awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i, awatop_i);
        last_progress = cycle;
      end
      if (wvalid_i === 1'b1 && wready_i === 1'b1) begin
        on_w(Slice, wdata_i, wstrb_i, wlast_i);
        on_atomic_w(wdata_i);
        last_progress = cycle;
      end
      if (arvalid_i === 1'b1 && arready_i === 1'b1) begin
        on_ar(Slice, int'(arid_i), araddr_i, arlen_i, arsize_i, arburst_i);
        on_atomic_ar(int'(arid_i), arlen_i);
        last_progress = cycle;
      end
      if (rvalid_i === 1'b1 && rready_i === 1'b1) begin
        on_r(Slice, int'(rid_i), rdata_i, rresp_i, rlast_i);
        on_atomic_r(int'(rid_i), rdata_i, rresp_i, rlast_i);
        last_progress = cycle;
      end
      if (bvalid_i === 1'b1 && bready_i === 1'b1) begin
        on_b(Slice, int'(bid_i), bresp_i);
        on_atomic_b(int'(bid_i), bresp_i);
        last_progress = cycle;
      end

      // TAGPIPE PASSES
      pass_kinds[Slice][0] += int'(tp_req_valid_i === 1'b1 && tp_req_ready_i === 1'b1);
      if (tp_req_valid_i === 1'b1 && tp_req_ready_i === 1'b1 && tp_req_i.kind == TpPrefetch) begin
        on_prefetch_pass(key_of_laddr(Slice, tb_laddr_t'(tp_req_i.laddr)), tp_req_i.part,
                         tp_req_i.credit);
      end
      if (tp_req_valid_i === 1'b1 && tp_req_ready_i === 1'b1 && tp_req_i.kind == TpRead) begin
        pass_return_slot(int'(tp_req_i.rslot));
      end
      if (tp_req_valid_i === 1'b1 && tp_req_ready_i === 1'b1 && tp_req_i.atomic === 1'b1) begin
        on_atomic_pass(tp_req_i);
      end
      pass_kinds[Slice][1] += int'(install_valid_i === 1'b1 && install_ready_i === 1'b1);
      pass_kinds[Slice][2] += int'(maint_op_valid_i === 1'b1 && maint_op_ready_i === 1'b1);
      pass_kinds[Slice][3] += int'(scrub_valid_i === 1'b1 && scrub_ready_i === 1'b1);
      tagpipe_passes[Slice] = pass_kinds[Slice][0] + pass_kinds[Slice][1] + pass_kinds[Slice][2] +
          pass_kinds[Slice][3];

      // MSHR AND WRITE-BACK BUFFER
      if (mshr_req_valid_i === 1'b1) begin
        on_mshr_request(mshr_req_i, fwd_req_valid_i === 1'b1, fwd_req_i);
        if (mshr_req_i.atomic === 1'b1) begin
          on_atomic_t3(mshr_req_i);
        end else if (mshr_req_i.write === 1'b1) begin
          entry_plain_write[int'(mshr_req_i.idx)] = 1'b1;
        end
      end else if (fwd_req_valid_i === 1'b1) begin
        fail($sformatf(
             "slice %0d forward request for MSHR entry %0d with no MSHR request",
             Slice,
             fwd_req_i.mshr
             ));
      end
      if (wbuf_fwd_valid_i === 1'b1 && wbuf_fwd_ready_i === 1'b1) begin
        on_forward_data(wbuf_fwd_i);
        entry_bad_data[int'(wbuf_fwd_i.mshr)] |= wbuf_fwd_i.error === 1'b1;
      end
      if (data_mshr_valid_i === 1'b1) begin
        entry_bad_data[int'(data_mshr_i.mshr)] |= data_mshr_i.error === 1'b1;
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
      if (read_issue_valid_i === 1'b1 && WiringVisible) begin
        on_read_report(key_of_laddr(Slice, tb_laddr_t'(read_issue_laddr_i)));
      end
      if (m_arvalid_i === 1'b1 && m_arready_i === 1'b1) begin
        on_down_ar(key_of(m_araddr_i), int'(m_arid_i));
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
        install_accept[int'(install_i.entry)] = cycle;
        install_wslot[int'(install_i.entry)] = int'(install_i.wslot);
        on_install_header(install_line[int'(install_i.entry)], install_i);
      end
      if (install_done_valid_i === 1'b1) begin
        on_install_leave(int'(install_done_i.entry), install_done_i.data_needed);
      end

      // WRITE ACKNOWLEDGE AND ATOMIC WALKS
      if (WiringVisible) begin
        bit ack_expected;
        int unsigned ack_wslot;
        ack_expected = 1'b0;
        ack_wslot = 0;
        if (mshr_req_valid_i === 1'b1 && mshr_req_i.write === 1'b1 &&
            mshr_req_i.atomic !== 1'b1) begin
          ack_expected = 1'b1;
          ack_wslot = int'(mshr_req_i.wslot);
        end
        if (install_done_valid_i === 1'b1 && install_full[int'(install_done_i.entry)]) begin
          ack_expected = 1'b1;
          ack_wslot = install_wslot[int'(install_done_i.entry)];
        end
        check_write_ack(ack_expected, ack_wslot);
      end
      if (wdb_rd_valid_i === 1'b1 && wdb_rd_ready_i === 1'b1) begin
        wdb_reads.push_back(int'(wdb_rd_wslot_i));
      end
      if (wdb_rd_data_valid_i === 1'b1) begin
        on_wdb_data(wdb_rd_data_i);
      end
      if (fill_ret_valid_i === 1'b1 && fill_ret_ready_i === 1'b1) begin
        on_fill_ret(fill_ret_i);
      end
      if (atomic_done_valid_i === 1'b1) begin
        on_atomic_done(atomic_done_i, fill_ret_valid_i === 1'b1 && fill_ret_ready_i === 1'b1);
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
            check_bypassed_line(key, "data write");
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
              check_bypassed_line(key, "read hit");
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
      check_bypass_rows();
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

  final begin
    if (atomic_serial != 0) begin
      $display("slice %0d monitor followed %0d atomics, %0d completions", Slice, atomic_serial,
               atomics_completed);
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{comp_release_entry_i, wlast_i};

endmodule
