// Directed test of the AR field checks, with illegal reads between legal ones.

// AR OBSERVATION
// The legality of each AR handshake is taken from the reference model's rule. Data, SLVERR
// and the order of responses per ID are checked by the model at the R port.
int unsigned ar_fields_illegal_seen;
int unsigned ar_fields_mixed_pairs;  // handshakes in consecutive cycles, one of them illegal
int unsigned ar_fields_last_cycle;
bit ar_fields_last_legal;
bit ar_fields_any;

always @(posedge clk) begin
  if (rst_n === 1'b1 && f_arvalid === 1'b1 && f_arready === 1'b1) begin
    bit legal;
    legal = request_legal(f_arsize, f_arlen, f_arburst, f_araddr);
    if (!legal) begin
      ar_fields_illegal_seen++;
    end
    if (ar_fields_any && cycle == ar_fields_last_cycle + 1 && legal != ar_fields_last_legal) begin
      ar_fields_mixed_pairs++;
    end
    ar_fields_any = 1'b1;
    ar_fields_last_cycle = cycle;
    ar_fields_last_legal = legal;
  end
end

// ILLEGAL CASES
// Every AR that the request rules of the interface note call illegal, by field.
localparam int unsigned ArFieldsIds[4] = '{1, 4, 9, 200};
localparam int unsigned ArFieldsHotLines = 4;

typedef struct {
  int unsigned len;
  logic [2:0] size;
  logic [1:0] burst;
  logic [5:0] offset;
} ar_fields_t;

function automatic void ar_illegal_cases(output ar_fields_t cases[$]);
  cases.delete();

  // size other than 32-byte beats
  for (int unsigned size = 0; size < 8; size++) begin
    if (size != int'(SizeBeat)) begin
      cases.push_back('{1, 3'(size), BurstIncr, 6'h00});
    end
  end
  cases.push_back('{0, 3'd4, BurstIncr, 6'h20});
  cases.push_back('{0, 3'd6, BurstFixed, 6'h00});

  // more than two beats
  cases.push_back('{2, SizeBeat, BurstIncr, 6'h00});
  cases.push_back('{3, SizeBeat, BurstIncr, 6'h00});
  cases.push_back('{15, SizeBeat, BurstIncr, 6'h20});
  cases.push_back('{255, SizeBeat, BurstIncr, 6'h00});
  cases.push_back('{3, SizeBeat, BurstWrap, 6'h00});
  cases.push_back('{2, SizeBeat, BurstFixed, 6'h00});

  // two INCR beats from the upper half
  cases.push_back('{1, SizeBeat, BurstIncr, 6'h20});
  cases.push_back('{1, SizeBeat, BurstIncr, 6'h3f});

  // WRAP of one beat or from an address off a beat boundary
  cases.push_back('{0, SizeBeat, BurstWrap, 6'h00});
  cases.push_back('{0, SizeBeat, BurstWrap, 6'h20});
  cases.push_back('{1, SizeBeat, BurstWrap, 6'h04});
  cases.push_back('{1, SizeBeat, BurstWrap, 6'h10});
  cases.push_back('{1, SizeBeat, BurstWrap, 6'h21});
  cases.push_back('{1, SizeBeat, BurstWrap, 6'h3f});

  // FIXED of two beats
  cases.push_back('{1, SizeBeat, BurstFixed, 6'h00});
  cases.push_back('{1, SizeBeat, BurstFixed, 6'h20});

  // reserved burst type
  cases.push_back('{0, SizeBeat, 2'b11, 6'h00});
  cases.push_back('{1, SizeBeat, 2'b11, 6'h00});
endfunction

// A legal read of one of five forms: two INCR beats, one INCR beat from either half, a WRAP
// from the upper half and one FIXED beat.
task automatic ar_fields_legal_read(input int unsigned id, input addr_t address,
                                    input int unsigned form);
  case (form % 5)
    0: u_master.read(id, address, 1, BurstIncr);
    1: u_master.read(id, address | 40'h20, 0, BurstIncr);
    2: u_master.read(id, address | 40'h20, 1, BurstWrap);
    3: u_master.read(id, address | 40'h0c, 0, BurstFixed);
    default: u_master.read(id, address, 0, BurstIncr);
  endcase
endtask

task automatic test_ar_illegal_fields();
  ar_fields_t cases[$];
  addr_t hot[ArFieldsHotLines];
  logic [31:0] illegal_before;
  int unsigned illegal_sent;
  int unsigned slverr_beats;
  int unsigned slverr_before;
  int unsigned reads_before;
  int unsigned writes_before;

  ar_illegal_cases(cases);
  for (int unsigned index = 0; index < cases.size(); index++) begin
    if (request_legal(cases[index].size, 8'(cases[index].len), cases[index].burst,
                      addr_t'(cases[index].offset))) begin
      fail($sformatf("case %0d of the AR list is legal", index));
    end
  end
  reg_read(0, RegCntIllegal, illegal_before);
  illegal_sent = 0;
  slverr_beats = 0;

  // HITS
  // Each illegal read sits between two legal reads of cached lines, and its own line is
  // either cached or absent. Nothing may reach the downstream port.
  for (int unsigned line = 0; line < ArFieldsHotLines; line++) begin
    hot[line] = line_at(3 + line, 5);
    write_line(hot[line], make_line(line % 5), ArFieldsIds[line]);
  end
  wait_idle();
  reads_before = mem_reads[0];
  writes_before = mem_writes[0];
  slverr_before = up_slverr_beats;

  for (int unsigned index = 0; index < cases.size(); index++) begin
    int unsigned id;
    addr_t target;
    id = ArFieldsIds[index % 4];
    target = index % 2 == 0 ? line_at(3 + index % ArFieldsHotLines, 40 + index) : hot[index % ArFieldsHotLines];
    ar_fields_legal_read(ArFieldsIds[(index + 1) % 4], hot[(index + 1) % ArFieldsHotLines], index);
    ar_fields_legal_read(id, hot[index % ArFieldsHotLines], index + 1);
    u_master.read(id, target | addr_t'(cases[index].offset), cases[index].len,
                  cases[index].burst, cases[index].size);
    ar_fields_legal_read(id, hot[(index + 2) % ArFieldsHotLines], index + 2);
    illegal_sent++;
    slverr_beats += cases[index].len + 1;
  end
  wait_idle();
  if (mem_reads[0] != reads_before || mem_writes[0] != writes_before) begin
    fail($sformatf("illegal reads among hits made %0d memory reads and %0d writes",
                   mem_reads[0] - reads_before, mem_writes[0] - writes_before));
  end
  if (up_slverr_beats - slverr_before != slverr_beats) begin
    fail($sformatf("%0d SLVERR beats among hits, expected %0d", up_slverr_beats - slverr_before,
                   slverr_beats));
  end

  // MISSES AND WRITES
  // An illegal read of a line waits behind a legal miss of its own ID, and a write to the
  // line between them gives the legal reads after it a new version.
  set_memory(40);
  slverr_before = up_slverr_beats;
  slverr_beats  = 0;
  for (int unsigned index = 0; index < cases.size(); index++) begin
    addr_t target;
    int unsigned first;
    int unsigned second;
    target = line_at(8 + index % 4, 60 + index);
    first  = ArFieldsIds[index % 4];
    second = ArFieldsIds[(index + 3) % 4];
    ar_fields_legal_read(first, target, index);
    u_master.read(first, target | addr_t'(cases[index].offset), cases[index].len,
                  cases[index].burst, cases[index].size);
    write_line(target, make_line(index % 5), second);
    ar_fields_legal_read(second, target, index + 3);
    u_master.read(second, target | addr_t'(cases[(index + 7) % cases.size()].offset),
                  cases[(index + 7) % cases.size()].len, cases[(index + 7) % cases.size()].burst,
                  cases[(index + 7) % cases.size()].size);
    ar_fields_legal_read(first, target, index + 1);
    illegal_sent += 2;
    slverr_beats += cases[index].len + cases[(index + 7) % cases.size()].len + 2;
  end
  wait_idle();
  if (up_slverr_beats - slverr_before != slverr_beats) begin
    fail($sformatf("%0d SLVERR beats among misses, expected %0d", up_slverr_beats - slverr_before,
                   slverr_beats));
  end

  // COUNTS
  expect_reg(0, RegCntIllegal, illegal_before + illegal_sent, "CNT_ILLEGAL");
  if (ar_fields_illegal_seen != illegal_sent) begin
    fail($sformatf("%0d illegal AR handshakes, %0d sent", ar_fields_illegal_seen, illegal_sent));
  end
  if (ar_fields_mixed_pairs < cases.size()) begin
    fail($sformatf("only %0d illegal reads next to a legal one, %0d expected at least",
                   ar_fields_mixed_pairs, cases.size()));
  end
  $display("ar fields: %0d illegal reads in %0d cases, %0d next to a legal one", illegal_sent,
           cases.size(), ar_fields_mixed_pairs);
  flush_and_compare();
endtask

`CF_TB_TEST("test_ar_illegal_fields", test_ar_illegal_fields())
