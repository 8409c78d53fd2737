`include "mcf_defs.vh"

// Assertions of the stale marks, bound to every mcf_track_stale
module mcf_track_stale_checker #(
    parameter NUM_CHANNELS = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                      post_valid,
    input logic [`MCF_CHANNEL_W-1:0] post_channel,
    input logic                      apply_valid,
    input logic [`MCF_CHANNEL_W-1:0] apply_channel,
    input logic                      start_valid,
    input logic [`MCF_CHANNEL_W-1:0] start_channel,
    input logic                      epoch_raise_valid,
    input logic [`MCF_CHANNEL_W-1:0] epoch_raise_channel,
    input logic                      estimate_write_valid,
    input logic [`MCF_CHANNEL_W-1:0] estimate_write_channel,
    input logic                      estimate_write_raise,
    input logic                      pass_valid,
    input logic [`MCF_CHANNEL_W-1:0] pass_channel,
    input logic                      pass_captured,
    input logic                      decision_valid,
    input logic [`MCF_CHANNEL_W-1:0] decision_channel,
    input logic [  NUM_CHANNELS-1:0] oldest_stale_generation,
    input logic [  NUM_CHANNELS-1:0] oldest_stale_epoch,

    input logic [5:0] posted_count_reg[NUM_CHANNELS],
    input logic [5:0] posted_stale_reg[NUM_CHANNELS],
    input logic [5:0] started_count_reg[NUM_CHANNELS],
    input logic [5:0] started_stale_reg[NUM_CHANNELS],
    input logic [3:0] captured_count_reg[NUM_CHANNELS],
    input logic [3:0] captured_generation_reg[NUM_CHANNELS],
    input logic [3:0] captured_epoch_reg[NUM_CHANNELS]
);

  localparam int FLIGHT = 63;
  localparam int CAPTURED = 15;

  // Quiet until the first reset has been seen and released
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire off = !rst_n || !reset_seen;

  // Twin with one stale bit per record in flight, bit 0 the oldest. The counts
  // must give every leaving record the same mark.
  logic [FLIGHT-1:0] posted_bits[NUM_CHANNELS];
  logic [FLIGHT-1:0] started_bits[NUM_CHANNELS];
  logic [CAPTURED-1:0] generation_bits[NUM_CHANNELS];
  logic [CAPTURED-1:0] epoch_bits[NUM_CHANNELS];
  int posted_depth[NUM_CHANNELS];
  int started_depth[NUM_CHANNELS];
  int captured_depth[NUM_CHANNELS];

  function automatic logic [FLIGHT-1:0] low_ones(int count);
    logic [FLIGHT-1:0] ones = '0;
    for (int index = 0; index < FLIGHT; index++) begin
      if (index < count) ones[index] = 1'b1;
    end
    return ones;
  endfunction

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

      always_ff @(posedge clk) begin
        logic [FLIGHT-1:0] posted;
        logic [FLIGHT-1:0] started;
        logic [CAPTURED-1:0] generation;
        logic [CAPTURED-1:0] epoch;
        int posted_left;
        int started_left;
        int captured_left;
        if (!rst_n) begin
          posted_bits[channel] <= '0;
          started_bits[channel] <= '0;
          generation_bits[channel] <= '0;
          epoch_bits[channel] <= '0;
          posted_depth[channel] <= 0;
          started_depth[channel] <= 0;
          captured_depth[channel] <= 0;
        end else begin
          posted = posted_bits[channel];
          started = started_bits[channel];
          generation = generation_bits[channel];
          epoch = epoch_bits[channel];
          posted_left = posted_depth[channel];
          started_left = started_depth[channel];
          captured_left = captured_depth[channel];

          // Leaving records first, then entries at the tail, then raises
          if (decision_here) begin
            generation = generation >> 1;
            epoch = epoch >> 1;
            captured_left = captured_left - 1;
          end
          if (capture_here) begin
            generation[captured_left] = posted[0];
            epoch[captured_left] = started[0];
            captured_left = captured_left + 1;
          end
          if (pass_here) begin
            posted = posted >> 1;
            started = started >> 1;
            posted_left = posted_left - 1;
            started_left = started_left - 1;
          end
          if (post_here) begin
            posted[posted_left] = 1'b0;
            posted_left = posted_left + 1;
          end
          if (start_here) begin
            started[started_left] = 1'b0;
            started_left = started_left + 1;
          end
          if (generation_raise) begin
            posted = low_ones(posted_left);
            generation = CAPTURED'(low_ones(captured_left));
          end
          if (epoch_raise) begin
            started = low_ones(started_left);
            epoch = CAPTURED'(low_ones(captured_left));
          end

          posted_bits[channel] <= posted;
          started_bits[channel] <= started;
          generation_bits[channel] <= generation;
          epoch_bits[channel] <= epoch;
          posted_depth[channel] <= posted_left;
          started_depth[channel] <= started_left;
          captured_depth[channel] <= captured_left;
        end
      end

      // Every record leaves once, after it entered, and the counts hold
      no_pass_before_post :
      assert property (@(posedge clk) disable iff (off)
          pass_here |-> posted_depth[channel] > 0 && started_depth[channel] > 0)
      else $error("tracking record at the capture that was never posted or started");

      no_decision_before_capture :
      assert property (@(posedge clk) disable iff (off)
          decision_here |-> captured_depth[channel] > 0)
      else $error("tracking decision without a captured record");

      counts_in_range :
      assert property (@(posedge clk) disable iff (off)
          posted_depth[channel] < FLIGHT && started_depth[channel] < FLIGHT &&
          captured_depth[channel] < CAPTURED)
      else $error("more tracking records in flight than the counts hold");

      // The stale records are always the oldest ones, so counts describe them
      stale_records_oldest :
      assert property (@(posedge clk) disable iff (off)
          posted_bits[channel] == low_ones($countones(posted_bits[channel])) &&
          started_bits[channel] == low_ones($countones(started_bits[channel])) &&
          generation_bits[channel] ==
          CAPTURED'(low_ones($countones(generation_bits[channel]))) &&
          epoch_bits[channel] == CAPTURED'(low_ones($countones(epoch_bits[channel]))));

      counts_match_twin :
      assert property (@(posedge clk) disable iff (off)
          int'(posted_count_reg[channel]) == posted_depth[channel] &&
          int'(started_count_reg[channel]) == started_depth[channel] &&
          int'(captured_count_reg[channel]) == captured_depth[channel] &&
          int'(posted_stale_reg[channel]) == $countones(posted_bits[channel]) &&
          int'(started_stale_reg[channel]) == $countones(started_bits[channel]) &&
          int'(captured_generation_reg[channel]) == $countones(generation_bits[channel]) &&
          int'(captured_epoch_reg[channel]) == $countones(epoch_bits[channel]))
      else $error("stale counts differ from the per-record twin");

      oldest_marks_match_twin :
      assert property (@(posedge clk) disable iff (off)
          oldest_stale_generation[channel] == generation_bits[channel][0] &&
          oldest_stale_epoch[channel] == epoch_bits[channel][0]);
    end
  endgenerate

  // A decision on a record that saw a raise, by either count
  cover_decision_stale_generation :
  cover property (@(posedge clk) disable iff (off)
      decision_valid && oldest_stale_generation[decision_channel]);

  cover_decision_stale_epoch :
  cover property (@(posedge clk) disable iff (off)
      decision_valid && oldest_stale_epoch[decision_channel]);

  cover_capture_of_stale_record :
  cover property (@(posedge clk) disable iff (off)
      pass_valid && pass_captured && posted_stale_reg[pass_channel] != '0);

endmodule

bind mcf_track_stale mcf_track_stale_checker #(.NUM_CHANNELS(NUM_CHANNELS)) u_checker (.*);
