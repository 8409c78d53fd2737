`include "mcf_defs.vh"

// Tagged sample times a twiddle scaled by 2^17, over three register stages.
// Products are registered first, then their sums, and the last stage rounds
// to nearest and halves the result (raising the tag) when it would leave the
// symmetric 18-bit range.
module mcf_complex_multiply (
    input wire clk,

    input wire        [`MCF_BIN_W-1:0] in_data,
    input wire signed [          18:0] twiddle_real,
    input wire signed [          18:0] twiddle_imag,

    output reg [`MCF_BIN_W-1:0] out_data
);

  localparam DATA_W = `MCF_FFT_W;
  localparam PRODUCT_W = 37;
  localparam SUM_W = 38;
  localparam ROUND_W = 21;
  localparam signed [ROUND_W-1:0] LIMIT = 21'sd131071;

  wire signed [DATA_W-1:0] in_real = in_data[`MCF_BIN_I];
  wire signed [DATA_W-1:0] in_imag = in_data[`MCF_BIN_Q];

  // Products
  reg signed [PRODUCT_W-1:0] real_real_reg;
  reg signed [PRODUCT_W-1:0] imag_imag_reg;
  reg signed [PRODUCT_W-1:0] real_imag_reg;
  reg signed [PRODUCT_W-1:0] imag_real_reg;
  reg [`MCF_TAG_W-1:0] product_tag_reg;

  always @(posedge clk) begin
    real_real_reg   <= in_real * twiddle_real;
    imag_imag_reg   <= in_imag * twiddle_imag;
    real_imag_reg   <= in_real * twiddle_imag;
    imag_real_reg   <= in_imag * twiddle_real;
    product_tag_reg <= in_data[`MCF_BIN_TAG];
  end

  // Sums
  reg signed [SUM_W-1:0] sum_real_reg;
  reg signed [SUM_W-1:0] sum_imag_reg;
  reg [`MCF_TAG_W-1:0] sum_tag_reg;

  always @(posedge clk) begin
    sum_real_reg <= {real_real_reg[PRODUCT_W-1], real_real_reg} -
        {imag_imag_reg[PRODUCT_W-1], imag_imag_reg};
    sum_imag_reg <= {real_imag_reg[PRODUCT_W-1], real_imag_reg} +
        {imag_real_reg[PRODUCT_W-1], imag_real_reg};
    sum_tag_reg <= product_tag_reg;
  end

  // Rounding at two scales
  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction bits are rounded away and the halved result always fits 18 bits.
  wire signed [SUM_W-1:0] near_real = sum_real_reg + 38'sd65536;
  wire signed [SUM_W-1:0] near_imag = sum_imag_reg + 38'sd65536;
  wire signed [SUM_W-1:0] half_real = sum_real_reg + 38'sd131072;
  wire signed [SUM_W-1:0] half_imag = sum_imag_reg + 38'sd131072;
  wire signed [ROUND_W-1:0] full_scale_real = near_real[SUM_W-1:17];
  wire signed [ROUND_W-1:0] full_scale_imag = near_imag[SUM_W-1:17];
  wire signed [ROUND_W-1:0] half_scale_real = {half_real[SUM_W-1], half_real[SUM_W-1:18]};
  wire signed [ROUND_W-1:0] half_scale_imag = {half_imag[SUM_W-1], half_imag[SUM_W-1:18]};
  /* verilator lint_on UNUSEDSIGNAL */

  wire overflow = (full_scale_real > LIMIT) || (full_scale_real < -LIMIT) ||
      (full_scale_imag > LIMIT) || (full_scale_imag < -LIMIT);
  wire tag_full = (sum_tag_reg == {`MCF_TAG_W{1'b1}});

  always @(posedge clk) begin
    if (overflow) begin
      out_data[`MCF_BIN_I]   <= half_scale_real[DATA_W-1:0];
      out_data[`MCF_BIN_Q]   <= half_scale_imag[DATA_W-1:0];
      out_data[`MCF_BIN_TAG] <= tag_full ? sum_tag_reg : sum_tag_reg + 1'b1;
    end else begin
      out_data[`MCF_BIN_I]   <= full_scale_real[DATA_W-1:0];
      out_data[`MCF_BIN_Q]   <= full_scale_imag[DATA_W-1:0];
      out_data[`MCF_BIN_TAG] <= sum_tag_reg;
    end
  end

endmodule
