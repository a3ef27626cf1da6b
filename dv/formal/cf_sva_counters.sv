// Event counters against a wrapping reference, in simulation.
module cf_sva_counters #(
    parameter int unsigned Counters = 24,
    parameter int unsigned EventSources = 1
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        clear_i,
    input cf_pkg::cf_events_t [EventSources-1:0]       events_i,
    input logic               [    Counters-1:0][31:0] counter_i
);

  typedef logic [31:0] count_t;

  count_t [Counters-1:0] expected_q;
  count_t [Counters-1:0] pending_q;
  count_t [Counters-1:0] pulses;
  logic clear_q;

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
      clear_q <= clear_i;
      for (int unsigned index = 0; index < Counters; index++) begin
        expected_q[index] <= clear_i ? '0 : expected_q[index] + pending_q[index];
        pending_q[index]  <= clear_i ? '0 : pulses[index];
      end
    end
  end

  counter_state_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counter_i == expected_q);

  clear_wins_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_q |-> counter_i == '0);

endmodule
