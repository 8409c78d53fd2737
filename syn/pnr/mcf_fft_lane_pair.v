`include "mcf_defs.vh"

// Layout harness for the largest lane-stage pair of the FFT pipeline: stages
// 0 and 1 (delays 512 and 256) and the twiddle rotator after them, wired as in
// mcf_fft_pipeline. It exists only so that this part of the FFT can be laid
// out on its own, and it is not part of the shipped design.
module mcf_fft_lane_pair (
    input wire clk,
    input wire rst_n,

    input wire                  in_valid,
    input wire [           1:0] in_size,
    input wire [           9:0] in_position,
    input wire [`MCF_BIN_W-1:0] in_data0,
    input wire [`MCF_BIN_W-1:0] in_data1,

    output wire                  out_valid,
    output wire [           1:0] out_size,
    output wire [           9:0] out_position,
    output wire [`MCF_BIN_W-1:0] out_data0,
    output wire [`MCF_BIN_W-1:0] out_data1
);

  // Stage 0 to stage 1
  wire                  first_valid;
  wire [           1:0] first_size;
  wire [           9:0] first_position;
  wire [`MCF_BIN_W-1:0] first_data0;
  wire [`MCF_BIN_W-1:0] first_data1;

  // Stage 1 to the rotator
  wire                  second_valid;
  wire [           1:0] second_size;
  wire [           9:0] second_position;
  wire [`MCF_BIN_W-1:0] second_data0;
  wire [`MCF_BIN_W-1:0] second_data1;

  mcf_fft_stage #(
      .STAGE(0)
  ) u_stage0 (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_size     (in_size),
      .in_position (in_position),
      .in_data0    (in_data0),
      .in_data1    (in_data1),
      .out_valid   (first_valid),
      .out_size    (first_size),
      .out_position(first_position),
      .out_data0   (first_data0),
      .out_data1   (first_data1)
  );

  mcf_fft_stage #(
      .STAGE(1)
  ) u_stage1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (first_valid),
      .in_size     (first_size),
      .in_position (first_position),
      .in_data0    (first_data0),
      .in_data1    (first_data1),
      .out_valid   (second_valid),
      .out_size    (second_size),
      .out_position(second_position),
      .out_data0   (second_data0),
      .out_data1   (second_data1)
  );

  mcf_fft_rotator #(
      .FIRST(0),
      .STAGE(1)
  ) u_rotator (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (second_valid),
      .in_size     (second_size),
      .in_position (second_position),
      .in_data0    (second_data0),
      .in_data1    (second_data1),
      .out_valid   (out_valid),
      .out_size    (out_size),
      .out_position(out_position),
      .out_data0   (out_data0),
      .out_data1   (out_data1)
  );

endmodule
