// MSHR line buffers with the hold register for lines read from the cache.
module cf_mshr_lines
  import cf_pkg::*;
#(
    parameter int unsigned Entries = 32,
    parameter type mshr_data_t = logic,
    localparam int unsigned IndexWidth = index_width(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                        cache_valid_i,
    input  mshr_data_t                  cache_i,
    output logic                        hold_valid_o,
    output logic       [IndexWidth-1:0] hold_idx_o,
    output logic                        hold_error_o,

    input  logic       fwd_valid_i,
    output logic       fwd_ready_o,
    input  mshr_data_t fwd_i,

    input logic                   beat_write_i,
    input logic                   beat_upper_i,
    input logic  [IndexWidth-1:0] beat_idx_i,
    input beat_t                  beat_data_i,

    input  logic                   read_i,
    input  logic  [IndexWidth-1:0] read_idx_i,
    output line_t                  read_line_o
);

  // CACHE LINE HOLD
  // A line read from the cache is written one cycle after it arrives, ahead of forwarded
  // lines and fill beats.
  logic       hold_valid_q;
  mshr_data_t hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= cache_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cache_valid_i) begin
      hold_q <= cache_i;
    end
  end

  assign hold_valid_o = hold_valid_q;
  assign hold_idx_o   = hold_q.mshr;
  assign hold_error_o = hold_q.error;
  assign fwd_ready_o  = !hold_valid_q;

  // The error of a forwarded line is taken by the entry update.
  logic unused_fwd_error;
  assign unused_fwd_error = fwd_i.error;

  // WRITE PORT
  // Two half-line RAMs, so each fill beat is written on its own without a byte mask.
  logic                   lower_we;
  logic                   upper_we;
  logic  [IndexWidth-1:0] waddr;
  beat_t                  lower_wdata;
  beat_t                  upper_wdata;
  beat_t                  lower_rdata;
  beat_t                  upper_rdata;

  always_comb begin
    lower_we = 1'b0;
    upper_we = 1'b0;
    waddr = beat_idx_i;
    lower_wdata = beat_data_i;
    upper_wdata = beat_data_i;
    if (hold_valid_q) begin
      lower_we = 1'b1;
      upper_we = 1'b1;
      waddr = hold_q.mshr;
      lower_wdata = hold_q.line[0+:BeatBits];
      upper_wdata = hold_q.line[BeatBits+:BeatBits];
    end else if (fwd_valid_i) begin
      lower_we = 1'b1;
      upper_we = 1'b1;
      waddr = fwd_i.mshr;
      lower_wdata = fwd_i.line[0+:BeatBits];
      upper_wdata = fwd_i.line[BeatBits+:BeatBits];
    end else if (beat_write_i) begin
      lower_we = !beat_upper_i;
      upper_we = beat_upper_i;
    end
  end

  // HALF-LINE RAMS
  cf_ram_1r1w #(
      .Depth(Entries),
      .Width(BeatBits)
  ) u_lower (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (read_i),
      .raddr_i(read_idx_i),
      .rdata_o(lower_rdata),
      .we_i   (lower_we),
      .waddr_i(waddr),
      .wdata_i(lower_wdata)
  );

  cf_ram_1r1w #(
      .Depth(Entries),
      .Width(BeatBits)
  ) u_upper (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (read_i),
      .raddr_i(read_idx_i),
      .rdata_o(upper_rdata),
      .we_i   (upper_we),
      .waddr_i(waddr),
      .wdata_i(upper_wdata)
  );

  assign read_line_o = {upper_rdata, lower_rdata};

  // ASSERTIONS
`ifndef SYNTHESIS
  one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_write_i |-> !hold_valid_q && !fwd_valid_i);
`endif

endmodule
