// Region SRAM control, SECDED and read data routing.
module cf_data
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type dcmd_t = logic,
    parameter type ret_t = logic,
    parameter type mshr_data_t = logic,
    parameter type wbuf_data_t = logic,
    parameter type dec_ctx_t = logic,
    parameter type maint_op_t = logic,
    parameter type err_log_t = logic,
    localparam int unsigned EntryWidth = index_width(Cfg.CompEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  dcmd_valid_i,
    output logic  dcmd_ready_o,
    input  dcmd_t dcmd_i,

    output logic  [EntryWidth-1:0] comp_rd_entry_o,
    input  line_t                  comp_rd_stream_i,
    input  line_t                  comp_rd_line_i,
    output logic                   comp_release_valid_o,
    output logic  [EntryWidth-1:0] comp_release_entry_o,

    output logic                             dec_valid_o,
    input  logic                             dec_ready_i,
    output logic     [MaxCompressedBits-1:0] dec_stream_o,
    output size_t                            dec_size_o,
    output dec_ctx_t                         dec_ctx_o,
    input  logic                             dec_out_valid_i,
    input  beat_t                            dec_out_data_i,
    input  logic                             dec_out_malformed_i,
    input  dec_ctx_t                         dec_out_ctx_i,
    input  logic                             dec_line_valid_i,
    input  line_t                            dec_line_i,
    input  logic                             dec_line_malformed_i,
    input  dec_ctx_t                         dec_line_ctx_i,

    output logic       ret_valid_o,
    output ret_t       ret_o,
    output logic       mshr_valid_o,
    output mshr_data_t mshr_o,
    output logic       wbuf_valid_o,
    output wbuf_data_t wbuf_o,

    output logic      ecc_inv_valid_o,
    input  logic      ecc_inv_ready_i,
    output maint_op_t ecc_inv_o,
    output logic      scrub_done_o,     // the row of a scrub command has been checked

    input  region_mask_t region_off_i,

    output logic       err_valid_o,
    output err_log_t   err_o,
    output cf_events_t events_o
);

  `include "cf_typedef.svh"
  `CF_TYPEDEF_INDEX(Cfg)

  localparam int unsigned RegionDepth = Cfg.Sets * RegionSlots;
  localparam int unsigned RegionAddrWidth = index_width(RegionDepth);
  localparam int unsigned Horizon = 8;  // output reservation window in cycles

  // Cycles from the command handshake to each use of a shared resource.
  localparam int unsigned RetRawOffset = 2;
  localparam int unsigned DecInOffset = 2;
  localparam int unsigned DecOutOffset = 5;
  localparam int unsigned LineRawOffset = 3;
  localparam int unsigned LineDecOffset = 7;

  typedef logic [SubBlockBits-1:0] sub_block_t;
  typedef logic [CodeWordBits-1:0] code_word_t;
  typedef logic [Regions-1:0][RegionWidth-1:0] region_sel_t;
  typedef logic [Horizon-1:0] horizon_t;

  // Region holding sub-block k of a line placed in mask, and the inverse.
  function automatic region_sel_t region_of_block(region_mask_t mask);
    region_sel_t sel;
    logic [RegionWidth:0] count;
    sel   = '0;
    count = '0;
    for (int unsigned region = 0; region < Regions; region++) begin
      if (mask[region]) begin
        sel[count[RegionWidth-1:0]] = RegionWidth'(region);
        count = count + 1'b1;
      end
    end
    return sel;
  endfunction

  function automatic region_sel_t block_of_region(region_mask_t mask);
    region_sel_t pos;
    logic [RegionWidth:0] count;
    pos   = '0;
    count = '0;
    for (int unsigned region = 0; region < Regions; region++) begin
      pos[region] = count[RegionWidth-1:0];
      if (mask[region]) count = count + 1'b1;
    end
    return pos;
  endfunction

  function automatic horizon_t bit_at(int unsigned offset);
    return horizon_t'(1) << offset;
  endfunction

  // ACCEPT STAGE
  logic is_read;
  logic is_compressed;
  logic is_write;
  logic is_scrub;
  logic is_wb_comp;
  logic scrub_hold;
  horizon_t ret_busy_q;
  horizon_t dec_busy_q;
  horizon_t mshr_busy_q;
  horizon_t wbuf_busy_q;
  horizon_t ret_need;
  horizon_t dec_need;
  horizon_t mshr_need;
  horizon_t wbuf_need;
  logic conflict;
  logic accept;

  assign is_read = dcmd_i.kind == DcRead;
  assign is_compressed = is_read && dcmd_i.size != '0 && dcmd_i.size != size_t'(RawSize);
  assign is_write = dcmd_i.kind == DcWrite;
  assign is_scrub = dcmd_i.kind == DcScrub;
  assign is_wb_comp = dcmd_i.kind == DcWbFromComp;

  always_comb begin
    ret_need  = '0;
    dec_need  = '0;
    mshr_need = '0;
    wbuf_need = '0;
    if (is_read && is_compressed) begin
      dec_need = bit_at(DecInOffset);
      case (dcmd_i.sink)
        SinkReturn: ret_need = bit_at(DecOutOffset) | bit_at(DecOutOffset + 1);
        SinkMshr: mshr_need = bit_at(LineDecOffset);
        SinkWbuf: wbuf_need = bit_at(LineDecOffset);
        default: ;
      endcase
    end else if (is_read) begin
      case (dcmd_i.sink)
        SinkReturn: ret_need = bit_at(RetRawOffset);
        SinkMshr: mshr_need = bit_at(LineRawOffset);
        SinkWbuf: wbuf_need = bit_at(LineRawOffset);
        default: ;
      endcase
    end else if (is_wb_comp) begin
      wbuf_need = bit_at(LineRawOffset);
    end
  end

  assign conflict = |(ret_need & ret_busy_q) || |(dec_need & dec_busy_q) ||
      |(mshr_need & mshr_busy_q) || |(wbuf_need & wbuf_busy_q);
  assign dcmd_ready_o = !scrub_hold && !conflict;
  assign accept = dcmd_valid_i && dcmd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_busy_q  <= '0;
      dec_busy_q  <= '0;
      mshr_busy_q <= '0;
      wbuf_busy_q <= '0;
    end else begin
      ret_busy_q  <= (ret_busy_q | (accept ? ret_need : '0)) >> 1;
      dec_busy_q  <= (dec_busy_q | (accept ? dec_need : '0)) >> 1;
      mshr_busy_q <= (mshr_busy_q | (accept ? mshr_need : '0)) >> 1;
      wbuf_busy_q <= (wbuf_busy_q | (accept ? wbuf_need : '0)) >> 1;
    end
  end

  // Compressor entries are read in the handshake cycle and released at once.
  assign comp_rd_entry_o = dcmd_i.entry;
  assign comp_release_valid_o = accept && (is_write || is_wb_comp);
  assign comp_release_entry_o = dcmd_i.entry;

  // ACCESS STAGE
  logic acc_valid_q;
  dcmd_t acc_cmd_q;
  line_t acc_data_q;
  region_sel_t acc_block_q;
  region_sel_t acc_region_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
    end else begin
      acc_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      acc_cmd_q    <= dcmd_i;
      acc_data_q   <= is_wb_comp ? comp_rd_line_i : comp_rd_stream_i;
      acc_block_q  <= block_of_region(dcmd_i.mask);
      acc_region_q <= region_of_block(dcmd_i.mask);
    end
  end

  // Scrub write-back of corrected codewords, two cycles after the read.
  logic scrub_write_q;
  region_mask_t scrub_fix_q;
  logic [RegionAddrWidth-1:0] scrub_addr_q;
  code_word_t [Regions-1:0] scrub_code_q;
  logic chk_valid_q;
  dcmd_t chk_cmd_q;

  assign scrub_hold = (acc_valid_q && acc_cmd_q.kind == DcScrub) ||
      (chk_valid_q && chk_cmd_q.kind == DcScrub);

  logic [Regions-1:0] ram_en;
  logic [Regions-1:0] ram_we;
  logic [Regions-1:0][RegionAddrWidth-1:0] ram_addr;
  code_word_t [Regions-1:0] ram_wdata;
  code_word_t [Regions-1:0] ram_rdata;

  for (genvar region = 0; region < Regions; region++) begin : g_region
    sub_block_t block;
    code_word_t code;
    logic region_clk;

    assign block = acc_data_q[acc_block_q[region]*SubBlockBits+:SubBlockBits];

    cf_secded_enc u_enc (
        .data_i(block),
        .code_o(code)
    );

    always_comb begin
      ram_en[region] = 1'b0;
      ram_we[region] = 1'b0;
      ram_addr[region] = {acc_cmd_q.set, acc_cmd_q.slots[region]};
      ram_wdata[region] = code;
      if (acc_cmd_q.poison) begin
        ram_wdata[region][CodeWordBits-1-:2] = ~code[CodeWordBits-1-:2];
      end
      if (scrub_write_q) begin
        ram_en[region] = scrub_fix_q[region];
        ram_we[region] = scrub_fix_q[region];
        ram_addr[region] = scrub_addr_q;
        ram_wdata[region] = scrub_code_q[region];
      end else if (acc_valid_q && acc_cmd_q.mask[region]) begin
        ram_en[region] = acc_cmd_q.kind != DcWbFromComp;
        ram_we[region] = acc_cmd_q.kind == DcWrite;
      end
    end

    cf_clock_gate u_region_gate (
        .clk_i    (clk_i),
        .en_i     (!region_off_i[region]),
        .test_en_i(1'b0),
        .clk_o    (region_clk)
    );

    cf_ram_1rw #(
        .Depth(RegionDepth),
        .Width(CodeWordBits)
    ) u_region_ram (
        .clk_i  (region_clk),
        .en_i   (ram_en[region]),
        .we_i   (ram_we[region]),
        .addr_i (ram_addr[region]),
        .wdata_i(ram_wdata[region]),
        .rdata_o(ram_rdata[region]),
        .pd_i   (region_off_i[region])
    );
  end

  // CHECK STAGE
  line_t chk_wb_line_q;
  region_sel_t chk_region_q;
  sub_block_t [Regions-1:0] fixed_block;
  code_word_t [Regions-1:0] fixed_code;
  logic [Regions-1:0] single_error;
  logic [Regions-1:0] double_error;
  logic [Regions-1:0][cf_secded_pkg::CheckWidth-1:0] unused_syndrome;
  logic chk_read;
  logic chk_scrub;
  logic chk_compressed;
  logic chk_corrected;
  logic chk_uncorrectable;
  line_t chk_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q <= 1'b0;
    end else begin
      chk_valid_q <= acc_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_valid_q) begin
      chk_cmd_q     <= acc_cmd_q;
      chk_region_q  <= acc_region_q;
      chk_wb_line_q <= acc_data_q;
    end
  end

  for (genvar region = 0; region < Regions; region++) begin : g_check
    cf_secded_dec u_dec (
        .code_i        (ram_rdata[region]),
        .code_o        (fixed_code[region]),
        .data_o        (fixed_block[region]),
        .syndrome_o    (unused_syndrome[region]),
        .single_error_o(single_error[region]),
        .double_error_o(double_error[region])
    );
  end

  assign chk_read = chk_valid_q && chk_cmd_q.kind == DcRead;
  assign chk_scrub = chk_valid_q && chk_cmd_q.kind == DcScrub;
  assign chk_compressed = chk_cmd_q.size != '0 && chk_cmd_q.size != size_t'(RawSize);
  assign chk_corrected = (chk_read || chk_scrub) && |(single_error & chk_cmd_q.mask);
  assign chk_uncorrectable = (chk_read || chk_scrub) && |(double_error & chk_cmd_q.mask);

  // Gather sub-block k from the k-th lowest region; a zero line has no sub-block.
  always_comb begin
    chk_line = '0;
    for (int unsigned block = 0; block < RawSize; block++) begin
      if (size_t'(block) < chk_cmd_q.size) begin
        chk_line[block*SubBlockBits+:SubBlockBits] = fixed_block[chk_region_q[block]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_write_q <= 1'b0;
      scrub_fix_q   <= '0;
    end else begin
      scrub_write_q <= chk_scrub && |(single_error & chk_cmd_q.mask);
      scrub_fix_q   <= single_error & chk_cmd_q.mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (chk_scrub) begin
      scrub_addr_q <= {chk_cmd_q.set, chk_cmd_q.slots[0]};
      scrub_code_q <= fixed_code;
    end
  end

  // Raw and zero lines reach the return buffer straight from the decoders.
  // The choice is decoded one stage early, because the slot it selects sets the return
  // buffer's straight start and order list update in the same cycle.
  logic ret_raw;
  logic ret_raw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_raw_q <= 1'b0;
    end else begin
      ret_raw_q <= acc_valid_q && acc_cmd_q.kind == DcRead && acc_cmd_q.sink == SinkReturn
          && (acc_cmd_q.size == '0 || acc_cmd_q.size == size_t'(RawSize));
    end
  end

  assign ret_raw = ret_raw_q;

  // Compressed lines enter the decompressor in the check cycle.
  assign dec_valid_o = chk_read && chk_compressed;
  assign dec_stream_o = chk_line[MaxCompressedBits-1:0];
  assign dec_size_o = chk_cmd_q.size;

  always_comb begin
    dec_ctx_o       = '0;
    dec_ctx_o.sink  = chk_cmd_q.sink;
    dec_ctx_o.rslot = chk_cmd_q.rslot;
    dec_ctx_o.mshr  = chk_cmd_q.mshr;
    dec_ctx_o.wbuf  = chk_cmd_q.wbuf;
    dec_ctx_o.laddr = chk_cmd_q.laddr;
    dec_ctx_o.dirty = chk_cmd_q.dirty;
    dec_ctx_o.error = chk_uncorrectable;
  end

  // Placement of compressed reads, kept beside the decompressor for the
  // invalidation request of a clean line whose stream turns out malformed.
  typedef struct packed {
    region_mask_t  mask;
    region_slots_t slots;
  } place_t;

  place_t [DecOutOffset-DecInOffset-1:0] place_q;

  always_ff @(posedge clk_i) begin
    place_q[0] <= '{mask: chk_cmd_q.mask, slots: chk_cmd_q.slots};
    for (int unsigned stage = 1; stage < DecOutOffset - DecInOffset; stage++) begin
      place_q[stage] <= place_q[stage-1];
    end
  end

  // DECOMPRESSED OUTPUT
  // The first half of one line and the whole of the line before it can arrive together.
  logic  dec_error;
  logic  dec_line_error;
  beat_t dec_upper;
  logic  dec_line_mshr;
  logic  dec_line_wbuf;

  assign dec_error = dec_out_ctx_i.error || dec_out_malformed_i;
  assign dec_line_error = dec_line_ctx_i.error || dec_line_malformed_i;
  assign dec_upper = dec_line_i[BeatBits+:BeatBits];
  assign dec_line_mshr = dec_line_valid_i && dec_line_ctx_i.sink == SinkMshr;
  assign dec_line_wbuf = dec_line_valid_i && dec_line_ctx_i.sink == SinkWbuf;

  always_comb begin
    ret_valid_o = 1'b0;
    ret_o = '0;
    if (ret_raw) begin
      ret_valid_o  = 1'b1;
      ret_o.rslot  = chk_cmd_q.rslot;
      ret_o.halves = 2'b11;
      ret_o.line   = chk_line;
      ret_o.error  = chk_uncorrectable;
    end else if (dec_out_valid_i && dec_out_ctx_i.sink == SinkReturn) begin
      ret_valid_o  = 1'b1;
      ret_o.rslot  = dec_out_ctx_i.rslot;
      ret_o.halves = 2'b01;
      ret_o.line   = {dec_out_data_i, dec_out_data_i};
      ret_o.error  = dec_error;
    end else if (dec_line_valid_i && dec_line_ctx_i.sink == SinkReturn) begin
      ret_valid_o  = 1'b1;
      ret_o.rslot  = dec_line_ctx_i.rslot;
      ret_o.halves = 2'b10;
      ret_o.line   = {dec_upper, dec_upper};
      ret_o.error  = dec_line_error;
    end
  end

  // LINE OUTPUTS
  logic  line_valid;
  sink_e line_sink;
  line_t line_data;
  logic  line_error;

  always_comb begin
    line_valid = 1'b0;
    line_sink  = SinkNone;
    line_data  = chk_line;
    line_error = chk_uncorrectable;
    if (chk_valid_q && chk_cmd_q.kind == DcWbFromComp) begin
      line_valid = 1'b1;
      line_sink  = SinkWbuf;
      line_data  = chk_wb_line_q;
      line_error = 1'b0;
    end else if (chk_read && !chk_compressed && chk_cmd_q.sink != SinkReturn) begin
      line_valid = 1'b1;
      line_sink  = chk_cmd_q.sink;
    end
  end

  logic mshr_valid_q;
  logic wbuf_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_valid_q <= 1'b0;
      wbuf_valid_q <= 1'b0;
    end else begin
      mshr_valid_q <= (line_valid && line_sink == SinkMshr) || dec_line_mshr;
      wbuf_valid_q <= (line_valid && line_sink == SinkWbuf) || dec_line_wbuf;
    end
  end

  // Each output loads only the line meant for it, because a decompressed line for one
  // sink can finish in the cycle that a raw line leaves the check stage for another.
  always_ff @(posedge clk_i) begin
    if (dec_line_mshr) begin
      mshr_o.mshr  <= dec_line_ctx_i.mshr;
      mshr_o.line  <= dec_line_i;
      mshr_o.error <= dec_line_error;
    end else if (line_valid && line_sink == SinkMshr) begin
      mshr_o.mshr  <= chk_cmd_q.mshr;
      mshr_o.line  <= line_data;
      mshr_o.error <= line_error;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_line_wbuf) begin
      wbuf_o.wbuf  <= dec_line_ctx_i.wbuf;
      wbuf_o.line  <= dec_line_i;
      wbuf_o.error <= dec_line_error;
    end else if (line_valid && line_sink == SinkWbuf) begin
      wbuf_o.wbuf  <= chk_cmd_q.wbuf;
      wbuf_o.line  <= line_data;
      wbuf_o.error <= line_error;
    end
  end

  assign mshr_valid_o = mshr_valid_q;
  assign wbuf_valid_o = wbuf_valid_q;

  // INVALIDATION OF CLEAN LINES
  // The check stage asks for up to one line per region (a raw read uses lane 0, a scrub row
  // one lane per failing owner), and the decompressor output for one more line.
  localparam int unsigned InvLanes = Regions + 1;

  typedef struct packed {
    laddr_t laddr;
    region_mask_t mask;
    region_slots_t slots;
  } inv_req_t;

  logic inv_raw;
  logic inv_dec;
  region_mask_t scrub_bad;
  logic [InvLanes-1:0] inv_push;
  inv_req_t [InvLanes-1:0] inv_req;
  inv_req_t inv_head;

  assign inv_raw = chk_read && !chk_compressed && chk_cmd_q.sink != SinkWbuf &&
      chk_uncorrectable && !chk_cmd_q.dirty;
  assign inv_dec = dec_out_valid_i && dec_out_ctx_i.sink != SinkWbuf &&
      dec_error && !dec_out_ctx_i.dirty;
  assign scrub_bad = chk_scrub ? (double_error & chk_cmd_q.mask) : '0;

  // One request per owner. A line whose slot k fails in several regions is named once, with
  // every failing region, by the lowest of them.
  always_comb begin
    for (int unsigned region = 0; region < Regions; region++) begin
      inv_push[region] = scrub_bad[region] && chk_cmd_q.owner[region].clean;
      inv_req[region].laddr = laddr_t'({
        chk_cmd_q.owner[region].tag, chk_cmd_q.set, chk_cmd_q.owner[region].line
      });
      inv_req[region].mask = '0;
      inv_req[region].slots = chk_cmd_q.slots;
      for (int unsigned other = 0; other < Regions; other++) begin
        if (scrub_bad[other] && chk_cmd_q.owner[other].clean &&
            chk_cmd_q.owner[other].tag == chk_cmd_q.owner[region].tag &&
            chk_cmd_q.owner[other].line == chk_cmd_q.owner[region].line) begin
          inv_req[region].mask[other] = 1'b1;
          if (other < region) inv_push[region] = 1'b0;
        end
      end
    end

    if (inv_raw) begin
      inv_push[0] = 1'b1;
      inv_req[0]  = '{laddr: chk_cmd_q.laddr, mask: chk_cmd_q.mask, slots: chk_cmd_q.slots};
    end

    inv_push[Regions] = inv_dec;
    inv_req[Regions] = '{
        laddr: dec_out_ctx_i.laddr,
        mask: place_q[DecOutOffset-DecInOffset-1].mask,
        slots: place_q[DecOutOffset-DecInOffset-1].slots
    };
  end

  cf_inv_queue #(
      .Depth (cf_tagpipe_pkg::EccQueueDepth),
      .Lanes (InvLanes),
      .data_t(inv_req_t)
  ) u_inv_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (inv_push),
      .data_i     (inv_req),
      .out_valid_o(ecc_inv_valid_o),
      .out_ready_i(ecc_inv_ready_i),
      .out_data_o (inv_head)
  );

  always_comb begin
    ecc_inv_o       = '0;
    ecc_inv_o.kind  = TpEccInvalidate;
    ecc_inv_o.laddr = inv_head.laddr;
    ecc_inv_o.set   = inv_head.laddr[LineIndexWidth+:$bits(set_t)];
    ecc_inv_o.mask  = inv_head.mask;
    ecc_inv_o.slots = inv_head.slots;
  end

  assign scrub_done_o = chk_scrub;

  // ERROR LOG AND EVENTS
  logic dec_fault;
  assign dec_fault = dec_out_valid_i && dec_error;

  always_comb begin
    err_valid_o = 1'b0;
    err_o = '0;
    err_o.kind = ErrEccUncorrectable;
    if (dec_fault) begin
      err_valid_o = 1'b1;
      err_o.laddr = dec_out_ctx_i.laddr;
    end else if (chk_uncorrectable && !(chk_read && chk_compressed)) begin
      err_valid_o = 1'b1;
      err_o.laddr = chk_cmd_q.laddr;
    end
  end

  always_comb begin
    events_o = '0;
    events_o.ecc_corrected = chk_corrected && !chk_uncorrectable;
    // A stream that fails its check bits usually decodes as malformed too, and counts once.
    events_o.ecc_uncorrectable = chk_uncorrectable ||
        (dec_out_valid_i && dec_out_malformed_i && !dec_out_ctx_i.error);
  end

  // Fields the data path does not need, and signals read only by the assertions.
  logic unused_cmd;
  assign unused_cmd = ^{
    chk_cmd_q.entry, chk_cmd_q.part, chk_cmd_q.poison, chk_cmd_q.kind[0], dec_ready_i, is_scrub,
    dec_out_ctx_i.mshr, dec_out_ctx_i.wbuf, dec_line_ctx_i.laddr, dec_line_ctx_i.dirty
  };

  // ASSERTIONS
`ifndef SYNTHESIS

  dcmd_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dcmd_valid_i && !dcmd_ready_o |=> dcmd_valid_i && $stable(
      dcmd_i
  ));

  dec_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid_o |-> dec_ready_i);

  off_region_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && dcmd_i.kind != DcWbFromComp |-> (dcmd_i.mask & region_off_i) == '0);

  read_size_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && is_read |-> $countones(
      dcmd_i.mask
  ) == int'(dcmd_i.size));

  // Victim reads never ask for an invalidation, which the ECC queue bound relies on.
  victim_read_dirty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && is_read && dcmd_i.sink == SinkWbuf |-> dcmd_i.dirty);

  scrub_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && is_scrub |-> dcmd_i.slots[0] == dcmd_i.slots[1] &&
      dcmd_i.slots[0] == dcmd_i.slots[2] && dcmd_i.slots[0] == dcmd_i.slots[3]);

  one_return_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      {
        ret_raw,
        dec_out_valid_i && dec_out_ctx_i.sink == SinkReturn,
        dec_line_valid_i && dec_line_ctx_i.sink == SinkReturn
      }
  ) <= 1);

  ret_raw_early_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ret_raw == (chk_read && !chk_compressed && chk_cmd_q.sink == SinkReturn));

  one_line_out_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(line_valid && dec_line_valid_i && dec_line_ctx_i.sink == line_sink));

  dec_pairs_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_out_valid_i |=> dec_line_valid_i);

  // Both halves of a line carry its error flag, also when another line's first half is out.
  dec_halves_agree_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dec_line_valid_i |-> dec_line_error == $past(
      dec_error
  ));
`endif

endmodule
