`include "mcf_defs.vh"

// Scheduler testbench top: the unit with its input memory and retention buffers
module tb_scheduler #(
    parameter NUM_CHANNELS  = 16,
    parameter INPUT_WORDS   = 40960,
    parameter NUM_RETENTION = 4
) (
    input logic clk,
    input logic rst_n,

    output logic [`MCF_TIME_W-1:0] time_now,

    input  logic                    symbol_valid,
    input  logic [ `MCF_DESC_W-1:0] symbol_descriptor,
    output logic [NUM_CHANNELS-1:0] queue_full,

    input  logic                                  s_axis_credit_tvalid,
    output logic                                  s_axis_credit_tready,
    input  logic [             `MCF_CREDIT_W-1:0] s_axis_credit_tdata,
    input  logic [            `MCF_CHANNEL_W-1:0] s_axis_credit_tdest,
    input  logic                                  credit_load_valid,
    input  logic [            `MCF_CHANNEL_W-1:0] credit_load_channel,
    input  logic [             `MCF_CREDIT_W-1:0] credit_load_value,
    input  logic                                  credit_add_valid,
    input  logic [            `MCF_CHANNEL_W-1:0] credit_add_channel,
    input  logic [         `MCF_CREDIT_ADD_W-1:0] credit_add_value,
    output logic [NUM_CHANNELS*`MCF_CREDIT_W-1:0] credit_count,

    input logic                      apply_valid,
    input logic [`MCF_CHANNEL_W-1:0] apply_channel,
    input logic [  NUM_CHANNELS-1:0] channel_enable,
    input logic [  NUM_CHANNELS-1:0] channel_acquiring,
    input logic [              15:0] reserve_timeout,

    output logic                         memory_read_valid,
    output logic [`MCF_INPUT_ADDR_W-1:0] memory_read_address,
    input  logic                         memory_write_valid,
    input  logic [`MCF_INPUT_ADDR_W-1:0] memory_write_address,
    input  logic [   `MCF_IN_WORD_W-1:0] memory_write_data,

    input  logic                      chain_write_valid,
    input  logic [`MCF_GRANULE_W-1:0] chain_write_granule,
    input  logic [`MCF_GRANULE_W-1:0] chain_write_next,
    output logic                      release_valid,
    output logic [`MCF_CHANNEL_W-1:0] release_channel,
    output logic                      release_slot,
    output logic [               3:0] release_granules,

    output logic                             retention_read_valid,
    output logic [  `MCF_RETENTION_ID_W-1:0] retention_read_buffer,
    output logic [`MCF_RETENTION_ADDR_W-1:0] retention_read_address,
    input  logic                             retention_write_valid,
    input  logic [                     12:0] retention_write_address,
    input  logic [          `MCF_PAIR_W-1:0] retention_write_data,

    output logic                         feed_valid,
    output logic                         feed_first,
    output logic                         feed_last,
    output logic [`MCF_WORD_INDEX_W-1:0] feed_index,
    output logic [      `MCF_FEED_W-1:0] feed_data,
    output logic [       `MCF_JOB_W-1:0] feed_job,

    input logic                  reorder_release_valid,
    input logic                  result_valid,
    input logic                  result_last,
    input logic [`MCF_JOB_W-1:0] result_job,

    output logic                           analysis_done_valid,
    output logic [`MCF_RETENTION_ID_W-1:0] analysis_done_buffer,
    output logic                           analysis_done_pass,
    output logic [     `MCF_CHANNEL_W-1:0] analysis_done_channel,
    input  logic                           odd_request_valid,
    input  logic [`MCF_RETENTION_ID_W-1:0] odd_request_buffer,
    input  logic                           buffer_release_valid,
    input  logic [`MCF_RETENTION_ID_W-1:0] buffer_release_buffer,
    input  logic [      NUM_RETENTION-1:0] estimator_busy,

    output logic [               NUM_RETENTION-1:0] retention_owned,
    output logic [NUM_RETENTION*`MCF_CHANNEL_W-1:0] retention_owner,
    output logic [               NUM_RETENTION-1:0] retention_aborted,

    output logic                      credit_overflow_valid,
    output logic [`MCF_CHANNEL_W-1:0] credit_overflow_channel,
    output logic                      acq_skipped_valid,
    output logic [`MCF_CHANNEL_W-1:0] acq_skipped_channel,
    output logic                      acq_aborted_valid,
    output logic [`MCF_CHANNEL_W-1:0] acq_aborted_channel,
    output logic                      perf_busy,
    output logic                      perf_ready,

    output logic [13:0] monitor_flags
);

  logic [`MCF_IN_WORD_W-1:0] memory_read_data;
  logic [   `MCF_PAIR_W-1:0] retention_read_data;

  mcf_input_memory #(
      .INPUT_WORDS(INPUT_WORDS)
  ) u_input_memory (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (memory_write_valid),
      .write_address(memory_write_address),
      .write_data   (memory_write_data),
      .read_enable  (memory_read_valid),
      .read_address (memory_read_address),
      .read_data    (memory_read_data)
  );

  // The feeder follows granule chain entries that this testbench never writes, which
  // hold random values, so its reads can leave the memory
  defparam u_input_memory.u_checker.CHECK_READ_RANGE = 0;

  mcf_ram_1r1w #(
      .WIDTH(`MCF_PAIR_W),
      .DEPTH(NUM_RETENTION * 2048)
  ) u_retention (
      .clk          (clk),
      .write_enable (retention_write_valid),
      .write_address(retention_write_address[$clog2(NUM_RETENTION*2048)-1:0]),
      .write_data   (retention_write_data),
      .read_enable  (retention_read_valid),
      .read_address ({retention_read_buffer, retention_read_address}),
      .read_data    (retention_read_data)
  );

  // One read a cycle tells the harness monitor which outputs to sample
  assign monitor_flags = {
    feed_last,
    feed_first,
    rst_n,
    u_scheduler.commit_record,
    perf_ready,
    perf_busy,
    credit_overflow_valid,
    acq_aborted_valid,
    acq_skipped_valid,
    analysis_done_valid,
    release_valid,
    retention_read_valid,
    memory_read_valid,
    feed_valid
  };

  mcf_scheduler #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .INPUT_WORDS  (INPUT_WORDS),
      .NUM_RETENTION(NUM_RETENTION)
  ) u_scheduler (
      .*
  );

endmodule
