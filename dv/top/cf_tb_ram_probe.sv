// The probe counts into shared testbench state and writes the model array it is bound into.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
module cf_tb_ram_probe #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = Depth > 1 ? $clog2(Depth) : 1
) (
    input logic                 clk_i,
    input logic                 en_i,
    input logic                 we_i,
    input logic [AddrWidth-1:0] addr_i,
    input logic                 pd_i
);
  import cf_tb_pkg::*;

  int unsigned index;

  initial begin
    index = register_probe($sformatf("%m"), Width, Depth, 1'b0);
  end

  // COUNTERS
  always @(posedge clk_i) begin
    if (en_i === 1'b1) begin
      probe_enables[index]++;
    end
    if (en_i === 1'b1 && pd_i !== 1'b1) begin
      if (we_i === 1'b1) begin
        probe_writes[index]++;
        if (is_data_region(index)) begin
          learn_region(index, int'(addr_i));
        end
      end else begin
        probe_reads[index]++;
      end
    end
  end

  // BIT FLIP
  // The flip is applied on the falling edge so that it never races the model's own
  // clocked update of the array.
  always @(negedge clk_i) begin
    if (flip_valid && is_data_region(
            index
        ) && probe_slice[index] == flip_slice &&
            (flip_probe < 0 ? (probe_regions[index] & ~flip_regions) == '0 :
             flip_probe == int'(index))) begin
      cf_ram_1rw.memory_q[flip_address][flip_bit] = ~cf_ram_1rw.memory_q[flip_address][flip_bit];
      flip_valid = 1'b0;
      flip_done = 1'b1;
      flip_actor = int'(index);
      note_flip(index, flip_address);
    end
  end

endmodule
