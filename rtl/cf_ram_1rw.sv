// Single-port RAM with one cycle of read latency and a power-down input.
module cf_ram_1rw #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = Depth > 1 ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 pd_i      // power-down, contents are lost
);

`ifdef SYNTHESIS
  localparam int unsigned FlopBits = 4096;

  // MACRO SHAPES
  // The ASAP7 fakeram7 macros, all one-port without a write mask. The shape with the least
  // total area among tilings of at most MaxMacros instances is used (2048x39, 16 deep by
  // 4 wide, for a 32768 x 137 data region).
  localparam int unsigned NumShapes = 9;
  localparam int unsigned MaxMacros = 64;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0: return 2048;
      1: return 256;
      2: return 256;
      3: return 256;
      4: return 128;
      5: return 64;
      6: return 64;
      7: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0: return 39;
      1: return 256;
      2: return 34;
      3: return 32;
      4: return 64;
      5: return 256;
      6: return 28;
      7: return 25;
      default: return 21;
    endcase
  endfunction

  // area in thousandths of a square micron, from the macro Liberty files
  function automatic longint unsigned shape_area(int unsigned shape);
    case (shape)
      0: return 3353857;
      1: return 2751883;
      2: return 365484;
      3: return 343985;
      4: return 343985;
      5: return 1517411;
      6: return 75247;
      7: return 67185;
      default: return 56435;
    endcase
  endfunction

  function automatic int unsigned shape_count(int unsigned shape);
    return ((Depth + shape_depth(shape) - 1) / shape_depth(shape)) *
        ((Width + shape_width(shape) - 1) / shape_width(shape));
  endfunction

  function automatic int unsigned best_shape();
    int unsigned best;
    longint unsigned best_area;
    best = 0;
    best_area = '1;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      if (shape_count(
              shape
          ) <= MaxMacros && shape_count(
              shape
          ) * shape_area(
              shape
          ) < best_area) begin
        best = shape;
        best_area = shape_count(shape) * shape_area(shape);
      end
    end
    return best;
  endfunction

  if (Depth * Width > FlopBits) begin : gen_macros
    localparam int unsigned Shape = best_shape();
    localparam int unsigned MacroDepth = shape_depth(Shape);
    localparam int unsigned MacroWidth = shape_width(Shape);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned DepthTiles = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned WidthTiles = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned TileWidth = DepthTiles > 1 ? $clog2(DepthTiles) : 1;
    localparam int unsigned WideWidth = WidthTiles * MacroWidth;

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [     TileWidth-1:0] tile;
    logic [     TileWidth-1:0] read_tile_q;
    logic [     WideWidth-1:0] wide_wdata;
    logic [     WideWidth-1:0] tile_rdata  [2**TileWidth];

    // Power-down only blocks access here because the macros have no supply switch.
    if (DepthTiles > 1) begin : gen_tile_select
      assign macro_addr = addr_i[MacroAddrWidth-1:0];
      assign tile = TileWidth'(addr_i >> MacroAddrWidth);
    end else begin : gen_one_tile
      assign macro_addr = MacroAddrWidth'(addr_i);
      assign tile = '0;
    end

    assign wide_wdata = WideWidth'(wdata_i);

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i && !pd_i) begin
        read_tile_q <= tile;
      end
    end

    assign rdata_o = tile_rdata[read_tile_q][Width-1:0];

    for (genvar row = DepthTiles; row < 2 ** TileWidth; row++) begin : gen_no_tile
      assign tile_rdata[row] = '0;
    end

    for (genvar row = 0; row < DepthTiles; row++) begin : gen_row
      logic tile_enable;

      assign tile_enable = en_i && !pd_i && tile == TileWidth'(row);

      for (genvar column = 0; column < WidthTiles; column++) begin : gen_column
        logic [MacroWidth-1:0] macro_wdata;
        logic [MacroWidth-1:0] macro_rdata;

        assign macro_wdata = wide_wdata[column*MacroWidth+:MacroWidth];
        assign tile_rdata[row][column*MacroWidth+:MacroWidth] = macro_rdata;

        case (Shape)
          0: begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          1: begin : gen_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          2: begin : gen_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          3: begin : gen_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          4: begin : gen_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          5: begin : gen_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          6: begin : gen_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          7: begin : gen_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          default:
          begin : gen_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (tile_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
        endcase
      end
    end
  end else begin : gen_flops
    logic [Width-1:0] memory_q[Depth];

    always_ff @(posedge clk_i) begin
      if (en_i && !pd_i) begin
        if (we_i) begin
          memory_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= memory_q[addr_i];
        end
      end
    end
  end

`else
  // SIMULATION MODEL
  // Read data is X in every cycle that does not follow a read, as with the macros.
  // Power-down fills the array with X, or with random words under +two_state_random so
  // that a two-state start shows the same loss.
  localparam int unsigned RandomWords = (Width + 31) / 32;

  logic [Width-1:0] memory_q         [Depth];
  logic             pd_q;
  bit               two_state_random;

  function automatic logic [Width-1:0] random_word();
    logic [RandomWords*32-1:0] word;
    for (int unsigned index = 0; index < RandomWords; index++) begin
      word[index*32+:32] = $urandom;
    end
    return word[Width-1:0];
  endfunction

  initial begin
    two_state_random = $test$plusargs("two_state_random");
  end

  always_ff @(posedge clk_i) begin
    pd_q <= pd_i;

    if (pd_i && !pd_q) begin
      for (int unsigned index = 0; index < Depth; index++) begin
        if (two_state_random) begin
          memory_q[index] <= random_word();
        end else begin
          memory_q[index] <= 'x;
        end
      end
    end else if (en_i && we_i && !pd_i) begin
      memory_q[addr_i] <= wdata_i;
    end

    if (en_i && !we_i && !pd_i) begin
      rdata_o <= memory_q[addr_i];
    end else begin
      rdata_o <= 'x;
    end
  end

  // ASSERTIONS
  address_in_range :
  assert property (@(posedge clk_i) en_i && !pd_i |-> 32'(addr_i) < Depth);

  // A write strobe without the enable is a caller fault, even though the model ignores it,
  // because a macro or a power-gated region may not.
  write_with_enable :
  assert property (@(posedge clk_i) we_i |-> en_i);
`endif

endmodule
