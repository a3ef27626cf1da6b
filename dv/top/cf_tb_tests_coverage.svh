// REGISTER MAP
// Offsets, reset values and field masks as the register table of the interface document
// gives them.
typedef struct {
  logic [11:0] offset;
  logic [31:0] reset;
  logic [31:0] writable;
} reg_spec_t;

function automatic bit offset_mapped(logic [11:0] offset);
  return offset <= 12'h054 || offset == 12'h060 || offset == 12'h064 || offset == 12'h070 ||
      offset == 12'h074 || (offset >= 12'h080 && offset <= 12'h088) ||
      (offset >= 12'h090 && offset <= 12'h09C) || offset == 12'h0FC ||
      (offset >= 12'h100 && offset <= 12'h15C);
endfunction

// Power control is left out, because a write starts a power sequence.
function automatic reg_spec_t register_spec(logic [11:0] offset);
  reg_spec_t spec;
  spec.offset = offset;
  spec.reset = '0;
  spec.writable = '0;
  case (offset)
    12'h000: spec.reset = 32'h4346534C;
    12'h004: spec.reset = 32'h0000_0103;
    12'h008: spec.writable = 32'h1;
    12'h00C: spec.reset = 32'h1;
    12'h010: begin
      spec.reset = 12;
      spec.writable = 32'h1F;
    end
    12'h014: begin
      spec.reset = 4;
      spec.writable = 32'h1F;
    end
    12'h018: begin
      spec.reset = 4096;
      spec.writable = 32'hFFFF;
    end
    12'h01C: spec.writable = 32'hFF_FFFF;
    12'h040: spec.writable = 32'h0000_0333;
    12'h044, 12'h04C: spec.writable = 32'hFFFF_FFC0;
    12'h048, 12'h050: spec.writable = 32'hFFFF_FFFF;
    12'h074: spec.writable = 32'h1F;
    12'h090: begin
      spec.reset = 32'h2008_0F20;
      spec.writable = 32'h7F7F_0F31;
    end
    12'h098: begin
      spec.reset = BypassCtrlReset;
      spec.writable = 32'h73;
    end
    12'h09C: spec.reset = SelectorMid;
    default: begin
      if (offset >= 12'h020 && offset <= 12'h02C) begin
        spec.reset = 64 * TbSets;
        spec.writable = 32'h3_FFFF;
      end
    end
  endcase
  return spec;
endfunction

task automatic check_register_resets(input string when);
  for (int unsigned word = 0; word < 12'h158 / 4; word++) begin
    logic [11:0] offset;
    offset = 12'(word * 4);
    if (offset_mapped(offset) && offset != RegPowerCtrl) begin
      expect_reg(0, offset, register_spec(offset).reset, $sformatf("offset %h %s", offset, when));
    end
  end
endtask

task automatic test_register_map();
  logic [31:0] value;
  bit slverr;

  check_register_resets("after reset");

  // writable fields and read-only bits
  for (int unsigned word = 0; word < 12'h158 / 4; word++) begin
    reg_spec_t spec;
    logic [11:0] offset;
    logic [31:0] expected;
    offset = 12'(word * 4);
    if (!offset_mapped(offset) || offset == RegPowerCtrl || offset == RegMaintCmd) begin
      continue;
    end
    spec = register_spec(offset);
    expected = (spec.reset & ~spec.writable) | spec.writable;
    if (offset == RegPfCtrl) begin
      expected[PfMaxDegreeShift+:2] = 2'd2;  // a maximum degree of 3 is stored as 2
    end
    if (offset == RegBypassCtrl) begin
      expected = 32'h40;  // MODE 3 is stored as 0 and MIN_SIZE 7 as 4
    end
    reg_write(0, offset, 32'hFFFF_FFFF);
    expect_reg(0, offset, expected, $sformatf("offset %h after writing ones", offset));
    reg_write(0, offset, 32'h0);
    expect_reg(0, offset, offset == RegBypassCtrl ? 32'h10 : spec.reset & ~spec.writable, $sformatf(
               "offset %h after writing zero", offset));
    reg_write(0, offset, spec.reset);
  end
  reg_write(0, RegMaintCmd, 32'h7FFF_FFFF);
  expect_reg(0, RegMaintCmd, 32'h333, "MAINT_CMD fields without GO");
  reg_write(0, RegMaintCmd, 32'h0);

  // unmapped offsets answer PSLVERR, read zero and change nothing
  for (int unsigned word = 0; word < 1024; word++) begin
    logic [11:0] offset;
    offset = 12'(word * 4);
    if (offset_mapped(offset)) begin
      continue;
    end
    u_apb.transfer(0, 1'b0, offset, '0, value, slverr);
    if (!slverr || value !== '0) begin
      fail($sformatf("read of unmapped offset %h gave %h with PSLVERR %0d", offset, value, slverr));
    end
    u_apb.transfer(0, 1'b1, offset, 32'hFFFF_FFFF, value, slverr);
    if (!slverr) begin
      fail($sformatf("write of unmapped offset %h gave no PSLVERR", offset));
    end
  end

  // the two low address bits are ignored
  for (int unsigned low = 1; low < 4; low++) begin
    expect_reg(0, RegId | 12'(low), 32'h4346534C, $sformatf("ID at byte %0d", low));
  end
  check_register_resets("after the sweep");
endtask

// ONE-BEAT WRITES
// Single-beat INCR writes to either half of a line, on hits and on misses, with full and
// partial strobes. The reads and the final flush are checked against the reference model.
task automatic test_one_beat_writes();
  addr_t address;
  for (int unsigned index = 0; index < 8; index++) begin
    address = line_at(6, 40 + index);
    if (index % 2 == 1) begin
      write_line(address, make_line(index % 5));
      wait_idle();
    end
    u_master.write(1, address | (index % 4 >= 2 ? 40'h20 : 40'h0), random_data(),
                   index < 4 ? AllStrobes : random_strobes(), 0, BurstIncr);
    read_line(address);
    wait_idle();
  end
  flush_and_compare();
endtask

// MAINTENANCE MEETS A LATER MISS
// A fill of another line is open when a clean-and-invalidate by address starts, so the walk
// waits for it, and a read miss of the cleaned line is made during that wait. The reads and
// the memory are checked against the reference model.
task automatic test_clean_meets_later_miss();
  addr_t address;
  addr_t other;
  int unsigned waited;
  set_memory(300);
  other   = line_at(9, 30);
  address = line_at(9, 31);
  read_line(other, 1);
  waited = 0;
  while (!down_reads_of.exists(
      key_of(other)
  ) && waited < IdleTimeout) begin
    @(posedge clk);
    waited++;
  end
  maint_start(0, MaintCleanInvalidate, ScopeAddress, address, address);
  clocks(20);
  read_line(address, 2);
  wait_maint_done(0);
  wait_idle();
  read_line(address, 3);
  wait_idle();
  flush_and_compare();
endtask

// DISPATCH
`CF_TB_COVER_TEST("test_register_map", test_register_map())
`CF_TB_TEST("test_one_beat_writes", test_one_beat_writes())
`CF_TB_TEST("test_clean_meets_later_miss", test_clean_meets_later_miss())
