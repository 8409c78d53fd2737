`include "mcf_defs.vh"

// Divider operands of a triple. The peak and upper magnitudes arrive in the
// first cycle of the slot and the lower one in the second, so we form the
// upper side K'(A - U) / (A + U) in the first cycle and the lower side in the
// second, with K' = 20 K. Hanning at Q = 2 instead asks for 3 |U - L| / (U + L)
// in the second cycle only and keeps the sign of U - L.
module mcf_estimator_ratio #(
    parameter MAGNITUDE_W   = 27,
    parameter INFO_W        = 4,
    parameter NUMERATOR_W   = 36,
    parameter DENOMINATOR_W = 29
) (
    input wire clk,
    input wire rst_n,

    input wire                   in_valid,
    input wire                   in_second,
    input wire [MAGNITUDE_W-1:0] in_magnitude,
    input wire                   in_upper_valid,
    input wire [MAGNITUDE_W-1:0] in_upper,
    input wire [            2:0] in_order,
    input wire                   in_doubled,
    input wire [     INFO_W-1:0] in_info,

    output wire                     out_valid,
    output wire                     out_second,
    output wire                     out_division,
    output wire                     out_hanning,
    output wire [  NUMERATOR_W-1:0] out_numerator,
    output wire [DENOMINATOR_W-1:0] out_denominator,
    output wire                     out_negative,
    output wire                     out_above,
    output wire [              2:0] out_order,
    output wire                     out_doubled,
    output wire [       INFO_W-1:0] out_info
);

  localparam FACTOR_W = 9;
  localparam LOW_W = 5;
  localparam HIGH_W = FACTOR_W - LOW_W;
  localparam SUM_W = MAGNITUDE_W + 1;

  // 20 K = 10 (2M + 1) Q^2 for the table, 3 for the Hanning closed form
  function [FACTOR_W-1:0] factor;
    input [2:0] order;
    input doubled;
    begin
      case ({
        doubled, order
      })
        4'b0_000: factor = 9'd10;
        4'b0_001: factor = 9'd30;
        4'b0_010: factor = 9'd50;
        4'b0_011: factor = 9'd70;
        4'b0_100: factor = 9'd90;
        4'b1_000: factor = 9'd40;
        4'b1_001: factor = 9'd3;
        4'b1_010: factor = 9'd200;
        4'b1_011: factor = 9'd280;
        4'b1_100: factor = 9'd360;
        default:  factor = 9'd0;
      endcase
    end
  endfunction

  // Magnitudes of the slot
  reg                   peak_valid_reg;
  reg                   lower_valid_reg;
  reg [MAGNITUDE_W-1:0] peak_reg;
  reg [MAGNITUDE_W-1:0] upper_reg;
  reg [MAGNITUDE_W-1:0] lower_reg;
  reg [            2:0] order_reg;
  reg                   doubled_reg;
  reg [     INFO_W-1:0] info_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_valid_reg  <= 1'b0;
      lower_valid_reg <= 1'b0;
    end else begin
      peak_valid_reg  <= in_valid && !in_second;
      lower_valid_reg <= in_valid && in_second;
    end
  end

  always @(posedge clk) begin
    if (in_valid && !in_second) begin
      peak_reg <= in_magnitude;
    end
    if (in_upper_valid) begin
      upper_reg <= in_upper;
    end
    if (in_valid && in_second) begin
      lower_reg <= in_magnitude;
    end
    if (in_valid) begin
      order_reg   <= in_order;
      doubled_reg <= in_doubled;
      info_reg    <= in_info;
    end
  end

  // Difference and sum
  wire hanning = doubled_reg && (order_reg == 3'd1);
  wire [MAGNITUDE_W-1:0] neighbor = lower_valid_reg ? lower_reg : upper_reg;
  wire [MAGNITUDE_W-1:0] reference = (lower_valid_reg && hanning) ? upper_reg : peak_reg;
  wire [SUM_W-1:0] forward = {1'b0, reference} - {1'b0, neighbor};
  wire [MAGNITUDE_W-1:0] backward = neighbor - reference;
  wire [SUM_W-1:0] total = {1'b0, reference} + {1'b0, neighbor};
  wire [SUM_W-1:0] margin = {1'b0, peak_reg} - {1'b0, neighbor};
  wire negative = forward[SUM_W-1];

  // A table side whose neighbor is above the peak has t < 0, which clamps to 0
  reg [MAGNITUDE_W-1:0] spread;

  always @(*) begin
    if (!negative) begin
      spread = forward[MAGNITUDE_W-1:0];
    end else if (hanning) begin
      spread = backward;
    end else begin
      spread = {MAGNITUDE_W{1'b0}};
    end
  end

  reg                   difference_valid_reg;
  reg                   difference_second_reg;
  reg [MAGNITUDE_W-1:0] spread_reg;
  reg [      SUM_W-1:0] total_reg;
  reg [   FACTOR_W-1:0] factor_reg;
  reg                   negative_reg;
  reg                   above_reg;
  reg                   hanning_reg;
  reg [            2:0] difference_order_reg;
  reg                   difference_doubled_reg;
  reg [     INFO_W-1:0] difference_info_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      difference_valid_reg <= 1'b0;
    end else begin
      difference_valid_reg <= peak_valid_reg || lower_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (peak_valid_reg || lower_valid_reg) begin
      difference_second_reg  <= lower_valid_reg;
      spread_reg             <= spread;
      total_reg              <= total;
      factor_reg             <= factor(order_reg, doubled_reg);
      negative_reg           <= negative;
      above_reg              <= margin[SUM_W-1];
      hanning_reg            <= hanning;
      difference_order_reg   <= order_reg;
      difference_doubled_reg <= doubled_reg;
      difference_info_reg    <= info_reg;
    end
  end

  // Scaling by the factor, partial products first
  reg                          product_valid_reg;
  reg                          product_second_reg;
  reg [MAGNITUDE_W+HIGH_W-1:0] high_reg;
  reg [ MAGNITUDE_W+LOW_W-1:0] low_reg;
  reg [             SUM_W-1:0] product_total_reg;
  reg                          product_negative_reg;
  reg                          product_above_reg;
  reg                          product_hanning_reg;
  reg [                   2:0] product_order_reg;
  reg                          product_doubled_reg;
  reg [            INFO_W-1:0] product_info_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      product_valid_reg <= 1'b0;
    end else begin
      product_valid_reg <= difference_valid_reg;
    end
  end

  // The upper side is one cycle ahead, so its flag is still in place when the
  // lower side arrives
  always @(posedge clk) begin
    if (difference_valid_reg) begin
      product_second_reg   <= difference_second_reg;
      high_reg             <= spread_reg * factor_reg[FACTOR_W-1:LOW_W];
      low_reg              <= spread_reg * factor_reg[LOW_W-1:0];
      product_total_reg    <= total_reg;
      product_negative_reg <= negative_reg;
      product_above_reg    <= above_reg || (difference_second_reg && product_above_reg);
      product_hanning_reg  <= hanning_reg;
      product_order_reg    <= difference_order_reg;
      product_doubled_reg  <= difference_doubled_reg;
      product_info_reg     <= difference_info_reg;
    end
  end

  wire [NUMERATOR_W-1:0] high_wide = {
    {(NUMERATOR_W - MAGNITUDE_W - FACTOR_W) {1'b0}}, high_reg, {LOW_W{1'b0}}
  };
  wire [NUMERATOR_W-1:0] low_wide = {{(NUMERATOR_W - MAGNITUDE_W - LOW_W) {1'b0}}, low_reg};

  assign out_valid       = product_valid_reg;
  assign out_second      = product_second_reg;
  assign out_division    = product_valid_reg && (product_second_reg || !product_hanning_reg);
  assign out_hanning     = product_hanning_reg;
  assign out_numerator   = high_wide + low_wide;
  assign out_denominator = {{(DENOMINATOR_W - SUM_W) {1'b0}}, product_total_reg};
  assign out_negative    = product_negative_reg;
  assign out_above       = product_above_reg;
  assign out_order       = product_order_reg;
  assign out_doubled     = product_doubled_reg;
  assign out_info        = product_info_reg;

endmodule
