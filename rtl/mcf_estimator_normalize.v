`include "mcf_defs.vh"

// Common left shift of a triple, so that its largest component fills the
// mantissa. Ratios of the three magnitudes do not change, and the magnitude
// unit's rounding then stays far below the ratio resolution we need even for
// a weak triple.
module mcf_estimator_normalize #(
    parameter INFO_W = 16
) (
    input wire clk,
    input wire rst_n,

    input wire                    in_valid,
    input wire [2*`MCF_EST_W-1:0] in_lower,
    input wire [2*`MCF_EST_W-1:0] in_peak,
    input wire [2*`MCF_EST_W-1:0] in_upper,
    input wire [      INFO_W-1:0] in_info,

    output wire                    out_valid,
    output wire [2*`MCF_EST_W-1:0] out_lower,
    output wire [2*`MCF_EST_W-1:0] out_peak,
    output wire [2*`MCF_EST_W-1:0] out_upper,
    output wire [             4:0] out_shift,
    output wire [      INFO_W-1:0] out_info
);

  localparam EST_W = `MCF_EST_W;
  localparam SHIFT_W = 5;
  localparam [SHIFT_W-1:0] SHIFT_MAX = EST_W - 1;

  // Bits that differ from the sign
  function [EST_W-2:0] significant;
    input [EST_W-1:0] value;
    begin
      significant = value[EST_W-2:0] ^ {(EST_W - 1) {value[EST_W-1]}};
    end
  endfunction

  // Redundant sign bits, EST_W - 1 for 0 and -1
  function [SHIFT_W-1:0] headroom;
    input [EST_W-2:0] bits;
    integer bit_index;
    begin
      headroom = SHIFT_MAX;
      for (bit_index = 0; bit_index < EST_W - 1; bit_index = bit_index + 1) begin
        if (bits[bit_index]) begin
          headroom = SHIFT_MAX - 1'b1 - bit_index[SHIFT_W-1:0];
        end
      end
    end
  endfunction

  // Common headroom
  wire [EST_W-2:0] spread = significant(
      in_lower[EST_W-1:0]
  ) | significant(
      in_lower[2*EST_W-1:EST_W]
  ) | significant(
      in_peak[EST_W-1:0]
  ) | significant(
      in_peak[2*EST_W-1:EST_W]
  ) | significant(
      in_upper[EST_W-1:0]
  ) | significant(
      in_upper[2*EST_W-1:EST_W]
  );

  reg count_valid_reg;
  reg [2*EST_W-1:0] count_lower_reg;
  reg [2*EST_W-1:0] count_peak_reg;
  reg [2*EST_W-1:0] count_upper_reg;
  reg [INFO_W-1:0] count_info_reg;
  reg [SHIFT_W-1:0] count_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_valid_reg <= 1'b0;
    end else begin
      count_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      count_lower_reg <= in_lower;
      count_peak_reg  <= in_peak;
      count_upper_reg <= in_upper;
      count_info_reg  <= in_info;
      count_shift_reg <= headroom(spread);
    end
  end

  // Shift
  function [2*EST_W-1:0] scale;
    input [2*EST_W-1:0] pair;
    input [SHIFT_W-1:0] shift;
    begin
      scale = {pair[2*EST_W-1:EST_W] << shift, pair[EST_W-1:0] << shift};
    end
  endfunction

  reg               shift_valid_reg;
  reg [2*EST_W-1:0] shift_lower_reg;
  reg [2*EST_W-1:0] shift_peak_reg;
  reg [2*EST_W-1:0] shift_upper_reg;
  reg [ INFO_W-1:0] shift_info_reg;
  reg [SHIFT_W-1:0] shift_amount_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      shift_valid_reg <= 1'b0;
    end else begin
      shift_valid_reg <= count_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (count_valid_reg) begin
      shift_lower_reg  <= scale(count_lower_reg, count_shift_reg);
      shift_peak_reg   <= scale(count_peak_reg, count_shift_reg);
      shift_upper_reg  <= scale(count_upper_reg, count_shift_reg);
      shift_info_reg   <= count_info_reg;
      shift_amount_reg <= count_shift_reg;
    end
  end

  assign out_valid = shift_valid_reg;
  assign out_lower = shift_lower_reg;
  assign out_peak  = shift_peak_reg;
  assign out_upper = shift_upper_reg;
  assign out_shift = shift_amount_reg;
  assign out_info  = shift_info_reg;

endmodule
