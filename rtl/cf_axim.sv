// Downstream AXI4 master with the read queue.
module cf_axim
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type fill_req_t = logic,
    parameter type fill_beat_t = logic,
    parameter type wb_req_t = logic,
    parameter type wb_rsp_t = logic,
    localparam int unsigned DnIdWidth = Cfg.DnIdWidth,
    localparam int unsigned AddrWidth = Cfg.AddrWidth,
    localparam int unsigned SliceIdWidth = slice_width_min1(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceIdWidth-1:0] slice_id_i,

    input  logic       rd_req_valid_i,
    output logic       rd_req_ready_o,
    input  fill_req_t  rd_req_i,
    output logic       rd_beat_valid_o,
    input  logic       rd_beat_ready_i,
    output fill_beat_t rd_beat_o,

    input  logic    wr_valid_i,
    output logic    wr_ready_o,
    input  wb_req_t wr_i,
    output logic    wr_rsp_valid_o,
    output wb_rsp_t wr_rsp_o,

    output logic read_queue_empty_o,

    output logic [DnIdWidth-1:0] m_axi_awid_o,
    output logic [AddrWidth-1:0] m_axi_awaddr_o,
    output logic [7:0] m_axi_awlen_o,
    output logic [2:0] m_axi_awsize_o,
    output logic [1:0] m_axi_awburst_o,
    output logic [3:0] m_axi_awcache_o,
    output logic [2:0] m_axi_awprot_o,
    output logic m_axi_awvalid_o,
    input logic m_axi_awready_i,
    output logic [BeatBits-1:0] m_axi_wdata_o,
    output logic [BeatBytes-1:0] m_axi_wstrb_o,
    output logic m_axi_wlast_o,
    output logic m_axi_wvalid_o,
    input logic m_axi_wready_i,
    input logic [DnIdWidth-1:0] m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i,
    input logic m_axi_bvalid_i,
    output logic m_axi_bready_o,
    output logic [DnIdWidth-1:0] m_axi_arid_o,
    output logic [AddrWidth-1:0] m_axi_araddr_o,
    output logic [7:0] m_axi_arlen_o,
    output logic [2:0] m_axi_arsize_o,
    output logic [1:0] m_axi_arburst_o,
    output logic [3:0] m_axi_arcache_o,
    output logic [2:0] m_axi_arprot_o,
    output logic m_axi_arvalid_o,
    input logic m_axi_arready_i,
    input logic [DnIdWidth-1:0] m_axi_rid_i,
    input logic [BeatBits-1:0] m_axi_rdata_i,
    input logic [1:0] m_axi_rresp_i,
    input logic m_axi_rlast_i,
    input logic m_axi_rvalid_i,
    output logic m_axi_rready_o,

    output cf_events_t events_o
);

  localparam int unsigned LineAddrWidth = line_addr_width(Cfg);
  localparam int unsigned MshrWidth = index_width(Cfg.Mshrs);
  localparam int unsigned TrackerWidth = index_width(Cfg.WbufTrackers);
  localparam int unsigned BeatQueue = 2;
  localparam int unsigned WriteQueue = 2;
  localparam int unsigned ReadCountWidth = $clog2(Cfg.ReadQueue + 1);
  localparam int unsigned BeatCountWidth = $clog2(BeatQueue + 1);
  localparam int unsigned WriteCountWidth = $clog2(WriteQueue + 1);
  localparam logic [7:0] LineBurstLen = 8'd1;  // two beats
  // Normal non-cacheable bufferable, unprivileged secure data access.
  localparam logic [3:0] DownCache = 4'b0011;
  localparam logic [2:0] DownProt = 3'b000;

  // SYSTEM ADDRESS
  // The slice-select bits go back in at SliceLsb, above the in-line offset.
  function automatic logic [AddrWidth-1:0] system_address(logic [LineAddrWidth-1:0] laddr,
                                                          logic [SliceIdWidth-1:0] slice_id);
    logic [AddrWidth-1:0] address;
    address = AddrWidth'({laddr, LineOffsetWidth'(0)});
    if (Cfg.SliceWidth > 0) begin
      address = ((address >> Cfg.SliceLsb) << (Cfg.SliceLsb + Cfg.SliceWidth))
              | (AddrWidth'(slice_id) << Cfg.SliceLsb)
              | (address & ((AddrWidth'(1) << Cfg.SliceLsb) - 1'b1));
    end
    return address;
  endfunction

  // READ QUEUE
  // The MSHR offers its reads from a register, so they enter the queue directly.
  logic                           read_head_valid;
  fill_req_t                      read_head;
  logic      [ReadCountWidth-1:0] read_count;

  cf_fifo #(
      .Depth (Cfg.ReadQueue),
      .data_t(fill_req_t)
  ) u_read_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_req_valid_i),
      .in_ready_o (rd_req_ready_o),
      .in_data_i  (rd_req_i),
      .out_valid_o(read_head_valid),
      .out_ready_i(m_axi_arready_i),
      .out_data_o (read_head),
      .count_o    (read_count)
  );

  assign read_queue_empty_o = read_count == '0;

  assign m_axi_arvalid_o = read_head_valid;
  assign m_axi_arid_o = DnIdWidth'(read_head.mshr);
  assign m_axi_araddr_o = system_address(read_head.laddr, slice_id_i);
  assign m_axi_arlen_o = LineBurstLen;
  assign m_axi_arsize_o = SizeBeat;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arcache_o = DownCache;
  assign m_axi_arprot_o = DownProt;

  // ACTIVE AFTER RESET
  // R and B are refused until the first cycle after reset, so no response is taken while
  // the state behind it is held.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // READ DATA
  // A short queue keeps RREADY off the path through the MSHR to ingress.
  fill_beat_t beat_in;
  logic [BeatCountWidth-1:0] beat_count;
  logic beat_space;

  assign beat_in.mshr  = MshrWidth'(m_axi_rid_i);
  assign beat_in.data  = m_axi_rdata_i;
  assign beat_in.error = m_axi_rresp_i[1];
  assign beat_in.last  = m_axi_rlast_i;

  cf_fifo #(
      .Depth (BeatQueue),
      .data_t(fill_beat_t)
  ) u_beat_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_rvalid_i && active_q),
      .in_ready_o (beat_space),
      .in_data_i  (beat_in),
      .out_valid_o(rd_beat_valid_o),
      .out_ready_i(rd_beat_ready_i),
      .out_data_o (rd_beat_o),
      .count_o    (beat_count)
  );

  // First-beat errors, so a failed line is counted once
  logic [Cfg.Mshrs-1:0] beat_error_q;
  logic                 r_handshake;
  logic                 read_error_line;

  assign m_axi_rready_o = beat_space && active_q;
  assign r_handshake = m_axi_rvalid_i && m_axi_rready_o;
  assign read_error_line = r_handshake && m_axi_rlast_i &&
      (m_axi_rresp_i[1] || beat_error_q[beat_in.mshr]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_error_q <= '0;
    end else if (r_handshake) begin
      beat_error_q[beat_in.mshr] <= !m_axi_rlast_i && m_axi_rresp_i[1];
    end
  end

  // WRITE QUEUE
  logic    write_head_valid;
  logic    write_pop;
  wb_req_t write_head;
  logic [WriteCountWidth-1:0] write_count;
  logic    address_sent_q;
  logic    upper_beat_q;
  logic    data_sent_q;
  logic    aw_handshake;
  logic    w_handshake;

  cf_fifo #(
      .Depth (WriteQueue),
      .data_t(wb_req_t)
  ) u_write_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_valid_i),
      .in_ready_o (wr_ready_o),
      .in_data_i  (wr_i),
      .out_valid_o(write_head_valid),
      .out_ready_i(write_pop),
      .out_data_o (write_head),
      .count_o    (write_count)
  );

  assign aw_handshake = m_axi_awvalid_o && m_axi_awready_i;
  assign w_handshake = m_axi_wvalid_o && m_axi_wready_i;
  assign write_pop = write_head_valid && (address_sent_q || aw_handshake) &&
      (data_sent_q || (w_handshake && upper_beat_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      address_sent_q <= 1'b0;
      upper_beat_q   <= 1'b0;
      data_sent_q    <= 1'b0;
    end else if (write_pop) begin
      address_sent_q <= 1'b0;
      upper_beat_q   <= 1'b0;
      data_sent_q    <= 1'b0;
    end else begin
      if (aw_handshake) begin
        address_sent_q <= 1'b1;
      end
      if (w_handshake) begin
        upper_beat_q <= 1'b1;
        data_sent_q  <= upper_beat_q;
      end
    end
  end

  assign m_axi_awvalid_o = write_head_valid && !address_sent_q;
  assign m_axi_awid_o = DnIdWidth'(write_head.tracker);
  assign m_axi_awaddr_o = system_address(write_head.laddr, slice_id_i);
  assign m_axi_awlen_o = LineBurstLen;
  assign m_axi_awsize_o = SizeBeat;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awcache_o = DownCache;
  assign m_axi_awprot_o = DownProt;

  assign m_axi_wvalid_o = write_head_valid && !data_sent_q;
  assign m_axi_wdata_o = upper_beat_q ? write_head.line[BeatBits+:BeatBits]
                                      : write_head.line[0+:BeatBits];
  assign m_axi_wstrb_o = upper_beat_q ? write_head.strb[BeatBytes+:BeatBytes]
                                      : write_head.strb[0+:BeatBytes];
  assign m_axi_wlast_o = upper_beat_q;

  // WRITE RESPONSES
  logic    rsp_valid_q;
  wb_rsp_t rsp_q;

  assign m_axi_bready_o = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= m_axi_bvalid_i && m_axi_bready_o;
      if (m_axi_bvalid_i && m_axi_bready_o) begin
        rsp_q.tracker <= TrackerWidth'(m_axi_bid_i);
        rsp_q.error   <= m_axi_bresp_i[1];
      end
    end
  end

  assign wr_rsp_valid_o = rsp_valid_q;
  assign wr_rsp_o = rsp_q;

  // EVENTS
  logic read_error_q;
  logic write_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_error_q  <= 1'b0;
      write_error_q <= 1'b0;
    end else begin
      read_error_q  <= read_error_line;
      write_error_q <= m_axi_bvalid_i && m_axi_bready_o && m_axi_bresp_i[1];
    end
  end

  always_comb begin
    events_o = '0;
    events_o.down_read_error = read_error_q;
    events_o.down_write_error = write_error_q;
  end

  logic unused_counts;
  assign unused_counts = ^{beat_count, write_count, m_axi_rresp_i[0], m_axi_bresp_i[0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(
      m_axi_arid_o
  ) && $stable(
      m_axi_araddr_o
  ));

  aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(
      m_axi_awid_o
  ) && $stable(
      m_axi_awaddr_o
  ));

  w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(
      m_axi_wdata_o
  ) && $stable(
      m_axi_wstrb_o
  ) && $stable(
      m_axi_wlast_o
  ));

  r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_rvalid_i && !m_axi_rready_o |=> m_axi_rvalid_i && $stable(
      m_axi_rid_i
  ) && $stable(
      m_axi_rdata_i
  ) && $stable(
      m_axi_rresp_i
  ) && $stable(
      m_axi_rlast_i
  ));

  r_id_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_rvalid_i |-> 32'(m_axi_rid_i) < Cfg.Mshrs);

  b_id_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_bvalid_i |-> 32'(m_axi_bid_i) < Cfg.WbufTrackers);

  rd_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_i && !rd_req_ready_o |=> rd_req_valid_i && $stable(
      rd_req_i
  ));

  wr_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i && !wr_ready_o |=> wr_valid_i && $stable(
      wr_i
  ));

  rd_beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_beat_valid_o && !rd_beat_ready_i |=> rd_beat_valid_o && $stable(
      rd_beat_o
  ));

  ids_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    DnIdWidth >= MshrWidth && DnIdWidth >= TrackerWidth);
`endif

endmodule
