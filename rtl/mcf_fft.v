`include "mcf_defs.vh"

// Shared FFT: the SDF pipeline and the circular reorder store for records.
module mcf_fft (
    input wire clk,
    input wire rst_n,

    // Derotated input
    input wire                         rotated_valid,
    input wire                         rotated_first,
    input wire                         rotated_last,
    input wire [`MCF_WORD_INDEX_W-1:0] rotated_index,
    input wire [      `MCF_FEED_W-1:0] rotated_data,
    input wire [       `MCF_JOB_W-1:0] rotated_job,

    // Bin pairs of every job, in pipeline order
    output wire                        result_valid,
    output wire                        result_first,
    output wire                        result_last,
    output wire [`MCF_BIN_INDEX_W-1:0] result_index,
    output wire [     `MCF_PAIR_W-1:0] result_data,
    output wire [      `MCF_JOB_W-1:0] result_job,

    // Reorder space returned, one word a pulse
    output wire reorder_release_valid,

    // Records in natural order
    output wire                        frame_valid,
    input  wire                        frame_ready,
    output wire                        frame_first,
    output wire                        frame_last,
    output wire [`MCF_BIN_INDEX_W-1:0] frame_index,
    output wire [     `MCF_PAIR_W-1:0] frame_data,
    output wire [   2*`MCF_PAIR_W-1:0] frame_wrap,
    output wire [                 5:0] frame_peak_msb,
    output wire [      `MCF_JOB_W-1:0] frame_job
);

  mcf_fft_pipeline u_pipeline (
      .clk          (clk),
      .rst_n        (rst_n),
      .rotated_valid(rotated_valid),
      .rotated_first(rotated_first),
      .rotated_last (rotated_last),
      .rotated_index(rotated_index),
      .rotated_data (rotated_data),
      .rotated_job  (rotated_job),
      .result_valid (result_valid),
      .result_first (result_first),
      .result_last  (result_last),
      .result_index (result_index),
      .result_data  (result_data),
      .result_job   (result_job)
  );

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

endmodule
