`include "mcf_defs.vh"

// Shared FFT with its reorder store, followed by the window combiner
module mcf_fft_chain_harness (
    input wire clk,
    input wire rst_n,

    input wire                         rotated_valid,
    input wire                         rotated_first,
    input wire                         rotated_last,
    input wire [`MCF_WORD_INDEX_W-1:0] rotated_index,
    input wire [      `MCF_FEED_W-1:0] rotated_data,
    input wire [       `MCF_JOB_W-1:0] rotated_job,

    output wire reorder_release_valid,

    output wire                       m_axis_tvalid,
    input  wire                       m_axis_tready,
    output wire [`MCF_OUT_DATA_W-1:0] m_axis_tdata,
    output wire [ `MCF_CHANNEL_W-1:0] m_axis_tdest,
    output wire [`MCF_OUT_USER_W-1:0] m_axis_tuser,
    output wire                       m_axis_tlast
);

  // The result stream, record_sent and record_job are observed by the checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        result_valid;
  wire                        result_first;
  wire                        result_last;
  wire [`MCF_BIN_INDEX_W-1:0] result_index;
  wire [     `MCF_PAIR_W-1:0] result_data;
  wire [      `MCF_JOB_W-1:0] result_job;
  wire                        record_sent_valid;
  wire [  `MCF_CHANNEL_W-1:0] record_sent_channel;
  wire [      `MCF_JOB_W-1:0] record_job;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                        frame_valid;
  wire                        frame_ready;
  wire                        frame_first;
  wire                        frame_last;
  wire [`MCF_BIN_INDEX_W-1:0] frame_index;
  wire [     `MCF_PAIR_W-1:0] frame_data;
  wire [   2*`MCF_PAIR_W-1:0] frame_wrap;
  wire [                 5:0] frame_peak_msb;
  wire [      `MCF_JOB_W-1:0] frame_job;

  mcf_fft u_fft (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rotated_valid        (rotated_valid),
      .rotated_first        (rotated_first),
      .rotated_last         (rotated_last),
      .rotated_index        (rotated_index),
      .rotated_data         (rotated_data),
      .rotated_job          (rotated_job),
      .result_valid         (result_valid),
      .result_first         (result_first),
      .result_last          (result_last),
      .result_index         (result_index),
      .result_data          (result_data),
      .result_job           (result_job),
      .reorder_release_valid(reorder_release_valid),
      .frame_valid          (frame_valid),
      .frame_ready          (frame_ready),
      .frame_first          (frame_first),
      .frame_last           (frame_last),
      .frame_index          (frame_index),
      .frame_data           (frame_data),
      .frame_wrap           (frame_wrap),
      .frame_peak_msb       (frame_peak_msb),
      .frame_job            (frame_job)
  );

  mcf_window_combiner u_window_combiner (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame_valid        (frame_valid),
      .frame_ready        (frame_ready),
      .frame_first        (frame_first),
      .frame_last         (frame_last),
      .frame_index        (frame_index),
      .frame_data         (frame_data),
      .frame_wrap         (frame_wrap),
      .frame_peak_msb     (frame_peak_msb),
      .frame_job          (frame_job),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tdest       (m_axis_tdest),
      .m_axis_tuser       (m_axis_tuser),
      .m_axis_tlast       (m_axis_tlast),
      .record_sent_valid  (record_sent_valid),
      .record_sent_channel(record_sent_channel),
      .record_job         (record_job)
  );

endmodule
