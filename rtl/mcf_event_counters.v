`include "mcf_defs.vh"

// Saturating 16-bit event counters of one channel, one per counter id
module mcf_event_counters #(
    parameter CHANNEL = 0
) (
    input wire clk,
    input wire rst_n,

    input wire [               `MCF_COUNTERS-1:0] event_valid,
    input wire [`MCF_COUNTERS*`MCF_CHANNEL_W-1:0] event_channel,
    input wire                                    clear,

    output wire [   `MCF_COUNTERS-1:0] event_hit,
    output wire [`MCF_COUNTERS*16-1:0] counters
);

  localparam CW = `MCF_CHANNEL_W;
  localparam [CW-1:0] OWN_CHANNEL = CHANNEL;

  genvar id;
  generate
    for (id = 0; id < `MCF_COUNTERS; id = id + 1) begin : g_counter
      reg [15:0] count_reg;

      assign event_hit[id] = event_valid[id] && (event_channel[id*CW+:CW] == OWN_CHANNEL);
      assign counters[id*16+:16] = count_reg;

      // Clear wins over an increment in the same cycle
      always @(posedge clk) begin
        if (!rst_n || clear) begin
          count_reg <= 16'd0;
        end else if (event_hit[id] && (count_reg != 16'hFFFF)) begin
          count_reg <= count_reg + 16'd1;
        end
      end
    end
  endgenerate

endmodule
