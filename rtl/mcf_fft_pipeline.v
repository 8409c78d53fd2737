`include "mcf_defs.vh"

// Radix-2^2 single-path delay-feedback FFT at two samples per cycle. The
// memory-fed first stage splits each job into an even-bin and an odd-bin lane
// of N/2 points, and ten shared-control stages (delays 512 down to 1) with a
// twiddle multiply after every second stage finish both lanes together. Each
// cycle the lanes emit bins 2k and 2k+1 in bit-reversed k order. Jobs of any
// size follow each other without a drain, and their descriptors wait in a
// small FIFO until their last word leaves.
module mcf_fft_pipeline (
    input wire clk,
    input wire rst_n,

    input wire                         rotated_valid,
    input wire                         rotated_first,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the bound checker looks at the last-word mark.
    input wire                         rotated_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`MCF_WORD_INDEX_W-1:0] rotated_index,
    input wire [      `MCF_FEED_W-1:0] rotated_data,
    input wire [       `MCF_JOB_W-1:0] rotated_job,

    output reg                         result_valid,
    output reg                         result_first,
    output reg                         result_last,
    output reg  [`MCF_BIN_INDEX_W-1:0] result_index,
    output reg  [     `MCF_PAIR_W-1:0] result_data,
    output wire [      `MCF_JOB_W-1:0] result_job
);

  localparam STAGES = 10;
  localparam JOB_DEPTH = 16;
  localparam JOB_COUNT_W = $clog2(JOB_DEPTH + 1);

  // Lane buses between stages
  wire                  lane_valid   [0:STAGES];
  wire [           1:0] lane_size    [0:STAGES];
  wire [           9:0] lane_position[0:STAGES];
  wire [`MCF_BIN_W-1:0] lane_data0   [0:STAGES];
  wire [`MCF_BIN_W-1:0] lane_data1   [0:STAGES];

  mcf_fft_first_stage u_first_stage (
      .clk          (clk),
      .rst_n        (rst_n),
      .rotated_valid(rotated_valid),
      .rotated_index(rotated_index),
      .rotated_data (rotated_data),
      .rotated_size (rotated_job[`MCF_JOB_SIZE]),
      .lane_valid   (lane_valid[0]),
      .lane_size    (lane_size[0]),
      .lane_position(lane_position[0]),
      .lane_data0   (lane_data0[0]),
      .lane_data1   (lane_data1[0])
  );

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      wire                  stage_valid;
      wire [           1:0] stage_size;
      wire [           9:0] stage_position;
      wire [`MCF_BIN_W-1:0] stage_data0;
      wire [`MCF_BIN_W-1:0] stage_data1;

      mcf_fft_stage #(
          .STAGE(stage)
      ) u_stage (
          .clk         (clk),
          .rst_n       (rst_n),
          .in_valid    (lane_valid[stage]),
          .in_size     (lane_size[stage]),
          .in_position (lane_position[stage]),
          .in_data0    (lane_data0[stage]),
          .in_data1    (lane_data1[stage]),
          .out_valid   (stage_valid),
          .out_size    (stage_size),
          .out_position(stage_position),
          .out_data0   (stage_data0),
          .out_data1   (stage_data1)
      );

      if (stage % 2 == 1 && stage < STAGES - 1) begin : g_twiddle
        mcf_fft_rotator #(
            .FIRST(0),
            .STAGE(stage)
        ) u_rotator (
            .clk         (clk),
            .rst_n       (rst_n),
            .in_valid    (stage_valid),
            .in_size     (stage_size),
            .in_position (stage_position),
            .in_data0    (stage_data0),
            .in_data1    (stage_data1),
            .out_valid   (lane_valid[stage+1]),
            .out_size    (lane_size[stage+1]),
            .out_position(lane_position[stage+1]),
            .out_data0   (lane_data0[stage+1]),
            .out_data1   (lane_data1[stage+1])
        );
      end else begin : g_direct
        assign lane_valid[stage+1]    = stage_valid;
        assign lane_size[stage+1]     = stage_size;
        assign lane_position[stage+1] = stage_position;
        assign lane_data0[stage+1]    = stage_data0;
        assign lane_data1[stage+1]    = stage_data1;
      end
    end
  endgenerate

  // Output word, bin index k is the bit reverse of the lane position
  wire    [1:0] final_size = lane_size[STAGES];
  wire    [9:0] final_position = lane_position[STAGES];
  wire    [9:0] last_position = 10'h3ff >> (2'd3 - final_size);
  reg     [9:0] reversed_position;
  integer       bit_index;

  always @(*) begin
    for (bit_index = 0; bit_index < 10; bit_index = bit_index + 1) begin
      reversed_position[bit_index] = final_position[9-bit_index];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result_first <= 1'b0;
      result_last  <= 1'b0;
    end else begin
      result_valid <= lane_valid[STAGES];
      result_first <= lane_valid[STAGES] && (final_position == 10'd0);
      result_last  <= lane_valid[STAGES] && (final_position == last_position);
    end
    result_index <= reversed_position >> (2'd3 - final_size);
    result_data  <= {lane_data1[STAGES], lane_data0[STAGES]};
  end

  // Jobs in flight
  wire job_push = rotated_valid && rotated_first;
  wire job_pop = result_valid && result_last;
  /* verilator lint_off UNUSEDSIGNAL */
  // FIFO status is for the bound checker.
  wire job_push_ready;
  wire job_pop_valid;
  wire [JOB_COUNT_W-1:0] job_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mcf_fifo #(
      .WIDTH(`MCF_JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_push),
      .push_ready(job_push_ready),
      .push_data (rotated_job),
      .pop_valid (job_pop_valid),
      .pop_ready (job_pop),
      .pop_data  (result_job),
      .count     (job_count)
  );

endmodule
