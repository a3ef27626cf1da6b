// Shared configuration, constants and opcodes of the slice.
package cf_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned Sets;              // sets per slice, power of two
    int unsigned AddrWidth;         // system address bits
    int unsigned UpIdWidth;         // upstream AXI ID bits
    int unsigned DnIdWidth;         // downstream AXI ID bits
    int unsigned SliceLsb;          // lowest slice-select bit, at least 8
    int unsigned SliceWidth;        // slice-select bits, 0 to 3
    int unsigned ReturnSlots;       // read return buffer lines
    int unsigned WriteSlots;        // write data buffer lines
    int unsigned Mshrs;
    int unsigned MshrTargets;       // targets per MSHR entry
    int unsigned WbufEntries;
    int unsigned WbufTrackers;      // sent writes waiting for their B
    int unsigned ReadQueue;         // downstream read queue depth
    int unsigned CompEntries;       // lines held by the compressor
    int unsigned ScrubStarveLimit;  // cycles a scrub pass may wait at T0
    int unsigned LeaderSets;        // leader sets per insertion policy, power of two
  } cf_cfg_t;

  localparam cf_cfg_t CfDefaultCfg = '{
      Sets: 2048,
      AddrWidth: 40,
      UpIdWidth: 8,
      DnIdWidth: 6,
      SliceLsb: 8,
      SliceWidth: 3,
      ReturnSlots: 64,
      WriteSlots: 32,
      Mshrs: 32,
      MshrTargets: 8,
      WbufEntries: 16,
      WbufTrackers: 16,
      ReadQueue: 32,
      CompEntries: 8,
      ScrubStarveLimit: 64,
      LeaderSets: 32
  };

  // Reduced set count for simulation and layout trials; four slices interleaved.
  localparam cf_cfg_t CfTestCfg = '{
      Sets: 16,
      AddrWidth: 40,
      UpIdWidth: 8,
      DnIdWidth: 6,
      SliceLsb: 8,
      SliceWidth: 2,
      ReturnSlots: 64,
      WriteSlots: 32,
      Mshrs: 32,
      MshrTargets: 8,
      WbufEntries: 16,
      WbufTrackers: 16,
      ReadQueue: 32,
      CompEntries: 8,
      ScrubStarveLimit: 64,
      LeaderSets: 4
  };

  // FIXED GEOMETRY
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineBits = 512;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned BeatBits = 256;
  localparam int unsigned BeatBytes = 32;
  localparam int unsigned WordBits = 32;
  localparam int unsigned LineWords = 16;
  localparam int unsigned GroupWords = 4;
  localparam int unsigned SubBlockBits = 128;
  localparam int unsigned EccBits = 9;
  localparam int unsigned CodeWordBits = SubBlockBits + EccBits;
  localparam int unsigned Regions = 4;
  localparam int unsigned RegionWidth = 2;
  localparam int unsigned RegionSlots = 16;
  localparam int unsigned SlotWidth = 4;  // slot within a region
  localparam int unsigned SetSlots = Regions * RegionSlots;
  localparam int unsigned SuperTags = 16;
  localparam int unsigned WayWidth = 4;  // super-tag index
  localparam int unsigned SuperLines = 4;
  localparam int unsigned LineIndexWidth = 2;
  localparam int unsigned Partitions = 4;
  localparam int unsigned PartWidth = 2;
  localparam int unsigned SizeWidth = 3;  // 0 (zero line) to 4 (raw)
  localparam int unsigned RawSize = 4;
  localparam int unsigned MaxCompressedBits = 384;
  localparam int unsigned LruBits = SuperTags - 1;
  localparam int unsigned TpStages = 6;  // T1 to T3, the cycle after T3, two holding entries
  localparam int unsigned TpPasses = 4;  // granted and not yet left T3
  localparam int unsigned DcmdDepth = 4;  // data command queue entries
  localparam int unsigned DcmdCountWidth = $clog2(DcmdDepth + 1);
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned AxiUserWidth = PartWidth;

  typedef logic [PartWidth-1:0] part_t;
  typedef logic [SizeWidth-1:0] size_t;
  typedef logic [Regions-1:0] region_mask_t;
  typedef logic [Regions-1:0][SlotWidth-1:0] region_slots_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [LineBits-1:0] line_t;
  typedef logic [LineBytes-1:0] strb_t;
  typedef logic [BeatBits-1:0] beat_t;

  // DERIVED WIDTHS
  function automatic int unsigned set_width(cf_cfg_t cfg);
    return $clog2(cfg.Sets);
  endfunction

  // Sets held ahead of an invalidate walk, from the set of its next pass on.
  function automatic int unsigned walk_hold_span(cf_cfg_t cfg);
    return cfg.Sets / 2 < 16 ? cfg.Sets / 2 : 16;
  endfunction

  function automatic int unsigned line_addr_width(cf_cfg_t cfg);
    return cfg.AddrWidth - LineOffsetWidth - cfg.SliceWidth;
  endfunction

  function automatic int unsigned tag_width(cf_cfg_t cfg);
    return line_addr_width(cfg) - LineIndexWidth - set_width(cfg);
  endfunction

  function automatic int unsigned index_width(int unsigned depth);
    return (depth > 1) ? $clog2(depth) : 1;
  endfunction

  function automatic int unsigned slice_width_min1(cf_cfg_t cfg);
    return (cfg.SliceWidth > 0) ? cfg.SliceWidth : 1;
  endfunction

  // AXI RESPONSES
  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExOkay = 2'b01,
    RespSlvErr = 2'b10,
    RespDecErr = 2'b11
  } axi_resp_e;

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam logic [2:0] SizeBeat = 3'd5;

  // COMPRESSION WORD CODES
  typedef enum logic [2:0] {
    CodeZero    = 3'b000,
    CodeDict    = 3'b001,
    CodeSext    = 3'b010,
    CodeUpper   = 3'b011,
    CodeLiteral = 3'b100
  } word_code_e;

  localparam int unsigned CodeBits = 3;
  localparam int unsigned CodeFieldBits = CodeBits * LineWords;  // 48

  // TAGPIPE OPERATIONS
  typedef enum logic [3:0] {
    TpNone            = 4'd0,
    TpRead            = 4'd1,   // upstream read
    TpWrite           = 4'd2,   // partial write, or full write merging into an MSHR
    TpInstall         = 4'd3,   // line from the compressor
    TpClean           = 4'd4,
    TpInvalidate      = 4'd5,
    TpCleanInvalidate = 4'd6,
    TpEvictRegions    = 4'd7,   // power-down walk
    TpScrub           = 4'd8,
    TpEccInvalidate   = 4'd9,   // clean line after an uncorrectable error
    TpInit            = 4'd10,  // reset walk
    TpPrefetch        = 4'd11   // line fetch from cf_prefetch, no target
  } tp_kind_e;

  // MSHR data source
  typedef enum logic [1:0] {
    SrcMemory = 2'd0,
    SrcWbuf   = 2'd1,
    SrcCache  = 2'd2
  } mshr_src_e;

  // DATA PATH COMMANDS
  typedef enum logic [1:0] {
    DcRead       = 2'd0,  // regions to a sink
    DcWrite      = 2'd1,  // compressor entry to regions
    DcScrub      = 2'd2,  // read, check and correct one slot row
    DcWbFromComp = 2'd3   // compressor entry's line to the write-back buffer
  } dcmd_kind_e;

  typedef enum logic [1:0] {
    SinkReturn = 2'd0,
    SinkMshr   = 2'd1,
    SinkWbuf   = 2'd2,
    SinkNone   = 2'd3
  } sink_e;

  // MAINTENANCE REQUESTS FROM REGISTERS
  typedef enum logic [1:0] {
    MaintClean           = 2'd0,
    MaintInvalidate      = 2'd1,
    MaintCleanInvalidate = 2'd2
  } maint_op_e;

  typedef enum logic [1:0] {
    ScopeAddress   = 2'd0,
    ScopeRange     = 2'd1,
    ScopePartition = 2'd2,
    ScopeAll       = 2'd3
  } maint_scope_e;

  // Error log kinds
  typedef enum logic [1:0] {
    ErrEccUncorrectable = 2'd0,
    ErrWriteBack        = 2'd1,
    ErrFill             = 2'd2
  } err_kind_e;

  // SUPER-BLOCK PREFETCHER
  localparam int unsigned PrefetchEntries = 8;  // queued super-blocks
  localparam int unsigned PrefetchWindow = 64;  // issued prefetches per throttle window
  localparam int unsigned PrefetchMinFree = 8;  // free ingress queue entries for an insert
  localparam int unsigned PrefetchMaxQueued = 4;  // prefetches in the ingress queue
  localparam int unsigned PrefetchMinCredits = 9;  // free MSHR credits for an insert
  localparam int unsigned PrefetchSample = 16;  // degree 0 takes one trigger in this many
  localparam int unsigned DegreeWidth = 2;
  localparam int unsigned ThresholdWidth = 7;  // 0 to 64 useful events

  typedef logic [DegreeWidth-1:0] degree_t;
  typedef logic [ThresholdWidth-1:0] threshold_t;

  // COMPRESSIBILITY-AWARE BYPASS
  typedef enum logic [1:0] {
    BypassOff     = 2'd0,  // normal policy everywhere, selector at its midpoint
    BypassDueling = 2'd1,
    BypassAware   = 2'd2
  } bypass_mode_e;

  localparam int unsigned InstallPeriod = 32;  // every 32nd candidate that needs a victim
  localparam int unsigned InstallCountWidth = 5;
  localparam int unsigned SelectorExtraBits = 4;
  localparam int unsigned SelectorFieldWidth = 12;  // status field, up to 256 leader sets

  // Policy selector: log2 of the leader sets per policy plus four bits.
  function automatic int unsigned selector_width(cf_cfg_t cfg);
    return $clog2(cfg.LeaderSets) + SelectorExtraBits;
  endfunction

  // AXI5 ATOMICS
  localparam int unsigned AtopWidth = 6;

  typedef enum logic [1:0] {
    AtomicStore   = 2'd0,  // AWATOP 01eooo, B only
    AtomicLoad    = 2'd1,  // AWATOP 10eooo
    AtomicSwap    = 2'd2,  // AWATOP 110000
    AtomicCompare = 2'd3   // AWATOP 110001
  } atomic_kind_e;

  typedef enum logic [2:0] {
    AtomicAdd  = 3'd0,
    AtomicClr  = 3'd1,
    AtomicEor  = 3'd2,
    AtomicSet  = 3'd3,
    AtomicSmax = 3'd4,
    AtomicSmin = 3'd5,
    AtomicUmax = 3'd6,
    AtomicUmin = 3'd7
  } atomic_op_e;

  // Fields of a legal atomic, kept with its write slot. The operands lie in the write data
  // at the lanes that the offset and size name, and the strobes are not used.
  typedef struct packed {
    atomic_kind_e kind;
    atomic_op_e op;  // Store and Load only
    logic big_endian;  // Store and Load only
    logic [2:0] size;  // AWSIZE: operand bytes, or outbound bytes of AtomicCompare
    logic [LineOffsetWidth-1:0] offset;  // AWADDR[5:0]
  } atomic_t;

  // REGISTER CONTROL AND STATUS
  localparam int unsigned QuotaWidth = 18;  // up to 64 x 2048 sub-blocks
  localparam int unsigned WbufMarkWidth = 5;
  localparam int unsigned AgeWidth = 16;
  localparam int unsigned ScrubIntervalWidth = 24;
  localparam int unsigned MaintAddrWidth = 64;

  typedef struct packed {
    logic [WbufMarkWidth-1:0] wbuf_high;
    logic [WbufMarkWidth-1:0] wbuf_low;
    logic [AgeWidth-1:0] wbuf_age;  // 0 disables the age bound
    logic scrub_enable;
    logic [ScrubIntervalWidth-1:0] scrub_interval;
    logic [Partitions-1:0][QuotaWidth-1:0] quota;
    logic maint_go;  // one-cycle pulse
    maint_op_e maint_op;
    maint_scope_e maint_scope;
    part_t maint_part;
    logic [MaintAddrWidth-1:0] maint_start;
    logic [MaintAddrWidth-1:0] maint_end;
    region_mask_t power_down;  // requested off regions, bit 0 ignored
    logic pf_enable;
    logic [Partitions-1:0] pf_part_mask;
    degree_t pf_max_degree;
    threshold_t pf_low;
    threshold_t pf_high;
    bypass_mode_e bypass_mode;
    size_t bypass_min_size;  // 1 to 4 sub-blocks
  } cf_ctrl_t;

  typedef struct packed {
    logic init_done;
    logic maint_busy;
    logic maint_done;  // one-cycle pulse
    logic power_busy;
    logic power_done;  // one-cycle pulse
    region_mask_t regions_off;
    logic [Partitions-1:0][QuotaWidth-1:0] occupancy;
    degree_t pf_degree;
    logic [SelectorFieldWidth-1:0] bypass_selector;  // zero-extended
    logic bypass_follower_aware;  // follower sets use the aware policy
  } cf_status_t;

  localparam int unsigned EvictionLinesWidth = 4;

  // Event pulses counted by the registers. Each unit drives only its own fields.
  typedef struct packed {
    logic read_hit;
    logic read_miss;
    logic write_hit;
    logic write_miss;
    logic fill;
    logic eviction;
    logic [EvictionLinesWidth-1:0] eviction_lines;  // valid lines removed by the pass
    logic writeback;
    logic forward;
    logic merge;
    logic ecc_corrected;
    logic ecc_uncorrectable;
    logic down_read_error;
    logic down_write_error;
    logic illegal_request;
    logic pf_issued;  // MSHR entry allocated by a prefetch pass
    logic pf_dropped;  // trigger lost to a full queue, or prefetch pass filtered at T3
    logic pf_useful;  // first demand hit on a prefetched line
    logic pf_late;  // first demand join of a prefetch MSHR entry
    logic [EvictionLinesWidth-1:0] pf_useless;  // prefetched lines removed unused
    logic pf_failed;  // failed prefetch fill with no target
    logic bypass;  // candidate install that left T3 without writing
    logic low_priority;  // candidate installed with the LRU bits unchanged
    logic atomic_performed;  // atomic executed by its walk, compare mismatch included
    logic atomic_error;  // atomic answered SLVERR after dispatch
  } cf_events_t;

endpackage
