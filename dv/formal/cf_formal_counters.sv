// Event counters against a wrapping reference, with clears that meet events.
module cf_formal_counters
  import cf_pkg::*;
#(
    parameter cf_cfg_t Cfg = CfDefaultCfg,
    parameter int unsigned EventSources = 6
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    apb_psel_i,
    input logic                    apb_penable_i,
    input logic                    apb_pwrite_i,
    input logic [ApbAddrWidth-1:0] apb_paddr_i,
    input logic [ApbDataWidth-1:0] apb_pwdata_i,

    input cf_events_t [EventSources-1:0] events_i,
    input cf_status_t                    status_i
);

  `include "cf_typedef.svh"
  `CF_TYPEDEF_ALL(Cfg)

  localparam int unsigned Counters = 24;
  localparam int unsigned CountWidth = 32;
  localparam int unsigned CntEviction = 5;
  localparam logic [ApbAddrWidth-1:0] CntClearAddr = 12'h0FC;
  localparam logic [ApbAddrWidth-1:0] CounterAddr = 12'h100;

  typedef logic [CountWidth-1:0] count_t;

  logic [ApbDataWidth-1:0] prdata;
  logic pready;

  cf_csr #(
      .Cfg         (Cfg),
      .EventSources(EventSources),
      .ErrSources  (1),
      .err_log_t   (err_log_t)
  ) u_csr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slice_id_i   ('0),
      .apb_psel_i   (apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i (apb_pwrite_i),
      .apb_paddr_i  (apb_paddr_i),
      .apb_pwdata_i (apb_pwdata_i),
      .apb_prdata_o (prdata),
      .apb_pready_o (pready),
      .apb_pslverr_o(),
      .ctrl_o       (),
      .status_i     (status_i),
      .events_i     (events_i),
      .err_valid_i  ('0),
      .err_i        ('0),
      .irq_o        ()
  );

  // REFERENCE COUNTERS
  // Every counter is 32 bits and wraps. An event is counted in the cycle after its pulse,
  // and a clearing write drops the events of its own cycle and of the cycle before.
  count_t [Counters-1:0] expected_q;
  count_t [Counters-1:0] pending_q;
  count_t [Counters-1:0] pulses;
  logic access;
  logic clear;
  logic clear_q;

  assign access = apb_psel_i && apb_penable_i && pready;
  assign clear = access && apb_pwrite_i && apb_paddr_i[ApbAddrWidth-1:2] == CntClearAddr[ApbAddrWidth-1:2] &&
      apb_pwdata_i[0];

  always_comb begin
    pulses = '0;
    for (int unsigned source = 0; source < EventSources; source++) begin
      pulses[0] += count_t'(events_i[source].read_hit);
      pulses[1] += count_t'(events_i[source].read_miss);
      pulses[2] += count_t'(events_i[source].write_hit);
      pulses[3] += count_t'(events_i[source].write_miss);
      pulses[4] += count_t'(events_i[source].fill);
      pulses[5] += count_t'(events_i[source].eviction_lines);
      pulses[6] += count_t'(events_i[source].writeback);
      pulses[7] += count_t'(events_i[source].forward);
      pulses[8] += count_t'(events_i[source].merge);
      pulses[9] += count_t'(events_i[source].ecc_corrected);
      pulses[10] += count_t'(events_i[source].ecc_uncorrectable);
      pulses[11] += count_t'(events_i[source].down_read_error);
      pulses[12] += count_t'(events_i[source].down_write_error);
      pulses[13] += count_t'(events_i[source].illegal_request);
      pulses[14] += count_t'(events_i[source].pf_issued);
      pulses[15] += count_t'(events_i[source].pf_dropped);
      pulses[16] += count_t'(events_i[source].pf_useful);
      pulses[17] += count_t'(events_i[source].pf_late);
      pulses[18] += count_t'(events_i[source].pf_useless);
      pulses[19] += count_t'(events_i[source].pf_failed);
      pulses[20] += count_t'(events_i[source].bypass);
      pulses[21] += count_t'(events_i[source].low_priority);
      pulses[22] += count_t'(events_i[source].atomic_performed);
      pulses[23] += count_t'(events_i[source].atomic_error);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      pending_q  <= '0;
      clear_q    <= 1'b0;
    end else begin
      clear_q <= clear;
      for (int unsigned index = 0; index < Counters; index++) begin
        expected_q[index] <= clear ? '0 : expected_q[index] + pending_q[index];
        pending_q[index]  <= clear ? '0 : pulses[index];
      end
    end
  end

  // APB RULES
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // An access phase keeps the address and direction of the cycle before it, the setup phase
  // or an earlier access cycle, because the read data is selected with the address of that
  // cycle.
  logic psel_q = 1'b0;
  logic pwrite_q = 1'b0;
  logic [ApbAddrWidth-1:0] paddr_q = '0;

  always_ff @(posedge clk_i) begin
    psel_q   <= apb_psel_i;
    pwrite_q <= apb_pwrite_i;
    paddr_q  <= apb_paddr_i;
  end

  always_comb begin
    if (started_q && apb_psel_i && apb_penable_i) begin
      assume (psel_q && paddr_q == apb_paddr_i && pwrite_q == apb_pwrite_i);
    end
  end

  // READ CHECKS
  logic counter_read;
  logic [4:0] counter_index;

  assign counter_index = 5'((apb_paddr_i - CounterAddr) >> 2);
  assign counter_read = access && !apb_pwrite_i && apb_paddr_i >= CounterAddr &&
      apb_paddr_i < CounterAddr + ApbAddrWidth'(4 * Counters);

  always_comb begin
    if (rst_ni && counter_read) begin
      counter_read_a : assert (prdata == expected_q[counter_index]);
    end
    if (rst_ni && clear_q && counter_read) begin
      clear_wins_a : assert (prdata == '0);
    end
  end

  // The counters themselves, so that the induction step sees every value including the
  // wrap from all ones to zero.
  for (genvar index = 0; index < Counters; index++) begin : g_counter
    always_comb begin
      if (rst_ni) begin
        counter_state_a : assert (u_csr.counter_q[index] == expected_q[index]);
      end
    end
  end

endmodule
