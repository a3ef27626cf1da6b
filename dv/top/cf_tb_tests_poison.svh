// Writes merged into the MSHR entry of a line that is installed poisoned.

// MERGE OBSERVATION
// The MSHR ports of slice 0 show that the write joined the entry before the old line came
// back bad, and whether the hand-off was poisoned. Data and responses are checked by the
// reference model.
bit poison_watch;
int poison_entry;  // entry of the partial write hit, -1 before it is allocated
int unsigned poison_joined_writes;  // writes that joined before the old line arrived
int unsigned poison_bad_reads;  // old line arrived with an uncorrectable error
int unsigned poison_handoffs;
int unsigned poison_handoffs_poisoned;

task automatic poison_watch_start();
  poison_entry = -1;
  poison_joined_writes = 0;
  poison_bad_reads = 0;
  poison_handoffs = 0;
  poison_handoffs_poisoned = 0;
  poison_watch = 1'b1;
endtask

// The netlist has none of the signals watched here.
`ifndef CF_NETLIST
always @(posedge clk) begin
  if (rst_n === 1'b1 && poison_watch) begin
    if (g_slice[0].u_slice.u_mshr.req_valid_i === 1'b1) begin
      if (g_slice[0].u_slice.u_mshr.req_i.alloc === 1'b1 &&
          g_slice[0].u_slice.u_mshr.req_i.src == cf_pkg::SrcCache && poison_entry < 0) begin
        poison_entry = int'(g_slice[0].u_slice.u_mshr.req_i.idx);
      end else if (g_slice[0].u_slice.u_mshr.req_i.alloc === 1'b0 &&
                   g_slice[0].u_slice.u_mshr.req_i.write === 1'b1 &&
                   int'(g_slice[0].u_slice.u_mshr.req_i.idx) == poison_entry &&
                   poison_bad_reads == 0) begin
        poison_joined_writes++;
      end
    end
    if (g_slice[0].u_slice.u_mshr.cache_valid_i === 1'b1 &&
        int'(g_slice[0].u_slice.u_mshr.cache_i.mshr) == poison_entry &&
        g_slice[0].u_slice.u_mshr.cache_i.error === 1'b1) begin
      poison_bad_reads++;
    end
    if (g_slice[0].u_slice.u_mshr.comp_valid_o === 1'b1 &&
        g_slice[0].u_slice.u_mshr.comp_ready_i === 1'b1 && poison_bad_reads != 0) begin
      poison_handoffs++;
      if (g_slice[0].u_slice.u_mshr.comp_o.poison === 1'b1) begin
        poison_handoffs_poisoned++;
      end
    end
  end
end
`endif

// DIRECTED TESTS
// A dirty line gets an uncorrectable error, a partial write hit opens an MSHR entry for it, and
// a second write joins that entry before the bad old line arrives. A full write replaces every
// byte and leaves the line clean, a partial write leaves it poisoned.
task automatic poison_merge_run(input bit full_write);
  addr_t address;
  key_t  key;
  line_t data;
  address = line_at(13, 4);
  key = key_of(address);
  write_line(address, make_line(2));
  wait_idle();

  flip_stored_bit(address, 0, 6);
  flip_stored_bit(address, 0, 10, flip_actor);
  poison_watch_start();
  poke_bytes(address, 1);
  if (full_write) begin
    write_line(address, make_line(RawSize), 2);
  end else begin
    data = random_data();
    write_bytes(address, data, 64'h0000_FFFF_FFFF_0000, 2);
  end
  wait_idle();
  poison_watch = 1'b0;

  if (poison_entry < 0 || poison_bad_reads != 1) begin
    fail($sformatf(
         "no partial write hit met the bad line (entry %0d, bad reads %0d)",
         poison_entry,
         poison_bad_reads
         ));
  end
  if (poison_joined_writes != 1) begin
    fail($sformatf(
         "%0d writes joined the entry before its old line arrived, 1 expected", poison_joined_writes
         ));
  end
  $display("writes joined %0d, hand-offs %0d, poisoned %0d", poison_joined_writes, poison_handoffs,
           poison_handoffs_poisoned);

  set_mode(key, full_write ? ModeOkay : ModeSlvErr);
  read_line(address, 3);
  u_master.read(4, address | 40'h20, 0, BurstIncr);
  wait_idle();
  flush_and_compare();
endtask

`CF_TB_COVER_TEST("test_poison_full_write_merge", poison_merge_run(1'b1))
`CF_TB_TEST("test_poison_partial_write_merge", poison_merge_run(1'b0))
