// Routing queues are updated with blocking calls on the clock edge.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module cf_tb_interleaver
  import cf_pkg::*;
#(
    parameter int unsigned Slices = 4,
    parameter int unsigned IdWidth = 8,
    parameter int unsigned AddrWidth = 40,
    parameter int unsigned SelectLsb = 8,
    parameter int unsigned SelectWidth = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Slices-1:0] active_i,  // inactive slices never see a request

    // FABRIC SIDE
    input logic [AddrWidth-1:0] awaddr_i,
    input logic [7:0] awlen_i,
    input logic awvalid_i,
    output logic awready_o,
    input logic wvalid_i,
    output logic wready_o,
    output logic [IdWidth-1:0] bid_o,
    output logic [1:0] bresp_o,
    output logic bvalid_o,
    input logic bready_i,
    input logic [AddrWidth-1:0] araddr_i,
    input logic arvalid_i,
    output logic arready_o,
    output logic [IdWidth-1:0] rid_o,
    output logic [BeatBits-1:0] rdata_o,
    output logic [1:0] rresp_o,
    output logic rlast_o,
    output logic rvalid_o,
    input logic rready_i,

    // SLICE SIDE
    output logic [Slices-1:0] awvalid_o,
    input logic [Slices-1:0] awready_i,
    output logic [Slices-1:0] wvalid_o,
    input logic [Slices-1:0] wready_i,
    input logic [Slices-1:0][IdWidth-1:0] bid_i,
    input logic [Slices-1:0][1:0] bresp_i,
    input logic [Slices-1:0] bvalid_i,
    output logic [Slices-1:0] bready_o,
    output logic [Slices-1:0] arvalid_o,
    input logic [Slices-1:0] arready_i,
    input logic [Slices-1:0][IdWidth-1:0] rid_i,
    input logic [Slices-1:0][BeatBits-1:0] rdata_i,
    input logic [Slices-1:0][1:0] rresp_i,
    input logic [Slices-1:0] rlast_i,
    input logic [Slices-1:0] rvalid_i,
    output logic [Slices-1:0] rready_o
);

  localparam int unsigned SliceIndexWidth = $clog2(Slices);

  typedef logic [SliceIndexWidth-1:0] slice_t;

  slice_t aw_slice;
  slice_t ar_slice;

  // W target order, one entry per accepted AW
  slice_t w_slices[$];
  int unsigned w_beats[$];
  int unsigned w_count;

  // response owners, held from the first shown beat to the handshake of the last
  logic r_locked;
  slice_t r_owner;
  slice_t r_pick;
  logic b_locked;
  slice_t b_owner;
  slice_t b_pick;
  slice_t r_next;
  slice_t b_next;

  assign aw_slice = awaddr_i[SelectLsb+:SelectWidth];
  assign ar_slice = araddr_i[SelectLsb+:SelectWidth];

  // REQUEST ROUTING
  always_comb begin
    awvalid_o = '0;
    arvalid_o = '0;
    awvalid_o[aw_slice] = awvalid_i && active_i[aw_slice];
    arvalid_o[ar_slice] = arvalid_i && active_i[ar_slice];
    awready_o = awready_i[aw_slice] && active_i[aw_slice];
    arready_o = arready_i[ar_slice] && active_i[ar_slice];
  end

  always_comb begin
    wvalid_o = '0;
    wready_o = 1'b0;
    if (w_slices.size() != 0) begin
      wvalid_o[w_slices[0]] = wvalid_i;
      wready_o = wready_i[w_slices[0]];
    end
  end

  // RESPONSE MERGE
  always_comb begin
    r_pick = r_next;
    for (int unsigned offset = 0; offset < Slices; offset++) begin
      if (rvalid_i[(int'(r_next)+Slices-1-offset)%Slices]) begin
        r_pick = slice_t'((int'(r_next) + Slices - 1 - offset) % Slices);
      end
    end
    if (r_locked) begin
      r_pick = r_owner;
    end
    b_pick = b_next;
    for (int unsigned offset = 0; offset < Slices; offset++) begin
      if (bvalid_i[(int'(b_next)+Slices-1-offset)%Slices]) begin
        b_pick = slice_t'((int'(b_next) + Slices - 1 - offset) % Slices);
      end
    end
    if (b_locked) begin
      b_pick = b_owner;
    end
  end

  always_comb begin
    rready_o = '0;
    rready_o[r_pick] = rready_i;
    rvalid_o = rvalid_i[r_pick];
    rid_o = rid_i[r_pick];
    rdata_o = rdata_i[r_pick];
    rresp_o = rresp_i[r_pick];
    rlast_o = rlast_i[r_pick];
    bready_o = '0;
    bready_o[b_pick] = bready_i;
    bvalid_o = bvalid_i[b_pick];
    bid_o = bid_i[b_pick];
    bresp_o = bresp_i[b_pick];
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_slices.delete();
      w_beats.delete();
      w_count  <= 0;
      r_locked <= 1'b0;
      b_locked <= 1'b0;
      r_owner  <= '0;
      b_owner  <= '0;
      r_next   <= '0;
      b_next   <= '0;
    end else begin
      if (wvalid_i && wready_o) begin
        if (w_count + 1 == w_beats[0]) begin
          void'(w_slices.pop_front());
          void'(w_beats.pop_front());
          w_count <= 0;
        end else begin
          w_count <= w_count + 1;
        end
      end
      if (awvalid_i && awready_o) begin
        w_slices.push_back(aw_slice);
        w_beats.push_back(int'(awlen_i) + 1);
      end

      if (rvalid_o && rready_i && rlast_o) begin
        r_locked <= 1'b0;
        r_next   <= slice_t'((int'(r_pick) + 1) % Slices);
      end else if (rvalid_o) begin
        r_locked <= 1'b1;
        r_owner  <= r_pick;
      end
      if (bvalid_o && bready_i) begin
        b_locked <= 1'b0;
        b_next   <= slice_t'((int'(b_pick) + 1) % Slices);
      end else if (bvalid_o) begin
        b_locked <= 1'b1;
        b_owner  <= b_pick;
      end
    end
  end

endmodule
