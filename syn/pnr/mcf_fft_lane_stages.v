`include "mcf_defs.vh"

// Layout harness for the lane stages FIRST_STAGE to LAST_STAGE of the FFT
// pipeline, each odd stage but the last followed by its twiddle rotator, wired
// as in mcf_fft_pipeline and with the same instance names. It exists only so
// that this part of the FFT can be laid out on its own, and it is not part of
// the shipped design.
module mcf_fft_lane_stages #(
    parameter FIRST_STAGE = 2,
    parameter LAST_STAGE  = 3
) (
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

  localparam STAGES = 10;

  // Lane buses between stages
  wire                  lane_valid   [FIRST_STAGE:LAST_STAGE+1];
  wire [           1:0] lane_size    [FIRST_STAGE:LAST_STAGE+1];
  wire [           9:0] lane_position[FIRST_STAGE:LAST_STAGE+1];
  wire [`MCF_BIN_W-1:0] lane_data0   [FIRST_STAGE:LAST_STAGE+1];
  wire [`MCF_BIN_W-1:0] lane_data1   [FIRST_STAGE:LAST_STAGE+1];

  assign lane_valid[FIRST_STAGE]    = in_valid;
  assign lane_size[FIRST_STAGE]     = in_size;
  assign lane_position[FIRST_STAGE] = in_position;
  assign lane_data0[FIRST_STAGE]    = in_data0;
  assign lane_data1[FIRST_STAGE]    = in_data1;

  genvar stage;
  generate
    for (stage = FIRST_STAGE; stage <= LAST_STAGE; stage = stage + 1) begin : g_stage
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

  assign out_valid    = lane_valid[LAST_STAGE+1];
  assign out_size     = lane_size[LAST_STAGE+1];
  assign out_position = lane_position[LAST_STAGE+1];
  assign out_data0    = lane_data0[LAST_STAGE+1];
  assign out_data1    = lane_data1[LAST_STAGE+1];

endmodule
