`include "mcf_defs.vh"

// Magnitude sqrt(I^2 + Q^2) of a signed pair by CORDIC vectoring, one pair per
// cycle. We fold the pair into the first quadrant, run ten shift-and-add
// rotations with five guard bits and then remove the CORDIC gain with a
// three-level adder tree over the signed-digit form of 1/K. The result is
// rounded to the LSB of I and Q and leaves 14 cycles after its input, with
// its valid and tag beside it.
module mcf_magnitude #(
    parameter WIDTH = 24,
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                    in_valid,
    input wire signed [WIDTH-1:0] in_i,
    input wire signed [WIDTH-1:0] in_q,
    input wire        [TAG_W-1:0] in_tag,

    output wire             out_valid,
    output wire [  WIDTH:0] out_magnitude,
    output wire [TAG_W-1:0] out_tag
);

  localparam ITERATIONS = 10;
  localparam GUARD_W = 5;
  localparam X_W = WIDTH + 1 + GUARD_W;
  localparam Y_W = WIDTH + 1 + GUARD_W;
  localparam SUM_W = X_W + 1;
  localparam LATENCY = ITERATIONS + 4;
  localparam [SUM_W-1:0] HALF = 1 << (GUARD_W - 1);

  // Valid and tag pipeline
  reg [      LATENCY-1:0] valid_pipe_reg;
  reg [LATENCY*TAG_W-1:0] tag_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe_reg <= {LATENCY{1'b0}};
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[LATENCY-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    tag_pipe_reg <= {tag_pipe_reg[(LATENCY-1)*TAG_W-1:0], in_tag};
  end

  // First quadrant
  // The negation is the only logic ahead of the first register, so callers
  // must drive I and Q from flops.
  wire [WIDTH-1:0] absolute_i = in_i[WIDTH-1] ? {WIDTH{1'b0}} - in_i : in_i;
  wire [WIDTH-1:0] absolute_q = in_q[WIDTH-1] ? {WIDTH{1'b0}} - in_q : in_q;

  reg [X_W-1:0] fold_x_reg;
  reg signed [Y_W-1:0] fold_y_reg;

  always @(posedge clk) begin
    fold_x_reg <= {1'b0, absolute_i, {GUARD_W{1'b0}}};
    fold_y_reg <= {1'b0, absolute_q, {GUARD_W{1'b0}}};
  end

  // Rotations
  // x only grows, to at most 2.33 x 2^(WIDTH-1), and |y| stays within
  // 2^(WIDTH-1), so both fit WIDTH + 1 integer bits. The last rotation
  // needs no y.
  wire [X_W-1:0] stage_x[0:ITERATIONS];
  wire signed [Y_W-1:0] stage_y[0:ITERATIONS-1];

  assign stage_x[0] = fold_x_reg;
  assign stage_y[0] = fold_y_reg;

  genvar step;
  generate
    for (step = 0; step < ITERATIONS; step = step + 1) begin : g_rotation
      wire y_negative = stage_y[step][Y_W-1];
      wire [X_W-1:0] y_shifted = stage_y[step] >>> step;
      reg [X_W-1:0] x_reg;

      always @(posedge clk) begin
        x_reg <= y_negative ? stage_x[step] - y_shifted : stage_x[step] + y_shifted;
      end

      assign stage_x[step+1] = x_reg;

      if (step < ITERATIONS - 1) begin : g_y
        wire [Y_W-1:0] x_shifted = stage_x[step] >> step;
        reg signed [Y_W-1:0] y_reg;

        always @(posedge clk) begin
          y_reg <= y_negative ? stage_y[step] + x_shifted : stage_y[step] - x_shifted;
        end

        assign stage_y[step+1] = y_reg;
      end
    end
  endgenerate

  // Gain compensation
  // 1/K = 2^-1 + 2^-3 - 2^-6 - 2^-9 - 2^-12 + 2^-14 + 2^-16 within 1.2e-6.
  // The rounding half is taken off the negative side, so no stage adds three
  // operands.
  wire [X_W-1:0] rotated = stage_x[ITERATIONS];

  reg [X_W-1:0] upper_sum_reg;
  reg [X_W-1:0] lower_sum_reg;
  reg [X_W-1:0] middle_sum_reg;
  reg signed [SUM_W-1:0] fine_sum_reg;
  reg [X_W-1:0] positive_reg;
  reg signed [SUM_W-1:0] negative_reg;
  reg signed [SUM_W-1:0] scaled_reg;

  always @(posedge clk) begin
    upper_sum_reg  <= (rotated >> 1) + (rotated >> 3);
    lower_sum_reg  <= (rotated >> 14) + (rotated >> 16);
    middle_sum_reg <= (rotated >> 6) + (rotated >> 9);
    fine_sum_reg   <= {1'b0, rotated >> 12} - HALF;
  end

  always @(posedge clk) begin
    positive_reg <= upper_sum_reg + lower_sum_reg;
    negative_reg <= {1'b0, middle_sum_reg} + fine_sum_reg;
  end

  always @(posedge clk) begin
    scaled_reg <= {1'b0, positive_reg} - negative_reg;
  end

  // Guard bits go after rounding, and the top bit is a sign that stays clear
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] scaled = scaled_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_valid     = valid_pipe_reg[LATENCY-1];
  assign out_magnitude = scaled[GUARD_W+:WIDTH+1];
  assign out_tag       = tag_pipe_reg[(LATENCY-1)*TAG_W+:TAG_W];

endmodule
