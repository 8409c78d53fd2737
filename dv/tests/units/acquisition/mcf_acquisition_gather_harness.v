`include "mcf_defs.vh"

// Retention buffers loaded through their analysis write port, read by the gather
module mcf_acquisition_gather_harness #(
    parameter NUM_RETENTION = 4
) (
    input wire clk,
    input wire rst_n,

    // Analysis write-back that loads the buffers
    input wire                        result_valid,
    input wire [`MCF_BIN_INDEX_W-1:0] result_index,
    input wire [     `MCF_PAIR_W-1:0] result_data,
    input wire [      `MCF_JOB_W-1:0] result_job,

    input wire [               NUM_RETENTION-1:0] retention_owned,
    input wire [NUM_RETENTION*`MCF_CHANNEL_W-1:0] retention_owner,

    input  wire                           start_valid,
    output wire                           start_ready,
    input  wire [`MCF_RETENTION_ID_W-1:0] start_buffer,
    input  wire [     `MCF_CHANNEL_W-1:0] start_channel,
    input  wire [                    1:0] start_size,
    input  wire [                    2:0] start_order,
    input  wire                           start_doubled,
    input  wire [       `MCF_SHIFT_W-1:0] start_shift,
    input  wire [     `MCF_ACQ_INDEX_W:0] start_pilots,
    output wire                           done_valid,
    output wire [`MCF_RETENTION_ID_W-1:0] done_buffer,

    output wire                        table_read_valid,
    input  wire                        table_read_ready,
    output wire [  `MCF_CHANNEL_W-1:0] table_read_channel,
    output wire [`MCF_ACQ_INDEX_W-1:0] table_read_index,
    input  wire [ `MCF_POSITION_W-1:0] table_read_data,

    output wire                           estimate_read_valid,
    output wire [`MCF_RETENTION_ID_W-1:0] estimate_read_buffer,

    output wire                      acq_valid,
    input  wire                      acq_ready,
    output wire                      acq_first,
    output wire                      acq_last,
    output wire [  2*`MCF_EST_W-1:0] acq_lower,
    output wire [  2*`MCF_EST_W-1:0] acq_peak,
    output wire [  2*`MCF_EST_W-1:0] acq_upper,
    output wire [`MCF_EST_EXP_W-1:0] acq_exponent,
    output wire [               2:0] acq_order,
    output wire                      acq_doubled,
    output wire [`MCF_EST_TAG_W-1:0] acq_tag
);

  wire [`MCF_RETENTION_ADDR_W-1:0] estimate_read_address;
  wire [          `MCF_PAIR_W-1:0] estimate_read_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          `MCF_PAIR_W-1:0] unused_read_data;
  wire [          `MCF_PAIR_W-1:0] unused_search_data;
  /* verilator lint_on UNUSEDSIGNAL */

  mcf_retention #(
      .NUM_CHANNELS (`MCF_MAX_CHANNELS),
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
      .read_data            (unused_read_data),
      .search_read_valid    (1'b0),
      .search_read_buffer   ({`MCF_RETENTION_ID_W{1'b0}}),
      .search_read_address  ({`MCF_RETENTION_ADDR_W{1'b0}}),
      .search_read_data     (unused_search_data),
      .estimate_read_valid  (estimate_read_valid),
      .estimate_read_buffer (estimate_read_buffer),
      .estimate_read_address(estimate_read_address),
      .estimate_read_data   (estimate_read_data),
      .retention_owned      (retention_owned),
      .retention_owner      (retention_owner)
  );

  mcf_acquisition_gather u_gather (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_valid       (start_valid),
      .start_ready       (start_ready),
      .start_buffer      (start_buffer),
      .start_channel     (start_channel),
      .start_size        (start_size),
      .start_order       (start_order),
      .start_doubled     (start_doubled),
      .start_shift       (start_shift),
      .start_pilots      (start_pilots),
      .done_valid        (done_valid),
      .done_buffer       (done_buffer),
      .table_read_valid  (table_read_valid),
      .table_read_ready  (table_read_ready),
      .table_read_channel(table_read_channel),
      .table_read_index  (table_read_index),
      .table_read_data   (table_read_data),
      .read_valid        (estimate_read_valid),
      .read_buffer       (estimate_read_buffer),
      .read_address      (estimate_read_address),
      .read_data         (estimate_read_data),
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
      .acq_tag           (acq_tag)
  );

endmodule
