// Write data buffer, W channel and B channel order.
module cf_ingress_wbuf
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type wdata_t = logic,
    parameter int unsigned QueueDepth = 16,
    localparam int unsigned Slots = Cfg.WriteSlots,
    localparam int unsigned IndexWidth = index_width(Cfg.WriteSlots),
    localparam int unsigned IdWidth = Cfg.UpIdWidth,
    localparam int unsigned EntryWidth = index_width(QueueDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                  alloc_valid_i,
    input  logic [IndexWidth-1:0] alloc_slot_i,
    input  logic [   IdWidth-1:0] alloc_id_i,
    input  logic [           7:0] alloc_len_i,
    input  logic                  alloc_upper_i,    // first beat is the upper half
    input  logic                  alloc_illegal_i,  // beats are dropped, B is SLVERR
    input  logic [EntryWidth-1:0] alloc_entry_i,    // request queue entry
    input  logic                  alloc_atomic_i,   // AWATOP not zero, legal or not
    input  atomic_t               alloc_fields_i,
    output logic [     Slots-1:0] free_o,

    input logic [BeatBits-1:0] wdata_i,
    input logic [BeatBytes-1:0] wstrb_i,
    input logic wlast_i,
    input logic wvalid_i,
    output logic wready_o,

    // last beat of a legal write
    output logic                  done_valid_o,
    output logic [EntryWidth-1:0] done_entry_o,
    output logic                  done_full_o,

    input logic                  wr_ack_valid_i,
    input logic [IndexWidth-1:0] wr_ack_slot_i,
    input logic                  atomic_done_valid_i,
    input logic [IndexWidth-1:0] atomic_done_slot_i,
    input logic                  atomic_done_error_i,

    input logic                  release_valid_i,
    input logic [IndexWidth-1:0] release_slot_i,
    input logic                  comp_release_valid_i,
    input logic [IndexWidth-1:0] comp_release_slot_i,

    // buffer read port, the MSHR ahead of ingress
    input  logic                    mshr_read_valid_i,
    input  logic   [IndexWidth-1:0] mshr_read_slot_i,
    output logic                    mshr_data_valid_o,
    input  logic                    own_read_valid_i,
    output logic                    own_read_ready_o,
    input  logic   [IndexWidth-1:0] own_read_slot_i,
    output logic                    own_data_valid_o,
    output wdata_t                  read_data_o,

    output logic [IdWidth-1:0] bid_o,
    output logic [        1:0] bresp_o,
    output logic               bvalid_o,
    input  logic               bready_i
);

  localparam int unsigned LenWidth = 8;
  localparam int unsigned HalfWidth = BeatBits + BeatBytes;

  typedef logic [IndexWidth-1:0] slot_t;

  // SLOT STATE
  logic  [          Slots-1:0] busy_q;
  logic  [          Slots-1:0] upper_q;
  logic  [          Slots-1:0] illegal_q;
  logic  [          Slots-1:0] atomic_q;
  atomic_t                     fields_q                                [Slots];
  logic  [          Slots-1:0] acked_q;  // B may be sent
  logic  [          Slots-1:0] error_q;
  logic  [          Slots-1:0] released_q;  // data no longer needed
  logic  [          Slots-1:0] retired_q;  // B has left the order list
  logic  [       LenWidth-1:0] len_q                                   [Slots];
  logic  [        IdWidth-1:0] id_q                                    [Slots];
  logic  [     EntryWidth-1:0] entry_q                                 [Slots];
  logic  [          Slots-1:0] head;
  logic  [          Slots-1:0] released_next;
  logic  [          Slots-1:0] retired_next;

  // W CHANNEL
  logic                        order_ready;
  logic  [$clog2(Slots+1)-1:0] order_count;
  logic                        order_valid;
  slot_t                       order_slot;
  logic                        order_pop;
  logic  [       LenWidth-1:0] beat_q;
  logic                        strobes_full_q;
  logic                        beat_half;
  logic                        beat_last;
  logic                        w_fire;

  // BUFFER RAMS
  logic  [                1:0] ram_write;
  logic  [      HalfWidth-1:0] ram_wdata                               [    2];
  logic                        ram_read;
  slot_t                       ram_read_slot;
  logic  [      HalfWidth-1:0] ram_rdata                               [    2];
  logic                        mshr_read_q;
  logic                        own_read_q;
  atomic_t                     read_fields_q;
  logic  [      BeatBytes-1:0] beat_strb;

  // B CHANNEL
  logic  [          Slots-1:0] b_eligible;
  logic  [          Slots-1:0] b_grant;
  slot_t                       b_slot;
  logic                        b_load;

  assign free_o = ~busy_q;

  // WRITE ORDER
  // W beats follow AW order, so a FIFO of write slots names the owner of each beat.
  cf_fifo #(
      .Depth (Slots),
      .data_t(slot_t)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (alloc_valid_i),
      .in_ready_o (order_ready),
      .in_data_i  (alloc_slot_i),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_slot),
      .count_o    (order_count)
  );

  assign wready_o = order_valid;
  assign w_fire = wvalid_i && order_valid;
  assign beat_half = upper_q[order_slot] ^ beat_q[0];
  assign beat_last = beat_q == len_q[order_slot];
  assign order_pop = w_fire && beat_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q         <= '0;
      strobes_full_q <= 1'b1;
    end else if (w_fire) begin
      beat_q         <= beat_last ? '0 : beat_q + 8'd1;
      strobes_full_q <= beat_last || (strobes_full_q && &wstrb_i);
    end
  end

  assign done_valid_o = order_pop && !illegal_q[order_slot];
  assign done_entry_o = entry_q[order_slot];
  assign done_full_o  = len_q[order_slot] == 8'd1 && strobes_full_q && &wstrb_i;

  // A one-beat write clears the strobes of the other half. Every data lane is stored
  // whatever its strobe. An atomic stores no strobes, so that a merge of the plain writes
  // of its line never takes its operand bytes.
  assign beat_strb = atomic_q[order_slot] ? '0 : wstrb_i;

  always_comb begin
    ram_write = '0;
    ram_wdata[0] = '0;
    ram_wdata[1] = '0;
    if (w_fire && !illegal_q[order_slot]) begin
      ram_write[beat_half] = 1'b1;
      ram_wdata[beat_half] = {beat_strb, wdata_i};
      if (len_q[order_slot] == '0) begin
        ram_write[!beat_half] = 1'b1;
      end
    end
  end

  // BUFFER READ PORT
  assign own_read_ready_o = !mshr_read_valid_i;
  assign ram_read = mshr_read_valid_i || own_read_valid_i;
  assign ram_read_slot = mshr_read_valid_i ? mshr_read_slot_i : own_read_slot_i;

  for (genvar half = 0; half < 2; half++) begin : gen_half
    cf_ram_1r1w #(
        .Depth(Slots),
        .Width(HalfWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (ram_read),
        .raddr_i(ram_read_slot),
        .rdata_o(ram_rdata[half]),
        .we_i   (ram_write[half]),
        .waddr_i(order_slot),
        .wdata_i(ram_wdata[half])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_read_q <= 1'b0;
      own_read_q  <= 1'b0;
    end else begin
      mshr_read_q <= mshr_read_valid_i;
      own_read_q  <= own_read_valid_i && !mshr_read_valid_i;
    end
  end

  // The fields are read beside the RAMs, so they come with the line and strobes.
  always_ff @(posedge clk_i) begin
    if (ram_read) begin
      read_fields_q <= fields_q[ram_read_slot];
    end
  end

  assign mshr_data_valid_o = mshr_read_q;
  assign own_data_valid_o = own_read_q;
  assign read_data_o.line = {ram_rdata[1][BeatBits-1:0], ram_rdata[0][BeatBits-1:0]};
  assign read_data_o.atomic = read_fields_q;
  assign read_data_o.strb = {
    ram_rdata[1][HalfWidth-1:BeatBits], ram_rdata[0][HalfWidth-1:BeatBits]
  };

  // B CHANNEL
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      b_eligible[slot] = busy_q[slot] && !retired_q[slot] && head[slot] && acked_q[slot];
    end
  end

  assign b_load = |b_eligible && (!bvalid_o || bready_i);

  cf_rr_arbiter #(
      .N(Slots)
  ) u_b_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (b_eligible),
      .gnt_o   (b_grant),
      .accept_i(b_load)
  );

  always_comb begin
    b_slot = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (b_grant[slot]) begin
        b_slot = b_slot | IndexWidth'(slot);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_o <= 1'b0;
      bid_o    <= '0;
      bresp_o  <= '0;
    end else if (b_load) begin
      bvalid_o <= 1'b1;
      bid_o    <= id_q[b_slot];
      bresp_o  <= error_q[b_slot] ? RespSlvErr : RespOkay;
    end else if (bready_i) begin
      bvalid_o <= 1'b0;
    end
  end

  cf_ingress_order #(
      .Slots  (Slots),
      .IdWidth(IdWidth)
  ) u_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_slot_i  (alloc_slot_i),
      .alloc_id_i    (alloc_id_i),
      .retire_valid_i(b_load),
      .retire_slot_i (b_slot),
      .head_o        (head)
  );

  // SLOT STATE UPDATE
  // A slot is free once its B has left and its data is no longer needed, in either order.
  always_comb begin
    released_next = released_q;
    retired_next  = retired_q;
    if (release_valid_i) begin
      released_next[release_slot_i] = 1'b1;
    end
    if (comp_release_valid_i) begin
      released_next[comp_release_slot_i] = 1'b1;
    end
    if (order_pop && illegal_q[order_slot]) begin
      released_next[order_slot] = 1'b1;
    end
    if (b_load) begin
      retired_next[b_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= '0;
      upper_q    <= '0;
      illegal_q  <= '0;
      atomic_q   <= '0;
      acked_q    <= '0;
      error_q    <= '0;
      released_q <= '0;
      retired_q  <= '0;
    end else begin
      busy_q     <= busy_q & ~(released_next & retired_next);
      released_q <= released_next;
      retired_q  <= retired_next;
      if (wr_ack_valid_i) begin
        acked_q[wr_ack_slot_i] <= 1'b1;
      end
      if (atomic_done_valid_i) begin
        acked_q[atomic_done_slot_i] <= 1'b1;
        error_q[atomic_done_slot_i] <= atomic_done_error_i;
      end
      if (order_pop && illegal_q[order_slot]) begin
        acked_q[order_slot] <= 1'b1;
      end
      if (alloc_valid_i) begin
        busy_q[alloc_slot_i]     <= 1'b1;
        upper_q[alloc_slot_i]    <= alloc_upper_i;
        illegal_q[alloc_slot_i]  <= alloc_illegal_i;
        atomic_q[alloc_slot_i]   <= alloc_atomic_i;
        acked_q[alloc_slot_i]    <= 1'b0;
        error_q[alloc_slot_i]    <= alloc_illegal_i;
        released_q[alloc_slot_i] <= 1'b0;
        retired_q[alloc_slot_i]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      len_q[alloc_slot_i]   <= alloc_len_i;
      id_q[alloc_slot_i]    <= alloc_id_i;
      entry_q[alloc_slot_i] <= alloc_entry_i;
      fields_q[alloc_slot_i] <= alloc_fields_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Shadow order: every B leaves before any younger B of its ID.
  int unsigned age_q        [Slots];
  int unsigned age_count_q;
  logic        order_broken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_count_q <= 0;
    end else if (alloc_valid_i) begin
      age_q[alloc_slot_i] <= age_count_q;
      age_count_q <= age_count_q + 1;
    end
  end

  always_comb begin
    order_broken = 1'b0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (b_load && busy_q[slot] && !retired_q[slot] && slot != 32'(b_slot)
          && id_q[slot] == id_q[b_slot] && age_q[slot] < age_q[b_slot]) begin
        order_broken = 1'b1;
      end
    end
  end

  b_order_per_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !order_broken);

  alloc_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !busy_q[alloc_slot_i]);

  ack_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_ack_valid_i |-> busy_q[wr_ack_slot_i] && !acked_q[wr_ack_slot_i]
      && !illegal_q[wr_ack_slot_i]);

  no_ack_of_atomic :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_ack_valid_i |-> !atomic_q[wr_ack_slot_i]);

  atomic_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_done_valid_i |-> busy_q[atomic_done_slot_i] && atomic_q[atomic_done_slot_i]
      && !illegal_q[atomic_done_slot_i] && !acked_q[atomic_done_slot_i]);

  atomic_done_apart_from_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    atomic_done_valid_i && wr_ack_valid_i |-> atomic_done_slot_i != wr_ack_slot_i);

  atomic_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && atomic_q[order_slot] |-> !done_full_o);

  atomic_single_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i && alloc_atomic_i && !alloc_illegal_i |-> alloc_len_i == '0);

  release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_valid_i |-> busy_q[release_slot_i] && !released_q[release_slot_i]
      && !illegal_q[release_slot_i]);

  comp_release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    comp_release_valid_i |-> busy_q[comp_release_slot_i] && !released_q[comp_release_slot_i]);

  releases_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    release_valid_i && comp_release_valid_i |-> release_slot_i != comp_release_slot_i);

  read_of_written_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mshr_read_valid_i |-> busy_q[mshr_read_slot_i] && !released_q[mshr_read_slot_i]);

  order_fifo_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> order_ready);

  order_fifo_within_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(order_count) <= Slots);

  wlast_matches_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> wlast_i == beat_last);

  b_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bvalid_o && !bready_i |=> bvalid_o && $stable(
      {bid_o, bresp_o}
  ));
`endif

endmodule
