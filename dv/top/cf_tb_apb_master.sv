module cf_tb_apb_master
  import cf_pkg::*;
  import cf_tb_pkg::*;
(
    input logic clk_i,
    output logic [Slices-1:0] psel_o,
    output logic penable_o,
    output logic pwrite_o,
    output logic [ApbAddrWidth-1:0] paddr_o,
    output logic [ApbDataWidth-1:0] pwdata_o,
    input logic [Slices-1:0][ApbDataWidth-1:0] prdata_i,
    input logic [Slices-1:0] pready_i,
    input logic [Slices-1:0] pslverr_i
);

  localparam int unsigned ReadyTimeout = 100;

  initial begin
    psel_o = '0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
  end

  // A chained transfer starts its setup phase in the cycle right after the access phase of
  // the one before, which the caller must have ended at this same edge. Its first assignments
  // wait a picosecond past that edge, because Verilator commits the nonblocking assignments of
  // one time step in source order, and the ones that ended the transfer before would win.
  task automatic transfer(input int unsigned slice, input bit write, input logic [11:0] address,
                          input logic [31:0] wdata, output logic [31:0] rdata, output bit slverr,
                          input bit chained = 1'b0);
    int unsigned waited;
    if (chained) begin
      #1ps;
    end else begin
      @(posedge clk_i);
    end
    psel_o <= Slices'(1) << slice;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= address;
    pwdata_o <= wdata;
    @(posedge clk_i);
    penable_o <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (pready_i[slice] !== 1'b1 && waited < ReadyTimeout);
    if (pready_i[slice] !== 1'b1) begin
      fail($sformatf("APB access to slice %0d offset %h got no PREADY", slice, address));
    end
    rdata = prdata_i[slice];
    slverr = pslverr_i[slice];
    last_progress = cycle;
    psel_o <= '0;
    penable_o <= 1'b0;
  endtask

  task automatic write(input int unsigned slice, input logic [11:0] address,
                       input logic [31:0] data);
    logic [31:0] unused_data;
    bit slverr;
    transfer(slice, 1'b1, address, data, unused_data, slverr);
    if (slverr) begin
      fail($sformatf("APB write of slice %0d offset %h answered PSLVERR", slice, address));
    end
  endtask

  task automatic read(input int unsigned slice, input logic [11:0] address,
                      output logic [31:0] data, input bit chained = 1'b0);
    bit slverr;
    transfer(slice, 1'b0, address, '0, data, slverr, chained);
    if (slverr) begin
      fail($sformatf("APB read of slice %0d offset %h answered PSLVERR", slice, address));
    end
  endtask

endmodule
