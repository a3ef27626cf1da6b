// Line compressor with two alternating engines.
module cf_comp
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter type comp_in_t = logic,
    parameter type install_t = logic,
    parameter type install_done_t = logic,
    localparam int unsigned LineAddrWidth = line_addr_width(Cfg),
    localparam int unsigned EntryWidth = index_width(Cfg.CompEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     wr_valid_i,
    output logic     wr_ready_o,
    input  comp_in_t wr_i,

    input  logic     fill_valid_i,
    output logic     fill_ready_o,
    input  comp_in_t fill_i,

    output logic     install_valid_o,
    input  logic     install_ready_i,
    output install_t install_o,

    input logic          install_done_valid_i,
    input install_done_t install_done_i,

    input  logic  [EntryWidth-1:0] rd_entry_i,
    output line_t                  rd_stream_o,
    output line_t                  rd_line_o,

    input logic                  release_valid_i,
    input logic [EntryWidth-1:0] release_entry_i,

    output logic [Cfg.CompEntries-1:0]                    busy_valid_o,
    output logic [Cfg.CompEntries-1:0][LineAddrWidth-1:0] busy_laddr_o,
    output logic [Cfg.CompEntries-1:0]                    busy_dirty_copy_o  // line made from a dirty cached copy
);

  localparam int unsigned Entries = Cfg.CompEntries;
  localparam int unsigned Engines = 2;
  localparam int unsigned CountWidth = $clog2(Entries + 1);

  typedef logic [EntryWidth-1:0] entry_t;

  typedef enum logic [2:0] {
    EntryFree,
    EntryEncode,   // engine running
    EntryReady,    // waiting for the install handshake
    EntryInstall,  // install header sent, waiting for it to pass T3
    EntryRead      // waiting for the data path to read it
  } entry_state_e;

  // ENTRY STATE
  entry_state_e [Entries-1:0]                        state_q;
  comp_in_t                                          request_q  [Entries];
  logic         [Entries-1:0][MaxCompressedBits-1:0] stream_q;
  size_t        [Entries-1:0]                        size_q;
  logic         [Entries-1:0]                        free;
  logic                                              free_any;
  entry_t                                            free_entry;
  logic                                              enable_q;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      free[e] = (state_q[e] == EntryFree);
    end
  end

  always_comb begin
    free_entry = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (free[e]) begin
        free_entry = entry_t'(e);
      end
    end
  end

  assign free_any = |free;

  // Inputs stay closed until the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // INPUT ARBITRATION
  logic                   prefer_fill_q;
  logic                   next_engine_q;
  logic     [Engines-1:0] engine_ready;
  logic                   can_accept;
  logic                   wr_fire;
  logic                   fill_fire;
  logic                   accept;
  comp_in_t               accepted;

  assign can_accept = enable_q && free_any && engine_ready[next_engine_q];
  assign wr_ready_o = can_accept && !(fill_valid_i && prefer_fill_q);
  assign fill_ready_o = can_accept && !(wr_valid_i && !prefer_fill_q);
  assign wr_fire = wr_valid_i && wr_ready_o;
  assign fill_fire = fill_valid_i && fill_ready_o;
  assign accept = wr_fire || fill_fire;
  assign accepted = fill_fire ? fill_i : wr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_fill_q <= 1'b0;
      next_engine_q <= 1'b0;
    end else if (accept) begin
      prefer_fill_q <= wr_fire;
      next_engine_q <= !next_engine_q;
    end
  end

  // ENGINES
  logic   [Engines-1:0]                        engine_done;
  entry_t [Engines-1:0]                        engine_tag;
  logic   [Engines-1:0][MaxCompressedBits-1:0] engine_stream;
  size_t  [Engines-1:0]                        engine_size;

  for (genvar n = 0; n < Engines; n++) begin : g_engine
    cf_comp_engine #(
        .TagWidth(EntryWidth)
    ) u_engine (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .ready_o   (engine_ready[n]),
        .start_i   (accept && (next_engine_q == 1'(n))),
        .line_i    (accepted.line),
        .tag_i     (free_entry),
        .done_o    (engine_done[n]),
        .done_tag_o(engine_tag[n]),
        .stream_o  (engine_stream[n]),
        .size_o    (engine_size[n])
    );
  end

  // Both engines have the same latency and never start together, so they finish apart.
  logic                           write_valid;
  entry_t                         write_entry;
  logic   [MaxCompressedBits-1:0] write_stream;
  size_t                          write_size;

  assign write_valid = |engine_done;
  assign write_entry = engine_done[1] ? engine_tag[1] : engine_tag[0];
  assign write_stream = engine_done[1] ? engine_stream[1] : engine_stream[0];
  assign write_size = request_q[write_entry].poison ? size_t'(RawSize)
                                                    : (engine_done[1] ? engine_size[1]
                                                                      : engine_size[0]);

  // INSTALL ORDER
  entry_t [   Entries-1:0] order_q;
  entry_t                  order_head_q;
  entry_t                  order_tail_q;
  logic   [CountWidth-1:0] order_count_q;
  entry_t                  head_entry;
  logic                    install_fire;

  function automatic entry_t next_index(entry_t index);
    return (index == entry_t'(Entries - 1)) ? '0 : index + 1'b1;
  endfunction

  assign head_entry = order_q[order_head_q];
  assign install_valid_o = (order_count_q != '0) && (state_q[head_entry] == EntryReady);
  assign install_fire = install_valid_o && install_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (accept) begin
        order_tail_q <= next_index(order_tail_q);
      end
      if (install_fire) begin
        order_head_q <= next_index(order_head_q);
      end
      if (accept && !install_fire) begin
        order_count_q <= order_count_q + 1'b1;
      end else if (install_fire && !accept) begin
        order_count_q <= order_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      order_q[order_tail_q] <= free_entry;
    end
  end

  always_comb begin
    install_o = '0;
    install_o.laddr = request_q[head_entry].laddr;
    install_o.part = request_q[head_entry].part;
    install_o.size = size_q[head_entry];
    install_o.dirty = request_q[head_entry].dirty;
    install_o.poison = request_q[head_entry].poison;
    install_o.entry = head_entry;
    install_o.ack = request_q[head_entry].ack;
    install_o.wslot = request_q[head_entry].wslot;
    install_o.prefetch = request_q[head_entry].prefetch;
    install_o.clean_fill = request_q[head_entry].clean_fill;
  end

  // ENTRY LIFE CYCLE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        state_q[e] <= EntryFree;
      end
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (accept && free_entry == entry_t'(e)) begin
          state_q[e] <= EntryEncode;
        end else if (write_valid && write_entry == entry_t'(e)) begin
          state_q[e] <= EntryReady;
        end else if (install_fire && head_entry == entry_t'(e)) begin
          state_q[e] <= EntryInstall;
        end else if (install_done_valid_i && install_done_i.entry == entry_t'(e)) begin
          // The data path may read the entry in the cycle that its install passes T3.
          state_q[e] <= install_done_i.data_needed &&
              !(release_valid_i && release_entry_i == entry_t'(e)) ? EntryRead : EntryFree;
        end else if (release_valid_i && release_entry_i == entry_t'(e)) begin
          state_q[e] <= EntryFree;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (accept && free_entry == entry_t'(e)) begin
        request_q[e] <= accepted;
      end
      if (write_valid && write_entry == entry_t'(e)) begin
        stream_q[e] <= write_stream;
        size_q[e]   <= write_size;
      end
    end
  end

  // DATA PATH READ PORT
  // Raw lines keep no stream copy, and the read port returns the original line for them.
  logic rd_raw;

  assign rd_raw = (size_q[rd_entry_i] == size_t'(RawSize));
  assign rd_line_o = request_q[rd_entry_i].line;
  assign rd_stream_o = rd_raw ? request_q[rd_entry_i].line : LineBits'(stream_q[rd_entry_i]);

  // TRACKER
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      busy_valid_o[e] = (state_q[e] == EntryEncode) || (state_q[e] == EntryReady) ||
                        (state_q[e] == EntryInstall);
      busy_laddr_o[e] = request_q[e].laddr;
      busy_dirty_copy_o[e] = busy_valid_o[e] && request_q[e].dirty_copy;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [31:0] accept_count_q;
  logic [31:0] write_count_q;
  logic [31:0] install_count_q;
  logic [Entries-1:0][31:0] sequence_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_count_q  <= '0;
      write_count_q   <= '0;
      install_count_q <= '0;
    end else begin
      if (accept) begin
        accept_count_q <= accept_count_q + 1'b1;
      end
      if (write_valid) begin
        write_count_q <= write_count_q + 1'b1;
      end
      if (install_fire) begin
        install_count_q <= install_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      sequence_q[free_entry] <= accept_count_q;
    end
  end

  wr_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_i && !wr_ready_o |=> wr_valid_i && $stable(
      wr_i
  ));

  fill_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_valid_i && !fill_ready_o |=> fill_valid_i && $stable(
      fill_i
  ));

  install_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_valid_o && !install_ready_i |=> install_valid_o && $stable(
      install_o
  ));

  one_input_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_fire && fill_fire));

  no_accept_when_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !free_any |-> !wr_ready_o && !fill_ready_o);

  engine_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> engine_ready[next_engine_q]);

  engines_apart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&engine_done));

  write_encoding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid |-> state_q[write_entry] == EntryEncode);

  write_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid |-> sequence_q[write_entry] == write_count_q);

  install_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_fire |-> sequence_q[install_o.entry] == install_count_q);

  order_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> order_count_q < CountWidth'(Entries));

  install_done_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_done_valid_i |-> state_q[install_done_i.entry] == EntryInstall);

  release_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i |-> state_q[release_entry_i] == EntryRead ||
      (install_done_valid_i && install_done_i.entry == release_entry_i &&
       install_done_i.data_needed));

  poison_raw_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_valid_o && install_o.poison |-> install_o.size == size_t'(RawSize));

  prefetch_clean_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_valid_o && install_o.prefetch |-> !install_o.dirty && !install_o.ack);

  size_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_valid_o |-> install_o.size <= size_t'(RawSize));

  busy_matches_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      busy_valid_o
  ) >= order_count_q);
`endif

endmodule
