// Testbench state is shared by every monitor and model, and the reference records are
// classes kept beside the functions that use them.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNUSEDSIGNAL */
package cf_tb_pkg;
  import cf_pkg::*;
  import cf_ref_comp_pkg::*;

  // GEOMETRY
  // The gate-level build (CF_NETLIST) runs the 64-set layout netlist in every slice, the
  // build of tb_cf_top_64.f the RTL at the same size, and that of tb_cf_top_full.f the RTL
  // with the product's 2,048 sets.
`ifdef CF_NETLIST
`define CF_TB_SETS_64
`endif
`ifdef CF_TB_SETS_64
  localparam cf_cfg_t TbCfg = '{
      Sets: 64,
      AddrWidth: CfTestCfg.AddrWidth,
      UpIdWidth: CfTestCfg.UpIdWidth,
      DnIdWidth: CfTestCfg.DnIdWidth,
      SliceLsb: CfTestCfg.SliceLsb,
      SliceWidth: CfTestCfg.SliceWidth,
      ReturnSlots: CfTestCfg.ReturnSlots,
      WriteSlots: CfTestCfg.WriteSlots,
      Mshrs: CfTestCfg.Mshrs,
      MshrTargets: CfTestCfg.MshrTargets,
      WbufEntries: CfTestCfg.WbufEntries,
      WbufTrackers: CfTestCfg.WbufTrackers,
      ReadQueue: CfTestCfg.ReadQueue,
      CompEntries: CfTestCfg.CompEntries,
      ScrubStarveLimit: CfTestCfg.ScrubStarveLimit,
      LeaderSets: CfTestCfg.LeaderSets
  };
  localparam int unsigned TbSetWidth = 6;
`elsif CF_TB_SETS_FULL
  localparam cf_cfg_t TbCfg = '{
      Sets: CfDefaultCfg.Sets,
      AddrWidth: CfTestCfg.AddrWidth,
      UpIdWidth: CfTestCfg.UpIdWidth,
      DnIdWidth: CfTestCfg.DnIdWidth,
      SliceLsb: CfTestCfg.SliceLsb,
      SliceWidth: CfTestCfg.SliceWidth,
      ReturnSlots: CfTestCfg.ReturnSlots,
      WriteSlots: CfTestCfg.WriteSlots,
      Mshrs: CfTestCfg.Mshrs,
      MshrTargets: CfTestCfg.MshrTargets,
      WbufEntries: CfTestCfg.WbufEntries,
      WbufTrackers: CfTestCfg.WbufTrackers,
      ReadQueue: CfTestCfg.ReadQueue,
      CompEntries: CfTestCfg.CompEntries,
      ScrubStarveLimit: CfTestCfg.ScrubStarveLimit,
      LeaderSets: CfDefaultCfg.LeaderSets
  };
  localparam int unsigned TbSetWidth = 11;
`else
  localparam cf_cfg_t TbCfg = CfTestCfg;
  localparam int unsigned TbSetWidth = 4;
`endif
  localparam int unsigned Slices = 4;
  localparam int unsigned SliceBits = 2;
  localparam int unsigned TbAddrWidth = 40;
  localparam int unsigned KeyWidth = TbAddrWidth - LineOffsetWidth;
  localparam int unsigned TbLineAddrWidth = TbAddrWidth - LineOffsetWidth - SliceBits;
  localparam int unsigned TbSets = 2 ** TbSetWidth;
  localparam int unsigned DataRegionDepth = TbSets * RegionSlots;
  localparam int unsigned UpIds = 256;

  typedef logic [KeyWidth-1:0] key_t;  // system line address, bits [39:6]
  typedef logic [TbAddrWidth-1:0] addr_t;
  typedef logic [TbLineAddrWidth-1:0] tb_laddr_t;

  // REGISTER OFFSETS
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegWbHigh = 12'h010;
  localparam logic [11:0] RegWbLow = 12'h014;
  localparam logic [11:0] RegWbAge = 12'h018;
  localparam logic [11:0] RegScrubInterval = 12'h01C;
  localparam logic [11:0] RegQuota0 = 12'h020;
  localparam logic [11:0] RegMaintCmd = 12'h040;
  localparam logic [11:0] RegMaintStartLo = 12'h044;
  localparam logic [11:0] RegMaintStartHi = 12'h048;
  localparam logic [11:0] RegMaintEndLo = 12'h04C;
  localparam logic [11:0] RegMaintEndHi = 12'h050;
  localparam logic [11:0] RegMaintStatus = 12'h054;
  localparam logic [11:0] RegPowerCtrl = 12'h060;
  localparam logic [11:0] RegPowerStatus = 12'h064;
  localparam logic [11:0] RegIrqStatus = 12'h070;
  localparam logic [11:0] RegIrqEnable = 12'h074;
  localparam logic [11:0] RegErrAddrLo = 12'h080;
  localparam logic [11:0] RegErrInfo = 12'h088;
  localparam logic [11:0] RegCntClear = 12'h0FC;
  localparam logic [11:0] RegCntReadHit = 12'h100;
  localparam logic [11:0] RegCntReadMiss = 12'h104;
  localparam logic [11:0] RegCntWriteHit = 12'h108;
  localparam logic [11:0] RegCntWriteMiss = 12'h10C;
  localparam logic [11:0] RegCntFill = 12'h110;
  localparam logic [11:0] RegCntEviction = 12'h114;
  localparam logic [11:0] RegCntWriteBack = 12'h118;
  localparam logic [11:0] RegCntForward = 12'h11C;
  localparam logic [11:0] RegCntMshrMerge = 12'h120;
  localparam logic [11:0] RegCntEccCorr = 12'h124;
  localparam logic [11:0] RegCntEccUncorr = 12'h128;
  localparam logic [11:0] RegCntDownReadError = 12'h12C;
  localparam logic [11:0] RegCntDownWriteError = 12'h130;
  localparam logic [11:0] RegCntIllegal = 12'h134;
  localparam logic [11:0] RegPfCtrl = 12'h090;
  localparam logic [11:0] RegPfStatus = 12'h094;
  localparam logic [11:0] RegCntPfIssued = 12'h138;
  localparam logic [11:0] RegCntPfDropped = 12'h13C;
  localparam logic [11:0] RegCntPfUseful = 12'h140;
  localparam logic [11:0] RegCntPfLate = 12'h144;
  localparam logic [11:0] RegCntPfUseless = 12'h148;
  localparam logic [11:0] RegCntPfFailed = 12'h14C;
  localparam logic [11:0] RegBypassCtrl = 12'h098;
  localparam logic [11:0] RegBypassStatus = 12'h09C;
  localparam logic [11:0] RegCntBypass = 12'h150;
  localparam logic [11:0] RegCntLowPriority = 12'h154;
  localparam logic [11:0] RegCntAtomic = 12'h158;
  localparam logic [11:0] RegCntAtomicError = 12'h15C;

  // PF_CTRL fields
  localparam int unsigned PfEnableShift = 0;
  localparam int unsigned PfMaxDegreeShift = 4;
  localparam int unsigned PfPartMaskShift = 8;
  localparam int unsigned PfLowShift = 16;
  localparam int unsigned PfHighShift = 24;

  // BYPASS_CTRL and BYPASS_STATUS fields
  localparam int unsigned BypassModeShift = 0;
  localparam int unsigned BypassMinSizeShift = 4;
  localparam int unsigned BypassAwareBit = 16;
  localparam logic [31:0] BypassCtrlReset = 32'h0000_0040;

  localparam logic [31:0] MaintGo = 32'h8000_0000;
  localparam int unsigned MaintScopeShift = 4;
  localparam int unsigned MaintPartShift = 8;

  // read response expectations per line
  typedef enum int {
    ModeOkay,
    ModeSlvErr,
    ModeEither
  } line_mode_e;

  // TESTBENCH STATE
  int unsigned cycle;  // index of the cycle that the current edge ends
  int unsigned errors;
  int unsigned last_progress;
  int unsigned resets;

  // Upstream ready knobs, in percent
  int unsigned rready_pct = 100;
  int unsigned bready_pct = 100;
  int unsigned request_gap_pct = 0;
  int unsigned wvalid_gap_pct = 0;

  // Memory knobs per slice
  int unsigned mem_latency[Slices] = '{20, 20, 20, 20};
  int unsigned mem_jitter[Slices] = '{0, 0, 0, 0};
  int unsigned mem_ar_stall_pct[Slices] = '{0, 0, 0, 0};
  int unsigned mem_aw_stall_pct[Slices] = '{0, 0, 0, 0};
  int unsigned mem_w_stall_pct[Slices] = '{0, 0, 0, 0};
  int unsigned mem_r_gap_pct[Slices] = '{0, 0, 0, 0};
  int unsigned mem_b_delay[Slices] = '{4, 4, 4, 4};
  bit mem_fixed_stalls[Slices] = '{0, 0, 0, 0};  // one cycle in eight
  bit mem_in_order[Slices] = '{1, 1, 1, 1};
  bit mem_hold_b[Slices] = '{0, 0, 0, 0};  // no B while set
  bit mem_hold_b_line[key_t];  // no B for writes of these lines, other B may pass them
  int unsigned mem_read_errors[key_t];  // error on the next n reads of a line
  int unsigned mem_write_errors[key_t];  // error on the next n writes of a line
  bit mem_error_kept[key_t];  // the line stays cached across its failed write-back
  int unsigned mem_line_writes[key_t];  // downstream writes per line, failed ones included
  int unsigned power_ack_extra_ns = 0;  // added to every acknowledge delay
  bit power_ack_region0 = 1'b0;  // pd_ack_i[0] of every slice, which has no switch behind it

  // Downstream activity
  int unsigned mem_writes[Slices];
  int unsigned mem_reads[Slices];
  int unsigned mem_r_beats[Slices];
  int unsigned mem_writes_out[Slices];  // AW accepted, B not yet
  int unsigned mem_writes_out_max[Slices];
  int unsigned mem_write_done[key_t];  // cycle in which the last write of the line had AW and W
  int unsigned mem_b_cycle[key_t];  // cycle of the last B of the line
  int unsigned mem_ar_cycle[key_t];  // cycle of the last AR of the line

  // Upstream activity
  int unsigned up_r_beats[Slices];
  int unsigned up_reads_done;
  int unsigned up_writes_done;
  int unsigned up_slverr_beats;
  logic [AtopWidth-1:0] up_awatop;  // AWATOP shown by the manager
  logic up_awlock;

  // Atomic outcomes per slice, counted at B
  int unsigned atomics_performed[Slices];
  int unsigned atomics_failed[Slices];
  int unsigned atomics_illegal[Slices];
  int unsigned atomic_r_checked;  // R beats of atomics compared with the model
  int unsigned atomic_compare_writes;  // AtomicCompare that changed its line
  // Atomics whose legality differs from that of a plain write of the same fields, which is
  // how the event counts of the cover module class them
  int unsigned atomics_plain_illegal[Slices];  // legal atomic, illegal as a plain write
  int unsigned atomics_plain_legal[Slices];  // illegal atomic, legal as a plain write
  int unsigned last_read_latency;
  int unsigned last_read_first_half;

  // MESSAGES
  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  // ADDRESSES
  function automatic addr_t line_address(int unsigned slice, int unsigned set, int unsigned tag,
                                         int unsigned line);
    addr_t address;
    address = '0;
    address[7:6] = line[1:0];
    address[9:8] = slice[1:0];
    address[10+:TbSetWidth] = set[TbSetWidth-1:0];
    address[TbAddrWidth-1:10+TbSetWidth] = tag[TbAddrWidth-11-TbSetWidth:0];
    return address;
  endfunction

  function automatic key_t key_of(addr_t address);
    return address[TbAddrWidth-1:LineOffsetWidth];
  endfunction

  function automatic int unsigned slice_of(addr_t address);
    return int'(address[9:8]);
  endfunction

  function automatic key_t key_of_laddr(int unsigned slice, tb_laddr_t laddr);
    return {laddr[TbLineAddrWidth-1:2], slice[1:0], laddr[1:0]};
  endfunction

  function automatic int unsigned set_of_key(key_t key);
    return int'(key[7:4]);
  endfunction

  // LINE DATA
  int unsigned random_state = 32'h1234_5678;

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned hash32(longint unsigned value);
    longint unsigned mixed;
    mixed = value * 64'h9E37_79B9_7F4A_7C15;
    mixed ^= mixed >> 29;
    mixed = mixed * 64'hBF58_476D_1CE4_E5B9;
    mixed ^= mixed >> 32;
    return int'(mixed[31:0]);
  endfunction

  function automatic logic [31:0] sext_word(int unsigned seed);
    logic [7:0] low;
    low = 8'(hash32(seed));
    return {{24{low[7]}}, low};
  endfunction

  // Words built to land in a size class: small sign-extended bytes, zeros and literals.
  function automatic line_t pattern_line(int unsigned kind, longint unsigned seed);
    /* verilator no_inline_task */
    line_t line;
    line = '0;
    for (int unsigned word = 0; word < LineWords; word++) begin
      int unsigned value;
      value = hash32(seed * 64 + 64'(word));
      case (kind)
        0: line[word*32+:32] = '0;
        1: line[word*32+:32] = (word % 2 == 0) ? sext_word(value) : '0;
        2: line[word*32+:32] = sext_word(value) | 32'h1;
        3:
        line[word*32+:32] = (word % 2 == 0) ? {value[31:8] | 24'h800000, 8'h5A} : sext_word(value);
        default: line[word*32+:32] = {value[31:24] ^ 8'(word * 17), value[23:0]};
      endcase
    end
    return line;
  endfunction

  function automatic line_t initial_line(key_t key);
    int unsigned kind;
    kind = hash32(longint'(key) + 64'h5151) % 5;
    return pattern_line(kind, longint'(key));
  endfunction

  // A fresh line whose reference encoding has the given size (0 to 4). The bodies of this and
  // report_open are class methods, which Verilator keeps out of line where it would copy a
  // package function into each of its many callers.
  class line_maker;
    static function line_t make(int unsigned size);
      line_t line;
      ref_enc_t encoding;
      int unsigned kind;
      if (size == 0) begin
        return '0;
      end
      kind = (size == 4) ? 4 : size;
      for (int unsigned attempt = 0; attempt < 1000; attempt++) begin
        line = pattern_line(kind, {next_random(), next_random()});
        encoding = cf_ref_encode(line);
        if (int'(encoding.size) == int'(size)) begin
          return line;
        end
        // mix in zeros or literals to reach the size
        for (int unsigned word = 0; word < LineWords; word++) begin
          if (next_random() % 3 == 0) begin
            line[word*32+:32] = (int'(encoding.size) > int'(size)) ? 32'h0 : next_random();
          end
        end
        encoding = cf_ref_encode(line);
        if (int'(encoding.size) == int'(size)) begin
          return line;
        end
      end
      fail($sformatf("no line of size %0d found", size));
      return line;
    endfunction
  endclass

  function automatic line_t make_line(int unsigned size);
    return line_maker::make(size);
  endfunction

  function automatic int unsigned ref_size(line_t line);
    ref_enc_t encoding;
    encoding = cf_ref_encode(line);
    return int'(encoding.size);
  endfunction

  function automatic line_t merge_line(line_t old_line, line_t data, strb_t strb);
    line_t merged;
    merged = old_line;
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      if (strb[byte_index]) begin
        merged[byte_index*8+:8] = data[byte_index*8+:8];
      end
    end
    return merged;
  endfunction

  function automatic line_t strobe_mask(strb_t strb);
    line_t mask;
    for (int unsigned byte_index = 0; byte_index < LineBytes; byte_index++) begin
      mask[byte_index*8+:8] = {8{strb[byte_index]}};
    end
    return mask;
  endfunction

  // MEMORY CONTENTS
  line_t mem_store[key_t];

  function automatic line_t memory_line(key_t key);
    if (mem_store.exists(key)) begin
      return mem_store[key];
    end
    return initial_line(key);
  endfunction

  // REFERENCE MODEL
  // Every legal write takes the next version of its line in AW order. A read sees the
  // version that was current when its AR was accepted.
  class write_txn;
    int unsigned slice;
    int unsigned id;
    addr_t address;
    int unsigned len;
    logic [1:0] burst;
    bit legal;
    key_t key;
    int unsigned version;
    int unsigned beats;
    line_t data;
    strb_t strb;
    bit atomic;
    logic [AtopWidth-1:0] atop;
    logic [2:0] size;
    line_mode_e outcome;  // ModeEither until the first response of an atomic decides it
  endclass

  class line_history;
    line_t values[$];  // values[v] after the first v writes
    write_txn writes[$];  // writes[v-1] made values[v]
    int unsigned accepted;  // writes accepted
    int unsigned acknowledged;  // highest version whose B was sent
    line_mode_e mode;
    bit lost;  // a write-back of this line failed, memory decides
    function new(line_t base);
      values.push_back(base);
      accepted = 0;
      acknowledged = 0;
      mode = ModeOkay;
      lost = 0;
    endfunction
  endclass

  class read_txn;
    int unsigned slice;
    int unsigned id;
    addr_t address;
    int unsigned len;
    logic [1:0] burst;
    bit legal;
    key_t key;
    int unsigned version;
    int unsigned beats;
    int unsigned start_cycle;
    write_txn atomic;  // the atomic whose R this is, null for a read
  endclass

  line_history lines[key_t];
  line_mode_e atomic_modes[key_t];  // outcome of atomics on a line, where a test fixes it
  write_txn w_order[Slices][$];
  write_txn b_pending[int][$];
  read_txn r_pending[int][$];
  int r_burst_id[Slices] = '{-1, -1, -1, -1};  // ID of the burst in progress, -1 if none
  int unsigned reads_open;
  int unsigned writes_open;

  function automatic line_history history(key_t key);
    if (!lines.exists(key)) begin
      line_history created;
      created = new(memory_line(key));
      lines[key] = created;
    end
    return lines[key];
  endfunction

  function automatic line_t current_line(key_t key);
    line_history entry;
    entry = history(key);
    return entry.values[entry.values.size()-1];
  endfunction

  function automatic void set_mode(key_t key, line_mode_e mode);
    line_history entry;
    entry = history(key);
    entry.mode = mode;
  endfunction

  function automatic bit request_legal(logic [2:0] size, logic [7:0] len, logic [1:0] burst,
                                       addr_t address);
    if (size != SizeBeat || len > 8'd1) begin
      return 0;
    end
    case (burst)
      BurstFixed: return len == 8'd0;
      BurstIncr: return len == 8'd0 || !address[5];
      BurstWrap: return len == 8'd1 && address[4:0] == '0;
      default: return 0;
    endcase
  endfunction

  // Half of the line carried by a beat.
  function automatic int unsigned beat_half(addr_t address, logic [1:0] burst, int unsigned beat);
    if (burst == BurstIncr) begin
      return int'(address[5]) + beat;
    end
    return int'(address[5]) ^ beat;
  endfunction

  function automatic int txn_tag(int unsigned slice, int unsigned id);
    return int'(slice * UpIds + id);
  endfunction

  // ATOMICS
  localparam logic [AtopWidth-1:0] AtopSwap = 6'b110000;
  localparam logic [AtopWidth-1:0] AtopCompare = 6'b110001;

  // Codes 00 with any low bit set and 11 other than AtomicSwap and AtomicCompare.
  function automatic bit atop_reserved(logic [AtopWidth-1:0] atop);
    return (atop[5:4] == 2'b00 && atop != '0)
        || (atop[5:4] == 2'b11 && atop != AtopSwap && atop != AtopCompare);
  endfunction

  // Bytes of the location, the outbound window for AtomicCompare.
  function automatic int unsigned atomic_bytes(logic [AtopWidth-1:0] atop, logic [2:0] size);
    int unsigned outbound;
    outbound = 1 << int'(size);
    return atop == AtopCompare ? outbound / 2 : outbound;
  endfunction

  function automatic bit atomic_legal(logic [AtopWidth-1:0] atop, logic [2:0] size,
                                      logic [7:0] len, logic [1:0] burst, addr_t address,
                                      logic lock);
    int unsigned offset;
    int unsigned outbound;
    int unsigned location;
    if (atop == '0 || atop_reserved(atop) || len != 8'd0 || lock) begin
      return 0;
    end
    offset = int'(address[5:0]);
    outbound = 1 << int'(size);
    if (atop == AtopCompare) begin
      if (size < 3'd1 || size > 3'd5) begin
        return 0;
      end
      location = outbound / 2;
      if (offset % location != 0) begin
        return 0;
      end
      return burst == (offset % outbound == 0 ? BurstIncr : BurstWrap);
    end
    return size <= 3'd3 && offset % outbound == 0 && burst == BurstIncr;
  endfunction

  // SLVERR beats of an illegal atomic with AWATOP[5] set, none without.
  function automatic int unsigned atomic_error_beats(logic [AtopWidth-1:0] atop,
                                                     logic [7:0] len);
    if (!atop[5]) begin
      return 0;
    end
    if (atop == AtopCompare) begin
      return (int'(len) + 1) / 2 == 0 ? 1 : (int'(len) + 1) / 2;
    end
    return int'(len) + 1;
  endfunction

  // Value of count bytes of a line from byte first on, in the given byte order.
  function automatic longint unsigned bytes_value(line_t line, int unsigned first,
                                                  int unsigned count, bit big);
    longint unsigned value;
    value = 0;
    for (int unsigned index = 0; index < count; index++) begin
      longint unsigned octet;
      octet = 64'(line[(first+index)*8+:8]);
      value |= octet << (8 * (big ? count - 1 - index : index));
    end
    return value;
  endfunction

  function automatic line_t put_value(line_t line, int unsigned first, int unsigned count, bit big,
                                      longint unsigned value);
    line_t result;
    result = line;
    for (int unsigned index = 0; index < count; index++) begin
      result[(first+index)*8+:8] = 8'(value >> (8 * (big ? count - 1 - index : index)));
    end
    return result;
  endfunction

  function automatic longint signed sign_extend(longint unsigned value, int unsigned count);
    int unsigned shift;
    shift = 64 - 8 * count;
    return $signed(value << shift) >>> shift;
  endfunction

  function automatic longint unsigned operation(logic [2:0] op, longint unsigned old_value,
                                                longint unsigned operand, int unsigned count);
    longint unsigned mask;
    longint signed old_signed;
    longint signed operand_signed;
    mask = count == 8 ? '1 : (64'd1 << (8 * count)) - 1;
    old_signed = sign_extend(old_value, count);
    operand_signed = sign_extend(operand, count);
    case (op)
      3'd0: return (old_value + operand) & mask;
      3'd1: return old_value & ~operand;
      3'd2: return old_value ^ operand;
      3'd3: return old_value | operand;
      3'd4: return old_signed > operand_signed ? old_value : operand;
      3'd5: return old_signed < operand_signed ? old_value : operand;
      3'd6: return old_value > operand ? old_value : operand;
      default: return old_value < operand ? old_value : operand;
    endcase
  endfunction

  // The line after a legal atomic whose W beat is data. The beat lane of line byte i is
  // i mod 32, so the W data is spread over both halves and every location lane is taken from
  // the half that holds it.
  function automatic line_t atomic_result(line_t old_line, beat_t data,
                                          logic [AtopWidth-1:0] atop, logic [2:0] size,
                                          addr_t address);
    line_t operands;
    line_t result;
    int unsigned offset;
    int unsigned count;
    operands = {data, data};
    offset = int'(address[5:0]);
    count = atomic_bytes(atop, size);
    result = old_line;

    // compare and swap move bytes, up to 16 of them
    if (atop == AtopCompare) begin
      int unsigned window;
      int unsigned swap;
      window = offset - offset % (2 * count);
      swap = offset == window ? offset + count : window;
      for (int unsigned index = 0; index < count; index++) begin
        if (old_line[(offset+index)*8+:8] != operands[(offset+index)*8+:8]) begin
          return old_line;
        end
      end
      for (int unsigned index = 0; index < count; index++) begin
        result[(offset+index)*8+:8] = operands[(swap+index)*8+:8];
      end
      return result;
    end
    if (atop == AtopSwap) begin
      for (int unsigned index = 0; index < count; index++) begin
        result[(offset+index)*8+:8] = operands[(offset+index)*8+:8];
      end
      return result;
    end

    // arithmetic on numbers of up to 8 bytes
    return put_value(
        old_line, offset, count, atop[3],
        operation(
        atop[2:0],
        bytes_value(old_line, offset, count, atop[3]),
        bytes_value(operands, offset, count, atop[3]),
        count
    ));
  endfunction

  // The version that a write makes from the one before it. A failed atomic makes none.
  function automatic line_t apply_write(line_t old_line, write_txn txn);
    if (!txn.atomic) begin
      return merge_line(old_line, txn.data, txn.strb);
    end
    if (txn.outcome == ModeSlvErr) begin
      return old_line;
    end
    return atomic_result(old_line, txn.data[int'(txn.address[5])*BeatBits+:BeatBits], txn.atop,
                         txn.size, txn.address);
  endfunction

  function automatic string response_name(logic [1:0] resp);
    if (resp == RespOkay) begin
      return "OKAY";
    end
    return "SLVERR";
  endfunction

  // An atomic whose outcome was open and turned out to be an error takes its effect back, and
  // every later version of the line is made again without it.
  function automatic void atomic_outcome(write_txn txn, logic [1:0] resp, string channel);
    line_history entry;
    line_mode_e seen;
    seen = resp == RespOkay ? ModeOkay : ModeSlvErr;
    if (resp != RespOkay && resp != RespSlvErr) begin
      fail($sformatf("atomic %b of %h answered %0d on %s", txn.atop, txn.address, resp, channel));
      return;
    end
    if (txn.outcome != ModeEither) begin
      if (seen != txn.outcome) begin
        fail($sformatf(
             "atomic %b of %h (slice %0d ID %0d) answered %s on %s, %s expected",
             txn.atop,
             txn.address,
             txn.slice,
             txn.id,
             response_name(resp),
             channel,
             response_name(txn.outcome == ModeOkay ? RespOkay : RespSlvErr)
             ));
      end
      return;
    end
    txn.outcome = seen;
    if (seen == ModeSlvErr) begin
      entry = history(txn.key);
      for (int unsigned version = txn.version; version < entry.values.size(); version++) begin
        entry.values[version] = apply_write(entry.values[version-1], entry.writes[version-1]);
      end
    end
  endfunction

  // Fixes the outcome of later atomics on a line, for example SLVERR on a poisoned line.
  // Without it an atomic on a line whose reads are expected OKAY must succeed, and one on any
  // other line may answer either way.
  function automatic void set_atomic_mode(key_t key, line_mode_e mode);
    atomic_modes[key] = mode;
  endfunction

  function automatic line_mode_e atomic_mode(key_t key);
    line_history entry;
    if (atomic_modes.exists(key)) begin
      return atomic_modes[key];
    end
    entry = history(key);
    return entry.mode == ModeOkay ? ModeOkay : ModeEither;
  endfunction

  // UPSTREAM MONITOR HOOKS
  function automatic void on_aw(int unsigned slice, int unsigned id, addr_t address,
                                logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    write_txn txn;
    txn = new();
    txn.slice = slice;
    txn.id = id;
    txn.address = address;
    txn.len = int'(len);
    txn.burst = burst;
    txn.key = key_of(address);
    txn.beats = 0;
    txn.data = '0;
    txn.strb = '0;
    txn.atop = up_awatop;
    txn.size = size;
    txn.atomic = up_awatop != '0;
    txn.outcome = ModeOkay;
    if (txn.atomic) begin
      txn.legal = atomic_legal(up_awatop, size, len, burst, address, up_awlock);
      atomics_plain_illegal[slice] += int'(txn.legal && !request_legal(size, len, burst, address));
      atomics_plain_legal[slice] += int'(!txn.legal && request_legal(size, len, burst, address));
    end else begin
      txn.legal = request_legal(size, len, burst, address);
    end
    if (txn.legal) begin
      line_history entry;
      entry = history(txn.key);
      entry.accepted++;
      txn.version = entry.accepted;
      if (txn.atomic) begin
        txn.outcome = atomic_mode(txn.key);
      end
    end
    w_order[slice].push_back(txn);
    b_pending[txn_tag(slice, id)].push_back(txn);
    writes_open++;

    // The R of an atomic takes its place among the reads of its ID at the AW.
    if (txn.atomic && up_awatop[5]) begin
      read_txn reader;
      reader = new();
      reader.slice = slice;
      reader.id = id;
      reader.address = address;
      reader.burst = BurstIncr;
      reader.legal = txn.legal;
      reader.len = txn.legal ? 0 : atomic_error_beats(up_awatop, len) - 1;
      reader.key = txn.key;
      reader.version = txn.version;
      reader.beats = 0;
      reader.start_cycle = cycle;
      reader.atomic = txn;
      r_pending[txn_tag(slice, id)].push_back(reader);
      reads_open++;
    end
  endfunction

  function automatic void on_w(int unsigned slice, beat_t data, logic [BeatBytes-1:0] strb,
                               logic last);
    write_txn txn;
    int unsigned half;
    if (w_order[slice].size() == 0) begin
      fail($sformatf("slice %0d accepted a W beat with no AW", slice));
      return;
    end
    txn  = w_order[slice][0];
    half = beat_half(txn.address, txn.burst, txn.beats);
    if (txn.legal) begin
      txn.data[half*BeatBits+:BeatBits]   = data;
      txn.strb[half*BeatBytes+:BeatBytes] = strb;
    end
    txn.beats++;
    if (txn.beats == txn.len + 1) begin
      void'(w_order[slice].pop_front());
      if (txn.legal) begin
        line_history entry;
        entry = history(txn.key);
        if (entry.values.size() != txn.version) begin
          fail($sformatf(
               "write data of line %h out of order (version %0d, known %0d)",
               txn.key,
               txn.version,
               entry.values.size()
               ));
        end else begin
          entry.values.push_back(apply_write(entry.values[txn.version-1], txn));
          entry.writes.push_back(txn);
          atomic_compare_writes += int'(txn.atop == AtopCompare &&
                                        entry.values[txn.version] != entry.values[txn.version-1]);
        end
      end
    end
    last = last;
  endfunction

  function automatic void on_ar(int unsigned slice, int unsigned id, addr_t address,
                                logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    read_txn txn;
    txn = new();
    txn.slice = slice;
    txn.id = id;
    txn.address = address;
    txn.len = int'(len);
    txn.burst = burst;
    txn.legal = request_legal(size, len, burst, address);
    txn.key = key_of(address);
    txn.beats = 0;
    txn.start_cycle = cycle;
    if (txn.legal) begin
      line_history entry;
      entry = history(txn.key);
      txn.version = entry.accepted;
    end
    r_pending[txn_tag(slice, id)].push_back(txn);
    reads_open++;
  endfunction

  // One beat with RLAST, the half of the line at A[5] as it was before the atomic.
  function automatic void check_atomic_r(read_txn txn, beat_t data, logic [1:0] resp);
    line_history entry;
    line_t expected;
    int unsigned half;
    atomic_outcome(txn.atomic, resp, "R");
    entry = history(txn.key);
    half  = int'(txn.address[5]);
    if (resp != RespOkay || entry.lost || txn.version == 0) begin
      return;
    end
    if (entry.values.size() <= txn.version) begin
      fail($sformatf("atomic of %h answered on R before its W beat", txn.address));
      return;
    end
    expected = entry.values[txn.version-1];
    atomic_r_checked++;
    if (data != expected[half*BeatBits+:BeatBits]) begin
      fail($sformatf(
           "atomic %b of %h (slice %0d ID %0d, version %0d) returned %h, expected %h",
           txn.atomic.atop,
           txn.address,
           txn.slice,
           txn.id,
           txn.version,
           data,
           expected[half*BeatBits+:BeatBits]
           ));
    end
  endfunction

  function automatic void on_r(int unsigned slice, int unsigned id, beat_t data, logic [1:0] resp,
                               logic last);
    read_txn txn;
    int tag;
    tag = txn_tag(slice, id);
    up_r_beats[slice]++;
    if (r_burst_id[slice] >= 0 && r_burst_id[slice] != int'(id)) begin
      fail($sformatf(
           "slice %0d sent R for ID %0d inside the burst of ID %0d", slice, id, r_burst_id[slice]));
    end
    r_burst_id[slice] = last ? -1 : int'(id);
    if (!r_pending.exists(tag) || r_pending[tag].size() == 0) begin
      fail($sformatf("slice %0d sent R for ID %0d with no read open", slice, id));
      return;
    end
    txn = r_pending[tag][0];
    if (txn.beats == 0) begin
      last_read_latency = cycle - txn.start_cycle;
      last_read_first_half = beat_half(txn.address, txn.burst, 0);
    end
    if (last != (txn.beats == txn.len)) begin
      fail($sformatf(
           "RLAST %0d on beat %0d of a %0d-beat read of %h",
           last,
           txn.beats,
           txn.len + 1,
           txn.address
           ));
    end
    if (resp == RespSlvErr) begin
      up_slverr_beats++;
    end
    if (txn.atomic != null && txn.legal) begin
      check_atomic_r(txn, data, resp);
    end else if (!txn.legal) begin
      if (resp != RespSlvErr || data != '0) begin
        fail($sformatf(
             "illegal read of %h (ARLEN %0d ARBURST %0d) answered %0d with data %h",
             txn.address,
             txn.len,
             txn.burst,
             resp,
             data
             ));
      end
    end else begin
      line_history entry;
      line_t expected;
      int unsigned half;
      entry = history(txn.key);
      half  = beat_half(txn.address, txn.burst, txn.beats);
      if (entry.mode == ModeSlvErr && resp != RespSlvErr) begin
        fail($sformatf("read of %h answered %0d, SLVERR expected", txn.address, resp));
      end else if (entry.mode == ModeOkay && resp != RespOkay) begin
        fail($sformatf(
             "read of %h (slice %0d ID %0d) answered %0d, OKAY expected",
             txn.address,
             slice,
             id,
             resp
             ));
      end else if (resp == RespOkay && !entry.lost) begin
        if (entry.values.size() <= txn.version) begin
          fail($sformatf(
               "read of %h answered before the data of write version %0d arrived",
               txn.address,
               txn.version
               ));
        end else begin
          expected = entry.values[txn.version];
          if (data != expected[half*BeatBits+:BeatBits]) begin
            fail($sformatf(
                 {
                   "read of %h (slice %0d ID %0d, version %0d, half %0d) returned %h, ",
                   "expected %h"
                 },
                 txn.address,
                 slice,
                 id,
                 txn.version,
                 half,
                 data,
                 expected[half*BeatBits+:BeatBits]
                 ));
          end
        end
      end
    end
    txn.beats++;
    if (txn.beats > txn.len) begin
      void'(r_pending[tag].pop_front());
      reads_open--;
      up_reads_done += int'(txn.atomic == null);
    end
  endfunction

  function automatic void on_b(int unsigned slice, int unsigned id, logic [1:0] resp);
    write_txn txn;
    int tag;
    tag = txn_tag(slice, id);
    if (!b_pending.exists(tag) || b_pending[tag].size() == 0) begin
      fail($sformatf("slice %0d sent B for ID %0d with no write open", slice, id));
      return;
    end
    txn = b_pending[tag].pop_front();
    if (txn.beats != txn.len + 1) begin
      fail($sformatf("B for write %h sent before its W beats", txn.address));
    end
    if (txn.legal && txn.atomic) begin
      atomic_outcome(txn, resp, "B");
      if (resp == RespOkay) begin
        atomics_performed[slice]++;
      end else begin
        atomics_failed[slice]++;
      end
    end else if (txn.legal && resp != RespOkay) begin
      fail($sformatf("write of %h answered %0d, OKAY expected", txn.address, resp));
    end
    atomics_illegal[slice] += int'(txn.atomic && !txn.legal);
    if (!txn.legal && resp != RespSlvErr) begin
      fail($sformatf(
           "illegal write of %h (AWATOP %b AWLEN %0d AWBURST %0d) answered %0d, SLVERR expected",
           txn.address,
           txn.atop,
           txn.len,
           txn.burst,
           resp
           ));
    end
    if (txn.legal) begin
      line_history entry;
      entry = history(txn.key);
      if (txn.version > entry.acknowledged) begin
        entry.acknowledged = txn.version;
      end
    end
    writes_open--;
    up_writes_done++;
  endfunction

  class open_report;
    static function void show();
      foreach (b_pending[tag, index]) begin
        begin
          $display("open write: slice %0d ID %0d address %h beats %0d of %0d", tag / UpIds,
                   tag % UpIds, b_pending[tag][index].address, b_pending[tag][index].beats,
                   b_pending[tag][index].len + 1);
        end
      end
      foreach (r_pending[tag, index]) begin
        begin
          $display("open read: slice %0d ID %0d address %h beats %0d of %0d", tag / UpIds,
                   tag % UpIds, r_pending[tag][index].address, r_pending[tag][index].beats,
                   r_pending[tag][index].len + 1);
        end
      end
    endfunction
  endclass

  function automatic void report_open();
    open_report::show();
  endfunction

  // A version of the line between the last acknowledged write and the last accepted one.
  function automatic bit line_is_current(key_t key, line_t line);
    line_history entry;
    entry = history(key);
    for (int unsigned version = entry.acknowledged; version <= entry.accepted; version++) begin
      if (version < entry.values.size() && entry.values[version] == line) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Some version of the line, for a copy whose writes may have been acknowledged since.
  function automatic bit line_was_held(key_t key, line_t line);
    line_history entry;
    entry = history(key);
    foreach (entry.values[version]) begin
      if (entry.values[version] == line) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Every downstream write carries bytes that its line held at some time.
  function automatic void on_memory_write(key_t key, line_t data, strb_t strb);
    line_history entry;
    line_t mask;
    bit found;
    entry = history(key);
    mask  = strobe_mask(strb);
    found = 0;
    foreach (entry.values[version]) begin
      if (((entry.values[version] ^ data) & mask) == '0) begin
        found = 1;
      end
    end
    if (!found && entry.mode == ModeOkay && !entry.lost) begin
      fail($sformatf(
           "write-back of line %h with strobes %h matches no version of the line", key, strb));
    end
  endfunction

  // A failed write-back leaves memory as it was, so the line starts again from memory.
  function automatic void forget_line(key_t key);
    line_history entry;
    entry = new(memory_line(key));
    lines[key] = entry;
  endfunction

  // Reset abandons everything in flight and the cache contents.
  function automatic void reset_model();
    key_t key;
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      w_order[slice].delete();
    end
    b_pending.delete();
    r_pending.delete();
    r_burst_id  = '{default: -1};
    reads_open  = 0;
    writes_open = 0;
    if (lines.first(key) != 0) begin
      do begin
        line_history entry;
        entry = new(memory_line(key));
        entry.mode = lines[key].mode;
        lines[key] = entry;
      end while (lines.next(
          key
      ) != 0);
    end
  endfunction

  // After a whole-slice clean every touched line must be in memory.
  function automatic int unsigned compare_memory();
    key_t key;
    int unsigned compared;
    compared = 0;
    if (lines.first(key) != 0) begin
      do begin
        line_history entry;
        entry = lines[key];
        if (entry.mode == ModeOkay && !entry.lost) begin
          compared++;
          if (memory_line(key) != entry.values[entry.values.size()-1]) begin
            fail($sformatf(
                 "memory line %h is %h, expected %h",
                 key,
                 memory_line(
                     key
                 ),
                 entry.values[entry.values.size()-1]
                 ));
          end
        end
      end while (lines.next(
          key
      ) != 0);
    end
    return compared;
  endfunction

  // DATA PATH SHADOW
  // Last placement of each line seen on the data commands.
  typedef struct {
    region_mask_t  mask;
    region_slots_t slots;
    int unsigned   set;
    int unsigned   size;
  } placement_t;

  placement_t placements[Slices][key_t];

  typedef struct {
    int unsigned   cycle;
    int unsigned   set;
    region_mask_t  mask;
    region_slots_t slots;
  } recent_write_t;

  recent_write_t recent_writes[Slices][$];

  // expected SRAM enables from the commands
  int unsigned expected_region_reads[Slices];
  int unsigned expected_region_writes[Slices];
  int unsigned scrub_commands[Slices];
  int unsigned tagpipe_passes[Slices];
  int unsigned pass_kinds[Slices][4];  // requests, installs, maintenance, scrub
  int unsigned installs_checked[Slices];

  // expected SRAM enables from the reference sizes of the lines
  int unsigned model_region_reads[Slices];
  int unsigned model_region_writes[Slices];
  int unsigned model_size[Slices][key_t];  // reference size of the line as last installed
  int unsigned size_pending[Slices][key_t];  // installs written and not yet checked
  int unsigned size_fallbacks[Slices];  // line reads sized from their command
  int unsigned prefetch_region_writes[Slices];  // sub-blocks of prefetch installs, by reference
  int unsigned zero_installed[Slices][key_t];  // cycle of the last install without a command
  localparam int unsigned ZeroWindow = 200;

  typedef struct {
    int unsigned cycle;
    int unsigned reads;
    int unsigned writes;
  } command_activity_t;

  command_activity_t recent_activity[Slices][$];  // commands of the last few cycles
  localparam int unsigned ActivityLag = 8;

  // RAM PROBES
  int unsigned probe_count;
  string probe_path[int unsigned];
  int unsigned probe_slice[int unsigned];
  int unsigned probe_width[int unsigned];
  int unsigned probe_depth[int unsigned];
  bit probe_dual[int unsigned];
  int unsigned probe_reads[int unsigned];
  int unsigned probe_writes[int unsigned];
  int unsigned probe_enables[int unsigned];  // every enable, powered down or not
  int unsigned probe_reads_base[int unsigned];  // counts at the end of initialization
  int unsigned probe_writes_base[int unsigned];
  region_mask_t probe_regions[int unsigned];  // regions still possible for a data RAM

  // bit flip in a data region RAM
  bit flip_valid;
  int unsigned flip_slice;
  region_mask_t flip_regions;  // regions that hold the target sub-block at the address
  int flip_probe = -1;  // a given RAM, or any that fits
  int unsigned flip_address;
  int unsigned flip_bit;
  bit flip_done;
  int flip_actor;

  function automatic int unsigned register_probe(string path, int unsigned width,
                                                 int unsigned depth, bit dual);
    int unsigned index;
    int unsigned slice;
    index = probe_count++;
    slice = Slices;
    for (int unsigned position = 0; position + 10 <= path.len(); position++) begin
      if (path.substr(position, position + 7) == "g_slice[") begin
        slice = int'(path.getc(position + 8)) - int'("0");
      end
    end
    probe_path[index] = path;
    probe_slice[index] = slice;
    probe_width[index] = width;
    probe_depth[index] = depth;
    probe_dual[index] = dual;
    probe_reads[index] = 0;
    probe_writes[index] = 0;
    probe_enables[index] = 0;
    probe_reads_base[index] = 0;
    probe_writes_base[index] = 0;
    probe_regions[index] = '1;
    return index;
  endfunction

  function automatic bit path_has(string path, string part);
    for (int unsigned position = 0; position + part.len() <= path.len(); position++) begin
      if (path.substr(position, position + part.len() - 1) == part) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit is_data_region(int unsigned index);
    return !probe_dual[index] && probe_width[index] == CodeWordBits &&
        probe_depth[index] == DataRegionDepth && path_has(probe_path[index], "u_data");
  endfunction

  function automatic bit is_tag_array(int unsigned index);
    return probe_dual[index] && probe_depth[index] == TbSets &&
        path_has(probe_path[index], "u_tagpipe");
  endfunction

  // Narrows the regions a data RAM can be from its writes and the recent install commands.
  function automatic void learn_region(int unsigned index, int unsigned address);
    region_mask_t possible;
    int unsigned  slice;
    slice = probe_slice[index];
    if (slice >= Slices) begin
      return;
    end
    possible = '0;
    for (int unsigned entry = 0; entry < recent_writes[slice].size(); entry++) begin
      recent_write_t recent;
      recent = recent_writes[slice][entry];
      if (recent.cycle + 3 >= cycle) begin
        for (int unsigned region = 0; region < Regions; region++) begin
          if (recent.mask[region] &&
              address == recent.set * RegionSlots + int'(recent.slots[region])) begin
            possible[region] = 1;
          end
        end
      end
    end
    if (possible != '0 && (probe_regions[index] & possible) != '0) begin
      probe_regions[index] &= possible;
    end
  endfunction

  // Counters restart when a slice finishes its reset initialization.
  function automatic void restart_activity(int unsigned slice);
    foreach (probe_slice[index]) begin
      if (probe_slice[index] == slice) begin
        probe_reads_base[index]  = probe_reads[index];
        probe_writes_base[index] = probe_writes[index];
      end
    end
    expected_region_reads[slice] = 0;
    expected_region_writes[slice] = 0;
    model_region_reads[slice] = 0;
    model_region_writes[slice] = 0;
    size_fallbacks[slice] = 0;
    prefetch_region_writes[slice] = 0;
    scrub_commands[slice] = 0;
    tagpipe_passes[slice] = 0;
    pass_kinds[slice] = '{0, 0, 0, 0};
  endfunction

  function automatic int unsigned shadow_rows(int unsigned slice);
    int unsigned found;
    found = 0;
    foreach (probe_slice[index]) begin
      if (probe_slice[index] == slice && (is_tag_row(index) || is_bptr_row(index))) begin
        found++;
      end
    end
    return found;
  endfunction

  function automatic int unsigned lru_rows(int unsigned slice);
    int unsigned found;
    found = 0;
    foreach (probe_slice[index]) begin
      found += int'(probe_slice[index] == slice && is_lru_row(index));
    end
    return found;
  endfunction

  // SRAM activity against the reference sizes of the lines that the data commands install and
  // read, the rows that scrub commands check and correct, and the tagpipe passes.
  function automatic void check_activity(int unsigned slice);
    int unsigned region_reads;
    int unsigned region_writes;
    int unsigned regions_found;
    int unsigned arrays_found;
    int unsigned in_flight_reads;
    int unsigned in_flight_writes;
`ifdef CF_NETLIST
    // A netlist has no RAM wrappers or slice wiring to probe, so the SRAM activity is not
    // checked there.
    $display("activity slice %0d: not checked on a netlist", slice);
    return;
`endif
    region_reads = 0;
    region_writes = 0;
    in_flight_reads = 0;
    in_flight_writes = 0;
    regions_found = 0;
    arrays_found = 0;
    foreach (probe_slice[index]) begin
      if (probe_slice[index] == slice) begin
        if (is_data_region(index)) begin
          regions_found++;
          region_reads += probe_reads[index] - probe_reads_base[index];
          region_writes += probe_writes[index] - probe_writes_base[index];
        end else if (is_tag_array(index)) begin
          arrays_found++;
          if (probe_reads[index] - probe_reads_base[index] != tagpipe_passes[slice]) begin
            fail($sformatf(
                 "slice %0d %s read %0d times for %0d tagpipe passes",
                 slice,
                 probe_path[index],
                 probe_reads[index] - probe_reads_base[index],
                 tagpipe_passes[slice]
                 ));
          end
        end
      end
    end
    if (regions_found != Regions) begin
      fail($sformatf("slice %0d has %0d data region RAMs", slice, regions_found));
    end
    if (arrays_found < 2) begin
      fail($sformatf("slice %0d has %0d set-indexed arrays in the tagpipe", slice, arrays_found));
    end
    if (lru_rows(slice) != 1) begin
      fail($sformatf("slice %0d has %0d LRU arrays, 1 expected", slice, lru_rows(slice)));
    end
    if (shadow_rows(slice) != 3) begin
      fail($sformatf(
           "slice %0d has %0d tag and back-pointer arrays for the shadow, 3 expected",
           slice,
           shadow_rows(
               slice
           )
           ));
    end
    // A scrub can still be running when the test ends, and the enables of a command come
    // a few cycles after it, so the commands of the last cycles may be missing.
    for (int index = 0; index < recent_activity[slice].size(); index++) begin
      if (recent_activity[slice][index].cycle + ActivityLag >= cycle) begin
        in_flight_reads += recent_activity[slice][index].reads;
        in_flight_writes += recent_activity[slice][index].writes;
      end
    end
    if (region_reads > model_region_reads[slice] ||
        region_reads + in_flight_reads < model_region_reads[slice]) begin
      fail($sformatf(
           "slice %0d region reads %0d, the reference sizes need %0d",
           slice,
           region_reads,
           model_region_reads[slice]
           ));
    end
    if (region_writes > model_region_writes[slice] ||
        region_writes + in_flight_writes < model_region_writes[slice]) begin
      fail($sformatf(
           "slice %0d region writes %0d, the reference sizes need %0d",
           slice,
           region_writes,
           model_region_writes[slice]
           ));
    end
    report_prefetch(slice);
    report_bypass(slice);
    $display("passes slice %0d: %0d requests, %0d installs, %0d maintenance, %0d scrub", slice,
             pass_kinds[slice][0], pass_kinds[slice][1], pass_kinds[slice][2],
             pass_kinds[slice][3]);
    $display(
        "activity slice %0d: passes %0d region reads %0d (commands %0d, %0d sized by command) writes %0d (commands %0d)",
        slice, tagpipe_passes[slice], region_reads, expected_region_reads[slice],
        size_fallbacks[slice], region_writes, expected_region_writes[slice]);
  endfunction

  function automatic void note_activity(int unsigned slice, int unsigned reads,
                                        int unsigned writes);
    command_activity_t activity;
    activity.cycle  = cycle;
    activity.reads  = reads;
    activity.writes = writes;
    recent_activity[slice].push_back(activity);
    while (recent_activity[slice][0].cycle + ActivityLag < cycle) begin
      void'(recent_activity[slice].pop_front());
    end
  endfunction

  function automatic void note_model_size(int unsigned slice, key_t key, int unsigned size);
    model_region_writes[slice] += size;
    model_size[slice][key] = size;
    if (size_pending[slice].exists(key)) begin
      size_pending[slice][key]--;
      if (size_pending[slice][key] == 0) begin
        size_pending[slice].delete(key);
      end
    end
  endfunction

  // A line read whose install has not been checked yet takes its size from the command. So
  // does one shortly after an install without a command, because that install changed the
  // size when it left T3 while a read queued before it may still be on its way.
  function automatic void note_line_read(int unsigned slice, key_t key, int unsigned command_size);
    bit recent_zero;
    recent_zero = zero_installed[slice].exists(key) &&
        cycle < zero_installed[slice][key] + ZeroWindow;
    if (model_size[slice].exists(key) && !size_pending[slice].exists(key) && !recent_zero) begin
      model_region_reads[slice] += model_size[slice][key];
    end else begin
      model_region_reads[slice] += command_size;
      size_fallbacks[slice]++;
    end
  endfunction

  // ARRAY SHADOW
  // Tag and back-pointer rows as the array write ports write them. A tag array holds eight
  // super-tags per row, super-tag 0 lowest, each with its line states (line 0 lowest) below
  // the tag. The decode is checked through the ownership invariant, so a wrong layout fails
  // loudly instead of miscounting.
  localparam int unsigned TagBits = TbLineAddrWidth - LineIndexWidth - TbSetWidth;
  localparam int unsigned LineStateBits = $bits(cf_tagpipe_pkg::line_state_t);
  localparam int unsigned TagEntryBits = TagBits + SuperLines * LineStateBits;
  localparam int unsigned HalfTags = SuperTags / 2;
  localparam int unsigned TagRowBits = HalfTags * TagEntryBits;
  localparam int unsigned BptrRowBits = SetSlots * (1 + WayWidth + LineIndexWidth);
  localparam int unsigned ArrayRowBits = 1024;
  localparam int unsigned OwnershipReportLimit = 20;
  localparam int BptrKind = 2;

  typedef struct {
    logic [TagBits-1:0] tag;
    cf_tagpipe_pkg::line_state_t state[SuperLines];
  } tag_entry_t;

  tag_entry_t tag_shadow[Slices][TbSets][SuperTags];
  int shadow_kind[int unsigned];  // per probe: tag array half, BptrKind, or -1
  cf_tagpipe_pkg::bptr_row_t bptr_shadow[Slices][TbSets];
  int unsigned shadow_written[Slices][int unsigned];  // set, edge of its last row write
  int unsigned array_removals[Slices];  // valid lines that left the tags
  int unsigned ownership_checks;
  int unsigned ownership_errors;

  function automatic int probe_digit(string path, string part);
    for (int unsigned position = 0; position + part.len() < path.len(); position++) begin
      if (path.substr(position, position + part.len() - 1) == part) begin
        return int'(path.getc(position + part.len())) - int'("0");
      end
    end
    return -1;
  endfunction

  function automatic bit is_tag_row(int unsigned index);
    return probe_dual[index] && probe_depth[index] == TbSets &&
        probe_width[index] == TagRowBits && probe_digit(probe_path[index], "g_tags[") >= 0;
  endfunction

  function automatic bit is_lru_row(int unsigned index);
    return probe_dual[index] && probe_depth[index] == TbSets && probe_width[index] == LruBits &&
        path_has(probe_path[index], "u_tagpipe");
  endfunction

  function automatic bit is_bptr_row(int unsigned index);
    return probe_dual[index] && probe_depth[index] == TbSets &&
        probe_width[index] == BptrRowBits && path_has(probe_path[index], "u_bptr");
  endfunction

  // Line state bits other than the valid bit and the size, such as dirty and prefetched.
  function automatic bit flags_differ(cf_tagpipe_pkg::line_state_t old_state,
                                      cf_tagpipe_pkg::line_state_t new_state);
    old_state.valid = 1'b0;
    old_state.size  = '0;
    new_state.valid = 1'b0;
    new_state.size  = '0;
    return old_state !== new_state;
  endfunction

  // A line has left the tags when it was valid and its super-tag now holds another tag or
  // its valid bit is clear.
  function automatic void on_array_write(int unsigned index, int unsigned set,
                                         logic [ArrayRowBits-1:0] data);
    int unsigned slice;
    if (!shadow_kind.exists(index)) begin
      shadow_kind[index] = is_tag_row(index) ? probe_digit(probe_path[index], "g_tags[") :
          is_bptr_row(index) ? BptrKind : -1;
    end
    slice = probe_slice[index];
    if (slice < Slices && is_lru_row(index)) begin
      note_lru_write(slice);
    end
    if (slice >= Slices || set >= TbSets || shadow_kind[index] < 0) begin
      return;
    end
    if (shadow_kind[index] != BptrKind) begin
      int unsigned half;
      int unsigned changed_lines;
      key_t flag_changes[$];
      half = int'(shadow_kind[index]);
      changed_lines = 0;
      for (int unsigned entry = 0; entry < HalfTags; entry++) begin
        logic [TagEntryBits-1:0] bits;
        tag_entry_t old_entry;
        tag_entry_t new_entry;
        int unsigned way;
        way = half * HalfTags + entry;
        bits = data[entry*TagEntryBits+:TagEntryBits];
        new_entry.tag = bits[SuperLines*LineStateBits+:TagBits];
        for (int unsigned line = 0; line < SuperLines; line++) begin
          new_entry.state[line] = bits[line*LineStateBits+:LineStateBits];
        end
        old_entry = tag_shadow[slice][set][way];
        for (int unsigned line = 0; line < SuperLines; line++) begin
          if (old_entry.state[line].valid === 1'b1 && !(new_entry.state[line].valid === 1'b1 &&
                                                         new_entry.tag === old_entry.tag)) begin
            array_removals[slice]++;
            note_removal(slice, key_of_tag(slice, old_entry.tag, set, line));
          end
          if (old_entry.state[line] !== new_entry.state[line]) begin
            changed_lines++;
          end
          if (old_entry.state[line].valid === 1'b1 && new_entry.state[line].valid === 1'b1 &&
              new_entry.tag === old_entry.tag &&
              new_entry.state[line].size === old_entry.state[line].size &&
              flags_differ(
                  old_entry.state[line], new_entry.state[line]
              )) begin
            flag_changes.push_back(key_of_tag(slice, old_entry.tag, set, line));
          end
        end
        tag_shadow[slice][set][way] = new_entry;
      end
      foreach (flag_changes[index]) begin
        on_flag_change(slice, flag_changes[index], changed_lines > 1);
      end
      shadow_written[slice][set] = cycle;
    end else begin
      bptr_shadow[slice][set] = data[BptrRowBits-1:0];
      shadow_written[slice][set] = cycle;
    end
  endfunction

  // EVENTS SEEN ON THE SLICE WIRING
  // The outcome of each pass, counted where it shows between the units, for the event counters.
  typedef enum int {
    SeenReadHit,  // read commands to a return slot
    SeenReadMiss,  // MSHR allocations for reads
    SeenReadMerge,  // reads that joined an MSHR entry
    SeenWriteHit,  // partial writes sourced from the cache, full writes installed over the line
    SeenWriteMiss,  // other partial write allocations, full writes installed as new lines
    SeenWriteMerge,  // writes that joined an MSHR entry
    SeenEviction,  // lines that left the tags in the array write of an install
    SeenRemoval,  // lines that left the tags in any other array write
    SeenForward,  // MSHR allocations sourced from the write-back buffer
    SeenForwardData,  // lines handed from the write-back buffer to an MSHR entry
    SeenFullWrite,  // full writes sent to the compressor
    SeenFullInstall,  // installs of full writes leaving T3
    SeenPfPass,  // prefetch passes granted at T0
    SeenPfIssued,  // MSHR allocations of prefetch passes
    SeenPfTrigger,  // demand allocations with source memory, each at most one trigger
    SeenPfLate,  // first joins of a prefetch MSHR entry
    SeenPfUseful,  // first demand hits on prefetched lines
    SeenPfUseless,  // prefetched lines that left the tags before a hit
    SeenPfUselessOpen,  // own older copies of a full write that hit a prefetched line
    SeenPfFailed,  // prefetch entries whose fill failed with no target joined
    SeenPfFailedOpen,  // of those, entries that a target joined after the failed fill
    SeenPfInstall,  // prefetch installs leaving T3
    SeenPfClear,  // tag-row writes that cleared the prefetched bit of a hit
    SeenBypass,  // candidate installs that left T3 bypassed
    SeenLowPriority,  // candidates placed at low priority
    SeenBypassPrefetch,  // of the bypassed installs, prefetch fills
    SeenBypassPeriod,  // candidates that needed a victim and were installed as the 32nd
    SeenCandidate,  // candidate installs leaving T3, by the testbench's own rule
    SeenCandidateUnsure,  // clean fills whose allocatable regions at T2 are not known
    SeenDecision,  // decisions of the bypass unit checked at the leave of their installs
    SeenLruAfterInstall,  // placed installs with an LRU row write in the next cycle
    SeenPlacedInstall,  // placed installs other than the low-priority ones
    SeenCount
  } seen_e;

  int unsigned seen[Slices][SeenCount];
  int unsigned downstream_busy;  // last cycle with a valid on any downstream channel
  key_t install_leaves[Slices][int unsigned];  // line of the install that left T3 in a cycle

  function automatic key_t key_of_tag(int unsigned slice, logic [TagBits-1:0] tag, int unsigned set,
                                      int unsigned line);
    tb_laddr_t laddr;
    laddr = {tag, TbSetWidth'(set), LineIndexWidth'(line)};
    return key_of_laddr(slice, laddr);
  endfunction

  // The rows of an install pass are written in the cycle after it leaves T3. Its own older
  // copy, dropped when the new one cannot be placed, is not a line removed to make room.
  function automatic void note_removal(int unsigned slice, key_t key);
    if (install_leaves[slice].exists(cycle - 1) && install_leaves[slice][cycle-1] != key) begin
      seen[slice][SeenEviction]++;
    end else begin
      seen[slice][SeenRemoval]++;
    end
    prefetch_removed(slice, key);
  endfunction

  // A line is cached when a super-tag of its set holds its tag and its valid bit.
  function automatic bit line_cached(int unsigned slice, key_t key);
    tb_laddr_t   laddr;
    int unsigned set;
    int unsigned line;
    laddr = {key[KeyWidth-1:SliceBits+LineIndexWidth], key[LineIndexWidth-1:0]};
    set   = int'(laddr[LineIndexWidth+:TbSetWidth]);
    line  = int'(laddr[LineIndexWidth-1:0]);
    for (int unsigned way = 0; way < SuperTags; way++) begin
      if (tag_shadow[slice][set][way].tag === laddr[TbLineAddrWidth-1-:TagBits] &&
          tag_shadow[slice][set][way].state[line].valid === 1'b1) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Every valid line owns exactly its size in slots, in distinct regions, and no slot is
  // owned by a line that the tags do not hold.
  function automatic void check_ownership(int unsigned slice, int unsigned set);
    int unsigned owned[SuperTags][SuperLines];
    region_mask_t regions[SuperTags][SuperLines];
    string problem;
    problem = "";
    ownership_checks++;
    for (int unsigned way = 0; way < SuperTags; way++) begin
      for (int unsigned line = 0; line < SuperLines; line++) begin
        owned[way][line]   = 0;
        regions[way][line] = '0;
      end
    end
    for (int unsigned slot = 0; slot < SetSlots; slot++) begin
      cf_tagpipe_pkg::bptr_t entry;
      entry = bptr_shadow[slice][set][slot];
      if (entry.valid === 1'b1) begin
        if (regions[entry.way][entry.line][slot/RegionSlots]) begin
          problem = $sformatf("line %0d.%0d owns two slots of region %0d", entry.way, entry.line,
                              slot / RegionSlots);
        end
        regions[entry.way][entry.line][slot/RegionSlots] = 1'b1;
        owned[entry.way][entry.line]++;
      end
    end
    for (int unsigned way = 0; way < SuperTags; way++) begin
      for (int unsigned line = 0; line < SuperLines; line++) begin
        cf_tagpipe_pkg::line_state_t state;
        state = tag_shadow[slice][set][way].state[line];
        if (state.valid === 1'b1 && owned[way][line] != int'(state.size)) begin
          problem = $sformatf(
              "line %0d.%0d has size %0d and owns %0d slots",
              way,
              line,
              state.size,
              owned[way][line]
          );
        end else if (state.valid !== 1'b1 && owned[way][line] != 0) begin
          problem = $sformatf("invalid line %0d.%0d owns %0d slots", way, line, owned[way][line]);
        end
      end
    end
    if (problem != "") begin
      ownership_errors++;
      if (ownership_errors <= OwnershipReportLimit) begin
        fail($sformatf("slice %0d set %0d ownership: %s", slice, set, problem));
      end else begin
        errors++;
      end
    end
  endfunction

  // Sets whose rows were written at an earlier edge, so that every array of the pass is in.
  function automatic void check_written_sets(int unsigned slice);
    int unsigned set;
    int unsigned done[$];
    if (shadow_written[slice].first(set) != 0) begin
      do begin
        if (shadow_written[slice][set] < cycle) begin
          check_ownership(slice, set);
          done.push_back(set);
        end
      end while (shadow_written[slice].next(
          set
      ) != 0);
    end
    foreach (done[index]) begin
      shadow_written[slice].delete(done[index]);
    end
  endfunction

  // PREFETCHED LINES
  // A line is marked prefetched by an install with the prefetch bit, and its first demand hit
  // or its removal ends the mark. The hit must bring exactly one tag-row write that changes
  // the flags of that line and nothing else. A read hit shows at its data command, which can
  // come before or after that row write, so either side waits for the other.
  typedef struct {
    bit flagged;
    int unsigned due;  // hits whose row write has not come
    int unsigned early;  // row writes whose hit has not been seen
    int unsigned removed_hits;  // hits still to come of a line that left after its row write
    int unsigned cycle;  // of the last change
  } prefetch_line_t;

  localparam int unsigned PrefetchSettle = 200;

  prefetch_line_t prefetch_lines[Slices][key_t];
  int unsigned prefetch_full_hit[Slices][key_t];  // cycle of a full write onto a marked line
  bit tagpipe_written[Slices][int unsigned];  // cycles with a write to a tagpipe array
  int unsigned prefetch_busy[Slices];  // last cycle with prefetch activity on the wiring
  int unsigned prefetch_open[Slices];  // prefetch MSHR entries still waiting for their fill

  function automatic prefetch_line_t prefetch_line(int unsigned slice, key_t key);
    prefetch_line_t entry;
    if (prefetch_lines[slice].exists(key)) begin
      return prefetch_lines[slice][key];
    end
    entry.flagged = 1'b0;
    entry.due = 0;
    entry.early = 0;
    entry.removed_hits = 0;
    entry.cycle = cycle;
    return entry;
  endfunction

  function automatic void store_prefetch_line(int unsigned slice, key_t key, prefetch_line_t entry);
    entry.cycle = cycle;
    if (!entry.flagged && entry.due == 0 && entry.early == 0 && entry.removed_hits == 0) begin
      prefetch_lines[slice].delete(key);
    end else begin
      prefetch_lines[slice][key] = entry;
    end
  endfunction

  // An install leaving T3. A full write that finds a marked line is its first hit, and its own
  // install clears the bit, so no extra row write is due.
  function automatic void prefetch_install_leave(int unsigned slice, key_t key, bit prefetch,
                                                 bit full_write, bit cached);
    prefetch_line_t entry;
    entry = prefetch_line(slice, key);
    if (prefetch) begin
      seen[slice][SeenPfInstall]++;
      prefetch_busy[slice] = cycle;
      if (cached) begin
        fail($sformatf("slice %0d prefetch install of %h while the tags hold the line", slice, key
             ));
      end
      entry.flagged = 1'b1;
    end else begin
      if (entry.flagged && full_write && cached) begin
        seen[slice][SeenPfUseful]++;
        prefetch_full_hit[slice][key] = cycle;
        if (entry.early > 0) begin
          entry.early--;
          seen[slice][SeenPfClear]++;
        end
      end
      entry.flagged = 1'b0;
    end
    store_prefetch_line(slice, key, entry);
  endfunction

  // A read hit or a partial write hit.
  function automatic void prefetch_demand_hit(int unsigned slice, key_t key);
    prefetch_line_t entry;
    if (!prefetch_lines[slice].exists(key)) begin
      return;
    end
    entry = prefetch_lines[slice][key];
    if (entry.flagged) begin
      seen[slice][SeenPfUseful]++;
      entry.flagged = 1'b0;
      if (entry.early > 0) begin
        entry.early--;
        seen[slice][SeenPfClear]++;
      end else begin
        entry.due++;
      end
    end else if (entry.removed_hits > 0) begin
      entry.removed_hits--;
      seen[slice][SeenPfUseful]++;
    end
    store_prefetch_line(slice, key, entry);
  endfunction

  // A row write that changes the flags of a valid line and keeps its tag and size. The rows of
  // an install of the line are its own.
  function automatic void on_flag_change(int unsigned slice, key_t key, bit other_changes);
    prefetch_line_t entry;
    bit hit_write;
    if (install_leaves[slice].exists(cycle - 1) && install_leaves[slice][cycle-1] == key) begin
      return;
    end
    if (!prefetch_lines[slice].exists(key)) begin
      return;
    end
    entry = prefetch_lines[slice][key];
    hit_write = 1'b1;
    if (entry.due > 0) begin
      entry.due--;
      seen[slice][SeenPfClear]++;
    end else if (entry.flagged) begin
      entry.early++;
    end else begin
      hit_write = 1'b0;
    end
    if (hit_write && other_changes) begin
      fail(
          $sformatf(
          "slice %0d row write that clears the prefetched bit of %h changes other lines", slice, key
          ));
    end
    store_prefetch_line(slice, key, entry);
  endfunction

  // A marked line that leaves the tags was never hit, unless its hit has written its row and
  // is still on its way to the data path.
  function automatic void prefetch_removed(int unsigned slice, key_t key);
    prefetch_line_t entry;
    if (prefetch_full_hit[slice].exists(key)) begin
      if (prefetch_full_hit[slice][key] + 1 == cycle && install_leaves[slice].exists(
              cycle - 1
          ) && install_leaves[slice][cycle-1] == key) begin
        seen[slice][SeenPfUselessOpen]++;
      end
      prefetch_full_hit[slice].delete(key);
    end
    if (!prefetch_lines[slice].exists(key)) begin
      return;
    end
    entry = prefetch_lines[slice][key];
    if (entry.flagged) begin
      entry.flagged = 1'b0;
      if (entry.early > 0) begin
        entry.early--;
        entry.removed_hits++;
        seen[slice][SeenPfClear]++;
      end else begin
        seen[slice][SeenPfUseless]++;
      end
    end
    store_prefetch_line(slice, key, entry);
  endfunction

  // Hits still without their row write, and row writes still without their hit, that are
  // older than the given age.
  function automatic int unsigned prefetch_unsettled(int unsigned slice, int unsigned age);
    int unsigned found;
    key_t key;
    found = 0;
    if (prefetch_lines[slice].first(key) != 0) begin
      do begin
        prefetch_line_t entry;
        entry = prefetch_lines[slice][key];
        if ((entry.due > 0 || entry.early > 0 || entry.removed_hits > 0) &&
            entry.cycle + age <= cycle) begin
          found++;
          if (found <= OwnershipReportLimit) begin
            fail($sformatf(
                 "slice %0d prefetched line %h: %0d hits without their tag-row write, %0d tag-row writes without a hit, %0d hits missing after its removal",
                 slice,
                 key,
                 entry.due,
                 entry.early,
                 entry.removed_hits
                 ));
          end
        end
      end while (prefetch_lines[slice].next(
          key
      ) != 0);
    end
    return found;
  endfunction

  function automatic void forget_prefetch(int unsigned slice);
    prefetch_lines[slice].delete();
    prefetch_full_hit[slice].delete();
    tagpipe_written[slice].delete();
    prefetch_open[slice] = 0;
  endfunction

  function automatic void note_tagpipe_write(int unsigned slice);
    int unsigned old;
    tagpipe_written[slice][cycle] = 1'b1;
    while (tagpipe_written[slice].first(
        old
    ) != 0 && old + 16 < cycle) begin
      tagpipe_written[slice].delete(old);
    end
  endfunction

  function automatic void report_prefetch(int unsigned slice);
    void'(prefetch_unsettled(slice, PrefetchSettle));
    if (seen[slice][SeenPfPass] != 0 || seen[slice][SeenPfInstall] != 0) begin
      $display(
          "prefetch slice %0d: %0d passes, %0d issued, %0d installs writing %0d sub-blocks, %0d first hits, %0d tag-row writes of first hits, %0d useless",
          slice, seen[slice][SeenPfPass], seen[slice][SeenPfIssued], seen[slice][SeenPfInstall],
          prefetch_region_writes[slice], seen[slice][SeenPfUseful], seen[slice][SeenPfClear],
          seen[slice][SeenPfUseless]);
    end
  endfunction

  // STORED BIT ERRORS
  // Flipped bits per data RAM word, cleared when the word is written, so that the ECC
  // counters can be predicted from the data commands.
  int unsigned damage[Slices][int unsigned];  // region x depth + word, bits flipped
  int unsigned ecc_expected[Slices][2];  // line reads and scrub passes: corrected, uncorrectable

  function automatic int unsigned damage_key(int unsigned region, int unsigned word);
    return region * DataRegionDepth + word;
  endfunction

  function automatic int unsigned damage_at(int unsigned slice, int unsigned region,
                                            int unsigned word);
    return damage[slice].exists(damage_key(region, word)) ?
        damage[slice][damage_key(region, word)] : 0;
  endfunction

  function automatic int probe_region(int unsigned index);
    for (int unsigned region = 0; region < Regions; region++) begin
      if (probe_regions[index] == region_mask_t'(1 << region)) begin
        return int'(region);
      end
    end
    return probe_digit(probe_path[index], "g_region[");
  endfunction

  function automatic void note_flip(int unsigned index, int unsigned word);
    int region;
    region = probe_region(index);
    if (region < 0) begin
      fail($sformatf("bit flipped in %s, whose region is unknown", probe_path[index]));
      return;
    end
    damage[probe_slice[index]][damage_key(region, word)] =
        damage_at(probe_slice[index], region, word) + 1;
  endfunction

  function automatic void count_ecc(int unsigned slice, int unsigned worst);
    if (worst >= 2) begin
      ecc_expected[slice][1]++;
    end else if (worst == 1) begin
      ecc_expected[slice][0]++;
    end
  endfunction

  // COMPRESSIBILITY-AWARE BYPASS
  // The testbench keeps its own view of the mode, the leader sets and the selector of each
  // slice. The selector is kept as the interval of values that the downstream reads allow,
  // which is one value while every read is known to count or not.
  localparam int unsigned LeaderBits = $clog2(TbCfg.LeaderSets);
  localparam int unsigned SelectorBits = LeaderBits + 4;
  localparam int unsigned SelectorTop = 2 ** SelectorBits - 1;
  localparam int unsigned SelectorMid = 2 ** (SelectorBits - 1);
  localparam int unsigned InstallEvery = 32;
  localparam int unsigned BypassSettle = 4;  // cycles around a register write with either value
  localparam int unsigned SetLsb = LineIndexWidth + SliceBits;  // of a key

  typedef enum int {
    SetFollower,
    SetNormalLeader,
    SetAwareLeader
  } set_kind_e;

  typedef enum int {
    ModeOff,
    ModeDueling,
    ModeAware
  } tb_bypass_mode_e;

  typedef enum int {
    BypassCoverBypass,
    BypassCoverLowPriority,
    BypassCoverPrefetch,
    BypassCoverPeriod,
    BypassCoverFree,
    BypassCoverTag,
    BypassCoverQuota
  } bypass_cover_e;

  // A move of a candidate from T2 into T3, as the bypass unit reports it.
  typedef struct {
    int unsigned cycle;
    bit bypass;
    bit low_priority;
    bit need_free;
    bit need_tag;
    bit need_quota;
    bit aware;
    int unsigned count;
    bit leader_normal;
    bit leader_aware;
  } bypass_move_t;

  tb_bypass_mode_e bypass_mode[Slices];  // as last written
  int unsigned bypass_min_size[Slices];
  tb_bypass_mode_e bypass_mode_before[Slices];  // before the last write
  int unsigned bypass_min_before[Slices];
  int unsigned bypass_ctrl_cycle[Slices];  // of the last write
  int unsigned selector_low[Slices];
  int unsigned selector_high[Slices];
  int unsigned selector_counted[Slices];  // reads that moved the prediction
  int unsigned selector_unsure[Slices];  // reads that may or may not have counted
  int unsigned install_count[Slices];  // candidates that needed a victim, modulo 32
  bypass_move_t bypass_moves[Slices][$];  // from the probe, not yet taken by the monitor
  int unsigned bypass_probes[Slices];  // probes bound into the bypass unit of each slice
  int unsigned bypass_selector_now[Slices];  // the unit's selector in the last cycle
  bit bypass_follower_now[Slices];
  bit lru_written[Slices][int unsigned];  // cycles with an LRU row write
  bypass_cover_e bypass_cover[Slices][$];  // decisions for the cover points

  function automatic int unsigned slice_of_path(string path);
    for (int unsigned position = 0; position + 10 <= path.len(); position++) begin
      if (path.substr(position, position + 7) == "g_slice[") begin
        return int'(path.getc(position + 8)) - int'("0");
      end
    end
    return Slices;
  endfunction

  function automatic int unsigned set_of_line(key_t key);
    return int'(key[SetLsb+:TbSetWidth]);
  endfunction

  // The leader rule of the architecture note: the top LeaderBits bits of the set index are the
  // constituency and the others the offset. The offset equal to the constituency marks a normal
  // leader, and the offset equal to its complement an aware leader.
  function automatic set_kind_e set_kind(int unsigned set);
    int unsigned offset_bits;
    int unsigned offset_ones;
    int unsigned constituency;
    int unsigned offset;
    offset_bits = TbSetWidth - LeaderBits;
    offset_ones = (1 << offset_bits) - 1;
    constituency = set >> offset_bits;
    offset = set & offset_ones;
    if (offset == constituency) begin
      return SetNormalLeader;
    end
    if (offset == (offset_ones ^ constituency)) begin
      return SetAwareLeader;
    end
    return SetFollower;
  endfunction

  function automatic int unsigned selector_step(int unsigned value, bit up);
    if (up) begin
      return value == SelectorTop ? value : value + 1;
    end
    return value == 0 ? 0 : value - 1;
  endfunction

  // A downstream read of a leader set counted under a mode. A read that surely counts moves
  // both ends of the interval, and one that may not count moves only the end it points at.
  function automatic void selector_count(int unsigned slice, key_t key, tb_bypass_mode_e mode,
                                         bit sure);
    set_kind_e kind;
    bit up;
    kind = set_kind(set_of_line(key));
    if (mode != ModeDueling || kind == SetFollower) begin
      return;
    end
    up = kind == SetNormalLeader;
    if (sure) begin
      selector_low[slice]  = selector_step(selector_low[slice], up);
      selector_high[slice] = selector_step(selector_high[slice], up);
      selector_counted[slice]++;
    end else begin
      if (up) begin
        selector_high[slice] = selector_step(selector_high[slice], 1'b1);
      end else begin
        selector_low[slice] = selector_step(selector_low[slice], 1'b0);
      end
      selector_unsure[slice]++;
    end
  endfunction

  // A write of BYPASS_CTRL, stored with the clamps of the interface note. Mode off holds the
  // selector at its midpoint and clears the count, and the other modes start from the value
  // held.
  function automatic void bypass_ctrl_write(int unsigned slice, logic [31:0] data);
    int unsigned min_size;
    bypass_mode_before[slice] = bypass_mode[slice];
    bypass_min_before[slice] = bypass_min_size[slice];
    bypass_mode[slice] = data[1:0] == 2'd3 ? ModeOff : tb_bypass_mode_e'(int'(data[1:0]));
    min_size = int'(data[6:4]);
    bypass_min_size[slice] = min_size == 0 ? 1 : min_size > RawSize ? RawSize : min_size;
    bypass_ctrl_cycle[slice] = cycle;
    if (bypass_mode[slice] == ModeOff) begin
      selector_low[slice]  = SelectorMid;
      selector_high[slice] = SelectorMid;
      install_count[slice] = 0;
    end
  endfunction

  function automatic void bypass_reset(int unsigned slice);
    bypass_mode[slice] = ModeOff;
    bypass_min_size[slice] = RawSize;
    bypass_mode_before[slice] = ModeOff;
    bypass_min_before[slice] = RawSize;
    selector_low[slice] = SelectorMid;
    selector_high[slice] = SelectorMid;
    install_count[slice] = 0;
    bypass_moves[slice].delete();
    lru_written[slice].delete();
  endfunction

  function automatic bit bypass_settled(int unsigned slice);
    return cycle > bypass_ctrl_cycle[slice] + BypassSettle;
  endfunction

  function automatic void note_lru_write(int unsigned slice);
    int unsigned old;
    lru_written[slice][cycle] = 1'b1;
    while (lru_written[slice].first(
        old
    ) != 0 && old + 16 < cycle) begin
      lru_written[slice].delete(old);
    end
  endfunction

  // Follower policy that the interval allows: 0 normal, 1 aware, -1 either.
  function automatic int follower_aware(tb_bypass_mode_e mode, int unsigned low, int unsigned high);
    if (mode == ModeAware) begin
      return 1;
    end
    if (mode == ModeOff) begin
      return 0;
    end
    if (low > SelectorMid) begin
      return 1;
    end
    if (high <= SelectorMid) begin
      return 0;
    end
    return -1;
  endfunction

  function automatic void report_bypass(int unsigned slice);
    if (seen[slice][SeenCandidate] != 0 || bypass_mode[slice] != ModeOff) begin
      $display(
          "bypass slice %0d: mode %s min size %0d, %0d candidates (%0d unsure of their regions), %0d decisions, %0d bypassed (%0d prefetch fills), %0d at low priority (%0d as the 32nd), selector %0d to %0d after %0d counted and %0d uncertain reads, LRU row written after %0d of %0d other placed installs",
          slice, bypass_mode[slice].name(), bypass_min_size[slice], seen[slice][SeenCandidate],
          seen[slice][SeenCandidateUnsure],
          seen[slice][SeenDecision], seen[slice][SeenBypass], seen[slice][SeenBypassPrefetch],
          seen[slice][SeenLowPriority], seen[slice][SeenBypassPeriod], selector_low[slice],
          selector_high[slice], selector_counted[slice], selector_unsure[slice],
          seen[slice][SeenLruAfterInstall], seen[slice][SeenPlacedInstall]);
    end
  endfunction

endpackage
