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
    input logic                      superseded,
    input logic [`MCF_CHANNEL_W-1:0] op_channel_reg
);

  localparam int SW = `MCF_STATE_W;

  // Queue and datapath
  estimate_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_overflow)
  else $error("tracking estimate lost on a full queue");

  queue_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_reg <= 3'd4);

  one_step_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(step_reg));

  pop_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> step_reg == '0);

  write_back_and_commit_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(writeback_accept && context_write));

  // NCO writes: a raise comes from a write-back or a loss, a plain write from an update
  nco_raise_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      estimate_write_valid && estimate_write_raise |-> $past(
      writeback_accept || loss_commit
  ));

  nco_update_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      estimate_write_valid && !estimate_write_raise |-> $past(
      update_commit && !superseded
  ));

  result_source :
  assert property (@(posedge clk) disable iff (!rst_n) error_write_valid |-> $past(update_commit));

  lock_loss_source :
  assert property (@(posedge clk) disable iff (!rst_n) lock_loss_valid |-> $past(loss_commit));

  stale_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stale_epoch_valid || stale_generation_valid) |-> $past(
      queue_pop
  ));

  one_drop_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(stale_epoch_valid && stale_generation_valid));

  output_channels_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (estimate_write_valid |-> int'(estimate_write_channel) < NUM_CHANNELS) and
      (error_write_valid |-> int'(error_write_channel) < NUM_CHANNELS) and
      (stale_epoch_valid |-> int'(stale_epoch_channel) < NUM_CHANNELS) and
      (stale_generation_valid |-> int'(stale_generation_channel) < NUM_CHANNELS) and
      (lock_loss_valid |-> int'(lock_loss_channel) < NUM_CHANNELS));

  // State changes and their causes
  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_channel

      host_exactly_when_not_automatic :
      assert property (@(posedge clk) disable iff (!rst_n)
          (channel_state[channel*SW+:SW] == `MCF_STATE_HOST) ==
          !(channel_enable[channel] && channel_mode[channel]));

      acquiring_flag :
      assert property (@(posedge clk) disable iff (!rst_n)
          channel_acquiring[channel] == (channel_state[channel*SW+:SW] == `MCF_STATE_ACQUIRE));

      tracking_after_write_back :
      assert property (@(posedge clk) disable iff (!rst_n)
          channel_state[channel*SW+:SW] == `MCF_STATE_TRACK && $past(
          channel_state[channel*SW+:SW]
      ) != `MCF_STATE_TRACK |-> $past(
          writeback_accept && acquired_channel == channel
      ));

      locked_after_commit :
      assert property (@(posedge clk) disable iff (!rst_n)
          channel_state[channel*SW+:SW] == `MCF_STATE_LOCKED && $past(
          channel_state[channel*SW+:SW]
      ) != `MCF_STATE_LOCKED |-> $past(
          channel_state[channel*SW+:SW]
      ) == `MCF_STATE_TRACK && $past(
          context_write && op_channel_reg == channel
      ));

      acquiring_after_loss :
      assert property (@(posedge clk) disable iff (!rst_n)
          channel_state[channel*SW+:SW] == `MCF_STATE_ACQUIRE && $past(
          channel_state[channel*SW+:SW]
      ) != `MCF_STATE_ACQUIRE && $past(
          channel_state[channel*SW+:SW]
      ) != `MCF_STATE_HOST |-> $past(
          loss_commit && context_write && op_channel_reg == channel
      ));
    end
  endgenerate

  cover_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count_reg == 3'd4);

  cover_superseded_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit_fire && superseded);

  cover_commit_waits :
  cover property (@(posedge clk) disable iff (!rst_n) step_reg[7] && !commit_fire);

endmodule

bind mcf_track_loop mcf_track_loop_checker #(.NUM_CHANNELS(NUM_CHANNELS)) u_checker (.*);
