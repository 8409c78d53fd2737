`include "mcf_defs.vh"

// Acquisition controller with the real coarse search and fine estimator, and
// retention buffers loaded through their analysis write port
module mcf_acquisition_harness #(
    parameter NUM_CHANNELS  = 16,
    parameter NUM_RETENTION = 4
) (
    input wire clk,
    input wire rst_n,

    // Analysis write-back, also snooped by the controller
    input wire                        result_valid,
    input wire                        result_last,
    input wire [`MCF_BIN_INDEX_W-1:0] result_index,
    input wire [     `MCF_PAIR_W-1:0] result_data,
    input wire [      `MCF_JOB_W-1:0] result_job,

    input wire [               NUM_RETENTION-1:0] retention_owned,
    input wire [NUM_RETENTION*`MCF_CHANNEL_W-1:0] retention_owner,

    // Scheduler side
    input  wire                           analysis_done_valid,
    input  wire [`MCF_RETENTION_ID_W-1:0] analysis_done_buffer,
    input  wire                           analysis_done_pass,
    input  wire [     `MCF_CHANNEL_W-1:0] analysis_done_channel,
    output wire                           odd_request_valid,
    output wire [`MCF_RETENTION_ID_W-1:0] odd_request_buffer,
    output wire                           buffer_release_valid,
    output wire [`MCF_RETENTION_ID_W-1:0] buffer_release_buffer,
    output wire [      NUM_RETENTION-1:0] estimator_busy,
    input  wire [      NUM_RETENTION-1:0] retention_aborted,

    // Registers side
    output wire                                   table_read_valid,
    input  wire                                   table_read_ready,
    output wire [             `MCF_CHANNEL_W-1:0] table_read_channel,
    output wire [         `MCF_TABLE_INDEX_W-1:0] table_read_index,
    input  wire [            `MCF_POSITION_W-1:0] table_read_data,
    input  wire [NUM_CHANNELS*`MCF_ACQ_CFG_W-1:0] acquisition_config,

    output wire                           acquired_valid,
    output wire [     `MCF_CHANNEL_W-1:0] acquired_channel,
    output wire [   `MCF_FREQUENCY_W-1:0] acquired_frequency,
    output wire                           result_write_valid,
    output wire [     `MCF_CHANNEL_W-1:0] result_write_channel,
    output wire [`MCF_RESULT_INDEX_W-1:0] result_write_index,
    output wire [                   31:0] result_write_value,

    output wire                      acq_success_valid,
    output wire [`MCF_CHANNEL_W-1:0] acq_success_channel,
    output wire                      acq_no_pilot_valid,
    output wire [`MCF_CHANNEL_W-1:0] acq_no_pilot_channel,
    output wire                      acq_split_valid,
    output wire [`MCF_CHANNEL_W-1:0] acq_split_channel,

    // Activity, for cycle counts
    output wire search_read_valid,
    output wire estimate_read_valid,
    output wire est_valid
);

  wire [  `MCF_RETENTION_ID_W-1:0] search_read_buffer;
  wire [`MCF_RETENTION_ADDR_W-1:0] search_read_address;
  wire [          `MCF_PAIR_W-1:0] search_read_data;
  wire [  `MCF_RETENTION_ID_W-1:0] estimate_read_buffer;
  wire [`MCF_RETENTION_ADDR_W-1:0] estimate_read_address;
  wire [          `MCF_PAIR_W-1:0] estimate_read_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          `MCF_PAIR_W-1:0] feeder_read_data;
  /* verilator lint_on UNUSEDSIGNAL */

  mcf_retention #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .NUM_RETENTION(NUM_RETENTION)
  ) u_retention (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rotated_valid        (1'b0),
      .rotated_index        ({`MCF_WORD_INDEX_W{1'b0}}),
      .rotated_data         ({`MCF_FEED_W{1'b0}}),
      .rotated_job          ({`MCF_JOB_W{1'b0}}),
      .result_valid         (result_valid),
      .result_index         (result_index),
      .result_data          (result_data),
      .result_job           (result_job),
      .read_valid           (1'b0),
      .read_buffer          ({`MCF_RETENTION_ID_W{1'b0}}),
      .read_address         ({`MCF_RETENTION_ADDR_W{1'b0}}),
      .read_data            (feeder_read_data),
      .search_read_valid    (search_read_valid),
      .search_read_buffer   (search_read_buffer),
      .search_read_address  (search_read_address),
      .search_read_data     (search_read_data),
      .estimate_read_valid  (estimate_read_valid),
      .estimate_read_buffer (estimate_read_buffer),
      .estimate_read_address(estimate_read_address),
      .estimate_read_data   (estimate_read_data),
      .retention_owned      (retention_owned),
      .retention_owner      (retention_owner)
  );

  wire                      acq_valid;
  wire                      acq_ready;
  wire                      acq_first;
  wire                      acq_last;
  wire [  2*`MCF_EST_W-1:0] acq_lower;
  wire [  2*`MCF_EST_W-1:0] acq_peak;
  wire [  2*`MCF_EST_W-1:0] acq_upper;
  wire [`MCF_EST_EXP_W-1:0] acq_exponent;
  wire [               2:0] acq_order;
  wire                      acq_doubled;
  wire [`MCF_EST_TAG_W-1:0] acq_tag;
  wire                      est_source;
  wire [`MCF_EST_TAG_W-1:0] est_tag;
  wire [  `MCF_DELTA_W-1:0] est_delta;
  wire                      est_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      est_neighbor_above;
  wire [   `MCF_PEAK_W-1:0] est_peak_max;
  wire [               1:0] est_busy;
  wire                      trk_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  mcf_acquisition #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .NUM_RETENTION(NUM_RETENTION)
  ) u_acquisition (
      .clk                  (clk),
      .rst_n                (rst_n),
      .result_valid         (result_valid),
      .result_last          (result_last),
      .result_job           (result_job),
      .analysis_done_valid  (analysis_done_valid),
      .analysis_done_buffer (analysis_done_buffer),
      .analysis_done_pass   (analysis_done_pass),
      .analysis_done_channel(analysis_done_channel),
      .odd_request_valid    (odd_request_valid),
      .odd_request_buffer   (odd_request_buffer),
      .buffer_release_valid (buffer_release_valid),
      .buffer_release_buffer(buffer_release_buffer),
      .estimator_busy       (estimator_busy),
      .retention_aborted    (retention_aborted),
      .channel_disabling    ({NUM_CHANNELS{1'b0}}),
      .search_read_valid    (search_read_valid),
      .search_read_buffer   (search_read_buffer),
      .search_read_address  (search_read_address),
      .search_read_data     (search_read_data),
      .estimate_read_valid  (estimate_read_valid),
      .estimate_read_buffer (estimate_read_buffer),
      .estimate_read_address(estimate_read_address),
      .estimate_read_data   (estimate_read_data),
      .table_read_valid     (table_read_valid),
      .table_read_ready     (table_read_ready),
      .table_read_channel   (table_read_channel),
      .table_read_index     (table_read_index),
      .table_read_data      (table_read_data),
      .acquisition_config   (acquisition_config),
      .acq_valid            (acq_valid),
      .acq_ready            (acq_ready),
      .acq_first            (acq_first),
      .acq_last             (acq_last),
      .acq_lower            (acq_lower),
      .acq_peak             (acq_peak),
      .acq_upper            (acq_upper),
      .acq_exponent         (acq_exponent),
      .acq_order            (acq_order),
      .acq_doubled          (acq_doubled),
      .acq_tag              (acq_tag),
      .est_valid            (est_valid),
      .est_source           (est_source),
      .est_tag              (est_tag),
      .est_delta            (est_delta),
      .est_empty            (est_empty),
      .acquired_valid       (acquired_valid),
      .acquired_channel     (acquired_channel),
      .acquired_frequency   (acquired_frequency),
      .result_write_valid   (result_write_valid),
      .result_write_channel (result_write_channel),
      .result_write_index   (result_write_index),
      .result_write_value   (result_write_value),
      .acq_success_valid    (acq_success_valid),
      .acq_success_channel  (acq_success_channel),
      .acq_no_pilot_valid   (acq_no_pilot_valid),
      .acq_no_pilot_channel (acq_no_pilot_channel),
      .acq_split_valid      (acq_split_valid),
      .acq_split_channel    (acq_split_channel)
  );

  mcf_fine_estimator u_estimator (
      .clk               (clk),
      .rst_n             (rst_n),
      .acq_valid         (acq_valid),
      .acq_ready         (acq_ready),
      .acq_first         (acq_first),
      .acq_last          (acq_last),
      .acq_lower         (acq_lower),
      .acq_peak          (acq_peak),
      .acq_upper         (acq_upper),
      .acq_exponent      (acq_exponent),
      .acq_order         (acq_order),
      .acq_doubled       (acq_doubled),
      .acq_tag           (acq_tag),
      .trk_valid         (1'b0),
      .trk_ready         (trk_ready),
      .trk_first         (1'b0),
      .trk_last          (1'b0),
      .trk_lower         ({(2 * `MCF_EST_W) {1'b0}}),
      .trk_peak          ({(2 * `MCF_EST_W) {1'b0}}),
      .trk_upper         ({(2 * `MCF_EST_W) {1'b0}}),
      .trk_exponent      ({`MCF_EST_EXP_W{1'b0}}),
      .trk_order         (3'd0),
      .trk_tag           ({`MCF_EST_TAG_W{1'b0}}),
      .est_valid         (est_valid),
      .est_source        (est_source),
      .est_tag           (est_tag),
      .est_delta         (est_delta),
      .est_empty         (est_empty),
      .est_neighbor_above(est_neighbor_above),
      .est_peak_max      (est_peak_max),
      .busy              (est_busy)
  );

endmodule
