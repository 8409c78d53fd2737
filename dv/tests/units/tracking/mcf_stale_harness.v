`include "mcf_defs.vh"

// Tracking capture, stale marks and loop, with the testbench standing in for
// the ingress, the derotator and the fine estimator
module mcf_stale_harness #(
    parameter NUM_CHANNELS = 16
) (
    input wire clk,
    input wire rst_n,

    // Position table written by the testbench
    input wire                        table_write_valid,
    input wire [  `MCF_CHANNEL_W-1:0] table_write_channel,
    input wire [`MCF_TRK_INDEX_W-1:0] table_write_index,
    input wire [ `MCF_POSITION_W-1:0] table_write_data,

    // Capture
    input wire                       record_valid,
    input wire [`MCF_OUT_DATA_W-1:0] record_data,
    input wire                       record_last,
    input wire [     `MCF_JOB_W-1:0] record_job,

    input wire [NUM_CHANNELS-1:0] channel_enable,
    input wire [NUM_CHANNELS-1:0] channel_mode,
    input wire [NUM_CHANNELS*`MCF_TRK_CFG_W-1:0] tracking_config,

    output wire                             trk_valid,
    input  wire                             trk_ready,
    output wire                             trk_first,
    output wire                             trk_last,
    output wire        [  2*`MCF_EST_W-1:0] trk_lower,
    output wire        [  2*`MCF_EST_W-1:0] trk_peak,
    output wire        [  2*`MCF_EST_W-1:0] trk_upper,
    output wire signed [`MCF_EST_EXP_W-1:0] trk_exponent,
    output wire        [               2:0] trk_order,
    output wire        [`MCF_EST_TAG_W-1:0] trk_tag,
    output wire                             tracking_table_read_valid,

    // Tracking records posted and started, and epoch raises of applies
    input wire                      post_valid,
    input wire [`MCF_CHANNEL_W-1:0] post_channel,
    input wire                      start_valid,
    input wire [`MCF_CHANNEL_W-1:0] start_channel,
    input wire                      epoch_raise_valid,
    input wire [`MCF_CHANNEL_W-1:0] epoch_raise_channel,

    // Loop
    input wire                                      apply_valid,
    input wire [                `MCF_CHANNEL_W-1:0] apply_channel,
    input wire [NUM_CHANNELS*`MCF_GENERATION_W-1:0] channel_generation,
    input wire [     NUM_CHANNELS*`MCF_EPOCH_W-1:0] channel_epoch,
    input wire                                      disable_valid,
    input wire [                `MCF_CHANNEL_W-1:0] disable_channel,

    input wire                        acquired_valid,
    input wire [  `MCF_CHANNEL_W-1:0] acquired_channel,
    input wire [`MCF_FREQUENCY_W-1:0] acquired_frequency,

    input wire                             est_valid,
    input wire                             est_source,
    input wire        [`MCF_EST_TAG_W-1:0] est_tag,
    input wire signed [  `MCF_DELTA_W-1:0] est_delta,
    input wire                             est_empty,
    input wire                             est_neighbor_above,
    input wire        [   `MCF_PEAK_W-1:0] est_peak_max,

    output wire                                 estimate_write_valid,
    output wire [           `MCF_CHANNEL_W-1:0] estimate_write_channel,
    output wire [         `MCF_FREQUENCY_W-1:0] estimate_write_value,
    output wire                                 estimate_write_raise,
    output wire [             NUM_CHANNELS-1:0] channel_acquiring,
    output wire [NUM_CHANNELS*`MCF_STATE_W-1:0] channel_state,
    output wire                                 error_write_valid,
    output wire [           `MCF_CHANNEL_W-1:0] error_write_channel,
    output wire [                         31:0] error_write_value,
    output wire                                 stale_epoch_valid,
    output wire [           `MCF_CHANNEL_W-1:0] stale_epoch_channel,
    output wire                                 stale_generation_valid,
    output wire [           `MCF_CHANNEL_W-1:0] stale_generation_channel,
    output wire                                 lock_loss_valid,
    output wire [           `MCF_CHANNEL_W-1:0] lock_loss_channel
);

  // Position table
  reg [`MCF_POSITION_W-1:0] positions[0:NUM_CHANNELS*16-1];
  reg [`MCF_POSITION_W-1:0] table_read_data;
  wire [`MCF_CHANNEL_W-1:0] table_read_channel;
  wire [`MCF_TRK_INDEX_W-1:0] table_read_index;
  wire pass_valid;
  wire [`MCF_CHANNEL_W-1:0] pass_channel;
  wire pass_captured;
  wire decision_valid;
  wire [`MCF_CHANNEL_W-1:0] decision_channel;
  wire [NUM_CHANNELS-1:0] oldest_stale_generation;
  wire [NUM_CHANNELS-1:0] oldest_stale_epoch;

  always @(posedge clk) begin
    if (table_write_valid) begin
      positions[{table_write_channel, table_write_index}] <= table_write_data;
    end
    if (tracking_table_read_valid) begin
      table_read_data <= positions[{table_read_channel, table_read_index}];
    end
  end

  mcf_track_capture #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_track_capture (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .record_valid               (record_valid),
      .record_data                (record_data),
      .record_last                (record_last),
      .record_job                 (record_job),
      .channel_mode               (channel_mode),
      .tracking_table_read_valid  (tracking_table_read_valid),
      .tracking_table_read_channel(table_read_channel),
      .tracking_table_read_index  (table_read_index),
      .tracking_table_read_data   (table_read_data),
      .tracking_config            (tracking_config),
      .trk_valid                  (trk_valid),
      .trk_ready                  (trk_ready),
      .trk_first                  (trk_first),
      .trk_last                   (trk_last),
      .trk_lower                  (trk_lower),
      .trk_peak                   (trk_peak),
      .trk_upper                  (trk_upper),
      .trk_exponent               (trk_exponent),
      .trk_order                  (trk_order),
      .trk_tag                    (trk_tag),
      .pass_valid                 (pass_valid),
      .pass_channel               (pass_channel),
      .pass_captured              (pass_captured)
  );

  mcf_track_stale #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_track_stale (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .post_valid             (post_valid),
      .post_channel           (post_channel),
      .apply_valid            (apply_valid),
      .apply_channel          (apply_channel),
      .start_valid            (start_valid),
      .start_channel          (start_channel),
      .epoch_raise_valid      (epoch_raise_valid),
      .epoch_raise_channel    (epoch_raise_channel),
      .estimate_write_valid   (estimate_write_valid),
      .estimate_write_channel (estimate_write_channel),
      .estimate_write_raise   (estimate_write_raise),
      .pass_valid             (pass_valid),
      .pass_channel           (pass_channel),
      .pass_captured          (pass_captured),
      .decision_valid         (decision_valid),
      .decision_channel       (decision_channel),
      .oldest_stale_generation(oldest_stale_generation),
      .oldest_stale_epoch     (oldest_stale_epoch)
  );

  mcf_track_loop #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_track_loop (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apply_valid             (apply_valid),
      .apply_channel           (apply_channel),
      .channel_enable          (channel_enable),
      .channel_mode            (channel_mode),
      .tracking_config         (tracking_config),
      .channel_generation      (channel_generation),
      .channel_epoch           (channel_epoch),
      .disable_valid           (disable_valid),
      .disable_channel         (disable_channel),
      .channel_disabling       (),
      .oldest_stale_generation (oldest_stale_generation),
      .oldest_stale_epoch      (oldest_stale_epoch),
      .decision_valid          (decision_valid),
      .decision_channel        (decision_channel),
      .acquired_valid          (acquired_valid),
      .acquired_channel        (acquired_channel),
      .acquired_frequency      (acquired_frequency),
      .est_valid               (est_valid),
      .est_source              (est_source),
      .est_tag                 (est_tag),
      .est_delta               (est_delta),
      .est_empty               (est_empty),
      .est_neighbor_above      (est_neighbor_above),
      .est_peak_max            (est_peak_max),
      .estimate_write_valid    (estimate_write_valid),
      .estimate_write_channel  (estimate_write_channel),
      .estimate_write_value    (estimate_write_value),
      .estimate_write_raise    (estimate_write_raise),
      .channel_acquiring       (channel_acquiring),
      .channel_state           (channel_state),
      .error_write_valid       (error_write_valid),
      .error_write_channel     (error_write_channel),
      .error_write_value       (error_write_value),
      .stale_epoch_valid       (stale_epoch_valid),
      .stale_epoch_channel     (stale_epoch_channel),
      .stale_generation_valid  (stale_generation_valid),
      .stale_generation_channel(stale_generation_channel),
      .lock_loss_valid         (lock_loss_valid),
      .lock_loss_channel       (lock_loss_channel)
  );

endmodule
