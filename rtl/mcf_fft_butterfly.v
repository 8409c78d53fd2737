`include "mcf_defs.vh"

// Block-floating-point radix-2 butterfly of one lane, two register stages.
// The first stage aligns both operands to the larger tag, rounding to nearest
// even, and the second adds and subtracts them. A result that leaves the
// symmetric 18-bit range is halved and its tag raised. When the butterfly is
// not combining, the operands pass unchanged, with a going to the output (b
// when the stage skips its delay line) and b going to the delay-line write.
module mcf_fft_butterfly #(
    parameter HOLD_DIFFERENCE = 0
) (
    input wire clk,

    input wire [`MCF_BIN_W-1:0] in_a,
    input wire [`MCF_BIN_W-1:0] in_b,
    input wire                  combine,
    input wire                  rotate,
    input wire                  pass_b,

    output reg [`MCF_BIN_W-1:0] out_data,
    output reg [`MCF_BIN_W-1:0] write_data
);

  localparam DATA_W = `MCF_FFT_W;
  localparam TAG_W = `MCF_TAG_W;
  localparam SHIFT_W = DATA_W + 15;
  localparam signed [DATA_W:0] LIMIT = 19'sd131071;

  function [DATA_W-1:0] align_value;
    input [DATA_W-1:0] value;
    input [TAG_W-1:0] shift;
    reg signed [SHIFT_W-1:0] wide;
    reg [DATA_W-1:0] kept;
    reg round_bit;
    reg sticky;
    begin
      wide        = $signed({value, 15'd0}) >>> shift;
      kept        = wide[SHIFT_W-1:15];
      round_bit   = wide[14];
      sticky      = |wide[13:0];
      align_value = kept + {{(DATA_W - 1) {1'b0}}, round_bit & (sticky | kept[0])};
    end
  endfunction

  function out_of_range;
    input signed [DATA_W:0] value;
    begin
      out_of_range = (value > LIMIT) || (value < -LIMIT);
    end
  endfunction

  function [DATA_W-1:0] halve_value;
    input [DATA_W:0] value;
    begin
      halve_value = value[DATA_W:1] + {{(DATA_W - 1) {1'b0}}, value[0] & value[1]};
    end
  endfunction

  function [`MCF_BIN_W-1:0] normalize;
    input signed [DATA_W:0] value_real;
    input signed [DATA_W:0] value_imag;
    input [TAG_W-1:0] tag;
    begin
      if (out_of_range(value_real) || out_of_range(value_imag)) begin
        normalize = {
          (tag == {TAG_W{1'b1}}) ? tag : tag + 1'b1,
          halve_value(value_imag),
          halve_value(value_real)
        };
      end else begin
        normalize = {tag, value_imag[DATA_W-1:0], value_real[DATA_W-1:0]};
      end
    end
  endfunction

  // Operand alignment
  wire [TAG_W-1:0] tag_a = in_a[`MCF_BIN_TAG];
  wire [TAG_W-1:0] tag_b = in_b[`MCF_BIN_TAG];
  wire [TAG_W-1:0] tag_max = (tag_a > tag_b) ? tag_a : tag_b;
  wire [TAG_W-1:0] shift_a = combine ? tag_max - tag_a : {TAG_W{1'b0}};
  wire [TAG_W-1:0] shift_b = combine ? tag_max - tag_b : {TAG_W{1'b0}};

  reg [`MCF_BIN_W-1:0] aligned_a_reg;
  reg [`MCF_BIN_W-1:0] aligned_b_reg;
  reg combine_reg;
  reg rotate_reg;
  reg pass_b_reg;

  always @(posedge clk) begin
    aligned_a_reg <= {
      combine ? tag_max : tag_a,
      align_value(in_a[`MCF_BIN_Q], shift_a),
      align_value(in_a[`MCF_BIN_I], shift_a)
    };
    aligned_b_reg <= {
      combine ? tag_max : tag_b,
      align_value(in_b[`MCF_BIN_Q], shift_b),
      align_value(in_b[`MCF_BIN_I], shift_b)
    };
    combine_reg <= combine;
    rotate_reg <= rotate;
    pass_b_reg <= pass_b;
  end

  // Sum and difference, the difference optionally times -j
  wire signed [DATA_W:0] a_real = {aligned_a_reg[DATA_W-1], aligned_a_reg[`MCF_BIN_I]};
  wire signed [DATA_W:0] a_imag = {aligned_a_reg[2*DATA_W-1], aligned_a_reg[`MCF_BIN_Q]};
  wire signed [DATA_W:0] b_real = {aligned_b_reg[DATA_W-1], aligned_b_reg[`MCF_BIN_I]};
  wire signed [DATA_W:0] b_imag = {aligned_b_reg[2*DATA_W-1], aligned_b_reg[`MCF_BIN_Q]};
  wire [TAG_W-1:0] common_tag = aligned_a_reg[`MCF_BIN_TAG];

  wire signed [DATA_W:0] sum_real = a_real + b_real;
  wire signed [DATA_W:0] sum_imag = a_imag + b_imag;
  wire signed [DATA_W:0] difference_real = rotate_reg ? a_imag - b_imag : a_real - b_real;
  wire signed [DATA_W:0] difference_imag = rotate_reg ? b_real - a_real : a_imag - b_imag;

  always @(posedge clk) begin
    if (combine_reg) begin
      out_data   <= normalize(sum_real, sum_imag, common_tag);
      write_data <= normalize(difference_real, difference_imag, common_tag);
    end else begin
      if (pass_b_reg) begin
        out_data <= aligned_b_reg;
      end else if (HOLD_DIFFERENCE != 0) begin
        out_data <= write_data;
      end else begin
        out_data <= aligned_a_reg;
      end
      write_data <= aligned_b_reg;
    end
  end

endmodule
