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

endmodule

bind mcf_event_counters mcf_event_counters_checker u_counters_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .event_hit(event_hit),
    .counters (counters)
);
