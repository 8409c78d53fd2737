`include "mcf_defs.vh"

// Pilot weight A^2 in floating point. The peak magnitude is normalized to a
// 20-bit root a with exponent x, so that A^2 = w 2^(2x) up to a constant
// factor, and w keeps the top 20 bits of a^2. The peak is also scaled back to
// mantissa units for the request's largest peak.
module mcf_estimator_weight #(
    parameter MAGNITUDE_W = 27,
    parameter FRACTION_W  = 2,
    parameter SCALE_W     = 10,
    parameter WEIGHT_W    = 20
) (
    input wire clk,
    input wire rst_n,

    input wire                          in_valid,
    input wire        [MAGNITUDE_W-1:0] in_magnitude,
    input wire signed [    SCALE_W-1:0] in_scale,
    input wire        [            4:0] in_shift,

    output wire        [   WEIGHT_W-1:0] out_weight,
    output wire signed [    SCALE_W-1:0] out_scale,
    output wire        [`MCF_PEAK_W-1:0] out_peak
);

  localparam ROOT_W = 20;
  localparam HALF_W = ROOT_W / 2;
  localparam COUNT_W = 5;
  localparam PEAK_W = `MCF_PEAK_W;
  localparam PARTIAL_W = ROOT_W + HALF_W;
  localparam SQUARE_W = 2 * ROOT_W;
  localparam [COUNT_W-1:0] COUNT_MAX = MAGNITUDE_W;
  localparam [5:0] FRACTION = FRACTION_W;

  // Leading zeros of the magnitude, MAGNITUDE_W for zero
  function [COUNT_W-1:0] leading_zeros;
    input [MAGNITUDE_W-1:0] value;
    integer bit_index;
    begin
      leading_zeros = COUNT_MAX;
      for (bit_index = 0; bit_index < MAGNITUDE_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_zeros = COUNT_MAX - 1'b1 - bit_index[COUNT_W-1:0];
        end
      end
    end
  endfunction

  // Leading zeros
  reg                          count_valid_reg;
  reg        [MAGNITUDE_W-1:0] count_magnitude_reg;
  reg        [    COUNT_W-1:0] count_zeros_reg;
  reg signed [    SCALE_W-1:0] count_scale_reg;
  reg        [            5:0] count_drop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_valid_reg <= 1'b0;
    end else begin
      count_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      count_magnitude_reg <= in_magnitude;
      count_zeros_reg     <= leading_zeros(in_magnitude);
      count_scale_reg     <= in_scale;
      count_drop_reg      <= {1'b0, in_shift} + FRACTION;
    end
  end

  // Root, exponent and peak in mantissa units. Only the top bits of the
  // aligned magnitude are kept, and the peak drops at least its fraction
  // bits, so the top bits of mantissa_peak are clear.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [MAGNITUDE_W-1:0] aligned = count_magnitude_reg << count_zeros_reg;
  wire       [MAGNITUDE_W-1:0] mantissa_peak = count_magnitude_reg >> count_drop_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                          root_valid_reg;
  reg        [     ROOT_W-1:0] root_reg;
  reg signed [    SCALE_W-1:0] root_scale_reg;
  reg        [     PEAK_W-1:0] root_peak_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      root_valid_reg <= 1'b0;
    end else begin
      root_valid_reg <= count_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (count_valid_reg) begin
      root_reg       <= aligned[MAGNITUDE_W-1-:ROOT_W];
      root_scale_reg <= count_scale_reg - $signed({{(SCALE_W - COUNT_W) {1'b0}}, count_zeros_reg});
      root_peak_reg  <= mantissa_peak[PEAK_W-1:0];
    end
  end

  // Square, partial products first
  reg        [PARTIAL_W-1:0] high_partial_reg;
  reg        [PARTIAL_W-1:0] low_partial_reg;
  reg signed [  SCALE_W-1:0] square_scale_reg;
  reg        [   PEAK_W-1:0] square_peak_reg;

  always @(posedge clk) begin
    if (root_valid_reg) begin
      high_partial_reg <= root_reg * root_reg[ROOT_W-1:HALF_W];
      low_partial_reg  <= root_reg * root_reg[HALF_W-1:0];
      square_scale_reg <= root_scale_reg;
      square_peak_reg  <= root_peak_reg;
    end
  end

  // The bits below the kept weight only feed its carry
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SQUARE_W-1:0] square = {high_partial_reg, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, low_partial_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_weight = square[SQUARE_W-1-:WEIGHT_W];
  assign out_scale  = square_scale_reg;
  assign out_peak   = square_peak_reg;

endmodule
