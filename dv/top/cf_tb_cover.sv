// Event counts and cover points kept per slice from the ports, the data commands and the
// register writes, with a shadow of slot ownership built from the installs.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package cf_tb_cover_pkg;
  import cf_pkg::*;
  import cf_tb_pkg::*;

  // EVENT COUNTS
  typedef enum int {
    EvLineVictim,      // install took the slots of another line
    EvDirtyVictim,     // victim read into the write-back buffer ahead of an install
    EvBlockVictim,     // install that needed a super-block victim
    EvResizeVictim,    // size-changing write hit that took victims
    EvFullRegion,      // install into a set with a region whose slots were all owned
    EvFullTags,        // install into a set with all 16 super-tags in use
    EvSameLine,        // request accepted while another to its line was open
    EvFetchMerge,      // memory fill for a partial write that missed
    EvWbHigh,          // write-back buffer at or above WB_HIGH unissued entries
    EvDownRead,        // downstream AR handshakes
    EvDownWrite,       // downstream AW handshakes
    EvDownReadError,   // downstream reads with an error beat
    EvDownWriteError,  // downstream B with an error
    EvIllegal,         // illegal upstream requests
    EvMaint,           // MAINT_CMD writes with GO
    EvPower,           // POWER_CTRL writes
    EvQuota,           // QUOTA writes
    EvScrubOn,         // CTRL writes that enable scrub
    EvResetBusy,       // resets with traffic open
    EvZeroInstall,     // installs of zero lines
    EvScrub,           // scrub commands
    EvRead,            // legal upstream reads
    EvWrite,           // legal upstream writes
    EvPfWindowDrop,    // throttle windows that set the prefetch degree to 0
    EvPfMerge,         // triggers merged into a queued super-block
    EvCount
  } event_e;

  typedef struct {
    int unsigned set;
    int unsigned size;
    region_mask_t mask;
    region_slots_t slots;
    bit dirty;
  } resident_t;

  int unsigned events[Slices][EvCount];
  resident_t resident[Slices][key_t];  // lines the installs left in place
  int unsigned maint_scopes[Slices][4];
  int unsigned wb_peak[Slices];

  function automatic void clear_events();
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      for (int unsigned kind = 0; kind < EvCount; kind++) begin
        events[slice][kind] = 0;
      end
      maint_scopes[slice] = '{0, 0, 0, 0};
      wb_peak[slice] = 0;
    end
  endfunction

  function automatic int unsigned event_total(event_e kind);
    int unsigned total;
    total = 0;
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      total += events[slice][kind];
    end
    return total;
  endfunction

  function automatic string event_name(event_e kind);
    return kind.name();
  endfunction

endpackage

/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
module cf_tb_cover
  import cf_pkg::*;
  import cf_tb_pkg::*;
  import cf_tb_atomic_pkg::*;
  import cf_tb_cover_pkg::*;
#(
    parameter int unsigned Slice = 0,
    parameter type dcmd_t = logic,
    parameter type mshr_req_t = logic,
    parameter type atomic_done_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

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

    // data commands
    input logic  dcmd_valid_i,
    input logic  dcmd_ready_i,
    input dcmd_t dcmd_i,

    // MSHR requests and atomic completions
    input logic mshr_req_valid_i,
    input mshr_req_t mshr_req_i,
    input logic atomic_done_valid_i,
    input atomic_done_t atomic_done_i,

    // downstream port
    input logic [TbAddrWidth-1:0] m_araddr_i,
    input logic m_arvalid_i,
    input logic m_arready_i,
    input logic [5:0] m_rid_i,
    input logic [1:0] m_rresp_i,
    input logic m_rlast_i,
    input logic m_rvalid_i,
    input logic m_rready_i,
    input logic [TbAddrWidth-1:0] m_awaddr_i,
    input logic m_awvalid_i,
    input logic m_awready_i,
    input logic [1:0] m_bresp_i,
    input logic m_bvalid_i,
    input logic m_bready_i,

    // registers
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAddrWidth-1:0] paddr_i,
    input logic [ApbDataWidth-1:0] pwdata_i,
    input logic pready_i,

    // prefetcher
    input degree_t pf_degree_i,
    input logic pf_drop_i,
    input logic pf_merge_i
);

  localparam int unsigned NoOwner = 0;  // owner keys are stored plus one
  localparam int unsigned FetchWindow = 400;
  localparam int unsigned VictimWindow = 16;

  typedef struct {
    key_t key;
    bit legal;
    bit full;
    int unsigned beats;
    int unsigned len;
    int serial;  // atomic, -1 for a plain write
  } write_t;

  typedef struct {
    atomic_decode_t op;
    beat_t wdata;
    beat_t old_half;
    bit r_seen;
    bit b_seen;
    bit error;
  } atomic_txn_t;

  // SHADOW
  key_t slot_owner[TbSets][SetSlots];
  bit slot_owned[TbSets][SetSlots];
  int unsigned block_lines[TbSets][key_t];  // resident lines per super-block
  key_t victim_reads[$];  // dirty victims read ahead of the next install
  int unsigned victim_cycle;

  // UPSTREAM STATE
  int unsigned open_lines[key_t];
  key_t read_keys[UpIds][$];
  key_t write_keys[UpIds][$];
  int atomic_writes[UpIds][$];  // atomic of each write in B order, -1 for a plain write
  write_t write_order[$];
  int atomic_reads[UpIds][$];  // atomic of each read in R order, -1 for an AR
  atomic_txn_t atomic_txns[int unsigned];
  int unsigned atomic_serial;
  int unsigned wslot_entry[TbCfg.WriteSlots];  // MSHR entry of each atomic at T3
  int unsigned entry_atomics[int unsigned];  // completions per MSHR entry since its allocation
  int unsigned partial_cycle[key_t];  // last partial write accepted
  int unsigned install_cycle[key_t];  // last install seen
  bit down_read_error[64];
  bit in_reset;
  bit busy_q;
  bit pf_enabled;  // PF_CTRL.ENABLE as last written
  degree_t pf_degree_q;

  // WRITE-BACK BUFFER ESTIMATE
  bit unissued[key_t];
  int unsigned wb_high;

  // SAMPLED VALUES
  int unsigned sample_growth;
  int unsigned sample_size;
  bit sample_line_victim;
  bit sample_block_victim;
  bit sample_full_region;
  bit sample_full_tags;
  bit sample_write;
  int unsigned sample_form;
  bit sample_partial;
  bit sample_open;
  int unsigned sample_level;
  bit sample_fetch;
  int unsigned sample_op;
  int unsigned sample_scope;
  int unsigned sample_power;
  bit sample_error;
  bit sample_busy;
  int unsigned sample_degree;
  int unsigned sample_pf_event;
  int unsigned sample_mode;
  int unsigned sample_follower;
  int unsigned sample_selector;
  int unsigned sample_decision;
  int unsigned sample_kind;
  int unsigned sample_atomic_size;
  int unsigned sample_atomic_op;
  int unsigned sample_endian;
  int unsigned sample_source;
  int unsigned sample_outcome;
  int unsigned sample_illegal;
  bit sample_event;
  bit follower_q;
  int unsigned selector_q;
  bit dueling_q;

  // COVER POINTS
  covergroup install_cg;
    growth: coverpoint sample_growth {bins new_line = {0}; bins grow = {1};}
    size: coverpoint sample_size {bins sizes[] = {[1 : 4]};}
    line_victim: coverpoint sample_line_victim;
    block_victim: coverpoint sample_block_victim;
    full_region: coverpoint sample_full_region;
    full_tags: coverpoint sample_full_tags;
    growth_victim: cross growth, line_victim;
    size_victim: cross size, line_victim;
    size_full: cross size, full_region;
  endgroup

  covergroup request_cg;
    write: coverpoint sample_write;
    form: coverpoint sample_form {
      bins incr_one = {0}; bins incr_two = {1}; bins wrap_two = {2}; bins fixed_one = {3};
    }
    same_line: coverpoint sample_open;
    form_write: cross form, write;
    form_same_line: cross form, same_line;
  endgroup

  covergroup strobe_cg;
    partial: coverpoint sample_partial;
    same_line: coverpoint sample_open;
    partial_same_line: cross partial, same_line;
  endgroup

  covergroup wbuf_cg;
    level: coverpoint sample_level {
      bins low = {[0 : 3]}; bins middle = {[4 : 11]}; bins high = {[12 : 15]}; bins full = {16};
    }
  endgroup

  covergroup fill_cg;
    fetch_merge: coverpoint sample_fetch;
  endgroup

  covergroup fill_error_cg;
    error: coverpoint sample_error;
  endgroup

  covergroup maint_cg;
    op: coverpoint sample_op {bins ops[] = {[0 : 2]};}
    scope: coverpoint sample_scope {bins scopes[] = {[0 : 3]};}
    op_scope: cross op, scope;
  endgroup

  covergroup power_cg;
    down: coverpoint sample_power {bins masks[] = {[0 : 7]};}
  endgroup

  covergroup write_back_cg;
    error: coverpoint sample_error;
  endgroup

  covergroup reset_cg;
    busy: coverpoint sample_busy;
  endgroup

  covergroup prefetch_degree_cg;
    degree: coverpoint sample_degree {bins degrees[] = {[0 : 2]};}
  endgroup

  covergroup prefetch_event_cg;
    kind: coverpoint sample_pf_event {bins window_drop = {0}; bins merge = {1};}
  endgroup

  covergroup bypass_mode_cg;
    mode: coverpoint sample_mode {bins off = {0}; bins dueling = {1}; bins aware = {2};}
  endgroup

  covergroup bypass_follower_cg;
    follower: coverpoint sample_follower {bins normal = {0}; bins aware = {1};}
  endgroup

  covergroup bypass_selector_cg;
    selector: coverpoint sample_selector {bins bottom = {0}; bins top = {SelectorTop};}
  endgroup

  covergroup bypass_decision_cg;
    decision: coverpoint sample_decision {
      bins bypass = {BypassCoverBypass};
      bins low_priority = {BypassCoverLowPriority};
      bins prefetch_fill = {BypassCoverPrefetch};
      bins every_32nd = {BypassCoverPeriod};
      bins free_regions = {BypassCoverFree};
      bins super_tag = {BypassCoverTag};
      bins quota = {BypassCoverQuota};
    }
  endgroup

  covergroup atomic_kind_cg;
    kind: coverpoint sample_kind {
      bins store = {AtomicStore};
      bins load = {AtomicLoad};
      bins swap = {AtomicSwap};
      bins compare = {AtomicCompare};
    }
    size: coverpoint sample_atomic_size {bins sizes[] = {[0 : 5]};}
  endgroup

  // AtomicStore and AtomicLoad alone carry an operation and an endianness
  covergroup atomic_op_cg;
    op: coverpoint sample_atomic_op {
      bins add = {AtomicAdd};
      bins clr = {AtomicClr};
      bins eor = {AtomicEor};
      bins set = {AtomicSet};
      bins smax = {AtomicSmax};
      bins smin = {AtomicSmin};
      bins umax = {AtomicUmax};
      bins umin = {AtomicUmin};
    }
    endian: coverpoint sample_endian {bins little = {0}; bins big = {1};}
  endgroup

  covergroup atomic_source_cg;
    source: coverpoint sample_source {
      bins memory = {SrcMemory}; bins wbuf = {SrcWbuf}; bins cache = {SrcCache}; bins joined = {3};
    }
  endgroup

  covergroup atomic_outcome_cg;
    outcome: coverpoint sample_outcome {
      bins written = {OutcomeWritten};
      bins mismatch = {OutcomeMismatch};
      bins failed = {OutcomeFailed};
      bins illegal = {OutcomeIllegal};
    }
  endgroup

  covergroup atomic_illegal_cg;
    reason: coverpoint sample_illegal {
      bins reserved = {IllegalReserved};
      bins length = {IllegalLength};
      bins lock = {IllegalLock};
      bins size = {IllegalSize};
      bins align = {IllegalAlign};
      bins burst = {IllegalBurst};
    }
  endgroup

  covergroup atomic_walk_cg;
    two_in_walk: coverpoint sample_event {bins two = {1};}
  endgroup

  covergroup atomic_with_read_cg;
    same_cycle: coverpoint sample_event {bins same_id = {1};}
  endgroup

  install_cg install_cover = new();
  request_cg request_cover = new();
  strobe_cg strobe_cover = new();
  wbuf_cg wbuf_cover = new();
  fill_cg fill_cover = new();
  fill_error_cg fill_error_cover = new();
  maint_cg maint_cover = new();
  power_cg power_cover = new();
  write_back_cg write_back_cover = new();
  reset_cg reset_cover = new();
  prefetch_degree_cg prefetch_degree_cover = new();
  prefetch_event_cg prefetch_event_cover = new();
  bypass_mode_cg bypass_mode_cover = new();
  bypass_follower_cg bypass_follower_cover = new();
  bypass_selector_cg bypass_selector_cover = new();
  bypass_decision_cg bypass_decision_cover = new();
  atomic_kind_cg atomic_kind_cover = new();
  atomic_op_cg atomic_op_cover = new();
  atomic_source_cg atomic_source_cover = new();
  atomic_outcome_cg atomic_outcome_cover = new();
  atomic_illegal_cg atomic_illegal_cover = new();
  atomic_walk_cg atomic_walk_cover = new();
  atomic_with_read_cg atomic_with_read_cover = new();

  // HELPERS
  function automatic int unsigned slot_index(int unsigned region, int unsigned slot);
    return region * RegionSlots + slot;
  endfunction

  function automatic key_t block_of(key_t key);
    return key >> LineIndexWidth;
  endfunction

  function automatic void drop_line(key_t key);
    resident_t line;
    if (!resident[Slice].exists(key)) begin
      return;
    end
    line = resident[Slice][key];
    for (int unsigned region = 0; region < Regions; region++) begin
      if (line.mask[region]) begin
        int unsigned index;
        index = slot_index(region, int'(line.slots[region]));
        if (slot_owned[line.set][index] && slot_owner[line.set][index] == key) begin
          slot_owned[line.set][index] = 1'b0;
        end
      end
    end
    block_lines[line.set][block_of(key)]--;
    if (block_lines[line.set][block_of(key)] == 0) begin
      block_lines[line.set].delete(block_of(key));
    end
    resident[Slice].delete(key);
  endfunction

  function automatic bit region_full(int unsigned set);
    for (int unsigned region = 0; region < Regions; region++) begin
      bit full;
      full = 1'b1;
      for (int unsigned slot = 0; slot < RegionSlots; slot++) begin
        full &= slot_owned[set][slot_index(region, slot)];
      end
      if (full) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void clear_shadow();
    for (int unsigned set = 0; set < TbSets; set++) begin
      for (int unsigned index = 0; index < SetSlots; index++) begin
        slot_owned[set][index] = 1'b0;
      end
      block_lines[set].delete();
    end
    resident[Slice].delete();
    victim_reads.delete();
    open_lines.delete();
    for (int unsigned id = 0; id < UpIds; id++) begin
      read_keys[id].delete();
      write_keys[id].delete();
    end
    write_order.delete();
    for (int unsigned id = 0; id < UpIds; id++) begin
      atomic_reads[id].delete();
      atomic_writes[id].delete();
    end
    atomic_txns.delete();
    entry_atomics.delete();
    unissued.delete();
    wb_high = 12;
  endfunction

  // An install shows its own victims: the lines whose slots it takes, and the dirty lines
  // read into the write-back buffer just before it. A dirty victim whose slots it does not
  // take can only belong to a super-block victim.
  function automatic void on_install(key_t key, int unsigned set, int unsigned size,
                                     region_mask_t mask, region_slots_t slots, bit dirty);
    resident_t line;
    bit present;
    bit block_found;
    bit took_victim;
    bit block_victim;
    int unsigned old_size;
    int unsigned blocks;
    key_t taken[key_t];

    present = resident[Slice].exists(key);
    old_size = present ? resident[Slice][key].size : 0;
    sample_full_region = region_full(set);
    blocks = block_lines[set].num();
    block_found = block_lines[set].exists(block_of(key));
    sample_full_tags = blocks >= SuperTags;
    block_victim = !block_found && blocks >= SuperTags;
    if (sample_full_region) begin
      events[Slice][EvFullRegion]++;
    end
    if (sample_full_tags) begin
      events[Slice][EvFullTags]++;
    end

    drop_line(key);
    took_victim = 1'b0;
    for (int unsigned region = 0; region < Regions; region++) begin
      if (mask[region]) begin
        int unsigned index;
        index = slot_index(region, int'(slots[region]));
        if (slot_owned[set][index] && slot_owner[set][index] != key) begin
          taken[slot_owner[set][index]] = key;
        end
      end
    end
    foreach (taken[victim]) begin
      took_victim = 1'b1;
      events[Slice][EvLineVictim]++;
      drop_line(victim);
    end
    if (victim_cycle + VictimWindow < cycle) begin
      victim_reads.delete();
    end
    foreach (victim_reads[index]) begin
      events[Slice][EvDirtyVictim]++;
      if (!taken.exists(
              victim_reads[index]
          ) && victim_reads[index] != key && resident[Slice].exists(
              victim_reads[index]
          ) && resident[Slice][victim_reads[index]].set == set) begin
        block_victim = 1'b1;
        took_victim  = 1'b1;
      end
      drop_line(victim_reads[index]);
    end
    victim_reads.delete();

    if (block_victim) begin
      events[Slice][EvBlockVictim]++;
    end
    if (present && old_size != size && took_victim) begin
      events[Slice][EvResizeVictim]++;
    end
    if (size == 0) begin
      events[Slice][EvZeroInstall]++;
    end

    line.set = set;
    line.size = size;
    line.mask = mask;
    line.slots = slots;
    line.dirty = dirty;
    resident[Slice][key] = line;
    block_lines[set][block_of(key)] = block_lines[set].exists(block_of(key)) ?
        block_lines[set][block_of(key)] + 1 : 1;
    for (int unsigned region = 0; region < Regions; region++) begin
      if (mask[region]) begin
        int unsigned index;
        index = slot_index(region, int'(slots[region]));
        slot_owned[set][index] = 1'b1;
        slot_owner[set][index] = key;
      end
    end
    install_cycle[key] = cycle;

    sample_growth = present ? (size > old_size ? 1 : 2) : 0;
    sample_size = size;
    sample_line_victim = took_victim;
    sample_block_victim = block_victim;
    install_cover.sample();
  endfunction

  // A line read counts once, by its worst sub-block. A scrub pass checks only owned slots
  // and writes single-bit corrections back.
  function automatic void predict_ecc(dcmd_t command);
    int unsigned worst;
    int unsigned set;
    set   = int'(command.set);
    worst = 0;
    case (command.kind)
      DcRead: begin
        for (int unsigned region = 0; region < Regions; region++) begin
          if (command.mask[region]) begin
            int unsigned level;
            level = damage_at(Slice, region, set * RegionSlots + int'(command.slots[region]));
            worst = level > worst ? level : worst;
          end
        end
        count_ecc(Slice, worst);
      end
      DcScrub: begin
        for (int unsigned region = 0; region < Regions; region++) begin
          int unsigned word;
          word = set * RegionSlots + int'(command.slots[region]);
          if (bptr_shadow[Slice][set][region*RegionSlots+int'(command.slots[region])].valid === 1'b1)
          begin
            int unsigned level;
            level = damage_at(Slice, region, word);
            worst = level > worst ? level : worst;
          end
        end
        count_ecc(Slice, worst);
        if (worst == 1) begin
          for (int unsigned region = 0; region < Regions; region++) begin
            int unsigned word;
            word = set * RegionSlots + int'(command.slots[region]);
            if (bptr_shadow[Slice][set][region*RegionSlots+int'(command.slots[region])].valid ===
                1'b1 && damage_at(
                    Slice, region, word
                ) == 1) begin
              damage[Slice].delete(damage_key(region, word));
            end
          end
        end
      end
      DcWrite: begin
        // a poisoned line is stored with two check bits inverted
        for (int unsigned region = 0; region < Regions; region++) begin
          if (command.mask[region]) begin
            int unsigned word;
            word = set * RegionSlots + int'(command.slots[region]);
            if (command.poison) begin
              damage[Slice][damage_key(region, word)] = 2;
            end else begin
              damage[Slice].delete(damage_key(region, word));
            end
          end
        end
      end
      default: begin
      end
    endcase
  endfunction

  function automatic void note_unissued(key_t key);
    unissued[key] = 1'b1;
    if (unissued.num() > wb_peak[Slice]) begin
      wb_peak[Slice] = unissued.num();
    end
    if (unissued.num() >= wb_high) begin
      events[Slice][EvWbHigh]++;
    end
    sample_level = unissued.num();
    wbuf_cover.sample();
  endfunction

  function automatic int unsigned request_form(logic [7:0] len, logic [1:0] burst);
    if (burst == BurstFixed) begin
      return 3;
    end
    if (burst == BurstWrap) begin
      return 2;
    end
    return len == 0 ? 0 : 1;
  endfunction

  function automatic void on_request(key_t key, bit legal, bit write, logic [7:0] len,
                                     logic [1:0] burst);
    sample_open = open_lines.exists(key) && open_lines[key] != 0;
    if (!legal) begin
      events[Slice][EvIllegal]++;
      return;
    end
    if (sample_open) begin
      events[Slice][EvSameLine]++;
    end
    events[Slice][write?EvWrite : EvRead]++;
    open_lines[key] = open_lines.exists(key) ? open_lines[key] + 1 : 1;
    sample_write = write;
    sample_form = request_form(len, burst);
    request_cover.sample();
  endfunction

  function automatic void close_request(key_t key);
    if (open_lines.exists(key) && open_lines[key] != 0) begin
      open_lines[key]--;
    end
  endfunction

  // ATOMICS
  // An atomic is sampled once both its B and, with AWATOP[5] set, its R have been seen. A
  // compare that does not match is told from the old value in R and the compare value in W.
  function automatic void close_atomic(int unsigned serial);
    atomic_txn_t atomic;
    atomic = atomic_txns[serial];
    if (!atomic.b_seen || (atomic.op.has_r && !atomic.r_seen)) begin
      return;
    end
    atomic_txns.delete(serial);
    if (!atomic.op.legal) begin
      sample_outcome = OutcomeIllegal;
    end else if (atomic.error) begin
      sample_outcome = OutcomeFailed;
    end else begin
      sample_outcome = OutcomeWritten;
      if (atomic.op.kind == AtomicCompare && !compare_matches(
              atomic.op, atomic.old_half, atomic.wdata
          )) begin
        sample_outcome = OutcomeMismatch;
      end
      sample_kind = int'(atomic.op.kind);
      sample_atomic_size = atomic.op.size_code;
      atomic_kind_cover.sample();
      if (atomic.op.kind == AtomicStore || atomic.op.kind == AtomicLoad) begin
        sample_atomic_op = int'(atomic.op.op);
        sample_endian = int'(atomic.op.big_endian);
        atomic_op_cover.sample();
      end
    end
    atomic_outcome_cover.sample();
  endfunction

  // The event counts keep judging an atomic's AW by its plain-write fields, as the counter
  // comparisons of the random profiles expect.
  function automatic int on_atomic_request(atomic_decode_t op, int unsigned id);
    atomic_txn_t atomic;
    if (!op.legal) begin
      sample_illegal = int'(op.reason);
      atomic_illegal_cover.sample();
    end
    atomic.op = op;
    atomic.wdata = '0;
    atomic.old_half = '0;
    atomic.r_seen = 1'b0;
    atomic.b_seen = 1'b0;
    atomic.error = 1'b0;
    atomic_txns[atomic_serial] = atomic;
    if (op.has_r) begin
      read_keys[id].push_back(~key_t'(0));
      atomic_reads[id].push_back(int'(atomic_serial));
    end
    atomic_serial++;
    return int'(atomic_serial - 1);
  endfunction

  // MONITOR
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (!in_reset) begin
        sample_busy = busy_q;
        if (sample_busy) begin
          events[Slice][EvResetBusy]++;
        end
        reset_cover.sample();
      end
      in_reset = 1'b1;
      pf_enabled = 1'b0;
      pf_degree_q = '0;
      clear_shadow();
    end else begin
      in_reset = 1'b0;
      busy_q   = reads_open + writes_open != 0;

      // upstream requests
      if (awvalid_i === 1'b1 && awready_i === 1'b1) begin
        write_t write;
        atomic_decode_t op;
        op = decode_atomic(awatop_i, awaddr_i, awlen_i, awsize_i, awburst_i, awlock_i);
        write.key = key_of(awaddr_i);
        write.full = awlen_i == 8'd1;
        write.beats = 0;
        write.len = int'(awlen_i);
        write.serial = -1;
        write.legal = request_legal(awsize_i, awlen_i, awburst_i, awaddr_i);
        on_request(write.key, write.legal, 1'b1, awlen_i, awburst_i);
        write_keys[awid_i].push_back(write.legal ? write.key : ~key_t'(0));
        if (op.atomic) begin
          write.legal  = op.legal;
          write.full   = 1'b0;
          write.serial = on_atomic_request(op, int'(awid_i));
          if (op.has_r && arvalid_i === 1'b1 && arready_i === 1'b1 && arid_i == awid_i) begin
            sample_event = 1'b1;
            atomic_with_read_cover.sample();
          end
        end
        atomic_writes[awid_i].push_back(write.serial);
        write_order.push_back(write);
      end
      if (wvalid_i === 1'b1 && wready_i === 1'b1 && write_order.size() != 0) begin
        if (write_order[0].serial >= 0 && write_order[0].beats == 0 &&
            atomic_txns.exists(write_order[0].serial)) begin
          atomic_txns[write_order[0].serial].wdata = wdata_i;
        end
        write_order[0].full &= wstrb_i == '1;
        write_order[0].beats++;
        if (write_order[0].beats > write_order[0].len) begin
          write_t write;
          write = write_order.pop_front();
          if (write.legal) begin
            sample_partial = !write.full;
            sample_open = open_lines.exists(write.key) && open_lines[write.key] > 1;
            strobe_cover.sample();
            if (!write.full) begin
              partial_cycle[write.key] = cycle;
            end
          end
        end
      end
      if (bvalid_i === 1'b1 && bready_i === 1'b1 && write_keys[bid_i].size() != 0) begin
        int serial;
        close_request(write_keys[bid_i].pop_front());
        serial = atomic_writes[bid_i].size() != 0 ? atomic_writes[bid_i].pop_front() : -1;
        if (serial >= 0 && atomic_txns.exists(serial)) begin
          atomic_txns[serial].b_seen = 1'b1;
          atomic_txns[serial].error  = bresp_i != RespOkay;
          close_atomic(serial);
        end
      end
      if (arvalid_i === 1'b1 && arready_i === 1'b1) begin
        key_t key;
        bit   legal;
        key   = key_of(araddr_i);
        legal = request_legal(arsize_i, arlen_i, arburst_i, araddr_i);
        on_request(key, legal, 1'b0, arlen_i, arburst_i);
        read_keys[arid_i].push_back(legal ? key : ~key_t'(0));
        atomic_reads[arid_i].push_back(-1);
      end
      if (rvalid_i === 1'b1 && rready_i === 1'b1 && rlast_i === 1'b1 &&
          read_keys[rid_i].size() != 0) begin
        int serial;
        close_request(read_keys[rid_i].pop_front());
        serial = atomic_reads[rid_i].size() != 0 ? atomic_reads[rid_i].pop_front() : -1;
        if (serial >= 0 && atomic_txns.exists(serial)) begin
          atomic_txns[serial].r_seen = 1'b1;
          atomic_txns[serial].old_half = rdata_i;
          close_atomic(serial);
        end
      end

      // atomics at T3 and in the walk
      if (mshr_req_valid_i === 1'b1) begin
        if (mshr_req_i.alloc === 1'b1) begin
          entry_atomics[int'(mshr_req_i.idx)] = 0;
        end
        if (mshr_req_i.atomic === 1'b1) begin
          sample_source = mshr_req_i.alloc === 1'b1 ? int'(mshr_req_i.src) : 3;
          atomic_source_cover.sample();
          wslot_entry[int'(mshr_req_i.wslot)] = int'(mshr_req_i.idx);
        end
      end
      if (atomic_done_valid_i === 1'b1) begin
        int unsigned entry;
        entry = wslot_entry[int'(atomic_done_i.wslot)];
        entry_atomics[entry] = entry_atomics.exists(entry) ? entry_atomics[entry] + 1 : 1;
        if (entry_atomics[entry] == 2) begin
          sample_event = 1'b1;
          atomic_walk_cover.sample();
        end
      end

      // data commands
      if (dcmd_valid_i === 1'b1 && dcmd_ready_i === 1'b1) begin
        key_t key;
        key = key_of_laddr(Slice, tb_laddr_t'(dcmd_i.laddr));
        predict_ecc(dcmd_i);
        case (dcmd_i.kind)
          DcWrite: begin
            on_install(key, int'(dcmd_i.set), int'(dcmd_i.size), dcmd_i.mask, dcmd_i.slots,
                       dcmd_i.dirty);
          end
          DcRead: begin
            if (dcmd_i.sink == SinkWbuf) begin
              victim_reads.push_back(key);
              victim_cycle = cycle;
              note_unissued(key);
            end else begin
              victim_reads.delete();
            end
          end
          DcWbFromComp: begin
            drop_line(key);
            victim_reads.delete();
            note_unissued(key);
          end
          default: begin
            events[Slice][EvScrub] += int'(dcmd_i.kind == DcScrub);
            victim_reads.delete();
          end
        endcase
      end

      // downstream port
      if (m_arvalid_i === 1'b1 && m_arready_i === 1'b1) begin
        key_t key;
        key = key_of(m_araddr_i);
        events[Slice][EvDownRead]++;
        sample_fetch = partial_cycle.exists(key) && partial_cycle[key] + FetchWindow > cycle &&
            !(install_cycle.exists(key) && install_cycle[key] > partial_cycle[key]);
        if (sample_fetch) begin
          events[Slice][EvFetchMerge]++;
        end
        fill_cover.sample();
      end
      if (m_rvalid_i === 1'b1 && m_rready_i === 1'b1) begin
        if (m_rresp_i != RespOkay) begin
          down_read_error[m_rid_i] = 1'b1;
        end
        if (m_rlast_i === 1'b1) begin
          sample_error = down_read_error[m_rid_i];
          if (sample_error) begin
            events[Slice][EvDownReadError]++;
          end
          down_read_error[m_rid_i] = 1'b0;
          fill_error_cover.sample();
        end
      end
      if (m_awvalid_i === 1'b1 && m_awready_i === 1'b1) begin
        events[Slice][EvDownWrite]++;
        unissued.delete(key_of(m_awaddr_i));
      end
      if (m_bvalid_i === 1'b1 && m_bready_i === 1'b1) begin
        sample_error = m_bresp_i != RespOkay;
        if (sample_error) begin
          events[Slice][EvDownWriteError]++;
        end
        write_back_cover.sample();
      end

      // prefetcher
      // A degree is counted when it appears while the unit is enabled, so the reset value
      // of a disabled unit does not count as a throttled degree 0.
      if (pf_enabled && pf_degree_i !== pf_degree_q) begin
        sample_degree = int'(pf_degree_i);
        prefetch_degree_cover.sample();
      end
      pf_degree_q = pf_degree_i;
      if (pf_drop_i === 1'b1) begin
        events[Slice][EvPfWindowDrop]++;
        sample_pf_event = 0;
        prefetch_event_cover.sample();
      end
      if (pf_merge_i === 1'b1) begin
        events[Slice][EvPfMerge]++;
        sample_pf_event = 1;
        prefetch_event_cover.sample();
      end

      // bypass
      // The selector and the follower policy are sampled when they change in dueling mode,
      // and only where the bypass unit is there to report them.
      if (bypass_probes[Slice] != 0 && bypass_mode[Slice] == ModeDueling) begin
        if (!dueling_q || bypass_follower_now[Slice] != follower_q) begin
          sample_follower = int'(bypass_follower_now[Slice]);
          bypass_follower_cover.sample();
        end
        if (!dueling_q || bypass_selector_now[Slice] != selector_q) begin
          sample_selector = bypass_selector_now[Slice];
          bypass_selector_cover.sample();
        end
      end
      dueling_q  = bypass_mode[Slice] == ModeDueling;
      follower_q = bypass_follower_now[Slice];
      selector_q = bypass_selector_now[Slice];
      while (bypass_cover[Slice].size() != 0) begin
        sample_decision = int'(bypass_cover[Slice].pop_front());
        bypass_decision_cover.sample();
      end

      // register writes
      if (psel_i === 1'b1 && penable_i === 1'b1 && pwrite_i === 1'b1 && pready_i === 1'b1) begin
        case (paddr_i & 12'hFFC)
          RegMaintCmd: begin
            if (pwdata_i[31] && pwdata_i[1:0] != 2'd3) begin
              sample_op = int'(pwdata_i[1:0]);
              sample_scope = int'(pwdata_i[5:4]);
              events[Slice][EvMaint]++;
              maint_scopes[Slice][sample_scope]++;
              maint_cover.sample();
            end
          end
          RegPowerCtrl: begin
            sample_power = int'(pwdata_i[3:1]);
            events[Slice][EvPower]++;
            power_cover.sample();
          end
          RegWbHigh: wb_high = int'(pwdata_i[4:0]);
          RegPfCtrl: pf_enabled = pwdata_i[PfEnableShift];
          RegBypassCtrl: begin
            sample_mode = pwdata_i[1:0] == 2'd3 ? 0 : int'(pwdata_i[1:0]);
            bypass_mode_cover.sample();
          end
          RegCtrl: begin
            if (pwdata_i[0]) begin
              events[Slice][EvScrubOn]++;
            end
          end
          default: begin
            if ((paddr_i & 12'hFF0) == RegQuota0) begin
              events[Slice][EvQuota]++;
            end
          end
        endcase
      end
    end
  end

  initial begin
    clear_shadow();
  end

endmodule
