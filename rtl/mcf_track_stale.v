`include "mcf_defs.vh"

// Stale marks for tracking records that waited through a full turn of the
// generation or epoch. Each channel counts its tracking records in flight, and
// at a raise every one of them becomes stale. Records of a channel move in
// order, so the stale ones are always the oldest and a count of them is enough.
// We keep one set of counts up to the capture and one from the capture to the
// loop's decision, because a record that the capture does not take leaves
// ahead of older records still in the estimator.
module mcf_track_stale #(
    parameter NUM_CHANNELS = 16
) (
    input wire clk,
    input wire rst_n,

    // Tracking symbol posted by the ingress, and the applies that raise the
    // generation, both one cycle after the beat that caused them
    input wire                      post_valid,
    input wire [`MCF_CHANNEL_W-1:0] post_channel,
    input wire                      apply_valid,
    input wire [`MCF_CHANNEL_W-1:0] apply_channel,

    // Tracking record job taking its epoch, and the raises of the epoch, in
    // the cycle the derotator reads or updates it
    input wire                      start_valid,
    input wire [`MCF_CHANNEL_W-1:0] start_channel,
    input wire                      epoch_raise_valid,
    input wire [`MCF_CHANNEL_W-1:0] epoch_raise_channel,
    input wire                      estimate_write_valid,
    input wire [`MCF_CHANNEL_W-1:0] estimate_write_channel,
    input wire                      estimate_write_raise,

    // Tracking record at the capture, taken or not
    input wire                      pass_valid,
    input wire [`MCF_CHANNEL_W-1:0] pass_channel,
    input wire                      pass_captured,

    // Decision of the loop on the channel's oldest captured record
    input wire                      decision_valid,
    input wire [`MCF_CHANNEL_W-1:0] decision_channel,

    output wire [NUM_CHANNELS-1:0] oldest_stale_generation,
    output wire [NUM_CHANNELS-1:0] oldest_stale_epoch
);

  // Up to 16 queued descriptors and 32 records in the reorder store, and up
  // to 12 records from the capture to the decision
  localparam FLIGHT_W = 6;
  localparam CAPTURED_W = 4;

  // Counts per channel
  reg [FLIGHT_W-1:0] posted_count_reg[0:NUM_CHANNELS-1];
  reg [FLIGHT_W-1:0] posted_stale_reg[0:NUM_CHANNELS-1];
  reg [FLIGHT_W-1:0] started_count_reg[0:NUM_CHANNELS-1];
  reg [FLIGHT_W-1:0] started_stale_reg[0:NUM_CHANNELS-1];
  reg [CAPTURED_W-1:0] captured_count_reg[0:NUM_CHANNELS-1];
  reg [CAPTURED_W-1:0] captured_generation_reg[0:NUM_CHANNELS-1];
  reg [CAPTURED_W-1:0] captured_epoch_reg[0:NUM_CHANNELS-1];

  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_channel
      wire post_here = post_valid && post_channel == channel;
      wire start_here = start_valid && start_channel == channel;
      wire pass_here = pass_valid && pass_channel == channel;
      wire capture_here = pass_here && pass_captured;
      wire decision_here = decision_valid && decision_channel == channel;
      wire generation_raise = apply_valid && apply_channel == channel;
      wire epoch_raise = (epoch_raise_valid && epoch_raise_channel == channel) ||
          (estimate_write_valid && estimate_write_raise && estimate_write_channel == channel);

      // The record at the capture is the oldest of both counts before it
      wire pass_generation = posted_stale_reg[channel] != {FLIGHT_W{1'b0}};
      wire pass_epoch = started_stale_reg[channel] != {FLIGHT_W{1'b0}};
      wire decision_generation = captured_generation_reg[channel] != {CAPTURED_W{1'b0}};
      wire decision_epoch = captured_epoch_reg[channel] != {CAPTURED_W{1'b0}};

      // Counts after this cycle's moves
      wire [FLIGHT_W-1:0] posted_count_next = posted_count_reg[channel] -
          {{(FLIGHT_W - 1) {1'b0}}, pass_here} + {{(FLIGHT_W - 1) {1'b0}}, post_here};
      wire [FLIGHT_W-1:0] started_count_next = started_count_reg[channel] -
          {{(FLIGHT_W - 1) {1'b0}}, pass_here} + {{(FLIGHT_W - 1) {1'b0}}, start_here};
      wire [CAPTURED_W-1:0] captured_count_next = captured_count_reg[channel] -
          {{(CAPTURED_W - 1) {1'b0}}, decision_here} + {{(CAPTURED_W - 1) {1'b0}}, capture_here};

      // A raise in the cycle of an entry covers the entering record, which
      // still carries the old value. A stale record that enters the captured
      // count makes every older one there stale too, as it saw the same raise.
      always @(posedge clk) begin
        if (!rst_n) begin
          posted_count_reg[channel]        <= {FLIGHT_W{1'b0}};
          posted_stale_reg[channel]        <= {FLIGHT_W{1'b0}};
          started_count_reg[channel]       <= {FLIGHT_W{1'b0}};
          started_stale_reg[channel]       <= {FLIGHT_W{1'b0}};
          captured_count_reg[channel]      <= {CAPTURED_W{1'b0}};
          captured_generation_reg[channel] <= {CAPTURED_W{1'b0}};
          captured_epoch_reg[channel]      <= {CAPTURED_W{1'b0}};
        end else begin
          posted_count_reg[channel]   <= posted_count_next;
          started_count_reg[channel]  <= started_count_next;
          captured_count_reg[channel] <= captured_count_next;

          if (generation_raise) begin
            posted_stale_reg[channel] <= posted_count_next;
          end else if (pass_here && pass_generation) begin
            posted_stale_reg[channel] <= posted_stale_reg[channel] - 1'b1;
          end

          if (epoch_raise) begin
            started_stale_reg[channel] <= started_count_next;
          end else if (pass_here && pass_epoch) begin
            started_stale_reg[channel] <= started_stale_reg[channel] - 1'b1;
          end

          if (generation_raise || (capture_here && pass_generation)) begin
            captured_generation_reg[channel] <= captured_count_next;
          end else if (decision_here && decision_generation) begin
            captured_generation_reg[channel] <= captured_generation_reg[channel] - 1'b1;
          end

          if (epoch_raise || (capture_here && pass_epoch)) begin
            captured_epoch_reg[channel] <= captured_count_next;
          end else if (decision_here && decision_epoch) begin
            captured_epoch_reg[channel] <= captured_epoch_reg[channel] - 1'b1;
          end
        end
      end

      assign oldest_stale_generation[channel] = decision_generation;
      assign oldest_stale_epoch[channel] = decision_epoch;
    end
  endgenerate

endmodule
