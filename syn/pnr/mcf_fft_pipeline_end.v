`include "mcf_defs.vh"

// Layout harness for the end of the FFT pipeline: the output register with the
// bit reverse and the job FIFO, wired as in mcf_fft_pipeline. Lane stage 4
// shares the run on its own ports, because it fits beside no neighbouring
// stage under the cell limit of a run. The harness exists only so that these
// parts of the FFT can be laid out, and it is not part of the shipped design.
module mcf_fft_pipeline_end (
    input wire clk,
    input wire rst_n,

    // Lane stage 4
    input wire                  stage_in_valid,
    input wire [           1:0] stage_in_size,
    input wire [           9:0] stage_in_position,
    input wire [`MCF_BIN_W-1:0] stage_in_data0,
    input wire [`MCF_BIN_W-1:0] stage_in_data1,

    output wire                  stage_out_valid,
    output wire [           1:0] stage_out_size,
    output wire [           9:0] stage_out_position,
    output wire [`MCF_BIN_W-1:0] stage_out_data0,
    output wire [`MCF_BIN_W-1:0] stage_out_data1,

    // Last lane stage and pipeline input
    input wire                  final_valid,
    input wire [           1:0] final_size,
    input wire [           9:0] final_position,
    input wire [`MCF_BIN_W-1:0] final_data0,
    input wire [`MCF_BIN_W-1:0] final_data1,

    input wire                  rotated_valid,
    input wire                  rotated_first,
    input wire [`MCF_JOB_W-1:0] rotated_job,

    output reg                         result_valid,
    output reg                         result_first,
    output reg                         result_last,
    output reg  [`MCF_BIN_INDEX_W-1:0] result_index,
    output reg  [     `MCF_PAIR_W-1:0] result_data,
    output wire [      `MCF_JOB_W-1:0] result_job
);

  localparam JOB_DEPTH = 16;
  localparam JOB_COUNT_W = $clog2(JOB_DEPTH + 1);

  mcf_fft_stage #(
      .STAGE(4)
  ) u_stage4 (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (stage_in_valid),
      .in_size     (stage_in_size),
      .in_position (stage_in_position),
      .in_data0    (stage_in_data0),
      .in_data1    (stage_in_data1),
      .out_valid   (stage_out_valid),
      .out_size    (stage_out_size),
      .out_position(stage_out_position),
      .out_data0   (stage_out_data0),
      .out_data1   (stage_out_data1)
  );

  // Output word, bin index k is the bit reverse of the lane position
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
      result_valid <= final_valid;
      result_first <= final_valid && (final_position == 10'd0);
      result_last  <= final_valid && (final_position == last_position);
    end
    result_index <= reversed_position >> (2'd3 - final_size);
    result_data  <= {final_data1, final_data0};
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
