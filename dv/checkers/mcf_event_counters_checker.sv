`include "mcf_defs.vh"

// Bound assertions on the event counters of one channel
module mcf_event_counters_checker (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        clear,
    input logic [   `MCF_COUNTERS-1:0] event_hit,
    input logic [`MCF_COUNTERS*16-1:0] counters
);

  // Assertions start with the first reset, because the simulator may see a
  // clock edge before it with every flop at a random value
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire off = !rst_n || !reset_seen;

  // The properties slice the port directly. A local wire holding the slice is
  // sampled after the clock edge's updates in Verilator 5.052, which breaks $past.
  genvar id;
  generate
    for (id = 0; id < `MCF_COUNTERS; id = id + 1) begin : g_id

      // Never decreases except by a clear, and moves by at most one
      assert property (@(posedge clk) disable iff (off) $past(
          rst_n
      ) && !$past(
          clear
      ) |-> counters[id*16+:16] >= $past(
          counters[id*16+:16]
      ) && (counters[id*16+:16] - $past(
          counters[id*16+:16]
      )) <= 16'd1);

      // Counts every event until saturated
      assert property (@(posedge clk) disable iff (off) $past(
          rst_n
      ) && !$past(
          clear
      ) && $past(
          event_hit[id]
      ) && ($past(
          counters[id*16+:16]
      ) != 16'hFFFF) |-> counters[id*16+:16] == $past(
          counters[id*16+:16]
      ) + 16'd1);

      // A clear empties the counter in the next cycle
      assert property (@(posedge clk) disable iff (off) clear |=> counters[id*16+:16] == 16'd0);
    end
  endgenerate

  // A saturated counter that sees its event, registered for the cover point below
  logic saturated_hit;

  always_ff @(posedge clk) begin
    saturated_hit <= 1'b0;
    for (int index = 0; index < `MCF_COUNTERS; index++) begin
      if (event_hit[index] && counters[index*16+:16] == 16'hFFFF) begin
        saturated_hit <= 1'b1;
      end
    end
  end

  // Every counter counts at least once, and one saturates
  cover_count_drop_disabled :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_DROP_DISABLED]);
  cover_count_drop_idle :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_DROP_IDLE]);
  cover_count_drop_policed :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_DROP_POLICED]);
  cover_count_discard_policed :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_DISCARD_POLICED]);
  cover_count_discard_short :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_DISCARD_SHORT]);
  cover_count_discard_reserved :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_DISCARD_RESERVED]);
  cover_count_discard_overrun :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_DISCARD_OVERRUN]);
  cover_count_symbol_accepted :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_SYMBOL_ACCEPTED]);
  cover_count_record_sent :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_RECORD_SENT]);
  cover_count_credit_overflow :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_CREDIT_OVERFLOW]);
  cover_count_acq_skipped :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_ACQ_SKIPPED]);
  cover_count_acq_success :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_ACQ_SUCCESS]);
  cover_count_acq_no_pilot :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_ACQ_NO_PILOT]);
  cover_count_acq_split :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_ACQ_SPLIT]);
  cover_count_acq_aborted :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_ACQ_ABORTED]);
  cover_count_stale_epoch :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_STALE_EPOCH]);
  cover_count_stale_generation :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_STALE_GENERATION]);
  cover_count_lock_loss :
  cover property (@(posedge clk) disable iff (off) event_hit[`MCF_COUNT_LOCK_LOSS]);
  cover_count_saturated :
  cover property (@(posedge clk) disable iff (off) saturated_hit);

endmodule

bind mcf_event_counters mcf_event_counters_checker u_counters_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .event_hit(event_hit),
    .counters (counters)
);
