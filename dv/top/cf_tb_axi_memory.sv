// Models keep their queues with blocking updates on the clock edge, and every model
// stamps the shared progress time.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
module cf_tb_axi_memory
  import cf_pkg::*;
  import cf_tb_pkg::*;
#(
    parameter int unsigned Slice = 0,
    parameter int unsigned IdWidth = 6,
    parameter int unsigned AddrWidth = 40
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [IdWidth-1:0] awid_i,
    input logic [AddrWidth-1:0] awaddr_i,
    input logic [7:0] awlen_i,
    input logic [2:0] awsize_i,
    input logic [1:0] awburst_i,
    input logic [3:0] awcache_i,
    input logic [2:0] awprot_i,
    input logic awvalid_i,
    output logic awready_o,
    input logic [BeatBits-1:0] wdata_i,
    input logic [BeatBytes-1:0] wstrb_i,
    input logic wlast_i,
    input logic wvalid_i,
    output logic wready_o,
    output logic [IdWidth-1:0] bid_o,
    output logic [1:0] bresp_o,
    output logic bvalid_o,
    input logic bready_i,
    input logic [IdWidth-1:0] arid_i,
    input logic [AddrWidth-1:0] araddr_i,
    input logic [7:0] arlen_i,
    input logic [2:0] arsize_i,
    input logic [1:0] arburst_i,
    input logic [3:0] arcache_i,
    input logic [2:0] arprot_i,
    input logic arvalid_i,
    output logic arready_o,
    output logic [IdWidth-1:0] rid_o,
    output logic [BeatBits-1:0] rdata_o,
    output logic [1:0] rresp_o,
    output logic rlast_o,
    output logic rvalid_o,
    input logic rready_i
);

  typedef struct packed {
    logic [IdWidth-1:0] id;
    key_t key;
    line_t data;
    int unsigned ready_cycle;
    logic [1:0] error_beats;  // beat 0 and beat 1
    logic [1:0] error_resp;
  } read_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    key_t key;
  } write_t;

  typedef struct packed {
    beat_t data;
    logic [BeatBytes-1:0] strb;
    logic last;
  } w_beat_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    key_t key;
    int unsigned ready_cycle;
    logic [1:0] resp;
  } b_t;

  read_t reads[$];
  write_t writes[$];
  w_beat_t beats[$];
  b_t responses[$];
  int unsigned outstanding[key_t];  // accepted writes without B
  bit r_active;  // a read is being returned
  int unsigned b_index;  // response on B
  int unsigned r_index;
  int unsigned r_beat;

  function automatic bit stall(int unsigned percent);
    if (mem_fixed_stalls[Slice]) begin
      return cycle % 8 == 7;
    end
    return percent != 0 && $urandom_range(99) < percent;
  endfunction

  // The first response that is due, and past held lines when any are held.
  function automatic int due_response();
    if (mem_hold_b[Slice]) begin
      return -1;
    end
    if (mem_hold_b_line.num() == 0) begin
      return responses.size() != 0 && responses[0].ready_cycle <= cycle + 1 ? 0 : -1;
    end
    foreach (responses[index]) begin
      if (responses[index].ready_cycle <= cycle + 1 && !(mem_hold_b_line.exists(
              responses[index].key
          ) && mem_hold_b_line[responses[index].key])) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic void check_address(string channel, logic [AddrWidth-1:0] address,
                                        logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                        logic [3:0] cache, logic [2:0] prot);
    if (address[5:0] != '0 || len != 8'd1 || size != SizeBeat || burst != BurstIncr ||
        cache != 4'b0011 || prot != 3'b000) begin
      fail($sformatf(
           "slice %0d %s attributes: address %h len %0d size %0d burst %0d cache %b prot %b",
           Slice,
           channel,
           address,
           len,
           size,
           burst,
           cache,
           prot
           ));
    end
    if (int'(address[9:8]) != Slice) begin
      fail($sformatf(
           "slice %0d %s address %h carries select bits %0d", Slice, channel, address, address[9:8]
           ));
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      beats.delete();
      responses.delete();
      outstanding.delete();
      arready_o <= 1'b0;
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      rvalid_o  <= 1'b0;
      bvalid_o  <= 1'b0;
      r_active = 1'b0;
      r_beat = 0;
      r_index = 0;
      b_index = 0;
      mem_writes_out[Slice] = 0;
    end else begin
      // READ REQUESTS
      if (arvalid_i && arready_o) begin
        read_t read;
        key_t  key;
        key = key_of(araddr_i);
        check_address("AR", araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i);
        if (outstanding.exists(key) && outstanding[key] != 0) begin
          fail($sformatf("slice %0d read of line %h passes an outstanding write", Slice, key));
        end
        read.id = arid_i;
        read.key = key;
        read.data = memory_line(key);
        read.ready_cycle = cycle + mem_latency[Slice] +
            (mem_jitter[Slice] != 0 ? $urandom_range(mem_jitter[Slice]) : 0);
        read.error_beats = '0;
        read.error_resp = RespSlvErr;
        if (mem_read_errors.exists(key) && mem_read_errors[key] != 0) begin
          mem_read_errors[key]--;
          read.error_beats = 2'b01 << $urandom_range(1);
          read.error_resp  = $urandom_range(1) != 0 ? RespSlvErr : RespDecErr;
        end
        reads.push_back(read);
        mem_reads[Slice]++;
        mem_ar_cycle[key] = cycle;
        last_progress = cycle;
      end
      arready_o <= !stall(mem_ar_stall_pct[Slice]);

      // READ DATA
      if (rvalid_o && rready_i) begin
        mem_r_beats[Slice]++;
        last_progress = cycle;
        if (rlast_o) begin
          reads.delete(r_index);
          r_active = 1'b0;
        end else begin
          r_beat = 1;
        end
      end
      if (!rvalid_o || rready_i) begin
        if (!r_active && reads.size() != 0) begin
          if (mem_in_order[Slice]) begin
            if (reads[0].ready_cycle <= cycle + 1) begin
              r_active = 1'b1;
              r_index  = 0;
            end
          end else begin
            int unsigned ready_count;
            int unsigned pick;
            ready_count = 0;
            foreach (reads[index]) begin
              if (reads[index].ready_cycle <= cycle + 1) begin
                ready_count++;
              end
            end
            if (ready_count != 0) begin
              pick = $urandom_range(ready_count - 1);
              foreach (reads[index]) begin
                if (reads[index].ready_cycle <= cycle + 1 && !r_active) begin
                  if (pick == 0) begin
                    r_active = 1'b1;
                    r_index  = index;
                  end else begin
                    pick--;
                  end
                end
              end
            end
          end
          r_beat = 0;
        end
        if (r_active && !(mem_r_gap_pct[Slice] != 0 && $urandom_range(
                99
            ) < mem_r_gap_pct[Slice])) begin
          rid_o    <= reads[r_index].id;
          rdata_o  <= reads[r_index].data[r_beat*BeatBits+:BeatBits];
          rresp_o  <= reads[r_index].error_beats[r_beat] ? reads[r_index].error_resp : RespOkay;
          rlast_o  <= r_beat == 1;
          rvalid_o <= 1'b1;
        end else begin
          rvalid_o <= 1'b0;
        end
      end

      // WRITE REQUESTS AND DATA
      if (awvalid_i && awready_o) begin
        write_t write;
        check_address("AW", awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i);
        write.id  = awid_i;
        write.key = key_of(awaddr_i);
        if (outstanding.exists(write.key) && outstanding[write.key] != 0) begin
          fail($sformatf("slice %0d second outstanding write of line %h", Slice, write.key));
        end
        outstanding[write.key] = outstanding.exists(write.key) ? outstanding[write.key] + 1 : 1;
        writes.push_back(write);
        mem_writes_out[Slice]++;
        if (mem_writes_out[Slice] > mem_writes_out_max[Slice]) begin
          mem_writes_out_max[Slice] = mem_writes_out[Slice];
        end
        last_progress = cycle;
      end
      awready_o <= !stall(mem_aw_stall_pct[Slice]);
      if (wvalid_i && wready_o) begin
        w_beat_t beat;
        beat.data = wdata_i;
        beat.strb = wstrb_i;
        beat.last = wlast_i;
        beats.push_back(beat);
        last_progress = cycle;
      end
      wready_o <= !stall(mem_w_stall_pct[Slice]);

      // a write is complete with its AW and both beats
      if (writes.size() != 0 && beats.size() >= 2) begin
        write_t write;
        w_beat_t low;
        w_beat_t high;
        line_t data;
        strb_t strb;
        b_t response;
        write = writes.pop_front();
        low   = beats.pop_front();
        high  = beats.pop_front();
        if (low.last || !high.last) begin
          fail($sformatf("slice %0d WLAST wrong on write of line %h", Slice, write.key));
        end
        data = {high.data, low.data};
        strb = {high.strb, low.strb};
        on_memory_write(write.key, data, strb);
        mem_line_writes[write.key] = mem_line_writes.exists(write.key) ?
            mem_line_writes[write.key] + 1 : 1;
        response.id = write.id;
        response.key = write.key;
        response.ready_cycle = cycle + mem_b_delay[Slice];
        response.resp = RespOkay;
        if (mem_write_errors.exists(write.key) && mem_write_errors[write.key] != 0) begin
          mem_write_errors[write.key]--;
          response.resp = RespSlvErr;
        end else begin
          mem_store[write.key] = merge_line(memory_line(write.key), data, strb);
        end
        responses.push_back(response);
        mem_writes[Slice]++;
        mem_write_done[write.key] = cycle;
      end

      // WRITE RESPONSES
      if (bvalid_o && bready_i) begin
        b_t response;
        response = responses[b_index];
        responses.delete(b_index);
        outstanding[response.key]--;
        mem_writes_out[Slice]--;
        mem_b_cycle[response.key] = cycle;
        last_progress = cycle;
        // A line that stays cached keeps its data, so only a dropped line restarts from memory.
        if (response.resp != RespOkay && !mem_error_kept.exists(response.key)) begin
          forget_line(response.key);
        end
      end
      // The accepted response was removed above, so the next one is in order at the front.
      if (!bvalid_o || bready_i) begin
        int due;
        due = due_response();
        if (due >= 0) begin
          b_index = due;
          bid_o    <= responses[due].id;
          bresp_o  <= responses[due].resp;
          bvalid_o <= 1'b1;
        end else begin
          bvalid_o <= 1'b0;
        end
      end
    end
  end

endmodule
