// APB register block, event counters and interrupt.
module cf_csr
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter int unsigned EventSources = 1,
    parameter int unsigned ErrSources = 1,
    parameter type err_log_t = logic,
    localparam int unsigned SliceIdWidth = slice_width_min1(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceIdWidth-1:0] slice_id_i,

    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [ApbDataWidth-1:0] apb_pwdata_i,
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o,

    output cf_ctrl_t   ctrl_o,
    input  cf_status_t status_i,

    input cf_events_t [EventSources-1:0] events_i,
    input logic       [  ErrSources-1:0] err_valid_i,
    input err_log_t   [  ErrSources-1:0] err_i,

    output logic irq_o
);

  `include "cf_typedef.svh"
  `CF_TYPEDEF_INDEX(Cfg)

  localparam int unsigned Counters = 24;
  localparam int unsigned CountWidth = 32;
  localparam int unsigned IrqBits = 5;
  localparam int unsigned WordAddrWidth = ApbAddrWidth - 2;
  localparam int unsigned LineAddrWidth = line_addr_width(Cfg);
  localparam int unsigned LowWidth = Cfg.SliceLsb - LineOffsetWidth;
  localparam int unsigned SourceCountWidth = index_width(EventSources + 1);
  localparam int unsigned EvictionSumWidth = index_width(
      EventSources * (2 ** EvictionLinesWidth - 1) + 1
  );
  localparam logic [31:0] IdValue = 32'h4346_534C;
  localparam logic [31:0] VersionValue = 32'h0000_0103;
  localparam logic [QuotaWidth-1:0] QuotaReset = QuotaWidth'(64 * Cfg.Sets);
  localparam degree_t PfTopDegree = 2'd2;
  localparam size_t BypassMinSizeReset = size_t'(RawSize);

  // Word offsets
  localparam logic [WordAddrWidth-1:0] RegId = 10'h000;
  localparam logic [WordAddrWidth-1:0] RegVersion = 10'h001;
  localparam logic [WordAddrWidth-1:0] RegCtrl = 10'h002;
  localparam logic [WordAddrWidth-1:0] RegStatus = 10'h003;
  localparam logic [WordAddrWidth-1:0] RegWbHigh = 10'h004;
  localparam logic [WordAddrWidth-1:0] RegWbLow = 10'h005;
  localparam logic [WordAddrWidth-1:0] RegWbAge = 10'h006;
  localparam logic [WordAddrWidth-1:0] RegScrubInterval = 10'h007;
  localparam logic [WordAddrWidth-1:0] RegQuota = 10'h008;  // four words
  localparam logic [WordAddrWidth-1:0] RegOccupancy = 10'h00C;  // four words
  localparam logic [WordAddrWidth-1:0] RegMaintCmd = 10'h010;
  localparam logic [WordAddrWidth-1:0] RegMaintStartLo = 10'h011;
  localparam logic [WordAddrWidth-1:0] RegMaintStartHi = 10'h012;
  localparam logic [WordAddrWidth-1:0] RegMaintEndLo = 10'h013;
  localparam logic [WordAddrWidth-1:0] RegMaintEndHi = 10'h014;
  localparam logic [WordAddrWidth-1:0] RegMaintStatus = 10'h015;
  localparam logic [WordAddrWidth-1:0] RegPowerCtrl = 10'h018;
  localparam logic [WordAddrWidth-1:0] RegPowerStatus = 10'h019;
  localparam logic [WordAddrWidth-1:0] RegIrqStatus = 10'h01C;
  localparam logic [WordAddrWidth-1:0] RegIrqEnable = 10'h01D;
  localparam logic [WordAddrWidth-1:0] RegErrAddrLo = 10'h020;
  localparam logic [WordAddrWidth-1:0] RegErrAddrHi = 10'h021;
  localparam logic [WordAddrWidth-1:0] RegErrInfo = 10'h022;
  localparam logic [WordAddrWidth-1:0] RegPfCtrl = 10'h024;
  localparam logic [WordAddrWidth-1:0] RegPfStatus = 10'h025;
  localparam logic [WordAddrWidth-1:0] RegBypassCtrl = 10'h026;
  localparam logic [WordAddrWidth-1:0] RegBypassStatus = 10'h027;
  localparam logic [WordAddrWidth-1:0] RegCntClear = 10'h03F;
  localparam logic [WordAddrWidth-1:0] RegCounter = 10'h040;  // twenty-two words

  // Counter indices, at offset 0x100 + 4 x index
  localparam int unsigned CntEviction = 5;
  localparam int unsigned CntPfUseless = 18;

  // Interrupt bits
  localparam int unsigned IrqEcc = 0;
  localparam int unsigned IrqWriteBack = 1;
  localparam int unsigned IrqFill = 2;
  localparam int unsigned IrqMaint = 3;
  localparam int unsigned IrqPower = 4;

  // APB ACCESS
  // The port answers only after the reset has been released for a cycle.
  logic ready_q;
  logic access;
  logic write;
  logic [WordAddrWidth-1:0] word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign apb_pready_o = ready_q;
  assign access = apb_psel_i && apb_penable_i && ready_q;
  assign write = access && apb_pwrite_i;
  assign word = apb_paddr_i[ApbAddrWidth-1:2];

  // Byte offsets within a word are ignored.
  logic unused_byte_offset;
  assign unused_byte_offset = ^apb_paddr_i[1:0];

  // CONTROL REGISTERS
  logic scrub_enable_q;
  logic [WbufMarkWidth-1:0] wbuf_high_q;
  logic [WbufMarkWidth-1:0] wbuf_low_q;
  logic [AgeWidth-1:0] wbuf_age_q;
  logic [ScrubIntervalWidth-1:0] scrub_interval_q;
  logic [Partitions-1:0][QuotaWidth-1:0] quota_q;
  maint_op_e maint_op_q;
  maint_scope_e maint_scope_q;
  part_t maint_part_q;
  logic [MaintAddrWidth-1:0] maint_start_q;
  logic [MaintAddrWidth-1:0] maint_end_q;
  logic maint_go_q;
  logic maint_done_q;
  region_mask_t power_down_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic pf_enable_q;
  logic [Partitions-1:0] pf_part_mask_q;
  degree_t pf_max_degree_q;
  threshold_t pf_low_q;
  threshold_t pf_high_q;
  degree_t pf_max_degree_write;
  bypass_mode_e bypass_mode_q;
  size_t bypass_min_size_q;
  bypass_mode_e bypass_mode_write;
  size_t bypass_min_size_write;
  logic go_request;

  // A new command is ignored while one is running; operation 3 is not defined.
  assign go_request = write && word == RegMaintCmd && apb_pwdata_i[31] &&
      !status_i.maint_busy && !maint_go_q && apb_pwdata_i[1:0] != 2'd3;

  // A maximum degree of 3 is stored as 2.
  assign pf_max_degree_write = apb_pwdata_i[5:4] > PfTopDegree ? PfTopDegree : apb_pwdata_i[5:4];

  // Bypass mode 3 is stored as off, and the minimum size is kept within 1 to 4 sub-blocks.
  always_comb begin
    case (apb_pwdata_i[1:0])
      2'd1: bypass_mode_write = BypassDueling;
      2'd2: bypass_mode_write = BypassAware;
      default: bypass_mode_write = BypassOff;
    endcase
    if (apb_pwdata_i[6:4] == '0) begin
      bypass_min_size_write = size_t'(1);
    end else if (apb_pwdata_i[6:4] > size_t'(RawSize)) begin
      bypass_min_size_write = size_t'(RawSize);
    end else begin
      bypass_min_size_write = apb_pwdata_i[6:4];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_enable_q    <= 1'b0;
      wbuf_high_q       <= WbufMarkWidth'(12);
      wbuf_low_q        <= WbufMarkWidth'(4);
      wbuf_age_q        <= AgeWidth'(4096);
      scrub_interval_q  <= '0;
      quota_q           <= {Partitions{QuotaReset}};
      maint_op_q        <= MaintClean;
      maint_scope_q     <= ScopeAddress;
      maint_part_q      <= '0;
      maint_start_q     <= '0;
      maint_end_q       <= '0;
      maint_go_q        <= 1'b0;
      maint_done_q      <= 1'b0;
      power_down_q      <= '0;
      irq_enable_q      <= '0;
      pf_enable_q       <= 1'b0;
      pf_part_mask_q    <= '1;
      pf_max_degree_q   <= PfTopDegree;
      pf_low_q          <= ThresholdWidth'(8);
      pf_high_q         <= ThresholdWidth'(32);
      bypass_mode_q     <= BypassOff;
      bypass_min_size_q <= BypassMinSizeReset;
    end else begin
      maint_go_q <= go_request || (maint_go_q && !status_i.maint_busy);
      if (write && word == RegCtrl) scrub_enable_q <= apb_pwdata_i[0];
      if (write && word == RegWbHigh) wbuf_high_q <= apb_pwdata_i[WbufMarkWidth-1:0];
      if (write && word == RegWbLow) wbuf_low_q <= apb_pwdata_i[WbufMarkWidth-1:0];
      if (write && word == RegWbAge) wbuf_age_q <= apb_pwdata_i[AgeWidth-1:0];
      if (write && word == RegScrubInterval) begin
        scrub_interval_q <= apb_pwdata_i[ScrubIntervalWidth-1:0];
      end
      for (int unsigned part = 0; part < Partitions; part++) begin
        if (write && word == RegQuota + WordAddrWidth'(part)) begin
          quota_q[part] <= apb_pwdata_i[QuotaWidth-1:0];
        end
      end
      if (write && word == RegMaintCmd && !status_i.maint_busy && !maint_go_q) begin
        maint_op_q    <= maint_op_e'(apb_pwdata_i[1:0]);
        maint_scope_q <= maint_scope_e'(apb_pwdata_i[5:4]);
        maint_part_q  <= apb_pwdata_i[9:8];
      end
      if (write && word == RegMaintStartLo) maint_start_q[31:0] <= {apb_pwdata_i[31:6], 6'b0};
      if (write && word == RegMaintStartHi) maint_start_q[63:32] <= apb_pwdata_i;
      if (write && word == RegMaintEndLo) maint_end_q[31:0] <= {apb_pwdata_i[31:6], 6'b0};
      if (write && word == RegMaintEndHi) maint_end_q[63:32] <= apb_pwdata_i;
      if (status_i.maint_done) begin
        maint_done_q <= 1'b1;
      end else if (write && word == RegMaintStatus && apb_pwdata_i[1]) begin
        maint_done_q <= 1'b0;
      end
      if (write && word == RegPowerCtrl) power_down_q <= {apb_pwdata_i[3:1], 1'b0};
      if (write && word == RegIrqEnable) irq_enable_q <= apb_pwdata_i[IrqBits-1:0];
      if (write && word == RegPfCtrl) begin
        pf_enable_q     <= apb_pwdata_i[0];
        pf_max_degree_q <= pf_max_degree_write;
        pf_part_mask_q  <= apb_pwdata_i[8+:Partitions];
        pf_low_q        <= apb_pwdata_i[16+:ThresholdWidth];
        pf_high_q       <= apb_pwdata_i[24+:ThresholdWidth];
      end
      if (write && word == RegBypassCtrl) begin
        bypass_mode_q     <= bypass_mode_write;
        bypass_min_size_q <= bypass_min_size_write;
      end
    end
  end

  always_comb begin
    ctrl_o                 = '0;
    ctrl_o.wbuf_high       = wbuf_high_q;
    ctrl_o.wbuf_low        = wbuf_low_q;
    ctrl_o.wbuf_age        = wbuf_age_q;
    ctrl_o.scrub_enable    = scrub_enable_q;
    ctrl_o.scrub_interval  = scrub_interval_q;
    ctrl_o.quota           = quota_q;
    ctrl_o.maint_go        = maint_go_q;
    ctrl_o.maint_op        = maint_op_q;
    ctrl_o.maint_scope     = maint_scope_q;
    ctrl_o.maint_part      = maint_part_q;
    ctrl_o.maint_start     = maint_start_q;
    ctrl_o.maint_end       = maint_end_q;
    ctrl_o.power_down      = power_down_q;
    ctrl_o.pf_enable       = pf_enable_q;
    ctrl_o.pf_part_mask    = pf_part_mask_q;
    ctrl_o.pf_max_degree   = pf_max_degree_q;
    ctrl_o.pf_low          = pf_low_q;
    ctrl_o.pf_high         = pf_high_q;
    ctrl_o.bypass_mode     = bypass_mode_q;
    ctrl_o.bypass_min_size = bypass_min_size_q;
  end

  // ERROR LOG
  // The first error since the log was cleared is kept; of errors in the same
  // cycle the one with the lowest kind wins.
  logic err_any;
  err_log_t err_pick;
  logic err_valid_q;
  err_kind_e err_kind_q;
  logic [MaintAddrWidth-1:0] err_addr_q;
  logic [MaintAddrWidth-1:0] err_addr;

  always_comb begin
    err_any  = 1'b0;
    err_pick = '0;
    for (int unsigned source = 0; source < ErrSources; source++) begin
      if (err_valid_i[source] && (!err_any || err_i[source].kind < err_pick.kind)) begin
        err_any  = 1'b1;
        err_pick = err_i[source];
      end
    end
  end

  // System address of the failing line, slice-select bits restored.
  if (Cfg.SliceWidth > 0) begin : g_sliced
    assign err_addr = MaintAddrWidth'({
      err_pick.laddr[LineAddrWidth-1:LowWidth],
      slice_id_i[Cfg.SliceWidth-1:0],
      err_pick.laddr[LowWidth-1:0],
      LineOffsetWidth'(0)
    });
  end else begin : g_single
    logic unused_slice;
    assign unused_slice = ^slice_id_i;
    assign err_addr = MaintAddrWidth'({err_pick.laddr, LineOffsetWidth'(0)});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_kind_q  <= ErrEccUncorrectable;
      err_addr_q  <= '0;
    end else if (!err_valid_q && err_any) begin
      err_valid_q <= 1'b1;
      err_kind_q  <= err_pick.kind;
      err_addr_q  <= err_addr;
    end else if (write && word == RegErrInfo && apb_pwdata_i[0]) begin
      err_valid_q <= 1'b0;
      err_kind_q  <= ErrEccUncorrectable;
      err_addr_q  <= '0;
    end
  end

  // INTERRUPTS
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_status_q;

  always_comb begin
    irq_set = '0;
    for (int unsigned source = 0; source < ErrSources; source++) begin
      if (err_valid_i[source]) begin
        case (err_i[source].kind)
          ErrEccUncorrectable: irq_set[IrqEcc] = 1'b1;
          ErrWriteBack: irq_set[IrqWriteBack] = 1'b1;
          ErrFill: irq_set[IrqFill] = 1'b1;
          default: ;
        endcase
      end
    end
    irq_set[IrqMaint] = status_i.maint_done;
    irq_set[IrqPower] = status_i.power_done;
  end

  logic [IrqBits-1:0] irq_clear;

  assign irq_clear = write && word == RegIrqStatus ? apb_pwdata_i[IrqBits-1:0] : '0;

  // A new event wins over a clear written in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_o <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_o <= |(irq_status_q & irq_enable_q);
    end
  end

  // EVENT COUNTERS
  // Several units may report the same event in one cycle, so each counter adds
  // the number of pulses. A clear wins over a same-cycle event.
  logic [Counters-1:0][CountWidth-1:0] counter_q;
  logic [Counters-1:0][SourceCountWidth-1:0] pulses;
  logic [Counters-1:0][SourceCountWidth-1:0] pulses_q;
  logic [EvictionSumWidth-1:0] eviction_lines;
  logic [EvictionSumWidth-1:0] eviction_lines_q;
  logic [EvictionSumWidth-1:0] useless_lines;
  logic [EvictionSumWidth-1:0] useless_lines_q;
  logic [EventSources-1:0] unused_eviction_pulse;
  logic counter_clear;

  assign counter_clear = write && word == RegCntClear && apb_pwdata_i[0];

  // One bit per counter in offset order. CNT_EVICTION and CNT_PF_USELESS add lines instead
  // of the passes that removed them.
  logic [EventSources-1:0][Counters-1:0] counted;

  for (genvar source = 0; source < EventSources; source++) begin : g_counted
    assign counted[source] = {
      events_i[source].atomic_error,
      events_i[source].atomic_performed,
      events_i[source].low_priority,
      events_i[source].bypass,
      events_i[source].pf_failed,
      1'b0,
      events_i[source].pf_late,
      events_i[source].pf_useful,
      events_i[source].pf_dropped,
      events_i[source].pf_issued,
      events_i[source].illegal_request,
      events_i[source].down_write_error,
      events_i[source].down_read_error,
      events_i[source].ecc_uncorrectable,
      events_i[source].ecc_corrected,
      events_i[source].merge,
      events_i[source].forward,
      events_i[source].writeback,
      1'b0,
      events_i[source].fill,
      events_i[source].write_miss,
      events_i[source].write_hit,
      events_i[source].read_miss,
      events_i[source].read_hit
    };
    assign unused_eviction_pulse[source] = events_i[source].eviction;
  end

  always_comb begin
    pulses = '0;
    eviction_lines = '0;
    useless_lines = '0;
    for (int unsigned source = 0; source < EventSources; source++) begin
      for (int unsigned index = 0; index < Counters; index++) begin
        pulses[index] = pulses[index] + SourceCountWidth'(counted[source][index]);
      end
      eviction_lines = eviction_lines + EvictionSumWidth'(events_i[source].eviction_lines);
      useless_lines  = useless_lines + EvictionSumWidth'(events_i[source].pf_useless);
    end
  end

  // Pulse counts are registered before the adders, because some events are decoded from
  // upstream inputs in the same cycle. Counts of the clearing cycle are dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulses_q <= '0;
      eviction_lines_q <= '0;
      useless_lines_q <= '0;
      counter_q <= '0;
    end else if (counter_clear) begin
      pulses_q <= '0;
      eviction_lines_q <= '0;
      useless_lines_q <= '0;
      counter_q <= '0;
    end else begin
      pulses_q <= pulses;
      eviction_lines_q <= eviction_lines;
      useless_lines_q <= useless_lines;
      for (int unsigned index = 0; index < Counters; index++) begin
        counter_q[index] <= counter_q[index] + CountWidth'(pulses_q[index]);
      end
      counter_q[CntEviction]  <= counter_q[CntEviction] + CountWidth'(eviction_lines_q);
      counter_q[CntPfUseless] <= counter_q[CntPfUseless] + CountWidth'(useless_lines_q);
    end
  end

  // READ DATA
  localparam int unsigned CounterIndexWidth = index_width(Counters);
  localparam int unsigned CounterViews = 2 ** CounterIndexWidth;

  logic mapped;
  logic [ApbDataWidth-1:0] read_data;
  logic [WordAddrWidth-1:0] counter_word;
  logic [WordAddrWidth-1:0] read_word_q;

  // The read mux selects with the address registered in the cycle before, which APB holds
  // from the setup phase into the access phase. No path then runs from the address to the
  // read data, and the registers read are still those of the access cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_word_q <= '0;
    end else begin
      read_word_q <= word;
    end
  end

  // Padded to a power of two so that every index value selects an entry
  logic [CounterViews-1:0][CountWidth-1:0] counter_view;

  assign counter_word = read_word_q - RegCounter;

  // Busy also while a GO is held
  logic maint_busy;
  assign maint_busy = status_i.maint_busy || maint_go_q;

  // The range check above the index uses the full word.
  logic unused_counter_word;
  assign unused_counter_word = ^counter_word[WordAddrWidth-1:CounterIndexWidth];

  for (genvar index = 0; index < CounterViews; index++) begin : g_counter_view
    if (index < Counters) begin : g_counter
      assign counter_view[index] = counter_q[index];
    end else begin : g_pad
      assign counter_view[index] = '0;
    end
  end

  always_comb begin
    mapped = 1'b1;
    read_data = '0;
    case (read_word_q)
      RegId: read_data = IdValue;
      RegVersion: read_data = VersionValue;
      RegCtrl: read_data[0] = scrub_enable_q;
      RegStatus: read_data[2:0] = {status_i.power_busy, maint_busy, status_i.init_done};
      RegWbHigh: read_data[WbufMarkWidth-1:0] = wbuf_high_q;
      RegWbLow: read_data[WbufMarkWidth-1:0] = wbuf_low_q;
      RegWbAge: read_data[AgeWidth-1:0] = wbuf_age_q;
      RegScrubInterval: read_data[ScrubIntervalWidth-1:0] = scrub_interval_q;
      RegMaintCmd: begin
        read_data[1:0] = maint_op_q;
        read_data[5:4] = maint_scope_q;
        read_data[9:8] = maint_part_q;
        read_data[31]  = maint_busy;
      end
      RegMaintStartLo: read_data = maint_start_q[31:0];
      RegMaintStartHi: read_data = maint_start_q[63:32];
      RegMaintEndLo: read_data = maint_end_q[31:0];
      RegMaintEndHi: read_data = maint_end_q[63:32];
      RegMaintStatus: read_data[1:0] = {maint_done_q, maint_busy};
      RegPowerCtrl: read_data[3:0] = power_down_q;
      RegPowerStatus: read_data[4:0] = {status_i.power_busy, status_i.regions_off};
      RegIrqStatus: read_data[IrqBits-1:0] = irq_status_q;
      RegIrqEnable: read_data[IrqBits-1:0] = irq_enable_q;
      RegErrAddrLo: read_data = err_addr_q[31:0];
      RegErrAddrHi: read_data = err_addr_q[63:32];
      RegErrInfo: read_data[5:0] = {err_kind_q, 3'b000, err_valid_q};
      RegPfCtrl: begin
        read_data[0] = pf_enable_q;
        read_data[5:4] = pf_max_degree_q;
        read_data[8+:Partitions] = pf_part_mask_q;
        read_data[16+:ThresholdWidth] = pf_low_q;
        read_data[24+:ThresholdWidth] = pf_high_q;
      end
      RegPfStatus: read_data[1:0] = status_i.pf_degree;
      RegBypassCtrl: begin
        read_data[1:0] = bypass_mode_q;
        read_data[6:4] = bypass_min_size_q;
      end
      RegBypassStatus: begin
        read_data[SelectorFieldWidth-1:0] = status_i.bypass_selector;
        read_data[16] = status_i.bypass_follower_aware;
      end
      RegCntClear: read_data = '0;
      default: begin
        if (read_word_q >= RegQuota && read_word_q < RegQuota + WordAddrWidth'(Partitions)) begin
          read_data[QuotaWidth-1:0] = quota_q[read_word_q[1:0]];
        end else if (read_word_q >= RegOccupancy &&
                     read_word_q < RegOccupancy + WordAddrWidth'(Partitions)) begin
          read_data[QuotaWidth-1:0] = status_i.occupancy[read_word_q[1:0]];
        end else if (read_word_q >= RegCounter &&
                     read_word_q < RegCounter + WordAddrWidth'(Counters)) begin
          read_data = counter_view[counter_word[CounterIndexWidth-1:0]];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  assign apb_prdata_o  = access && !apb_pwrite_i ? read_data : '0;
  assign apb_pslverr_o = access && !mapped;

  // ASSERTIONS
`ifndef SYNTHESIS
  apb_setup_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i);

  apb_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_psel_i && !apb_penable_i |=> $stable(
      apb_paddr_i
  ) && $stable(
      apb_pwrite_i
  ));

  read_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> read_word_q == word);

  go_single_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_go_q && status_i.maint_busy |=> !maint_go_q);

  power_zero_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !power_down_q[0]);

  pf_degree_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_max_degree_q <= PfTopDegree);

  bypass_mode_defined_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bypass_mode_q inside {BypassOff, BypassDueling, BypassAware});

  bypass_min_size_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bypass_min_size_q >= size_t'(1) && bypass_min_size_q <= size_t'(RawSize));

  bypass_mode_three_off_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write && word == RegBypassCtrl && apb_pwdata_i[1:0] == 2'd3 |=> bypass_mode_q == BypassOff);
`endif

endmodule
