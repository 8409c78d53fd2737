`include "mcf_defs.vh"

// Complex sample times (cosine - j sine), scaled by 2^shift and rounded to 18 bits.
//
// The cosine and sine carry a scale of 2^17. Each real product is split at bit
// 10 of the trigonometric operand so that a multiply spans two registered
// stages. The normalization shifts right by 16 - shift, clamps to 19 bits, and
// then rounds half up, which saturates the result to the 18-bit range.
module mcf_rotator #(
    parameter COSINE_W = 19
) (
    input wire clk,

    input wire        [`MCF_SAMPLE_W-1:0] sample,
    input wire signed [     COSINE_W-1:0] cosine,
    input wire signed [     COSINE_W-1:0] sine,
    input wire        [              3:0] shift,

    output reg [`MCF_SAMPLE_W-1:0] rotated
);

  localparam FFT_W = `MCF_FFT_W;
  localparam LOW_W = 10;
  localparam HIGH_W = COSINE_W - LOW_W;
  localparam LOW_PRODUCT_W = FFT_W + LOW_W + 1;
  localparam HIGH_PRODUCT_W = FFT_W + HIGH_W;
  localparam PRODUCT_W = FFT_W + COSINE_W;
  localparam SUM_W = PRODUCT_W + 1;
  localparam CLAMP_W = FFT_W + 1;

  wire signed [FFT_W-1:0] sample_i = sample[`MCF_BIN_I];
  wire signed [FFT_W-1:0] sample_q = sample[`MCF_BIN_Q];
  wire signed [LOW_W:0] cosine_low = {1'b0, cosine[LOW_W-1:0]};
  wire signed [HIGH_W-1:0] cosine_high = cosine[COSINE_W-1:LOW_W];
  wire signed [LOW_W:0] sine_low = {1'b0, sine[LOW_W-1:0]};
  wire signed [HIGH_W-1:0] sine_high = sine[COSINE_W-1:LOW_W];

  // Partial products
  reg signed [LOW_PRODUCT_W-1:0] i_cosine_low_reg;
  reg signed [HIGH_PRODUCT_W-1:0] i_cosine_high_reg;
  reg signed [LOW_PRODUCT_W-1:0] q_sine_low_reg;
  reg signed [HIGH_PRODUCT_W-1:0] q_sine_high_reg;
  reg signed [LOW_PRODUCT_W-1:0] q_cosine_low_reg;
  reg signed [HIGH_PRODUCT_W-1:0] q_cosine_high_reg;
  reg signed [LOW_PRODUCT_W-1:0] i_sine_low_reg;
  reg signed [HIGH_PRODUCT_W-1:0] i_sine_high_reg;
  reg [3:0] shift_partial_reg;

  always @(posedge clk) begin
    i_cosine_low_reg  <= sample_i * cosine_low;
    i_cosine_high_reg <= sample_i * cosine_high;
    q_sine_low_reg    <= sample_q * sine_low;
    q_sine_high_reg   <= sample_q * sine_high;
    q_cosine_low_reg  <= sample_q * cosine_low;
    q_cosine_high_reg <= sample_q * cosine_high;
    i_sine_low_reg    <= sample_i * sine_low;
    i_sine_high_reg   <= sample_i * sine_high;
    shift_partial_reg <= shift;
  end

  // Products
  function signed [PRODUCT_W-1:0] combine;
    input signed [LOW_PRODUCT_W-1:0] low;
    input signed [HIGH_PRODUCT_W-1:0] high;
    begin
      combine = {{(PRODUCT_W - LOW_PRODUCT_W) {low[LOW_PRODUCT_W-1]}}, low} + {high, {LOW_W{1'b0}}};
    end
  endfunction

  reg signed [PRODUCT_W-1:0] i_cosine_reg;
  reg signed [PRODUCT_W-1:0] q_sine_reg;
  reg signed [PRODUCT_W-1:0] q_cosine_reg;
  reg signed [PRODUCT_W-1:0] i_sine_reg;
  reg [3:0] shift_product_reg;

  always @(posedge clk) begin
    i_cosine_reg      <= combine(i_cosine_low_reg, i_cosine_high_reg);
    q_sine_reg        <= combine(q_sine_low_reg, q_sine_high_reg);
    q_cosine_reg      <= combine(q_cosine_low_reg, q_cosine_high_reg);
    i_sine_reg        <= combine(i_sine_low_reg, i_sine_high_reg);
    shift_product_reg <= shift_partial_reg;
  end

  // Rotation sums
  reg signed [SUM_W-1:0] rotated_i_reg;
  reg signed [SUM_W-1:0] rotated_q_reg;
  reg [3:0] shift_sum_reg;

  always @(posedge clk) begin
    rotated_i_reg <= {i_cosine_reg[PRODUCT_W-1], i_cosine_reg} + {q_sine_reg[PRODUCT_W-1], q_sine_reg};
    rotated_q_reg <= {q_cosine_reg[PRODUCT_W-1], q_cosine_reg} - {i_sine_reg[PRODUCT_W-1], i_sine_reg};
    shift_sum_reg <= shift_product_reg;
  end

  // Normalization shift and clamp, one fraction bit kept for rounding
  localparam signed [CLAMP_W-1:0] CLAMP_HIGH = {1'b0, {(CLAMP_W - 2) {1'b1}}, 1'b0};
  localparam signed [CLAMP_W-1:0] CLAMP_LOW = {1'b1, {(CLAMP_W - 1) {1'b0}}};

  function signed [CLAMP_W-1:0] normalize;
    input signed [SUM_W-1:0] value;
    input [3:0] shift_amount;
    reg signed [SUM_W-1:0] shifted;
    begin
      shifted = value >>> (5'd16 - {1'b0, shift_amount});
      if (shifted > $signed({{(SUM_W - CLAMP_W) {CLAMP_HIGH[CLAMP_W-1]}}, CLAMP_HIGH})) begin
        normalize = CLAMP_HIGH;
      end else if (shifted < $signed({{(SUM_W - CLAMP_W) {CLAMP_LOW[CLAMP_W-1]}}, CLAMP_LOW})) begin
        normalize = CLAMP_LOW;
      end else begin
        normalize = shifted[CLAMP_W-1:0];
      end
    end
  endfunction

  reg signed [CLAMP_W-1:0] clamped_i_reg;
  reg signed [CLAMP_W-1:0] clamped_q_reg;

  always @(posedge clk) begin
    clamped_i_reg <= normalize(rotated_i_reg, shift_sum_reg);
    clamped_q_reg <= normalize(rotated_q_reg, shift_sum_reg);
  end

  // Round half up, where (t + 1) >> 1 is (t >> 1) plus the dropped bit
  wire [FFT_W-1:0] rounded_i = clamped_i_reg[CLAMP_W-1:1] + {{(FFT_W - 1) {1'b0}}, clamped_i_reg[0]};
  wire [FFT_W-1:0] rounded_q = clamped_q_reg[CLAMP_W-1:1] + {{(FFT_W - 1) {1'b0}}, clamped_q_reg[0]};

  always @(posedge clk) begin
    rotated <= {rounded_q, rounded_i};
  end

endmodule
