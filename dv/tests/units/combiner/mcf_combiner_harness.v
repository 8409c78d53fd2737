`include "mcf_defs.vh"

// Reorder store and window combiner joined as in mcf_fft and mcf_top
module mcf_combiner_harness (
    input wire clk,
    input wire rst_n,

    input wire                        result_valid,
    input wire                        result_first,
    input wire                        result_last,
    input wire [`MCF_BIN_INDEX_W-1:0] result_index,
    input wire [     `MCF_PAIR_W-1:0] result_data,
    input wire [      `MCF_JOB_W-1:0] result_job,

    output wire reorder_release_valid,

    output wire frame_valid,
    output wire frame_ready,
    output wire frame_first,
    output wire frame_last,

    output wire                       m_axis_tvalid,
    input  wire                       m_axis_tready,
    output wire [`MCF_OUT_DATA_W-1:0] m_axis_tdata,
    output wire [ `MCF_CHANNEL_W-1:0] m_axis_tdest,
    output wire [`MCF_OUT_USER_W-1:0] m_axis_tuser,
    output wire                       m_axis_tlast,

    output wire                      record_sent_valid,
    output wire [`MCF_CHANNEL_W-1:0] record_sent_channel,
    output wire [    `MCF_JOB_W-1:0] record_job
);

  wire [`MCF_BIN_INDEX_W-1:0] frame_index;
  wire [     `MCF_PAIR_W-1:0] frame_data;
  wire [   2*`MCF_PAIR_W-1:0] frame_wrap;
  wire [                 5:0] frame_peak_msb;
  wire [      `MCF_JOB_W-1:0] frame_job;

  mcf_reorder u_reorder (
      .clk                  (clk),
      .rst_n                (rst_n),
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
