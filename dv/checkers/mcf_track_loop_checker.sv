`include "mcf_defs.vh"

// Assertions of the tracking loop, bound to every mcf_track_loop
module mcf_track_loop_checker #(
    parameter NUM_CHANNELS = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_CHANNELS-1:0] channel_enable,
    input logic [NUM_CHANNELS-1:0] channel_mode,
    input logic [NUM_CHANNELS*`MCF_STATE_W-1:0] channel_state,
    input logic [NUM_CHANNELS-1:0] channel_acquiring,
    input logic [`MCF_CHANNEL_W-1:0] acquired_channel,

    input logic                      estimate_write_valid,
    input logic [`MCF_CHANNEL_W-1:0] estimate_write_channel,
    input logic                      estimate_write_raise,
    input logic                      error_write_valid,
    input logic [`MCF_CHANNEL_W-1:0] error_write_channel,
    input logic                      stale_epoch_valid,
    input logic [`MCF_CHANNEL_W-1:0] stale_epoch_channel,
    input logic                      stale_generation_valid,
    input logic [`MCF_CHANNEL_W-1:0] stale_generation_channel,
    input logic                      lock_loss_valid,
    input logic [`MCF_CHANNEL_W-1:0] lock_loss_channel,

    input logic                      queue_overflow,
    input logic [               2:0] queue_count_reg,
    input logic                      queue_pop,
    input logic [               7:0] step_reg,
    input logic                      writeback_accept,
    input logic                      commit_fire,
    input logic                      loss_commit,
    input logic                      update_commit,
    input logic                      context_write,
    input logic                      decision_accept,
    input logic                      decision_hold_reg,
    input logic                      stale_generation,
    input logic                      stale_epoch,
    input logic                      raise_in_flight,
    input logic                      apply_valid,
    input logic                      acquired_valid,
    input logic                      disable_valid,
    input logic [`MCF_CHANNEL_W-1:0] disable_channel,
    input logic                      writeback_disabling,
    input logic [`MCF_CHANNEL_W-1:0] op_channel_reg
);

  localparam int SW = `MCF_STATE_W;

  // Quiet until the first reset has been seen and released, because the
  // flops hold random values before it
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire off = !rst_n || !reset_seen;

  // Queue and datapath
  estimate_queue_has_room :
  assert property (@(posedge clk) disable iff (off) !queue_overflow)
  else $error("tracking estimate lost on a full queue");

  queue_count_in_range :
  assert property (@(posedge clk) disable iff (off) queue_count_reg <= 3'd4);

  one_step_at_a_time :
  assert property (@(posedge clk) disable iff (off) $onehot0(step_reg));

  pop_only_when_idle :
  assert property (@(posedge clk) disable iff (off) queue_pop |-> step_reg == '0);

  write_back_and_commit_apart :
  assert property (@(posedge clk) disable iff (off) !(writeback_accept && context_write));

  // A disable aborts the attempt from its acceptance on, so no write-back of its
  // channel is taken in the cycle of the acceptance or in the next one. From the
  // apply on the channel is host-tuned.
  write_back_not_at_disable :
  assert property (@(posedge clk) disable iff (off)
      writeback_accept |-> !(disable_valid && disable_channel == acquired_channel));

  write_back_not_after_disable :
  assert property (@(posedge clk) disable iff (off)
      $past(rst_n) && writeback_accept |->
      !($past(disable_valid) && $past(disable_channel) == acquired_channel));

  // NCO writes: a raise comes from a write-back or a loss, a plain write from an update
  nco_raise_source :
  assert property (@(posedge clk) disable iff (off)
      estimate_write_valid && estimate_write_raise |-> $past(
      writeback_accept || loss_commit
  ));

  nco_update_source :
  assert property (@(posedge clk) disable iff (off)
      estimate_write_valid && !estimate_write_raise |-> $past(
      update_commit
  ));

  result_source :
  assert property (@(posedge clk) disable iff (off) error_write_valid |-> $past(update_commit));

  lock_loss_source :
  assert property (@(posedge clk) disable iff (off) lock_loss_valid |-> $past(loss_commit));

  stale_source :
  assert property (@(posedge clk) disable iff (off)
      (stale_epoch_valid || stale_generation_valid) |-> $past(
      commit_fire
  ));

  // One decision per estimate, and every effect of it together: RESULT 2 comes
  // exactly with a plain NCO write, a loss with a raising NCO write of its
  // channel, and no estimate has two outcomes
  one_outcome :
  assert property (@(posedge clk) disable iff (off) $onehot0(
      {error_write_valid, lock_loss_valid, stale_epoch_valid, stale_generation_valid}
  ));

  result_with_nco_write :
  assert property (@(posedge clk) disable iff (off)
      error_write_valid == (estimate_write_valid && !estimate_write_raise));

  result_and_nco_same_channel :
  assert property (@(posedge clk) disable iff (off)
      error_write_valid |-> estimate_write_channel == error_write_channel);

  loss_with_nco_raise :
  assert property (@(posedge clk) disable iff (off)
      lock_loss_valid |-> estimate_write_valid && estimate_write_raise &&
      estimate_write_channel == lock_loss_channel);

  accepted_only_while_tracking :
  assert property (@(posedge clk) disable iff (off)
      context_write |-> channel_state[op_channel_reg*SW+:SW] == `MCF_STATE_TRACK ||
      channel_state[op_channel_reg*SW+:SW] == `MCF_STATE_LOCKED);

  decision_waits_out_write_back :
  assert property (@(posedge clk) disable iff (off) commit_fire |-> !writeback_accept);

  decision_waits_only_for_write_back :
  assert property (@(posedge clk) disable iff (off) step_reg[7] && !commit_fire |-> acquired_valid);

  output_channels_in_range :
  assert property (@(posedge clk) disable iff (off)
      (estimate_write_valid |-> int'(estimate_write_channel) < NUM_CHANNELS) and
      (error_write_valid |-> int'(error_write_channel) < NUM_CHANNELS) and
      (stale_epoch_valid |-> int'(stale_epoch_channel) < NUM_CHANNELS) and
      (stale_generation_valid |-> int'(stale_generation_channel) < NUM_CHANNELS) and
      (lock_loss_valid |-> int'(lock_loss_channel) < NUM_CHANNELS));

  // State changes and their causes
  wire [NUM_CHANNELS-1:0] in_host;
  wire [NUM_CHANNELS-1:0] in_acquire;
  wire [NUM_CHANNELS-1:0] in_track;
  wire [NUM_CHANNELS-1:0] in_locked;
  wire [NUM_CHANNELS-1:0] host_to_acquire;
  wire [NUM_CHANNELS-1:0] acquire_to_track;
  wire [NUM_CHANNELS-1:0] track_to_locked;
  wire [NUM_CHANNELS-1:0] track_to_acquire;
  wire [NUM_CHANNELS-1:0] locked_to_acquire;
  wire [NUM_CHANNELS-1:0] locked_to_track;
  wire [NUM_CHANNELS-1:0] automatic_to_host;
  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_channel

      host_exactly_when_not_automatic :
      assert property (@(posedge clk) disable iff (off)
          (channel_state[channel*SW+:SW] == `MCF_STATE_HOST) ==
          !(channel_enable[channel] && channel_mode[channel]));

      acquiring_flag :
      assert property (@(posedge clk) disable iff (off)
          channel_acquiring[channel] == (channel_state[channel*SW+:SW] == `MCF_STATE_ACQUIRE));

      tracking_after_write_back :
      assert property (@(posedge clk) disable iff (off)
          channel_state[channel*SW+:SW] == `MCF_STATE_TRACK && $past(
          channel_state[channel*SW+:SW]
      ) != `MCF_STATE_TRACK |-> $past(
          writeback_accept && acquired_channel == channel
      ));

      locked_after_commit :
      assert property (@(posedge clk) disable iff (off)
          channel_state[channel*SW+:SW] == `MCF_STATE_LOCKED && $past(
          channel_state[channel*SW+:SW]
      ) != `MCF_STATE_LOCKED |-> $past(
          channel_state[channel*SW+:SW]
      ) == `MCF_STATE_TRACK && $past(
          context_write && op_channel_reg == channel
      ) && error_write_valid && error_write_channel == channel);

      acquiring_after_loss :
      assert property (@(posedge clk) disable iff (off)
          channel_state[channel*SW+:SW] == `MCF_STATE_ACQUIRE && $past(
          channel_state[channel*SW+:SW]
      ) != `MCF_STATE_ACQUIRE && $past(
          channel_state[channel*SW+:SW]
      ) != `MCF_STATE_HOST |-> $past(
          loss_commit && context_write && op_channel_reg == channel
      ) && lock_loss_valid && lock_loss_channel == channel);

      // State and transition vectors for the cover points
      logic [SW-1:0] state_before;

      always_ff @(posedge clk) begin
        state_before <= channel_state[channel*SW+:SW];
      end

      wire [SW-1:0] state_now = channel_state[channel*SW+:SW];

      assign in_host[channel] = state_now == `MCF_STATE_HOST;
      assign in_acquire[channel] = state_now == `MCF_STATE_ACQUIRE;
      assign in_track[channel] = state_now == `MCF_STATE_TRACK;
      assign in_locked[channel] = state_now == `MCF_STATE_LOCKED;
      assign host_to_acquire[channel] = state_before == `MCF_STATE_HOST &&
          state_now == `MCF_STATE_ACQUIRE;
      assign acquire_to_track[channel] = state_before == `MCF_STATE_ACQUIRE &&
          state_now == `MCF_STATE_TRACK;
      assign track_to_locked[channel] = state_before == `MCF_STATE_TRACK &&
          state_now == `MCF_STATE_LOCKED;
      assign track_to_acquire[channel] = state_before == `MCF_STATE_TRACK &&
          state_now == `MCF_STATE_ACQUIRE;
      assign locked_to_acquire[channel] = state_before == `MCF_STATE_LOCKED &&
          state_now == `MCF_STATE_ACQUIRE;
      assign locked_to_track[channel] = state_before == `MCF_STATE_LOCKED &&
          state_now == `MCF_STATE_TRACK;
      assign automatic_to_host[channel] = state_before != `MCF_STATE_HOST &&
          state_now == `MCF_STATE_HOST;
    end
  endgenerate

  cover_queue_full :
  cover property (@(posedge clk) disable iff (off) queue_count_reg == 3'd4);

  cover_commit_waits :
  cover property (@(posedge clk) disable iff (off) step_reg[7] && !commit_fire);

  // Channel states and transitions
  cover_state_host :
  cover property (@(posedge clk) disable iff (off) |in_host);

  cover_state_acquiring :
  cover property (@(posedge clk) disable iff (off) |in_acquire);

  cover_state_tracking :
  cover property (@(posedge clk) disable iff (off) |in_track);

  cover_state_locked :
  cover property (@(posedge clk) disable iff (off) |in_locked);

  cover_host_to_acquiring :
  cover property (@(posedge clk) disable iff (off) |host_to_acquire);

  cover_write_back_into_tracking :
  cover property (@(posedge clk) disable iff (off) |acquire_to_track);

  cover_write_back_while_locked :
  cover property (@(posedge clk) disable iff (off) |locked_to_track);

  cover_tracking_to_locked :
  cover property (@(posedge clk) disable iff (off) |track_to_locked);

  cover_loss_from_tracking :
  cover property (@(posedge clk) disable iff (off) |track_to_acquire);

  cover_loss_from_locked :
  cover property (@(posedge clk) disable iff (off) |locked_to_acquire);

  cover_back_to_host :
  cover property (@(posedge clk) disable iff (off) |automatic_to_host);

  // Decisions and drop reasons
  cover_update :
  cover property (@(posedge clk) disable iff (off) update_commit);

  cover_drop_stale_generation :
  cover property (@(posedge clk) disable iff (off) commit_fire && stale_generation);

  cover_drop_stale_epoch :
  cover property (@(posedge clk) disable iff (off) commit_fire && !stale_generation && stale_epoch);

  cover_drop_raise_in_flight :
  cover property (@(posedge clk) disable iff (off)
      commit_fire && !stale_generation && raise_in_flight);

  cover_drop_not_tracking :
  cover property (@(posedge clk) disable iff (off)
      commit_fire && !stale_generation && !stale_epoch && !decision_accept);

  cover_drop_without_pilots :
  cover property (@(posedge clk) disable iff (off)
      commit_fire && decision_accept && decision_hold_reg);

  cover_write_back_dropped_by_disable :
  cover property (@(posedge clk) disable iff (off) acquired_valid && writeback_disabling);

  cover_decision_with_apply :
  cover property (@(posedge clk) disable iff (off) commit_fire && apply_valid);

endmodule

bind mcf_track_loop mcf_track_loop_checker #(.NUM_CHANNELS(NUM_CHANNELS)) u_checker (.*);
