`include "mcf_defs.vh"

// One restoring step of the divider: try to subtract the denominator from the
// doubled remainder with the next dividend bit, keep the difference if it is
// not negative and shift the outcome in as the next quotient bit.
module mcf_divider_stage #(
    parameter DENOMINATOR_W = 40,
    parameter QUOTIENT_W    = 24,
    parameter TAG_W         = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                     in_valid,
    input wire [DENOMINATOR_W-1:0] in_remainder,
    input wire [   QUOTIENT_W-1:0] in_bits,
    input wire [DENOMINATOR_W-1:0] in_denominator,
    input wire [        TAG_W-1:0] in_tag,
    input wire                     in_saturated,
    input wire                     in_zero_denominator,

    output wire                     out_valid,
    output wire [DENOMINATOR_W-1:0] out_remainder,
    output wire [   QUOTIENT_W-1:0] out_bits,
    output wire [DENOMINATOR_W-1:0] out_denominator,
    output wire [        TAG_W-1:0] out_tag,
    output wire                     out_saturated,
    output wire                     out_zero_denominator
);

  reg valid_reg;
  reg [DENOMINATOR_W-1:0] remainder_reg;
  reg [QUOTIENT_W-1:0] bits_reg;
  reg [DENOMINATOR_W-1:0] denominator_reg;
  reg [TAG_W-1:0] tag_reg;
  reg saturated_reg;
  reg zero_denominator_reg;

  // Trial subtraction
  wire [DENOMINATOR_W:0] doubled = {in_remainder, in_bits[QUOTIENT_W-1]};
  wire [DENOMINATOR_W+1:0] trial = {1'b0, doubled} - {2'b00, in_denominator};
  wire fits = !trial[DENOMINATOR_W+1];
  wire [QUOTIENT_W-1:0] bits_next = {in_bits[QUOTIENT_W-2:0], fits};

  // The remainder stays below the denominator, so the top bit of the doubled
  // remainder is zero whenever the subtraction is refused. A saturating
  // request breaks that, and its bits are replaced at the output anyway.
  wire [DENOMINATOR_W-1:0] remainder_next;

  assign remainder_next = fits ? trial[DENOMINATOR_W-1:0] : doubled[DENOMINATOR_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    remainder_reg        <= remainder_next;
    bits_reg             <= bits_next;
    denominator_reg      <= in_denominator;
    tag_reg              <= in_tag;
    saturated_reg        <= in_saturated;
    zero_denominator_reg <= in_zero_denominator;
  end

  assign out_valid            = valid_reg;
  assign out_remainder        = remainder_reg;
  assign out_bits             = bits_reg;
  assign out_denominator      = denominator_reg;
  assign out_tag              = tag_reg;
  assign out_saturated        = saturated_reg;
  assign out_zero_denominator = zero_denominator_reg;

endmodule
