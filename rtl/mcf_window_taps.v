`include "mcf_defs.vh"

// Class-I window taps for one real component. The window of order M has the
// binomial weights (-1)^m C(2M, M-|m|) over C(2M, M), so we sum nine aligned
// samples with small integer weights by shift and add, and then multiply once
// by 2^e / C(2M, M) to normalize. Orders 0 and 1 are exact up to the rounding.
module mcf_window_taps #(
    parameter ALIGNED_W  = 34,
    parameter FRACTION_W = 12
) (
    input wire clk,
    input wire enable,

    input wire [            2:0] order,
    input wire [9*ALIGNED_W-1:0] samples,

    output wire [`MCF_OUT_W-1:0] result
);

  localparam TAPS = 5;
  localparam PAIR_W = ALIGNED_W + 1;
  localparam TERM_W = ALIGNED_W + 8;
  localparam SUM_W = ALIGNED_W + 9;
  localparam GUARD_W = 4;
  localparam SCALED_W = `MCF_OUT_W + GUARD_W;
  localparam RECIPROCAL_W = 26;
  localparam RECIPROCAL_FRACTION_W = 25;
  localparam HALF_W = RECIPROCAL_W / 2;
  localparam PARTIAL_W = SCALED_W + HALF_W + 1;
  localparam PRODUCT_W = SCALED_W + RECIPROCAL_W + 2;
  localparam ROUND_SHIFT = GUARD_W + RECIPROCAL_FRACTION_W;

  // 2^e / C(2M, M) with 25 fraction bits, e = 0, 1, 3, 5, 7 for M = 0..4
  localparam [RECIPROCAL_W-1:0] RECIPROCAL_0 = 26'd33554432;
  localparam [RECIPROCAL_W-1:0] RECIPROCAL_1 = 26'd33554432;
  localparam [RECIPROCAL_W-1:0] RECIPROCAL_2 = 26'd44739243;
  localparam [RECIPROCAL_W-1:0] RECIPROCAL_3 = 26'd53687091;
  localparam [RECIPROCAL_W-1:0] RECIPROCAL_4 = 26'd61356676;

  // Weight C(2M, M-m) of tap m, as at most three signed powers of two
  function signed [TERM_W-1:0] tap_term;
    input signed [PAIR_W-1:0] value;
    input integer tap_index;
    input [2:0] order_code;
    reg signed [TERM_W-1:0] wide;
    begin
      wide = {{(TERM_W - PAIR_W) {value[PAIR_W-1]}}, value};
      tap_term = {TERM_W{1'b0}};
      case (tap_index)
        0: begin
          case (order_code)
            3'd1: tap_term = wide <<< 1;
            3'd2: tap_term = (wide <<< 3) - (wide <<< 1);
            3'd3: tap_term = (wide <<< 4) + (wide <<< 2);
            3'd4: tap_term = (wide <<< 6) + (wide <<< 3) - (wide <<< 1);
            default: tap_term = wide;
          endcase
        end
        1: begin
          case (order_code)
            3'd1: tap_term = wide;
            3'd2: tap_term = wide <<< 2;
            3'd3: tap_term = (wide <<< 4) - wide;
            3'd4: tap_term = (wide <<< 6) - (wide <<< 3);
            default: tap_term = {TERM_W{1'b0}};
          endcase
        end
        2: begin
          case (order_code)
            3'd2: tap_term = wide;
            3'd3: tap_term = (wide <<< 3) - (wide <<< 1);
            3'd4: tap_term = (wide <<< 5) - (wide <<< 2);
            default: tap_term = {TERM_W{1'b0}};
          endcase
        end
        3: begin
          case (order_code)
            3'd3: tap_term = wide;
            3'd4: tap_term = wide <<< 3;
            default: tap_term = {TERM_W{1'b0}};
          endcase
        end
        default: begin
          tap_term = (order_code == 3'd4) ? wide : {TERM_W{1'b0}};
        end
      endcase
    end
  endfunction

  // Drops the normalization exponent e and all but GUARD_W fraction bits
  function signed [SCALED_W-1:0] normalize;
    input signed [SUM_W-1:0] sum;
    input [2:0] order_code;
    // The bits above SCALED_W only repeat the sign, by the range of the sum
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [SUM_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      case (order_code)
        3'd1: shifted = sum >>> (FRACTION_W - GUARD_W + 1);
        3'd2: shifted = sum >>> (FRACTION_W - GUARD_W + 3);
        3'd3: shifted = sum >>> (FRACTION_W - GUARD_W + 5);
        3'd4: shifted = sum >>> (FRACTION_W - GUARD_W + 7);
        default: shifted = sum >>> (FRACTION_W - GUARD_W);
      endcase
      normalize = shifted[SCALED_W-1:0];
    end
  endfunction

  function [RECIPROCAL_W-1:0] reciprocal;
    input [2:0] order_code;
    begin
      case (order_code)
        3'd1: reciprocal = RECIPROCAL_1;
        3'd2: reciprocal = RECIPROCAL_2;
        3'd3: reciprocal = RECIPROCAL_3;
        3'd4: reciprocal = RECIPROCAL_4;
        default: reciprocal = RECIPROCAL_0;
      endcase
    end
  endfunction

  // Symmetric pairs
  reg signed [PAIR_W-1:0] pair_reg[0:TAPS-1];
  reg [2:0] pair_order_reg;

  integer pair_tap;

  always @(posedge clk) begin
    if (enable) begin
      pair_reg[0] <= {samples[4*ALIGNED_W+ALIGNED_W-1], samples[4*ALIGNED_W+:ALIGNED_W]};
      for (pair_tap = 1; pair_tap < TAPS; pair_tap = pair_tap + 1) begin
        pair_reg[pair_tap] <= $signed(samples[(4+pair_tap)*ALIGNED_W+:ALIGNED_W]) +
            $signed(samples[(4-pair_tap)*ALIGNED_W+:ALIGNED_W]);
      end
      pair_order_reg <= order;
    end
  end

  // Binomial weights
  reg signed [TERM_W-1:0] term_reg[0:TAPS-1];
  reg [2:0] term_order_reg;

  integer term_tap;

  always @(posedge clk) begin
    if (enable) begin
      for (term_tap = 0; term_tap < TAPS; term_tap = term_tap + 1) begin
        term_reg[term_tap] <= tap_term(pair_reg[term_tap], term_tap, pair_order_reg);
      end
      term_order_reg <= pair_order_reg;
    end
  end

  // Alternating sum
  reg signed [SUM_W-1:0] even_sum_reg;
  reg signed [SUM_W-1:0] odd_sum_reg;
  reg [2:0] partial_order_reg;
  reg signed [SUM_W-1:0] sum_reg;
  reg [2:0] sum_order_reg;

  always @(posedge clk) begin
    if (enable) begin
      even_sum_reg <= {{(SUM_W - TERM_W) {term_reg[0][TERM_W-1]}}, term_reg[0]} -
          {{(SUM_W - TERM_W) {term_reg[1][TERM_W-1]}}, term_reg[1]} +
          {{(SUM_W - TERM_W) {term_reg[2][TERM_W-1]}}, term_reg[2]};
      odd_sum_reg <= {{(SUM_W - TERM_W) {term_reg[4][TERM_W-1]}}, term_reg[4]} -
          {{(SUM_W - TERM_W) {term_reg[3][TERM_W-1]}}, term_reg[3]};
      partial_order_reg <= term_order_reg;
      sum_reg <= even_sum_reg + odd_sum_reg;
      sum_order_reg <= partial_order_reg;
    end
  end

  // Normalization, multiply split over two stages
  reg signed [SCALED_W-1:0] scaled_reg;
  reg [2:0] scaled_order_reg;
  reg signed [PARTIAL_W-1:0] partial_high_reg;
  reg signed [PARTIAL_W-1:0] partial_low_reg;

  wire [RECIPROCAL_W-1:0] scale = reciprocal(scaled_order_reg);

  always @(posedge clk) begin
    if (enable) begin
      scaled_reg <= normalize(sum_reg, sum_order_reg);
      scaled_order_reg <= sum_order_reg;
      partial_high_reg <= scaled_reg * $signed({1'b0, scale[RECIPROCAL_W-1:HALF_W]});
      partial_low_reg <= scaled_reg * $signed({1'b0, scale[HALF_W-1:0]});
    end
  end

  // Rounding half up. The sum of |c_m| stays below 4, so no saturation is needed.
  // Only the rounded output bits of the product are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] product = ({{(PRODUCT_W - PARTIAL_W) {partial_high_reg[PARTIAL_W-1]}}, partial_high_reg} <<< HALF_W) +
      {{(PRODUCT_W - PARTIAL_W) {partial_low_reg[PARTIAL_W-1]}}, partial_low_reg} +
      ({{(PRODUCT_W - 1) {1'b0}}, 1'b1} <<< (ROUND_SHIFT - 1));

  /* verilator lint_on UNUSEDSIGNAL */

  assign result = product[ROUND_SHIFT+:`MCF_OUT_W];

endmodule
