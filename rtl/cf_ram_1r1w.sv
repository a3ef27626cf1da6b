// Two-port RAM with one read and one write port and one cycle of read latency.
module cf_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = Depth > 1 ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

  // A read and a write of the same address in one cycle return the old data. The units
  // depend on this.

  logic unused_reset;

  assign unused_reset = rst_ni;  // only a bank pair has state to reset

`ifdef SYNTHESIS
  localparam int unsigned FlopBits = 4096;

  // MACRO SHAPES
  // The ASAP7 fakeregfile macros, 1R1W with a write mask that is tied on. The shape with the
  // least total area among tilings of at most MaxMacros instances is used.
  localparam int unsigned NumShapes = 3;
  localparam int unsigned MaxMacros = 128;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0: return 32;
      1: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0: return 46;
      default: return 64;
    endcase
  endfunction

  // area in thousandths of a square micron, from the macro Liberty files
  function automatic longint unsigned shape_area(int unsigned shape);
    case (shape)
      0: return 82413;
      1: return 229324;
      default: return 275188;
    endcase
  endfunction

  function automatic int unsigned shape_count(int unsigned shape);
    return ((Depth + shape_depth(shape) - 1) / shape_depth(shape)) *
        ((Width + shape_width(shape) - 1) / shape_width(shape));
  endfunction

  function automatic int unsigned best_shape();
    int unsigned best;
    longint unsigned best_area;
    best = NumShapes;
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

  localparam int unsigned Shape = best_shape();

  if (Depth * Width <= FlopBits) begin : gen_flops
    logic [Width-1:0] memory_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        memory_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= memory_q[raddr_i];
      end
    end

  end else if (Shape < NumShapes) begin : gen_regfiles
    localparam int unsigned MacroDepth = shape_depth(Shape);
    localparam int unsigned MacroWidth = shape_width(Shape);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned DepthTiles = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned WidthTiles = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned TileWidth = DepthTiles > 1 ? $clog2(DepthTiles) : 1;
    localparam int unsigned WideWidth = WidthTiles * MacroWidth;

    logic [MacroAddrWidth-1:0] macro_raddr;
    logic [MacroAddrWidth-1:0] macro_waddr;
    logic [     TileWidth-1:0] read_tile;
    logic [     TileWidth-1:0] write_tile;
    logic [     TileWidth-1:0] read_tile_q;
    logic [     WideWidth-1:0] wide_wdata;
    logic [     WideWidth-1:0] tile_rdata  [2**TileWidth];

    if (DepthTiles > 1) begin : gen_tile_select
      assign macro_raddr = raddr_i[MacroAddrWidth-1:0];
      assign macro_waddr = waddr_i[MacroAddrWidth-1:0];
      assign read_tile   = TileWidth'(raddr_i >> MacroAddrWidth);
      assign write_tile  = TileWidth'(waddr_i >> MacroAddrWidth);
    end else begin : gen_one_tile
      assign macro_raddr = MacroAddrWidth'(raddr_i);
      assign macro_waddr = MacroAddrWidth'(waddr_i);
      assign read_tile   = '0;
      assign write_tile  = '0;
    end

    assign wide_wdata = WideWidth'(wdata_i);

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_tile_q <= read_tile;
      end
    end

    assign rdata_o = tile_rdata[read_tile_q][Width-1:0];

    for (genvar row = DepthTiles; row < 2 ** TileWidth; row++) begin : gen_no_tile
      assign tile_rdata[row] = '0;
    end

    for (genvar row = 0; row < DepthTiles; row++) begin : gen_row
      logic read_enable;
      logic write_enable;

      assign read_enable  = re_i && read_tile == TileWidth'(row);
      assign write_enable = we_i && write_tile == TileWidth'(row);

      for (genvar column = 0; column < WidthTiles; column++) begin : gen_column
        logic [MacroWidth-1:0] macro_wdata;
        logic [MacroWidth-1:0] macro_rdata;

        assign macro_wdata = wide_wdata[column*MacroWidth+:MacroWidth];
        assign tile_rdata[row][column*MacroWidth+:MacroWidth] = macro_rdata;

        case (Shape)
          0: begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in ('1)
            );
          end
          1: begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in ('1)
            );
          end
          default:
          begin : gen_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(macro_rdata),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (macro_wdata),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

  end else begin : gen_bank_pair
    // No register file tiling is small enough, so two one-port banks (fakeram7 macros) hold
    // the data and a flop table records which bank has the live copy of each entry. The
    // write goes to the bank that the read leaves free and the table then points to it.
    // The table is reset so that a netlist run from X writes to a known bank. Note that the
    // table read sits in front of every macro address pin, about 2 ns at 2048 entries.
    logic [Depth-1:0] live_bank_q;
    logic             read_bank;
    logic             write_bank;
    logic             read_bank_q;
    logic [Width-1:0] bank_rdata  [2];

    assign read_bank  = live_bank_q[raddr_i];
    assign write_bank = re_i && !read_bank;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_bank_q <= '0;
      end else if (we_i) begin
        live_bank_q[waddr_i] <= write_bank;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_bank_q <= read_bank;
      end
    end

    assign rdata_o = bank_rdata[read_bank_q];

    for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
      logic writing;

      assign writing = we_i && write_bank == 1'(bank);

      cf_ram_1rw #(
          .Depth(Depth),
          .Width(Width)
      ) u_bank (
          .clk_i  (clk_i),
          .en_i   (writing || (re_i && read_bank == 1'(bank))),
          .we_i   (writing),
          .addr_i (writing ? waddr_i : raddr_i),
          .wdata_i(wdata_i),
          .rdata_o(bank_rdata[bank]),
          .pd_i   (1'b0)
      );
    end
  end

`else
  // SIMULATION MODEL
  // Read data is X in every cycle that does not follow a read, as with the macros.
  logic [Width-1:0] memory_q[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      memory_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_o <= memory_q[raddr_i];
    end else begin
      rdata_o <= 'x;
    end
  end

  // ASSERTIONS
  read_address_in_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth);

  write_address_in_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth);
`endif

endmodule
