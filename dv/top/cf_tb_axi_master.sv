// Request queues are updated with blocking calls on the clock edge.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module cf_tb_axi_master
  import cf_pkg::*;
  import cf_tb_pkg::*;
#(
    parameter int unsigned IdWidth   = 8,
    parameter int unsigned AddrWidth = 40
) (
    input logic clk_i,
    input logic rst_ni,

    output logic [IdWidth-1:0] awid_o,
    output logic [AddrWidth-1:0] awaddr_o,
    output logic [7:0] awlen_o,
    output logic [2:0] awsize_o,
    output logic [1:0] awburst_o,
    output logic awlock_o,
    output logic [AxiUserWidth-1:0] awuser_o,
    output logic [AtopWidth-1:0] awatop_o,
    output logic awvalid_o,
    input logic awready_i,
    output logic [BeatBits-1:0] wdata_o,
    output logic [BeatBytes-1:0] wstrb_o,
    output logic wlast_o,
    output logic wvalid_o,
    input logic wready_i,
    input logic [IdWidth-1:0] bid_i,
    input logic [1:0] bresp_i,
    input logic bvalid_i,
    output logic bready_o,
    output logic [IdWidth-1:0] arid_o,
    output logic [AddrWidth-1:0] araddr_o,
    output logic [7:0] arlen_o,
    output logic [2:0] arsize_o,
    output logic [1:0] arburst_o,
    output logic arlock_o,
    output logic [AxiUserWidth-1:0] aruser_o,
    output logic arvalid_o,
    input logic arready_i,
    input logic [IdWidth-1:0] rid_i,
    input logic [BeatBits-1:0] rdata_i,
    input logic [1:0] rresp_i,
    input logic rlast_i,
    input logic rvalid_i,
    output logic rready_o
);

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [AddrWidth-1:0] address;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [AxiUserWidth-1:0] user;
    logic [AtopWidth-1:0] atop;
  } request_t;

  typedef struct packed {
    beat_t data;
    logic [BeatBytes-1:0] strb;
    logic last;
  } w_beat_t;

  request_t ar_queue[$];
  request_t aw_queue[$];
  w_beat_t aw_beats[$];  // beats of queued AWs, in order
  w_beat_t w_queue[$];  // beats whose AW was accepted
  int unsigned issued_reads;
  int unsigned issued_writes;

  // REQUEST TASKS
  task automatic read(input int unsigned id, input addr_t address, input int unsigned len = 1,
                      input logic [1:0] burst = BurstIncr, input logic [2:0] size = SizeBeat,
                      input int unsigned user = 0, input bit lock = 0);
    request_t request;
    request.id = IdWidth'(id);
    request.address = address;
    request.len = 8'(len);
    request.size = size;
    request.burst = burst;
    request.lock = lock;
    request.user = AxiUserWidth'(user);
    request.atop = '0;
    ar_queue.push_back(request);
    issued_reads++;
  endtask

  // Beat b carries the half of data and strb that the burst puts there.
  task automatic write(input int unsigned id, input addr_t address, input line_t data,
                       input strb_t strb, input int unsigned len = 1,
                       input logic [1:0] burst = BurstIncr, input logic [2:0] size = SizeBeat,
                       input int unsigned user = 0, input bit lock = 0);
    request_t request;
    w_beat_t  beat;
    request.id = IdWidth'(id);
    request.address = address;
    request.len = 8'(len);
    request.size = size;
    request.burst = burst;
    request.lock = lock;
    request.user = AxiUserWidth'(user);
    request.atop = '0;
    aw_queue.push_back(request);
    for (int unsigned index = 0; index <= len; index++) begin
      int unsigned half;
      half = beat_half(address, burst, index) % 2;
      beat.data = data[half*BeatBits+:BeatBits];
      beat.strb = strb[half*BeatBytes+:BeatBytes];
      beat.last = index == len;
      aw_beats.push_back(beat);
    end
    issued_writes++;
  endtask

  // Every beat carries the same data, since the location and operand lanes follow AWADDR.
  task automatic atomic(input int unsigned id, input addr_t address, input logic [5:0] atop,
                        input logic [2:0] size, input beat_t data,
                        input logic [1:0] burst = BurstIncr, input int unsigned len = 0,
                        input int unsigned user = 0, input bit lock = 0,
                        input logic [BeatBytes-1:0] strb = '1);
    request_t request;
    w_beat_t  beat;
    request.id = IdWidth'(id);
    request.address = address;
    request.len = 8'(len);
    request.size = size;
    request.burst = burst;
    request.lock = lock;
    request.user = AxiUserWidth'(user);
    request.atop = atop;
    aw_queue.push_back(request);
    for (int unsigned index = 0; index <= len; index++) begin
      beat.data = data;
      beat.strb = strb;
      beat.last = index == len;
      aw_beats.push_back(beat);
    end
    issued_writes++;
  endtask

  function automatic bit idle();
    return ar_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
        !arvalid_o && !awvalid_o && !wvalid_o;
  endfunction

  function automatic void flush();
    ar_queue.delete();
    aw_queue.delete();
    aw_beats.delete();
    w_queue.delete();
  endfunction

  function automatic bit gap(int unsigned percent);
    return percent != 0 && $urandom_range(99) < percent;
  endfunction

  // DRIVERS
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arvalid_o <= 1'b0;
      awvalid_o <= 1'b0;
      wvalid_o <= 1'b0;
      rready_o <= 1'b0;
      {awid_o, awaddr_o, awlen_o, awsize_o, awburst_o, awlock_o, awuser_o, awatop_o} <= '0;
      {arid_o, araddr_o, arlen_o, arsize_o, arburst_o, arlock_o, aruser_o} <= '0;
      {wdata_o, wstrb_o, wlast_o} <= '0;
      bready_o <= 1'b0;
    end else begin
      // read address
      if (!arvalid_o || arready_i) begin
        if (ar_queue.size() != 0 && !gap(request_gap_pct)) begin
          request_t request;
          request = ar_queue.pop_front();
          arid_o <= request.id;
          araddr_o <= request.address;
          arlen_o <= request.len;
          arsize_o <= request.size;
          arburst_o <= request.burst;
          arlock_o <= request.lock;
          aruser_o <= request.user;
          arvalid_o <= 1'b1;
        end else begin
          arvalid_o <= 1'b0;
        end
      end

      // write address, its beats move to the W queue once accepted
      if (awvalid_o && awready_i) begin
        for (int unsigned index = 0; index <= int'(awlen_o); index++) begin
          w_queue.push_back(aw_beats.pop_front());
        end
      end
      if (!awvalid_o || awready_i) begin
        if (aw_queue.size() != 0 && !gap(request_gap_pct)) begin
          request_t request;
          request = aw_queue.pop_front();
          awid_o <= request.id;
          awaddr_o <= request.address;
          awlen_o <= request.len;
          awsize_o <= request.size;
          awburst_o <= request.burst;
          awlock_o <= request.lock;
          awuser_o <= request.user;
          awatop_o <= request.atop;
          awvalid_o <= 1'b1;
        end else begin
          awvalid_o <= 1'b0;
        end
      end

      // write data
      if (!wvalid_o || wready_i) begin
        if (w_queue.size() != 0 && !gap(wvalid_gap_pct)) begin
          w_beat_t beat;
          beat = w_queue.pop_front();
          wdata_o  <= beat.data;
          wstrb_o  <= beat.strb;
          wlast_o  <= beat.last;
          wvalid_o <= 1'b1;
        end else begin
          wvalid_o <= 1'b0;
        end
      end

      // responses
      rready_o <= rready_pct >= 100 || $urandom_range(99) < rready_pct;
      bready_o <= bready_pct >= 100 || $urandom_range(99) < bready_pct;
    end
  end

  // The slice monitors take AWATOP for the reference model from here.
  always_comb begin
    up_awatop = awatop_o;
    up_awlock = awlock_o;
  end

  // unused response fields are checked at the slice ports
  logic unused_responses;
  assign unused_responses = ^{bid_i, bresp_i, bvalid_i, rid_i, rdata_i, rresp_i, rlast_i, rvalid_i};

endmodule
