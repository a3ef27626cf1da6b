// Simulation models of the ASAP7 fakeram7 and fakeregfile macros for gate-level runs.

// ONE-PORT RAM
// Read data is X in every cycle that does not follow a read, as in the RAM wrappers' own
// model. An unknown enable, write strobe or address at a clock edge makes the whole array
// unknown, because the macro could then write anywhere.
module cf_gate_ram_1rw #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] memory[Depth];

  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && ($isunknown(we_in) || $isunknown(addr_in)))) begin
      for (int unsigned index = 0; index < Depth; index++) begin
        memory[index] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

// REGISTER FILE
// A read and a write of one address in the same cycle return the old data. The write mask
// selects the bits that are written.
module cf_gate_regfile #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [    Width-1:0] rdata_out,
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [    Width-1:0] wdata_in,
    input  logic [    Width-1:0] wmask_in
);

  logic [Width-1:0] memory[Depth];

  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int unsigned index = 0; index < Depth; index++) begin
        memory[index] <= 'x;
      end
    end else if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule

// MACROS
module fakeram7_2048x39 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [10:0] addr_in,
    input logic [38:0] wd_in,
    output logic [38:0] rd_out
);
  cf_gate_ram_1rw #(
      .Depth(2048),
      .Width(39)
  ) u_model (
      .*
  );
endmodule

module fakeram7_256x256 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  cf_gate_ram_1rw #(
      .Depth(256),
      .Width(256)
  ) u_model (
      .*
  );
endmodule

module fakeram7_256x34 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [33:0] wd_in,
    output logic [33:0] rd_out
);
  cf_gate_ram_1rw #(
      .Depth(256),
      .Width(34)
  ) u_model (
      .*
  );
endmodule

module fakeram7_256x32 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [31:0] wd_in,
    output logic [31:0] rd_out
);
  cf_gate_ram_1rw #(
      .Depth(256),
      .Width(32)
  ) u_model (
      .*
  );
endmodule

module fakeram7_128x64 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [6:0] addr_in,
    input logic [63:0] wd_in,
    output logic [63:0] rd_out
);
  cf_gate_ram_1rw #(
      .Depth(128),
      .Width(64)
  ) u_model (
      .*
  );
endmodule

module fakeram7_64x256 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  cf_gate_ram_1rw #(
      .Depth(64),
      .Width(256)
  ) u_model (
      .*
  );
endmodule

module fakeram7_64x28 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [27:0] wd_in,
    output logic [27:0] rd_out
);
  cf_gate_ram_1rw #(
      .Depth(64),
      .Width(28)
  ) u_model (
      .*
  );
endmodule

module fakeram7_64x25 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [24:0] wd_in,
    output logic [24:0] rd_out
);
  cf_gate_ram_1rw #(
      .Depth(64),
      .Width(25)
  ) u_model (
      .*
  );
endmodule

module fakeram7_64x21 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [20:0] wd_in,
    output logic [20:0] rd_out
);
  cf_gate_ram_1rw #(
      .Depth(64),
      .Width(21)
  ) u_model (
      .*
  );
endmodule

module fakeregfile_32x46 (
    input logic rclk,
    input logic ren_in,
    input logic [4:0] raddr_in,
    output logic [45:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [4:0] waddr_in,
    input logic [45:0] wdata_in,
    input logic [45:0] wmask_in
);
  cf_gate_regfile #(
      .Depth(32),
      .Width(46)
  ) u_model (
      .*
  );
endmodule

module fakeregfile_64x64 (
    input logic rclk,
    input logic ren_in,
    input logic [5:0] raddr_in,
    output logic [63:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [5:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);
  cf_gate_regfile #(
      .Depth(64),
      .Width(64)
  ) u_model (
      .*
  );
endmodule

module fakeregfile_128x64 (
    input logic rclk,
    input logic ren_in,
    input logic [6:0] raddr_in,
    output logic [63:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in
);
  cf_gate_regfile #(
      .Depth(128),
      .Width(64)
  ) u_model (
      .*
  );
endmodule
