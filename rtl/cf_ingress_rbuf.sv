// Read return buffer and R channel scheduler.
module cf_ingress_rbuf
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type ret_t = logic,
    parameter type fill_ret_t = logic,
    localparam int unsigned Slots = Cfg.ReturnSlots,
    localparam int unsigned IndexWidth = index_width(Cfg.ReturnSlots),
    localparam int unsigned IdWidth = Cfg.UpIdWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // alloc 0 is a read, alloc 1 an atomic with R, ordered ahead of the read
    input  logic [1:0]                 alloc_valid_i,
    input  logic [1:0][IndexWidth-1:0] alloc_slot_i,
    input  logic [1:0][   IdWidth-1:0] alloc_id_i,
    input  logic [1:0][           7:0] alloc_len_i,
    input  logic [1:0]                 alloc_upper_i,    // first beat is the upper half
    input  logic [1:0]                 alloc_illegal_i,  // answered with SLVERR and zeros
    output logic [     Slots-1:0]      free_o,

    input logic ret_valid_i,
    input ret_t ret_i,

    input  logic      fill_ret_valid_i,
    output logic      fill_ret_ready_o,
    input  fill_ret_t fill_ret_i,

    output logic [ IdWidth-1:0] rid_o,
    output logic [BeatBits-1:0] rdata_o,
    output logic [         1:0] rresp_o,
    output logic                rlast_o,
    output logic                rvalid_o,
    input  logic                rready_i
);

  localparam int unsigned LenWidth = 8;

  typedef logic [IndexWidth-1:0] slot_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [1:0] resp;
    logic last;
    beat_t data;
  } beat_entry_t;

  function automatic beat_t half_of(line_t line, logic half);
    return half ? line[BeatBits+:BeatBits] : line[0+:BeatBits];
  endfunction

  function automatic logic [1:0] resp_of(logic error);
    return error ? RespSlvErr : RespOkay;
  endfunction

  // SLOT STATE
  logic        [   Slots-1:0]      valid_q;
  logic        [   Slots-1:0]      upper_q;
  logic        [   Slots-1:0]      illegal_q;
  logic        [   Slots-1:0][1:0] ready_q;  // halves written to the buffer
  logic        [   Slots-1:0][1:0] error_q;
  logic        [LenWidth-1:0]      len_q                                             [Slots];
  logic        [ IdWidth-1:0]      id_q                                              [Slots];
  logic        [   Slots-1:0]      head;

  // RETURN WRITE STAGE
  logic                            stage_valid_q;
  slot_t                           stage_slot_q;
  logic        [         1:0]      stage_halves_q;
  line_t                           stage_line_q;
  logic                            stage_error_q;
  logic        [         1:0]      stage_halves;

  // BUFFER RAMS
  logic        [         1:0]      ram_read;
  slot_t                           ram_read_slot;
  beat_t                           ram_rdata                                         [    2];
  logic        [         1:0]      ram_write;
  slot_t                           ram_write_slot;
  beat_t                           ram_wdata                                         [    2];
  logic                            fill_fire;

  // BEAT ISSUE
  logic                            cur_valid_q;
  slot_t                           cur_slot_q;
  logic        [LenWidth-1:0]      cur_beat_q;
  logic        [LenWidth-1:0]      cur_len_q;
  logic                            cur_upper_q;
  logic                            cur_illegal_q;
  logic        [ IdWidth-1:0]      cur_id_q;
  logic                            cur_half;
  logic                            cur_last;
  logic                            cur_from_ret;
  logic                            cur_from_ram;
  logic                            cur_issue;

  slot_t                           ret_slot;
  logic                            ret_upper;
  logic                            straight_idle;
  logic        [   Slots-1:0]      straight_ok;  // allocated, legal head of its ID
  logic        [   Slots-1:0]      start_lower;
  logic        [   Slots-1:0]      start_upper;
  logic        [   Slots-1:0]      done_lower;  // retires on its first half alone
  logic        [   Slots-1:0]      done_upper;
  logic                            direct_start;
  logic                            direct_retire;
  logic                            second_needed;
  logic                            second_from_ret;
  logic                            second_from_stage;
  logic                            direct_both;
  logic        [         1:0]      consumed;
  logic        [         1:0]      needed;

  logic        [   Slots-1:0]      eligible;
  logic        [   Slots-1:0]      grant;
  slot_t                           grant_slot;
  logic        [   Slots-1:0]      issued_q;  // picked, not yet retired
  logic                            pick_valid_q;
  logic                            pick_load;
  logic                            pick_start;
  logic                            pick_single;
  logic                            pick_retire_q;  // one-beat read picked last cycle
  slot_t                           pick_retire_slot_q;

  logic                            read_valid;
  logic                            read_half;
  logic                            retire_valid;
  slot_t                           retire_slot;

  // ISSUED BEATS IN FLIGHT AND OUTPUT QUEUE
  logic                            inflight_q;
  logic                            inflight_half_q;
  logic                            inflight_zero_q;
  logic        [ IdWidth-1:0]      inflight_id_q;
  logic        [         1:0]      inflight_resp_q;
  logic                            inflight_last_q;

  beat_entry_t                     out_q                                             [    2];
  logic        [         1:0]      count_q;
  logic        [         1:0]      count_after_pop;
  logic                            pop;
  logic                            ram_space;
  logic                            push_first;
  logic                            push_second;
  beat_entry_t                     first_beat;
  beat_entry_t                     second_beat;

  assign free_o = ~valid_q;
  assign ret_slot = ret_i.rslot;
  assign ret_upper = upper_q[ret_slot];

  // OUTPUT QUEUE SPACE
  // A buffer read issued now lands in the queue next cycle, so it needs room for one beat
  // after this cycle's pop.
  assign pop = count_q != '0 && rready_i;
  assign ram_space = ({1'b0, count_q} + {2'b00, inflight_q}) <= {2'b00, pop} + 3'd1;

  // STRAIGHT FROM THE DATA PATH
  // Only registered state decides, because the line itself arrives late in the cycle. A
  // waiting pick goes first, so the late return does not reach the pick register enables.
  assign second_needed = len_q[ret_slot] != '0;
  assign second_from_ret = ret_i.halves[!ret_upper];
  assign second_from_stage = stage_valid_q && stage_slot_q == ret_slot
      && stage_halves_q[!ret_upper];
  assign direct_both = second_needed && (second_from_ret || second_from_stage);

  // The late slot number selects last. Every slot forms its own start and retire facts for
  // either first half from registers, and the halves given pick between them, so the order
  // lists see one lookup and a few gates behind the data path's slot select.
  assign straight_idle = !cur_valid_q && count_q == '0 && !inflight_q && !pick_valid_q;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      logic two_beats;
      logic staged_second;
      two_beats = len_q[slot] != '0;
      staged_second = stage_valid_q && stage_slot_q == IndexWidth'(slot)
          && stage_halves_q[!upper_q[slot]];
      straight_ok[slot] = valid_q[slot] && head[slot] && !illegal_q[slot];
      start_lower[slot] = straight_ok[slot] && !upper_q[slot];
      start_upper[slot] = straight_ok[slot] && upper_q[slot];
      done_lower[slot] = start_lower[slot] && (!two_beats || staged_second);
      done_upper[slot] = start_upper[slot] && (!two_beats || staged_second);
    end
  end

  assign direct_start = ret_valid_i && straight_idle
      && ((ret_i.halves[0] && start_lower[ret_slot]) || (ret_i.halves[1] && start_upper[ret_slot]));
  assign direct_retire = ret_valid_i && straight_idle
      && ((ret_i.halves[0] && done_lower[ret_slot]) || (ret_i.halves[1] && done_upper[ret_slot])
        || (&ret_i.halves && straight_ok[ret_slot]));

  // CURRENT READ
  assign cur_half = cur_upper_q ^ cur_beat_q[0];
  assign cur_last = cur_beat_q == cur_len_q;

  assign cur_from_ret = cur_valid_q && !cur_illegal_q && ret_valid_i && ret_slot == cur_slot_q
      && ret_i.halves[cur_half] && !inflight_q && count_q <= 2'd1;
  assign cur_from_ram = cur_valid_q && !cur_from_ret
      && (cur_illegal_q || ready_q[cur_slot_q][cur_half]) && ram_space;
  assign cur_issue = cur_from_ret || cur_from_ram;

  // NEXT READ FROM THE BUFFER
  // The choice is registered. A slot stays eligible until it issues, so a pick that waits
  // behind another read is still good. The slot in the register and every issued slot that
  // has not retired are left out, so no slot is picked twice.
  logic  [   Slots-1:0] pick_mask_q;
  slot_t                pick_slot_q;
  logic                 pick_upper_q;
  logic                 pick_illegal_q;
  logic                 pick_error_q;
  logic  [ IdWidth-1:0] pick_id_q;
  logic  [LenWidth-1:0] pick_len_q;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      eligible[slot] = valid_q[slot] && head[slot] && ready_q[slot][upper_q[slot]]
          && !issued_q[slot] && !pick_mask_q[slot];
    end
  end

  assign pick_start = pick_valid_q && !cur_valid_q && ram_space;
  assign pick_load  = !pick_valid_q || pick_start;

  cf_rr_arbiter #(
      .N(Slots)
  ) u_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (eligible),
      .gnt_o   (grant),
      .accept_i(pick_load && |eligible)
  );

  always_comb begin
    grant_slot = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (grant[slot]) begin
        grant_slot = grant_slot | IndexWidth'(slot);
      end
    end
  end

  // Selected by the one-hot grant, so the slot number is not needed first.
  logic                grant_upper;
  logic                grant_illegal;
  logic                grant_error;
  logic [ IdWidth-1:0] grant_id;
  logic [LenWidth-1:0] grant_len;

  always_comb begin
    grant_upper   = 1'b0;
    grant_illegal = 1'b0;
    grant_error   = 1'b0;
    grant_id      = '0;
    grant_len     = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (grant[slot]) begin
        grant_upper |= upper_q[slot];
        grant_illegal |= illegal_q[slot];
        grant_error |= error_q[slot][upper_q[slot]];
        grant_id |= id_q[slot];
        grant_len |= len_q[slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q   <= 1'b0;
      pick_mask_q    <= '0;
      pick_slot_q    <= '0;
      pick_upper_q   <= 1'b0;
      pick_illegal_q <= 1'b0;
      pick_error_q   <= 1'b0;
      pick_id_q      <= '0;
      pick_len_q     <= '0;
    end else if (pick_load) begin
      pick_valid_q   <= |eligible;
      pick_mask_q    <= grant;
      pick_slot_q    <= grant_slot;
      pick_upper_q   <= grant_upper;
      pick_illegal_q <= grant_illegal;
      pick_error_q   <= grant_error;
      pick_id_q      <= grant_id;
      pick_len_q     <= grant_len;
    end
  end

  // BUFFER READ
  assign read_half = cur_valid_q ? cur_half : pick_upper_q;
  assign read_valid = (cur_from_ram && !cur_illegal_q) || (pick_start && !pick_illegal_q);
  assign ram_read_slot = cur_valid_q ? cur_slot_q : pick_slot_q;
  assign ram_read = {read_valid && read_half, read_valid && !read_half};

  // RETIRE
  // A one-beat read picked from the buffer retires in the next cycle, which keeps the
  // issue off the order lists. No other read can retire in that cycle, because the
  // buffer read is then in flight and no current read is open.
  logic  [   2:0] order_retire_valid;  // straight, current read, buffer pick
  slot_t [   2:0] order_retire_slot;
  logic  [Slots-1:0] retiring;

  assign order_retire_valid = {pick_retire_q, cur_issue && cur_last, direct_retire};
  assign order_retire_slot  = {pick_retire_slot_q, cur_slot_q, ret_slot};

  // Each source is decoded apart, so the late straight retire only gates its own slot.
  always_comb begin
    retiring = '0;
    retire_slot = '0;
    for (int unsigned source = 0; source < 3; source++) begin
      if (order_retire_valid[source]) begin
        retiring[order_retire_slot[source]] = 1'b1;
        retire_slot |= order_retire_slot[source];
      end
    end
  end

  assign retire_valid = |order_retire_valid;
  assign pick_single  = pick_len_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_retire_q      <= 1'b0;
      pick_retire_slot_q <= '0;
      issued_q           <= '0;
    end else begin
      pick_retire_q      <= pick_start && pick_single;
      pick_retire_slot_q <= pick_slot_q;
      issued_q           <= issued_q & ~retiring;
      if (pick_start) begin
        issued_q[pick_slot_q] <= 1'b1;
      end
    end
  end

  // BEATS INTO THE OUTPUT QUEUE
  always_comb begin
    push_first  = 1'b1;
    first_beat  = '0;
    push_second = direct_start && direct_both;
    second_beat = '0;
    if (inflight_q) begin
      first_beat.id   = inflight_id_q;
      first_beat.resp = inflight_resp_q;
      first_beat.last = inflight_last_q;
      first_beat.data = inflight_zero_q ? '0 : ram_rdata[inflight_half_q];
    end else if (direct_start) begin
      first_beat.id   = id_q[ret_slot];
      first_beat.resp = resp_of(ret_i.error);
      first_beat.last = !second_needed;
      first_beat.data = half_of(ret_i.line, ret_upper);
    end else if (cur_from_ret) begin
      first_beat.id   = cur_id_q;
      first_beat.resp = resp_of(ret_i.error);
      first_beat.last = cur_last;
      first_beat.data = half_of(ret_i.line, cur_half);
    end else begin
      push_first = 1'b0;
    end
    second_beat.id   = id_q[ret_slot];
    second_beat.last = 1'b1;
    if (second_from_ret) begin
      second_beat.resp = resp_of(ret_i.error);
      second_beat.data = half_of(ret_i.line, !ret_upper);
    end else begin
      second_beat.resp = resp_of(stage_error_q);
      second_beat.data = half_of(stage_line_q, !ret_upper);
    end
  end

  assign count_after_pop = count_q - {1'b0, pop};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_after_pop + {1'b0, push_first} + {1'b0, push_second};
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      out_q[0] <= out_q[1];
    end
    if (push_first) begin
      if (count_after_pop == '0) begin
        out_q[0] <= first_beat;
      end else begin
        out_q[1] <= first_beat;
      end
    end
    if (push_second) begin
      out_q[1] <= second_beat;
    end
  end

  assign rvalid_o = count_q != '0;
  assign rid_o = out_q[0].id;
  assign rresp_o = out_q[0].resp;
  assign rlast_o = out_q[0].last;
  assign rdata_o = out_q[0].data;

  // ISSUE STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q     <= 1'b0;
      cur_slot_q      <= '0;
      cur_beat_q      <= '0;
      cur_len_q       <= '0;
      cur_upper_q     <= 1'b0;
      cur_illegal_q   <= 1'b0;
      cur_id_q        <= '0;
      inflight_q      <= 1'b0;
      inflight_half_q <= 1'b0;
      inflight_zero_q <= 1'b0;
      inflight_id_q   <= '0;
      inflight_resp_q <= '0;
      inflight_last_q <= 1'b0;
    end else begin
      inflight_q <= pick_start || cur_from_ram;
      if (direct_start && !direct_retire) begin
        cur_valid_q   <= 1'b1;
        cur_slot_q    <= ret_slot;
        cur_beat_q    <= 8'd1;
        cur_len_q     <= len_q[ret_slot];
        cur_upper_q   <= ret_upper;
        cur_illegal_q <= 1'b0;
        cur_id_q      <= id_q[ret_slot];
      end else if (pick_start) begin
        cur_valid_q     <= !pick_single;
        cur_slot_q      <= pick_slot_q;
        cur_beat_q      <= 8'd1;
        cur_len_q       <= pick_len_q;
        cur_upper_q     <= pick_upper_q;
        cur_illegal_q   <= pick_illegal_q;
        cur_id_q        <= pick_id_q;
        inflight_half_q <= pick_upper_q;
        inflight_zero_q <= pick_illegal_q;
        inflight_id_q   <= pick_id_q;
        inflight_resp_q <= resp_of(pick_error_q);
        inflight_last_q <= pick_single;
      end else if (cur_issue) begin
        cur_valid_q <= !cur_last;
        cur_beat_q  <= cur_beat_q + 8'd1;
        if (cur_from_ram) begin
          inflight_half_q <= cur_half;
          inflight_zero_q <= cur_illegal_q;
          inflight_id_q   <= cur_id_q;
          inflight_resp_q <= resp_of(error_q[cur_slot_q][cur_half]);
          inflight_last_q <= cur_last;
        end
      end
    end
  end

  // RETURN WRITE STAGE
  // The data path's line is registered before it is written, so the late line does not
  // reach the RAM inputs. Halves already sent straight to R, or not read at all, are not
  // written.
  always_comb begin
    consumed = '0;
    if (direct_start) begin
      consumed[ret_upper] = 1'b1;
      if (second_needed && second_from_ret) begin
        consumed[!ret_upper] = 1'b1;
      end
    end else if (cur_from_ret) begin
      consumed[cur_half] = 1'b1;
    end
    if (len_q[ret_slot] == '0) begin
      needed = ret_upper ? 2'b10 : 2'b01;
    end else begin
      needed = 2'b11;
    end
    stage_halves = ret_i.halves & needed & ~consumed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_slot_q   <= '0;
      stage_halves_q <= '0;
      stage_error_q  <= 1'b0;
    end else begin
      stage_valid_q  <= ret_valid_i && stage_halves != '0;
      stage_slot_q   <= ret_slot;
      stage_halves_q <= stage_halves;
      stage_error_q  <= ret_i.error;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ret_valid_i) begin
      stage_line_q <= ret_i.line;
    end
  end

  // BUFFER WRITE
  assign fill_ret_ready_o = !stage_valid_q;
  assign fill_fire = fill_ret_valid_i && !stage_valid_q;

  always_comb begin
    if (stage_valid_q) begin
      ram_write      = stage_halves_q;
      ram_write_slot = stage_slot_q;
      ram_wdata[0]   = half_of(stage_line_q, 1'b0);
      ram_wdata[1]   = half_of(stage_line_q, 1'b1);
    end else begin
      ram_write      = {2{fill_fire}};
      ram_write_slot = fill_ret_i.rslot;
      ram_wdata[0]   = half_of(fill_ret_i.line, 1'b0);
      ram_wdata[1]   = half_of(fill_ret_i.line, 1'b1);
    end
  end

  for (genvar half = 0; half < 2; half++) begin : gen_half
    cf_ram_1r1w #(
        .Depth(Slots),
        .Width(BeatBits)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (ram_read[half]),
        .raddr_i(ram_read_slot),
        .rdata_o(ram_rdata[half]),
        .we_i   (ram_write[half]),
        .waddr_i(ram_write_slot),
        .wdata_i(ram_wdata[half])
    );
  end

  // SLOT STATE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      upper_q   <= '0;
      illegal_q <= '0;
      ready_q   <= '0;
      error_q   <= '0;
    end else begin
      valid_q <= valid_q & ~retiring;
      if (stage_valid_q) begin
        ready_q[stage_slot_q] <= ready_q[stage_slot_q] | stage_halves_q;
        error_q[stage_slot_q] <= error_q[stage_slot_q] | (stage_halves_q & {2{stage_error_q}});
      end else if (fill_fire) begin
        ready_q[fill_ret_i.rslot] <= 2'b11;
        error_q[fill_ret_i.rslot] <= {2{fill_ret_i.error}};
      end
      for (int unsigned alloc = 0; alloc < 2; alloc++) begin
        if (alloc_valid_i[alloc]) begin
          valid_q[alloc_slot_i[alloc]]   <= 1'b1;
          upper_q[alloc_slot_i[alloc]]   <= alloc_upper_i[alloc];
          illegal_q[alloc_slot_i[alloc]] <= alloc_illegal_i[alloc];
          ready_q[alloc_slot_i[alloc]]   <= {2{alloc_illegal_i[alloc]}};
          error_q[alloc_slot_i[alloc]]   <= {2{alloc_illegal_i[alloc]}};
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned alloc = 0; alloc < 2; alloc++) begin
      if (alloc_valid_i[alloc]) begin
        len_q[alloc_slot_i[alloc]] <= alloc_len_i[alloc];
        id_q[alloc_slot_i[alloc]]  <= alloc_id_i[alloc];
      end
    end
  end

  // PER-ID ORDER
  cf_ingress_order #(
      .Slots  (Slots),
      .IdWidth(IdWidth),
      .Retires(3),
      .Allocs (2)
  ) u_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_slot_i  (alloc_slot_i),
      .alloc_id_i    (alloc_id_i),
      .retire_valid_i(order_retire_valid),
      .retire_slot_i (order_retire_slot),
      .head_o        (head)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Shadow order: every read retires before any younger read of its ID.
  int unsigned age_q        [Slots];
  int unsigned age_count_q;
  logic        order_broken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_count_q <= 0;
    end else begin
      if (alloc_valid_i[1]) begin
        age_q[alloc_slot_i[1]] <= age_count_q;
      end
      if (alloc_valid_i[0]) begin
        age_q[alloc_slot_i[0]] <= age_count_q + (alloc_valid_i[1] ? 1 : 0);
      end
      age_count_q <= age_count_q + (alloc_valid_i[0] ? 1 : 0) + (alloc_valid_i[1] ? 1 : 0);
    end
  end

  always_comb begin
    order_broken = 1'b0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (retire_valid && valid_q[slot] && slot != 32'(retire_slot)
          && id_q[slot] == id_q[retire_slot] && age_q[slot] < age_q[retire_slot]) begin
        order_broken = 1'b1;
      end
    end
  end

  r_order_per_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !order_broken);

  alloc_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (alloc_valid_i[0] |-> !valid_q[alloc_slot_i[0]])
      and (alloc_valid_i[1] |-> !valid_q[alloc_slot_i[1]])
      and (&alloc_valid_i |-> alloc_slot_i[0] != alloc_slot_i[1]));

  retire_slot_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_valid |-> valid_q[retire_slot]);

  ret_to_dispatched_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ret_valid_i && stage_halves != '0 |-> valid_q[ret_slot] && !illegal_q[ret_slot]);

  fill_to_allocated_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_fire |-> valid_q[fill_ret_i.rslot] && !illegal_q[fill_ret_i.rslot]
      && !(alloc_valid_i[0] && alloc_slot_i[0] == fill_ret_i.rslot)
      && !(alloc_valid_i[1] && alloc_slot_i[1] == fill_ret_i.rslot));

  stage_not_on_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stage_valid_q && alloc_valid_i[0] |-> stage_slot_q != alloc_slot_i[0])
      and (stage_valid_q && alloc_valid_i[1] |-> stage_slot_q != alloc_slot_i[1]));

  output_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= 2'd2);

  one_retire_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_retire_q |-> !direct_start && !cur_issue);

  pick_mask_one_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_mask_q == (pick_valid_q ? Slots'(1) << pick_slot_q : '0));

  pick_still_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_valid_q |-> valid_q[pick_slot_q] && head[pick_slot_q] && !issued_q[pick_slot_q]
      && ready_q[pick_slot_q][pick_upper_q] && upper_q[pick_slot_q] == pick_upper_q
      && illegal_q[pick_slot_q] == pick_illegal_q && id_q[pick_slot_q] == pick_id_q
      && len_q[pick_slot_q] == pick_len_q && error_q[pick_slot_q][pick_upper_q] == pick_error_q);

  read_half_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_valid |-> ready_q[ram_read_slot][read_half]);

  straight_never_picked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    direct_start |-> !eligible[ret_slot] && !issued_q[ret_slot]
      && !(pick_valid_q && pick_slot_q == ret_slot));

  issued_until_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issued_q & ~valid_q) == '0);

  straight_start_as_spec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    direct_start == (ret_valid_i && straight_idle && valid_q[ret_slot] && head[ret_slot]
      && !illegal_q[ret_slot] && ret_i.halves[ret_upper]));

  straight_retire_as_spec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    direct_retire == (direct_start && (!second_needed || direct_both)));

  one_issue_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {direct_start, cur_issue, pick_start}
  ));

  legal_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (alloc_valid_i[0] && !alloc_illegal_i[0] |-> alloc_len_i[0] <= 8'd1)
      and (alloc_valid_i[1] && !alloc_illegal_i[1] |-> alloc_len_i[1] == 8'd0));

  r_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rvalid_o && !rready_i |=> rvalid_o && $stable(
      {rid_o, rdata_o, rresp_o, rlast_o}
  ));
`endif

endmodule
