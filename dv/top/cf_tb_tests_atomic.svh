// PORT OBSERVATION
// Slice 0 is watched at its upstream port. Each response is matched to its request in order
// per ID, with the W, B and R beat counts of the atomic rules of the interface note. Data
// and the OKAY outcomes are judged by the reference model, the error outcomes here.
class atomic_txn;
  int unsigned id;
  int unsigned aw_cycle;
  logic [5:0] atop;
  addr_t address;
  bit atomic;  // AWATOP not zero
  bit legal;
  int unsigned r_beats;  // R beats due, 0 for a plain write and an AtomicStore
  int unsigned w_beats;  // AWLEN + 1
  int unsigned w_seen;
  int unsigned r_seen;
  bit b_done;
  bit r_done;
  logic [1:0] b_resp;
  logic [1:0] r_resp;
  beat_t r_data;
  int unsigned b_latency;
  int unsigned r_latency;
  int unsigned w_offer_cycle;
endclass

atomic_txn atomic_r_order[UpIds][$];  // reads and atomics with R, per ID
atomic_txn atomic_b_order[UpIds][$];
atomic_txn atomic_w_order[$];
atomic_txn atomic_log[$];  // every AW of an atomic since the last clear
int unsigned atomic_w_taken;
int unsigned atomic_w_due;
int unsigned atomic_w_last_errors;
int unsigned atomic_illegal_b_slverr;
int unsigned atomic_illegal_r_slverr;
int unsigned atomic_illegal_seen;
int unsigned atomic_protocol_errors;
int unsigned atomic_done[UpIds];  // atomics with every response sent
int unsigned atomic_done_total;
int unsigned atomic_same_cycle;  // cycles with an AR and an atomic with R of one ID
int unsigned atomic_last_aw_cycle;
beat_t atomic_read_beats[UpIds][$];  // R data of plain reads while kept
bit atomic_keep_reads;

function automatic bit atomic_rule_legal(logic [5:0] atop, addr_t address, int unsigned len,
                                    logic [2:0] size, logic [1:0] burst, bit lock);
  int unsigned offset;
  int unsigned bytes;
  offset = int'(address[5:0]);
  bytes  = 1 << size;
  if (len != 0 || lock) begin
    return 0;
  end
  if (atop[5:4] == 2'b01 || atop[5:4] == 2'b10 || atop == 6'b110000) begin
    return bytes <= 8 && offset % bytes == 0 && burst == BurstIncr;
  end
  if (atop == 6'b110001) begin
    if (size < 1 || size > 5 || offset % (bytes / 2) != 0) begin
      return 0;
    end
    return burst == (offset % bytes == 0 ? BurstIncr : BurstWrap);
  end
  return 0;
endfunction

function automatic int unsigned atomic_r_beats(logic [5:0] atop, bit legal, int unsigned len);
  if (!atop[5]) begin
    return 0;
  end
  if (legal) begin
    return 1;
  end
  if (atop == 6'b110001) begin
    return (len + 1) / 2 == 0 ? 1 : (len + 1) / 2;
  end
  return len + 1;
endfunction

function automatic void atomic_clear();
  for (int unsigned id = 0; id < UpIds; id++) begin
    atomic_r_order[id].delete();
    atomic_b_order[id].delete();
    atomic_read_beats[id].delete();
    atomic_done[id] = 0;
  end
  atomic_w_order.delete();
  atomic_log.delete();
  atomic_w_taken = 0;
  atomic_w_due = 0;
  atomic_w_last_errors = 0;
  atomic_illegal_b_slverr = 0;
  atomic_illegal_r_slverr = 0;
  atomic_illegal_seen = 0;
  atomic_done_total = 0;
  atomic_same_cycle = 0;
endfunction

function automatic void atomic_finish(atomic_txn txn);
  if (txn.atomic && txn.b_done && (txn.r_beats == 0 || txn.r_done)) begin
    atomic_done[txn.id]++;
    atomic_done_total++;
  end
endfunction

function automatic void atomic_error(string message);
  atomic_protocol_errors++;
  fail(message);
endfunction

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    for (int unsigned id = 0; id < UpIds; id++) begin
      atomic_r_order[id].delete();
      atomic_b_order[id].delete();
    end
    atomic_w_order.delete();
  end else begin
    bit aw_fire;
    int aw_id;
    aw_fire = s_awvalid[0] === 1'b1 && s_awready[0] === 1'b1;
    aw_id = -1;

    // write address, the atomic's R ahead of an AR of the same cycle
    if (aw_fire) begin
      atomic_txn txn;
      txn = new();
      txn.id = int'(f_awid);
      txn.aw_cycle = cycle;
      txn.atop = f_awatop;
      txn.address = f_awaddr;
      txn.atomic = f_awatop != '0;
      txn.legal = txn.atomic ? atomic_rule_legal(
          f_awatop, f_awaddr, int'(f_awlen), f_awsize, f_awburst, f_awlock
      ) : request_legal(
          f_awsize, f_awlen, f_awburst, f_awaddr
      );
      txn.r_beats = txn.atomic ? atomic_r_beats(f_awatop, txn.legal, int'(f_awlen)) : 0;
      txn.w_beats = int'(f_awlen) + 1;
      txn.w_offer_cycle = 0;
      atomic_b_order[txn.id].push_back(txn);
      atomic_w_order.push_back(txn);
      atomic_w_due += int'(f_awlen) + 1;
      if (txn.r_beats != 0) begin
        atomic_r_order[txn.id].push_back(txn);
        aw_id = int'(txn.id);
      end
      if (txn.atomic) begin
        atomic_log.push_back(txn);
        atomic_last_aw_cycle = cycle;
        if (!txn.legal) begin
          atomic_illegal_seen++;
        end
      end
    end

    // read address
    if (s_arvalid[0] === 1'b1 && s_arready[0] === 1'b1) begin
      atomic_txn txn;
      txn = new();
      txn.id = int'(f_arid);
      txn.aw_cycle = cycle;
      txn.address = f_araddr;
      txn.atomic = 0;
      txn.legal = request_legal(f_arsize, f_arlen, f_arburst, f_araddr);
      txn.r_beats = int'(f_arlen) + 1;
      atomic_r_order[txn.id].push_back(txn);
      if (aw_id == int'(f_arid)) begin
        atomic_same_cycle++;
      end
    end

    // write data offered and taken
    if (atomic_w_order.size() != 0 && atomic_w_order[0].w_offer_cycle == 0 &&
        s_wvalid[0] === 1'b1 && atomic_w_order[0].aw_cycle < cycle) begin
      atomic_w_order[0].w_offer_cycle = cycle;
    end
    if (s_wvalid[0] === 1'b1 && s_wready[0] === 1'b1) begin
      atomic_w_taken++;
      if (atomic_w_order.size() == 0 || atomic_w_order[0].aw_cycle >= cycle) begin
        atomic_error($sformatf("slice 0 took a W beat in cycle %0d before its AW", cycle));
      end else begin
        atomic_txn txn;
        txn = atomic_w_order[0];
        txn.w_seen++;
        if ((f_wlast === 1'b1) != (txn.w_seen == txn.w_beats)) begin
          atomic_w_last_errors++;
        end
        if (txn.w_seen == txn.w_beats) begin
          void'(atomic_w_order.pop_front());
        end
      end
    end

    // write response
    if (s_bvalid[0] === 1'b1 && s_bready[0] === 1'b1) begin
      int unsigned id;
      id = int'(s_bid[0]);
      if (atomic_b_order[id].size() == 0) begin
        atomic_error($sformatf("B of ID %0d with no write open", id));
      end else begin
        atomic_txn txn;
        txn = atomic_b_order[id].pop_front();
        txn.b_done = 1;
        txn.b_resp = s_bresp[0];
        txn.b_latency = cycle - txn.aw_cycle;
        if (txn.atomic && !txn.legal) begin
          if (s_bresp[0] == RespSlvErr) begin
            atomic_illegal_b_slverr++;
          end else begin
            atomic_error($sformatf(
                         "illegal atomic AWATOP %b at %h answered B %0d, SLVERR expected",
                         txn.atop,
                         txn.address,
                         s_bresp[0]
                         ));
          end
        end
        atomic_finish(txn);
      end
    end

    // read data
    if (s_rvalid[0] === 1'b1 && s_rready[0] === 1'b1) begin
      int unsigned id;
      id = int'(s_rid[0]);
      if (atomic_r_order[id].size() == 0) begin
        atomic_error($sformatf("R of ID %0d with nothing open", id));
      end else begin
        atomic_txn txn;
        bit last_due;
        txn = atomic_r_order[id][0];
        txn.r_seen++;
        last_due = txn.r_seen == txn.r_beats;
        if ((s_rlast[0] === 1'b1) != last_due) begin
          atomic_error($sformatf(
                       "ID %0d R beat %0d of %0d of %s at %h has RLAST %b",
                       id,
                       txn.r_seen,
                       txn.r_beats,
                       txn.atomic ? "an atomic" : "a read",
                       txn.address,
                       s_rlast[0]
                       ));
        end
        if (txn.atomic && !txn.legal) begin
          if (s_rresp[0] == RespSlvErr && s_rdata[0] == '0) begin
            atomic_illegal_r_slverr++;
          end else begin
            atomic_error($sformatf(
                         "illegal atomic AWATOP %b at %h answered R %0d with data %h",
                         txn.atop,
                         txn.address,
                         s_rresp[0],
                         s_rdata[0]
                         ));
          end
        end
        if (txn.atomic) begin
          txn.r_resp = s_rresp[0];
          txn.r_data = s_rdata[0];
          txn.r_latency = cycle - txn.aw_cycle;
        end else if (atomic_keep_reads) begin
          atomic_read_beats[id].push_back(s_rdata[0]);
        end
        if (last_due || s_rlast[0] === 1'b1) begin
          void'(atomic_r_order[id].pop_front());
          txn.r_done = 1;
          atomic_finish(txn);
        end
      end
    end
  end
end

// REQUEST HELPERS
function automatic logic [5:0] atop_code(atomic_kind_e kind, atomic_op_e op = AtomicAdd,
                                         bit big = 0);
  case (kind)
    AtomicStore: return {2'b01, big, op};
    AtomicLoad: return {2'b10, big, op};
    AtomicSwap: return 6'b110000;
    default: return 6'b110001;
  endcase
endfunction

// AtomicCompare is INCR from the start of its window and WRAP from its middle.
function automatic logic [1:0] compare_burst(int unsigned offset, int unsigned size);
  return offset % (1 << size) == 0 ? BurstIncr : BurstWrap;
endfunction

function automatic beat_t atomic_beat();
  beat_t beat;
  for (int unsigned word = 0; word < BeatBits / 32; word++) begin
    beat[word*32+:32] = $urandom;
  end
  return beat;
endfunction

function automatic beat_t put_lanes(beat_t beat, int unsigned offset, int unsigned bytes,
                                   logic [255:0] value);
  for (int unsigned index = 0; index < bytes; index++) begin
    beat[((offset + index) % BeatBytes)*8+:8] = value[index*8+:8];
  end
  return beat;
endfunction

function automatic logic [255:0] line_bytes(line_t line, int unsigned offset, int unsigned bytes);
  logic [255:0] value;
  value = '0;
  for (int unsigned index = 0; index < bytes; index++) begin
    value[index*8+:8] = line[(offset+index)*8+:8];
  end
  return value;
endfunction

function automatic logic [255:0] beat_bytes(beat_t beat, int unsigned offset, int unsigned bytes);
  logic [255:0] value;
  value = '0;
  for (int unsigned index = 0; index < bytes; index++) begin
    value[index*8+:8] = beat[((offset+index)%BeatBytes)*8+:8];
  end
  return value;
endfunction

task automatic atomic_issue(input addr_t address, input atomic_kind_e kind,
                            input int unsigned size, input beat_t data, input int unsigned id,
                            input atomic_op_e op = AtomicAdd, input bit big = 0,
                            input int unsigned user = 0);
  logic [1:0] burst;
  burst = kind == AtomicCompare ? compare_burst(int'(address[5:0]), size) : BurstIncr;
  u_master.atomic(id, address, atop_code(kind, op, big), 3'(size), data, burst, 0, user);
endtask

// AtomicCompare whose compare value is the line's present bytes when match is set.
task automatic compare_issue(input addr_t line_address, input int unsigned size,
                             input int unsigned offset, input bit match, input logic [255:0] swap,
                             input int unsigned id, input int unsigned user = 0);
  beat_t data;
  logic [255:0] compare;
  int unsigned location;
  location = (1 << size) / 2;
  compare = line_bytes(current_line(key_of(line_address)), offset, location);
  if (!match) begin
    compare[7:0] = ~compare[7:0];
  end
  data = atomic_beat();
  data = put_lanes(data, offset, location, compare);
  data = put_lanes(data, offset % (1 << size) == 0 ? offset + location : offset - location,
                   location, swap);
  atomic_issue(line_address | addr_t'(offset), AtomicCompare, size, data, id, AtomicAdd, 0, user);
endtask

// A legal atomic of random type, operation, size, endianness and offset. Half of the
// compares take the line's present bytes, which match unless another atomic moves first.
task automatic any_atomic(input addr_t line_address, input int unsigned id,
                             input int unsigned user = 0);
  atomic_kind_e kind;
  int unsigned size;
  int unsigned offset;
  kind = atomic_kind_e'($urandom_range(3));
  if (kind == AtomicCompare) begin
    size = $urandom_range(5, 1);
    offset = ((1 << size) / 2) * $urandom_range(LineBytes / ((1 << size) / 2) - 1);
    compare_issue(line_address, size, offset, $urandom_range(1), {8{$urandom}}, id, user);
  end else begin
    size = $urandom_range(3);
    offset = (1 << size) * $urandom_range(LineBytes / (1 << size) - 1);
    atomic_issue(line_address | addr_t'(offset), kind, size, atomic_beat(), id,
                 atomic_op_e'($urandom_range(7)), $urandom_range(1), user);
  end
endtask

// Every atomic since the last clear, judged on its responses.
function automatic void expect_atomic_responses(string what, logic [1:0] resp);
  foreach (atomic_log[index]) begin
    atomic_txn txn;
    txn = atomic_log[index];
    if (!txn.legal) begin
      continue;
    end
    if (!txn.b_done || (txn.r_beats != 0 && !txn.r_done)) begin
      fail($sformatf("%s: atomic AWATOP %b at %h has not completed", what, txn.atop, txn.address));
    end else if (txn.b_resp != resp || (txn.r_beats != 0 && txn.r_resp != resp)) begin
      fail($sformatf(
           "%s: atomic AWATOP %b at %h answered B %0d and R %0d, %0d expected",
           what,
           txn.atop,
           txn.address,
           txn.b_resp,
           txn.r_beats != 0 ? txn.r_resp : resp,
           resp
           ));
    end
  end
endfunction

function automatic void expect_no_fill(string what, int unsigned reads_before);
  if (mem_reads[0] != reads_before) begin
    fail($sformatf("%s: %0d downstream reads for cached lines", what, mem_reads[0] - reads_before));
  end else begin
    $display("%s: no downstream read", what);
  end
endfunction

// Reads a line with ID 15 and returns both beats as the model's line layout.
task automatic read_back(input addr_t address, output line_t line);
  atomic_keep_reads = 1;
  atomic_read_beats[15].delete();
  read_line(address, 15);
  wait_idle();
  atomic_keep_reads = 0;
  if (atomic_read_beats[15].size() != 2) begin
    fail($sformatf("read back of %h gave %0d beats", address, atomic_read_beats[15].size()));
    line = '0;
  end else begin
    line = {atomic_read_beats[15][1], atomic_read_beats[15][0]};
  end
endtask

// A line of size from and an 8-byte value at an offset that brings it to size to, found with
// the reference encoder. A shrink starts from a line of the smaller size and spoils 8 bytes.
// The values mix literals, small signed words and zeros, because the encoder sizes words.
function automatic logic [63:0] swap_value();
  case ($urandom_range(3))
    0: return {$urandom, $urandom};
    1: return {32'($urandom), 32'h0};
    2: return {sext_word($urandom), sext_word($urandom)};
    default: return {sext_word($urandom), 32'($urandom)};
  endcase
endfunction

function automatic bit swap_to_size(input int unsigned from, input int unsigned to,
                                    output line_t line, output int unsigned offset,
                                    output logic [63:0] value);
  line_t base;
  for (int unsigned attempt = 0; attempt < 2000; attempt++) begin
    line_t changed;
    if (attempt % 40 == 0) begin
      base = make_line(to >= from ? from : to);
    end
    offset = 8 * $urandom_range(LineBytes / 8 - 1);
    changed = base;
    changed[offset*8+:64] = swap_value();
    if (to >= from) begin
      line = base;
      value = changed[offset*8+:64];
      if (ref_size(line) == from && ref_size(changed) == to) begin
        return 1;
      end
    end else begin
      line = changed;
      value = base[offset*8+:64];
      if (ref_size(line) == from && ref_size(base) == to) begin
        return 1;
      end
    end
  end
  return 0;
endfunction

// TYPES ON HITS AND MISSES
// Each type on its own line of the given size, or on a line that is not cached.
task automatic test_atomic_types(input int unsigned size, input bit miss);
  addr_t lines[4];
  int unsigned reads_before;
  for (int unsigned kind = 0; kind < 4; kind++) begin
    lines[kind] = line_at(3, 10 + kind, kind % SuperLines);
    if (!miss) begin
      write_line(lines[kind], make_line(size), 1 + kind);
    end
  end
  wait_idle();
  atomic_clear();
  reads_before = mem_reads[0];
  atomic_issue(lines[0] | 40'h08, AtomicStore, 3, atomic_beat(), 4, AtomicAdd);
  atomic_issue(lines[1] | 40'h24, AtomicLoad, 2, atomic_beat(), 5, AtomicEor, 1);
  atomic_issue(lines[2] | 40'h3E, AtomicSwap, 1, atomic_beat(), 6);
  wait_idle();
  compare_issue(lines[3], 3, 16, 1, {8{$urandom}}, 7);
  wait_idle();
  for (int unsigned kind = 0; kind < 4; kind++) begin
    read_line(lines[kind], 8);
  end
  wait_idle();
  expect_atomic_responses("types", RespOkay);
  if (miss) begin
    if (mem_reads[0] - reads_before != 4) begin
      fail($sformatf("%0d fills for atomics on 4 lines not cached", mem_reads[0] - reads_before));
    end
  end else begin
    expect_no_fill("atomics on cached lines", reads_before);
  end
  expect_reg(0, RegCntAtomic, 4, "CNT_ATOMIC");
  expect_reg(0, RegCntAtomicError, 0, "CNT_ATOMIC_ERROR");
  flush_and_compare();
endtask

// WRITE-BACK BUFFER ENTRIES
// The line is evicted while the write path is occupied and AW stalled, so its whole line
// stays queued in its entry, as in test_writeback_error_forwarded_line.
task automatic test_atomic_writeback_full_entry();
  addr_t address;
  int unsigned forwards;
  address = line_at(6, 1, 2);
  write_line(address, make_line(2));
  wait_idle();
  mem_aw_stall_pct[0] = 100;
  occupy_write_path(6);
  for (int unsigned tag = 2; tag <= SuperTags + 1; tag++) begin
    write_line(line_at(6, tag, 0), make_line(0), 2 + tag % 6);
  end
  wait_idle();
  expect_line_writes(address, 0, "eviction with downstream writes held");
  atomic_clear();
  atomic_issue(address | 40'h08, AtomicLoad, 3, atomic_beat(), 9, AtomicAdd);
  compare_issue(address, 4, 32, 1, {8{$urandom}}, 10);
  read_line(address, 11);
  wait_idle();
  read_counter(0, RegCntForward, forwards);
  if (forwards != 1) begin
    fail($sformatf("CNT_FORWARD reads %0d after atomics on a queued line, expected 1", forwards));
  end
  mem_aw_stall_pct[0] = 0;
  wait_idle();
  expect_atomic_responses("queued write-back", RespOkay);
  expect_reg(0, RegCntAtomic, 2, "CNT_ATOMIC");
  read_line(address, 12);
  wait_idle();
  flush_and_compare();
endtask

// A partial write misses and its fill fails, so its bytes wait in the buffer as a strobed
// partial line. The atomic must wait for that write's B and fetch memory's copy.
task automatic test_atomic_writeback_partial_entry();
  addr_t address;
  key_t key;
  address = line_at(7, 60);
  key = key_of(address);
  set_memory(60);
  mem_read_errors[key] = 1;
  set_mode(key, ModeEither);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_aw_stall_pct[slice] = 100;
  end
  poke_bytes(address, 2);
  clocks(200);
  expect_line_writes(address, 0, "partial line with downstream writes stalled");
  set_mode(key, ModeOkay);
  atomic_clear();
  atomic_issue(address | 40'h10, AtomicLoad, 3, atomic_beat(), 3, AtomicUmax);
  atomic_issue(address | 40'h30, AtomicStore, 2, atomic_beat(), 4, AtomicSet, 1);
  read_line(address, 5);
  clocks(200);
  for (int unsigned slice = 0; slice < Slices; slice++) begin
    mem_aw_stall_pct[slice] = 0;
  end
  wait_idle();
  expect_reg(0, RegCntDownReadError, 1, "CNT_DOWN_READ_ERROR");
  if (!mem_b_cycle.exists(key) || !mem_ar_cycle.exists(key) || mem_ar_cycle[key] <= mem_b_cycle[key]
      ) begin
    fail("the atomic did not fetch the line after the B of its partial line");
  end
  expect_atomic_responses("partial write-back", RespOkay);
  expect_reg(0, RegCntAtomic, 2, "CNT_ATOMIC");
  read_line(address, 6);
  wait_idle();
  flush_and_compare();
endtask

// MSHR ENTRIES
// Every request below joins the fill of its line, which the memory latency keeps open.
task automatic test_atomic_joins_mshr_entry();
  addr_t address;
  addr_t twice;
  int unsigned reads_before;
  logic [31:0] old_value;
  logic [31:0] first;
  logic [31:0] second;
  atomic_txn loads[$];
  set_memory(100);
  address = line_at(5, 7);
  twice = line_at(5, 8);
  atomic_clear();
  reads_before = mem_reads[0];
  read_line(address, 1);
  atomic_issue(address | 40'h08, AtomicLoad, 3, atomic_beat(), 2, AtomicAdd);
  read_line(address, 3);
  poke_bytes(address, 4);
  read_line(address, 5);

  // two ADDs on the same four bytes in one walk
  old_value = 32'(line_bytes(current_line(key_of(twice)), 40, 4));
  first = $urandom;
  second = $urandom;
  read_line(twice, 6);
  atomic_issue(twice | 40'h28, AtomicLoad, 2, put_lanes('0, 40, 4, 256'(first)), 7, AtomicAdd);
  atomic_issue(twice | 40'h28, AtomicLoad, 2, put_lanes('0, 40, 4, 256'(second)), 8, AtomicAdd);
  read_line(twice, 9);
  wait_idle();
  if (mem_reads[0] - reads_before != 2) begin
    fail($sformatf("%0d fills for two lines, so not every request joined", mem_reads[0] -
                                                                            reads_before));
  end
  expect_atomic_responses("joined entries", RespOkay);
  foreach (atomic_log[index]) begin
    if (key_of(atomic_log[index].address) == key_of(twice)) begin
      loads.push_back(atomic_log[index]);
    end
  end
  if (loads.size() != 2) begin
    fail($sformatf("%0d atomics seen on the second line", loads.size()));
  end else begin
    if (32'(beat_bytes(loads[0].r_data, 40, 4)) != old_value ||
        32'(beat_bytes(loads[1].r_data, 40, 4)) != old_value + first) begin
      fail($sformatf(
           "two ADDs in one walk returned %h and %h, expected %h and %h",
           32'(beat_bytes(loads[0].r_data, 40, 4)),
           32'(beat_bytes(loads[1].r_data, 40, 4)),
           old_value,
           old_value + first
           ));
    end
  end
  expect_reg(0, RegCntAtomic, 3, "CNT_ATOMIC");
  flush_and_compare();
endtask

// SIZE CHANGES
// An 8-byte AtomicSwap moves a line between sizes in both directions.
task automatic test_atomic_size_moves();
  int unsigned moves[6][2] = '{'{0, 1}, '{1, 0}, '{1, 2}, '{2, 1}, '{3, 4}, '{4, 3}};
  int unsigned reads_before;
  int unsigned issue_cycle;
  foreach (moves[index]) begin
    addr_t address;
    line_t line;
    line_t expected;
    line_t seen;
    int unsigned offset;
    logic [63:0] value;
    address = line_at(9, 20 + index, index % SuperLines);
    if (!swap_to_size(moves[index][0], moves[index][1], line, offset, value)) begin
      fail($sformatf("no line found that moves from size %0d to %0d", moves[index][0],
                     moves[index][1]));
      continue;
    end
    write_line(address, line);
    wait_idle();
    reads_before = mem_reads[0];
    issue_cycle = cycle;
    atomic_issue(address | addr_t'(offset), AtomicSwap, 3, put_lanes(atomic_beat(), offset, 8,
                                                                      256'(value)), 3);
    wait_idle();
    expected = line;
    expected[offset*8+:64] = value;
    read_back(address, seen);
    if (seen != expected) begin
      fail($sformatf("size %0d to %0d: line reads %h, expected %h", moves[index][0],
                     moves[index][1], seen, expected));
    end
    // A zero line has no data command, so its install shows in zero_installed alone.
    if (moves[index][1] == 0) begin
      if (!zero_installed[0].exists(key_of(address)) ||
          zero_installed[0][key_of(address)] < issue_cycle) begin
        fail($sformatf("size %0d to 0: no install of a zero line", moves[index][0]));
      end
    end else if (!placements[0].exists(key_of(address)) ||
                 placements[0][key_of(address)].size != moves[index][1]) begin
      fail($sformatf("size %0d to %0d: line placed with size %0d", moves[index][0],
                     moves[index][1], placements[0].exists(key_of(address)) ?
                         placements[0][key_of(address)].size : 99));
    end
    expect_no_fill($sformatf("size %0d to %0d", moves[index][0], moves[index][1]),
                   reads_before);
  end
  expect_reg(0, RegCntAtomic, 6, "CNT_ATOMIC");
  flush_and_compare();
endtask

// AT3: a line of one sub-block in a full set of dirty lines grows to two. Fifteen raw lines,
// the line and one line of three fill the 64 slots. The same growth by a plain partial write
// in a set built the same way gives the victims to expect.
task automatic at3_full_set(input int unsigned set, input line_t line);
  for (int unsigned index = 1; index < 16; index++) begin
    write_line(line_at(set, 1 + index / SuperLines, index % SuperLines), make_line(RawSize),
               1 + index % 8);
  end
  wait_idle();
  write_line(line_at(set, 1, 0), line);
  wait_idle();
  write_line(line_at(set, 5, 0), make_line(3), 2);
  wait_idle();
endtask

// The B of a write comes before its install, so the counters are read a while after it.
task automatic at3_drain(output int unsigned evictions, output int unsigned writebacks);
  wait_idle(200);
  read_counter(0, RegCntEviction, evictions);
  read_counter(0, RegCntWriteBack, writebacks);
  for (int unsigned waited = 0; writebacks < evictions && waited < DirtyStreamDrain;
       waited += 100) begin
    clocks(100);
    read_counter(0, RegCntWriteBack, writebacks);
  end
endtask

task automatic test_at3_atomic_growth_full_set();
  line_t line;
  int unsigned offset;
  logic [63:0] value;
  strb_t strb;
  int unsigned evictions[3];
  int unsigned writebacks[3];
  int unsigned reads_before;
  int unsigned writes_before;
  if (!swap_to_size(1, 2, line, offset, value)) begin
    fail("no line of size 1 found that an 8-byte swap grows to 2");
    return;
  end
  at3_full_set(8, line);
  at3_full_set(10, line);
  at3_drain(evictions[0], writebacks[0]);
  if (evictions[0] != 0) begin
    fail($sformatf("%0d evictions while the two sets were filled", evictions[0]));
  end

  // plain partial write
  strb = '0;
  strb[offset+:8] = '1;
  write_bytes(line_at(8, 1, 0), line_t'(value) << (offset * 8), strb, 3);
  at3_drain(evictions[1], writebacks[1]);

  // atomic
  writes_before = mem_writes[0];
  reads_before = mem_reads[0];
  atomic_clear();
  atomic_issue(line_at(10, 1, 0) | addr_t'(offset), AtomicSwap, 3, put_lanes(
               atomic_beat(), offset, 8, 256'(value)), 4);
  at3_drain(evictions[2], writebacks[2]);
  expect_atomic_responses("growth in a full set", RespOkay);
  expect_no_fill("atomic growth in a full set", reads_before);
  $display("growth in a full set: partial write %0d evictions %0d write-backs, atomic %0d and %0d",
           evictions[1] - evictions[0], writebacks[1] - writebacks[0], evictions[2] - evictions[1],
           writebacks[2] - writebacks[1]);
  if (evictions[1] == evictions[0]) begin
    fail("the partial write took no victim, so the set was not full");
  end
  if (evictions[2] - evictions[1] != evictions[1] - evictions[0] ||
      writebacks[2] - writebacks[1] != writebacks[1] - writebacks[0]) begin
    fail("the atomic's victims differ from those of the same partial write");
  end
  if (mem_writes[0] - writes_before != writebacks[2] - writebacks[1]) begin
    fail($sformatf("%0d downstream writes beside %0d victim write-backs",
                   mem_writes[0] - writes_before, writebacks[2] - writebacks[1]));
  end
  for (int unsigned index = 0; index < 16; index++) begin
    read_line(line_at(10, 1 + index / SuperLines, index % SuperLines), 1 + index % 8);
  end
  read_line(line_at(10, 5, 0), 9);
  wait_idle();
  flush_and_compare();
endtask

// ERRORS
// The fill of a line with reads, atomics and a plain write fails, and so does the fill of a
// line whose only write target is an atomic, which must then send no partial line.
task automatic test_atomic_fill_error();
  addr_t address;
  addr_t atomic_only;
  set_memory(80);
  address = line_at(12, 6);
  atomic_only = line_at(12, 7);
  mem_read_errors[key_of(address)] = 1;
  mem_read_errors[key_of(atomic_only)] = 1;
  set_mode(key_of(address), ModeSlvErr);
  set_mode(key_of(atomic_only), ModeSlvErr);
  set_atomic_mode(key_of(address), ModeSlvErr);
  set_atomic_mode(key_of(atomic_only), ModeSlvErr);
  atomic_clear();
  read_line(address, 1);
  atomic_issue(address | 40'h08, AtomicLoad, 3, atomic_beat(), 2, AtomicAdd);
  poke_bytes(address, 3);
  atomic_issue(address | 40'h28, AtomicStore, 2, atomic_beat(), 4, AtomicSet);
  compare_issue(address, 2, 4, 1, {8{$urandom}}, 5);
  read_line(address, 6);
  read_line(atomic_only, 7);
  atomic_issue(atomic_only | 40'h20, AtomicSwap, 3, atomic_beat(), 8);
  wait_idle();
  set_mode(key_of(address), ModeOkay);
  set_mode(key_of(atomic_only), ModeOkay);
  set_atomic_mode(key_of(address), ModeOkay);
  set_atomic_mode(key_of(atomic_only), ModeOkay);
  expect_atomic_responses("failed fill", RespSlvErr);
  expect_reg(0, RegCntAtomic, 0, "CNT_ATOMIC");
  expect_reg(0, RegCntAtomicError, 4, "CNT_ATOMIC_ERROR");
  expect_reg(0, RegCntDownReadError, 2, "CNT_DOWN_READ_ERROR");
  if (mem_line_writes.exists(key_of(atomic_only))) begin
    fail("a failed fill whose only write target is an atomic sent a partial line");
  end
  if (!mem_line_writes.exists(key_of(address))) begin
    fail("the plain write of the failed fill did not reach memory");
  end
  read_line(address, 9);
  read_line(atomic_only, 10);
  wait_idle();
  flush_and_compare();
endtask

// A clean line with a double error is fetched again and the atomic is performed on memory's
// copy. A dirty one is poisoned, and its atomics fail and leave it as it was.
task automatic test_atomic_double_error();
  addr_t clean_address;
  addr_t dirty_address;
  int unsigned reads_before;
  clean_address = line_at(11, 4);
  dirty_address = line_at(11, 5);
  mem_store[key_of(clean_address)] = make_line(2);
  read_line(clean_address);
  write_line(dirty_address, make_line(3));
  wait_idle();

  // clean line
  flip_stored_bit(clean_address, 0, 5);
  flip_stored_bit(clean_address, 0, 9, flip_actor);
  atomic_clear();
  reads_before = mem_reads[0];
  atomic_issue(clean_address | 40'h18, AtomicLoad, 3, atomic_beat(), 2, AtomicSmin, 1);
  wait_idle();
  expect_atomic_responses("clean line with a double error", RespOkay);
  if (mem_reads[0] - reads_before != 1) begin
    fail($sformatf("%0d fills for the clean line with a double error", mem_reads[0] -
                                                                          reads_before));
  end
  expect_reg(0, RegCntAtomic, 1, "CNT_ATOMIC");
  read_line(clean_address, 3);
  wait_idle();

  // dirty line
  flip_stored_bit(dirty_address, 0, 3);
  flip_stored_bit(dirty_address, 0, 4, flip_actor);
  set_mode(key_of(dirty_address), ModeSlvErr);
  set_atomic_mode(key_of(dirty_address), ModeSlvErr);
  atomic_clear();
  atomic_issue(dirty_address | 40'h08, AtomicLoad, 3, atomic_beat(), 4, AtomicAdd);
  atomic_issue(dirty_address | 40'h30, AtomicStore, 0, atomic_beat(), 5, AtomicEor);
  compare_issue(dirty_address, 5, 16, 1, {8{$urandom}}, 6);
  wait_idle();
  expect_atomic_responses("poisoned line", RespSlvErr);
  expect_reg(0, RegCntAtomic, 1, "CNT_ATOMIC");
  expect_reg(0, RegCntAtomicError, 3, "CNT_ATOMIC_ERROR");
  read_line(dirty_address, 7);
  wait_idle();
  write_line(dirty_address, make_line(2), 8);
  wait_idle();
  set_mode(key_of(dirty_address), ModeOkay);
  set_atomic_mode(key_of(dirty_address), ModeOkay);
  read_line(dirty_address, 9);
  wait_idle();
  flush_and_compare();
endtask

// AT2: ILLEGAL ATOMICS
typedef struct {
  logic [5:0] atop;
  int unsigned size;
  int unsigned offset;
  logic [1:0] burst;
  int unsigned len;
  bit lock;
} atomic_case_t;

function automatic void illegal_atomic_cases(output atomic_case_t cases[$]);
  cases.delete();

  // wrong size
  cases.push_back('{6'b010000, 4, 0, BurstIncr, 0, 0});
  cases.push_back('{6'b100000, 5, 0, BurstIncr, 0, 0});
  cases.push_back('{6'b110000, 4, 16, BurstIncr, 0, 0});
  cases.push_back('{6'b110001, 0, 0, BurstIncr, 0, 0});
  cases.push_back('{6'b110001, 6, 0, BurstIncr, 0, 0});
  cases.push_back('{6'b101111, 7, 0, BurstIncr, 0, 0});

  // misalignment
  cases.push_back('{6'b010011, 3, 4, BurstIncr, 0, 0});
  cases.push_back('{6'b101000, 2, 2, BurstIncr, 0, 0});
  cases.push_back('{6'b110000, 1, 33, BurstIncr, 0, 0});
  cases.push_back('{6'b110001, 3, 2, BurstIncr, 0, 0});
  cases.push_back('{6'b110001, 4, 8, BurstIncr, 0, 0});
  cases.push_back('{6'b110001, 4, 16, BurstWrap, 0, 0});

  // wrong burst
  cases.push_back('{6'b010001, 3, 8, BurstFixed, 0, 0});
  cases.push_back('{6'b100110, 2, 4, BurstWrap, 0, 0});
  cases.push_back('{6'b110000, 3, 0, 2'b11, 0, 0});
  cases.push_back('{6'b110001, 3, 0, BurstFixed, 0, 0});
  cases.push_back('{6'b110001, 5, 16, BurstIncr, 0, 0});

  // AWLEN 1 to 3
  for (int unsigned len = 1; len <= 3; len++) begin
    cases.push_back('{6'b100000, 3, 8, BurstIncr, len, 0});
    cases.push_back('{6'b110001, 3, 8, BurstIncr, len, 0});
  end
  cases.push_back('{6'b010101, 2, 4, BurstIncr, 1, 0});
  cases.push_back('{6'b110000, 0, 7, BurstIncr, 3, 0});

  // AWLOCK
  cases.push_back('{6'b101010, 3, 0, BurstIncr, 0, 1});
  cases.push_back('{6'b110001, 2, 4, BurstIncr, 0, 1});
  cases.push_back('{6'b011111, 0, 1, BurstIncr, 0, 1});

  // reserved codes, without and with AWATOP[5]
  cases.push_back('{6'b000001, 3, 0, BurstIncr, 0, 0});
  cases.push_back('{6'b000111, 2, 4, BurstIncr, 0, 0});
  cases.push_back('{6'b001100, 0, 3, BurstIncr, 1, 0});
  cases.push_back('{6'b110010, 3, 0, BurstIncr, 0, 0});
  cases.push_back('{6'b110111, 2, 4, BurstIncr, 0, 0});
  cases.push_back('{6'b111000, 3, 8, BurstIncr, 2, 0});
  cases.push_back('{6'b111111, 0, 0, BurstIncr, 3, 0});
endfunction

task automatic test_at2_illegal_atomics();
  atomic_case_t cases[$];
  addr_t address;
  int unsigned w_expected;
  int unsigned r_expected;
  int unsigned b_expected;
  int unsigned legal_atomics;
  address = line_at(1, 2);
  write_line(address, make_line(3));
  wait_idle();
  atomic_clear();
  illegal_atomic_cases(cases);
  w_expected = 0;
  r_expected = 0;
  b_expected = 0;
  legal_atomics = 0;
  foreach (cases[index]) begin
    int unsigned id;
    id = 1 + index % 6;
    if (atomic_rule_legal(cases[index].atop, address | addr_t'(cases[index].offset), cases[index].len,
                     3'(cases[index].size), cases[index].burst, cases[index].lock)) begin
      fail($sformatf("case %0d is legal by the interface rules", index));
    end
    u_master.atomic(id, address | addr_t'(cases[index].offset), cases[index].atop,
                    3'(cases[index].size), atomic_beat(), cases[index].burst, cases[index].len, 0,
                    cases[index].lock);
    w_expected += cases[index].len + 1;
    r_expected += atomic_r_beats(cases[index].atop, 0, cases[index].len);
    b_expected++;

    // legal traffic of the same ID right behind
    case (index % 3)
      0: begin
        read_line(address, id);
        atomic_issue(address | 40'h10, AtomicLoad, 3, atomic_beat(), id, AtomicAdd);
        w_expected += 1;
        legal_atomics++;
      end
      1: begin
        write_bytes(address, random_data(), random_strobes(), id);
        compare_issue(address, 2, 6, 1, {8{$urandom}}, id);
        w_expected += 3;
        legal_atomics++;
      end
      default: begin
        atomic_issue(address | 40'h3C, AtomicStore, 2, atomic_beat(), id, AtomicUmin, 1);
        u_master.read(id, address | 40'h20, 0, BurstIncr);
        w_expected += 1;
        legal_atomics++;
      end
    endcase
  end
  wait_idle();
  $display("illegal atomics: %0d cases, %0d W beats taken of %0d sent, %0d SLVERR B",
           cases.size(), atomic_w_taken, w_expected, atomic_illegal_b_slverr);
  $display("illegal atomics: %0d SLVERR R beats, %0d expected", atomic_illegal_r_slverr,
           r_expected);
  if (atomic_w_taken != w_expected) begin
    fail($sformatf("%0d W beats taken, %0d sent", atomic_w_taken, w_expected));
  end
  if (atomic_w_last_errors != 0) begin
    fail($sformatf("%0d W beats with WLAST out of place", atomic_w_last_errors));
  end
  if (atomic_illegal_seen != b_expected || atomic_illegal_b_slverr != b_expected) begin
    fail($sformatf("%0d illegal atomics seen and %0d SLVERR B, %0d expected",
                   atomic_illegal_seen, atomic_illegal_b_slverr, b_expected));
  end
  if (atomic_illegal_r_slverr != r_expected) begin
    fail($sformatf("%0d SLVERR R beats of illegal atomics, %0d expected", atomic_illegal_r_slverr,
                   r_expected));
  end
  expect_atomic_responses("legal atomics beside illegal ones", RespOkay);
  expect_reg(0, RegCntIllegal, b_expected, "CNT_ILLEGAL");
  expect_reg(0, RegCntAtomic, legal_atomics, "CNT_ATOMIC");
  expect_reg(0, RegCntAtomicError, 0, "CNT_ATOMIC_ERROR");
  flush_and_compare();
endtask

// AT4: AR AND ATOMIC OF ONE ID IN ONE CYCLE
// Both are queued in the same time step, so the manager raises ARVALID and AWVALID on the
// same edge. A two-beat read behind a one-beat atomic R shows any swap of the two by RLAST.
task automatic test_at4_ar_atomic_same_cycle();
  int unsigned rounds;
  rounds = 0;
  for (int unsigned index = 0; index < 8; index++) begin
    write_line(line_at(2, 10 + index), make_line(index % 5), 1 + index);
  end
  wait_idle();
  atomic_clear();
  for (int unsigned round = 0; round < 16; round++) begin
    addr_t atomic_line;
    addr_t read_address;
    int unsigned id;
    id = 3 + round % 4;
    atomic_line = line_at(2, 10 + round % 8);
    read_address = round % 2 == 0 ? atomic_line : line_at(2, 20 + round);
    wait_idle(2);
    @(posedge clk);
    #(ClockPeriod / 4);
    u_master.read(id, read_address, 1, BurstIncr);
    case (round % 3)
      0: atomic_issue(atomic_line | 40'h08, AtomicLoad, 3, atomic_beat(), id, AtomicAdd);
      1: atomic_issue(atomic_line | 40'h24, AtomicSwap, 2, atomic_beat(), id);
      default: compare_issue(atomic_line, 3, 44, 1, {8{$urandom}}, id);
    endcase
    rounds++;
  end
  wait_idle();
  $display("AR and atomic of one ID accepted in one cycle %0d times in %0d rounds",
           atomic_same_cycle, rounds);
  if (atomic_same_cycle != rounds) begin
    fail($sformatf("the AR and the atomic met in one cycle in %0d of %0d rounds",
                   atomic_same_cycle, rounds));
  end
  expect_atomic_responses("AR and atomic in one cycle", RespOkay);
  expect_reg(0, RegCntAtomic, rounds, "CNT_ATOMIC");
  flush_and_compare();
endtask

// ATOMICCOMPARE AT EVERY SIZE
// The compare value is the lower half of the window (INCR) or the upper half (WRAP). Each
// result is also checked against the testbench's own copy of the line.
task automatic test_atomic_compare_sizes();
  int unsigned count;
  count = 0;
  for (int unsigned size = 1; size <= 5; size++) begin
    addr_t address;
    line_t expected;
    line_t seen;
    address = line_at(13, size, size % SuperLines);
    expected = make_line(1 + size % 4);
    write_line(address, expected);
    wait_idle();
    for (int unsigned half = 0; half < 2; half++) begin
      for (int unsigned match = 0; match < 2; match++) begin
        int unsigned window;
        int unsigned offset;
        int unsigned location;
        logic [255:0] swap;
        location = (1 << size) / 2;
        window = (1 << size) * $urandom_range(LineBytes / (1 << size) - 1);
        offset = window + half * location;
        swap = {8{$urandom}};
        atomic_clear();
        compare_issue(address, size, offset, match, swap, 2 + size);
        wait_idle();
        expect_atomic_responses($sformatf("compare of %0d bytes", 1 << size), RespOkay);
        if (atomic_log.size() == 1 && beat_bytes(atomic_log[0].r_data, offset, location) !=
            line_bytes(expected, offset, location)) begin
          fail($sformatf("compare at %0d of %0d bytes returned an old value other than the line's",
                         offset, 1 << size));
        end
        if (match) begin
          for (int unsigned index = 0; index < location; index++) begin
            expected[(offset+index)*8+:8] = swap[index*8+:8];
          end
        end
        read_back(address, seen);
        if (seen != expected) begin
          fail($sformatf("compare at %0d of %0d bytes, %s: line reads %h, expected %h", offset,
                         1 << size, match ? "matching" : "not matching", seen, expected));
        end
        count++;
      end
    end
  end
  expect_reg(0, RegCntAtomic, count, "CNT_ATOMIC");
  flush_and_compare();
endtask

// PARTITIONS, POWER AND RESET
task automatic test_atomic_partition_quota();
  int unsigned set;
  int unsigned occupancy;
  line_t line;
  int unsigned offset;
  logic [63:0] value;
  set = 5;
  if (!swap_to_size(1, 2, line, offset, value)) begin
    fail("no line of size 1 found that an 8-byte swap grows to 2");
    return;
  end
  set_quota(0, 1, 8);
  write_part(line_at(set, 1, 0), line, 1, 1);
  write_part(line_at(set, 1, 1), make_line(1), 1, 2);
  write_part(line_at(set, 1, 2), make_line(3), 1, 3);
  write_part(line_at(set, 1, 3), make_line(3), 1, 4);
  wait_idle();
  expect_occupancy(0, 1, 8, "partition 1 at its quota");
  atomic_clear();

  // growth of a cached line, then misses that install at quota
  atomic_issue(line_at(set, 1, 0) | addr_t'(offset), AtomicSwap, 3, put_lanes(
               atomic_beat(), offset, 8, 256'(value)), 5, AtomicAdd, 0, 1);
  for (int unsigned index = 0; index < 6; index++) begin
    any_atomic(line_at(set, 2 + index / SuperLines, index % SuperLines), 6 + index % 4, 1);
    any_atomic(line_at(set, 1, index % SuperLines), 10 + index % 4, 1);
  end
  wait_idle();
  read_occupancy(0, 1, occupancy);
  $display("partition 1 holds %0d sub-blocks against a quota of 8", occupancy);
  if (occupancy > 8) begin
    fail($sformatf("atomics left partition 1 at %0d sub-blocks over its quota of 8", occupancy));
  end
  expect_atomic_responses("partition at quota", RespOkay);
  expect_reg(0, RegCntAtomic, 13, "CNT_ATOMIC");
  for (int unsigned index = 0; index < 6; index++) begin
    read_part(line_at(set, 2 + index / SuperLines, index % SuperLines), 1, 1);
  end
  wait_idle();
  flush_and_compare();
endtask

// Random atomics with reads and plain writes over a few lines of slice 0.
task automatic atomic_traffic(input int unsigned count, input int unsigned sets,
                              input int unsigned tags);
  for (int unsigned index = 0; index < count; index++) begin
    addr_t address;
    int unsigned id;
    address = line_at($urandom_range(sets - 1), 1 + $urandom_range(tags - 1),
                      $urandom_range(SuperLines - 1));
    id = $urandom_range(15);
    case ($urandom_range(5))
      0: read_line(address, id);
      1: write_bytes(address, random_data(), random_strobes(), id);
      2: write_line(address, make_line($urandom_range(RawSize)), id);
      default: any_atomic(address, id);
    endcase
    if ($urandom_range(3) == 0) begin
      clocks($urandom_range(4));
    end
  end
endtask

task automatic test_atomic_power_down_under_traffic();
  reg_write(0, RegIrqEnable, 32'(IrqPowerDone));
  atomic_traffic(200, 8, 6);
  wait_idle();
  for (int unsigned step = 0; step < 3; step++) begin
    region_mask_t down;
    down = step == 1 ? 4'b0000 : (step == 0 ? 4'b1110 : 4'b0100);
    fork
      atomic_traffic(200, 8, 6);
      begin
        power_request(down);
        power_wait_done(down);
      end
    join
    wait_idle();
  end
  expect_reg(0, RegCntAtomicError, 0, "CNT_ATOMIC_ERROR");
  power_request(4'b0000);
  power_wait_done(4'b0000);
  flush_and_compare();
endtask

task automatic test_atomic_reset_in_flight();
  set_memory(30);
  for (int unsigned round = 0; round < 3; round++) begin
    atomic_traffic(120, 4, 4);
    clocks(40 + 30 * round);
    apply_reset();
    wait_init();
  end
  atomic_clear();
  atomic_traffic(200, 4, 4);
  wait_idle();
  expect_atomic_responses("atomics after the resets", RespOkay);
  flush_and_compare();
endtask

// AWVALID is held through the reset, so the atomic is taken in the first cycle after
// initialization, as the read of test_first_access_after_init is.
task automatic test_atomic_first_cycle_after_init();
  int unsigned release_cycle;
  int unsigned accepted;
  addr_t address;
  address = line_at(2, 3);
  write_line(address, make_line(2));
  wait_idle();
  #(ClockPeriod / 3);
  rst_n = 1'b0;
  u_master.flush();
  reset_model();
  resets++;
  clocks(3);
  atomic_clear();
  atomic_issue(address | 40'h10, AtomicLoad, 3, atomic_beat(), 1, AtomicAdd);
  #(ClockPeriod / 3);
  rst_n = 1'b1;
  @(posedge clk);
  release_cycle = cycle;
  while (!(s_awvalid[0] === 1'b1 && s_awready[0] === 1'b1) && cycle < release_cycle + 200) begin
    @(posedge clk);
  end
  accepted = cycle - release_cycle + 1;
  $display("atomic accepted at edge %0d after the reset release", accepted);
  if (accepted < 2 + TbSets || accepted > 2 + TbSets + 5) begin
    fail($sformatf("atomic accepted %0d edges after the reset release, expected %0d to %0d",
                   accepted, 2 + TbSets, 2 + TbSets + 5));
  end
  wait_idle();
  expect_atomic_responses("atomic right after initialization", RespOkay);
  expect_reg(0, RegCntAtomic, 1, "CNT_ATOMIC");
  read_line(address, 2);
  wait_idle();
  flush_and_compare();
endtask

`CF_TB_COVER_TEST("test_atomic_types_raw", test_atomic_types(RawSize, 0))
`CF_TB_TEST("test_atomic_types_compressed", test_atomic_types(2, 0))
`CF_TB_TEST("test_atomic_types_zero", test_atomic_types(0, 0))
`CF_TB_TEST("test_atomic_types_miss", test_atomic_types(0, 1))
`CF_TB_TEST("test_atomic_writeback_full_entry", test_atomic_writeback_full_entry())
`CF_TB_TEST("test_atomic_writeback_partial_entry", test_atomic_writeback_partial_entry())
`CF_TB_TEST("test_atomic_joins_mshr_entry", test_atomic_joins_mshr_entry())
`CF_TB_TEST("test_atomic_size_moves", test_atomic_size_moves())
`CF_TB_TEST("test_at3_atomic_growth_full_set", test_at3_atomic_growth_full_set())
`CF_TB_TEST("test_atomic_fill_error", test_atomic_fill_error())
`CF_TB_COVER_TEST("test_atomic_double_error", test_atomic_double_error())
`CF_TB_TEST("test_at2_illegal_atomics", test_at2_illegal_atomics())
`CF_TB_TEST("test_at4_ar_atomic_same_cycle", test_at4_ar_atomic_same_cycle())
`CF_TB_TEST("test_atomic_compare_sizes", test_atomic_compare_sizes())
`CF_TB_TEST("test_atomic_partition_quota", test_atomic_partition_quota())
`CF_TB_COVER_TEST("test_atomic_power_down_under_traffic", test_atomic_power_down_under_traffic())
`CF_TB_TEST("test_atomic_reset_in_flight", test_atomic_reset_in_flight())
`CF_TB_TEST("test_atomic_first_cycle_after_init", test_atomic_first_cycle_after_init())
