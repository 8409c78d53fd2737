`include "mcf_defs.vh"

// Pipelined unsigned divider shared by the fine estimator. Every cycle it
// takes one request and returns floor(numerator * 2^FRACTION_W / denominator)
// with the request's tag exactly INTEGER_W + FRACTION_W + 2 cycles later. The
// quotient comes from a restoring radix-2 recurrence, one bit per stage, and
// a quotient that does not fit (a zero denominator too) is saturated by a
// compare that runs beside the first step.
module mcf_divider #(
    parameter NUMERATOR_W   = 40,
    parameter DENOMINATOR_W = 40,
    parameter INTEGER_W     = 2,
    parameter FRACTION_W    = 22,
    parameter TAG_W         = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                     s_valid,
    input wire [  NUMERATOR_W-1:0] s_numerator,
    input wire [DENOMINATOR_W-1:0] s_denominator,
    input wire [        TAG_W-1:0] s_tag,

    output wire                            m_valid,
    output wire [INTEGER_W+FRACTION_W-1:0] m_quotient,
    output wire                            m_saturated,
    output wire                            m_zero_denominator,
    output wire [               TAG_W-1:0] m_tag
);

  localparam QUOTIENT_W = INTEGER_W + FRACTION_W;
  localparam SCALED_W = NUMERATOR_W + FRACTION_W;
  localparam HIGH_W = NUMERATOR_W - INTEGER_W;
  localparam COMPARE_W = (HIGH_W > DENOMINATOR_W) ? HIGH_W : DENOMINATOR_W;

  // Input register
  reg                     valid_reg;
  reg [  NUMERATOR_W-1:0] numerator_reg;
  reg [DENOMINATOR_W-1:0] denominator_reg;
  reg [        TAG_W-1:0] tag_reg;

  // Only the input register is enabled by s_valid. An idle divider then stops
  // toggling once its last request has left the stages.
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      numerator_reg   <= s_numerator;
      denominator_reg <= s_denominator;
      tag_reg         <= s_tag;
    end
  end

  // Split of the scaled numerator
  wire [ SCALED_W-1:0] scaled = {numerator_reg, {FRACTION_W{1'b0}}};
  reg  [COMPARE_W-1:0] high_wide;
  reg  [COMPARE_W-1:0] denominator_wide;

  always @(*) begin
    high_wide                           = {COMPARE_W{1'b0}};
    high_wide[HIGH_W-1:0]               = scaled[SCALED_W-1:QUOTIENT_W];
    denominator_wide                    = {COMPARE_W{1'b0}};
    denominator_wide[DENOMINATOR_W-1:0] = denominator_reg;
  end

  // Overflow and zero denominator
  wire [COMPARE_W:0] overflow_difference = {1'b0, high_wide} - {1'b0, denominator_wide};
  wire overflow = !overflow_difference[COMPARE_W];
  wire zero_denominator = (denominator_reg == {DENOMINATOR_W{1'b0}});

  // Recurrence stages
  wire stage_valid[0:QUOTIENT_W];
  wire [DENOMINATOR_W-1:0] stage_remainder[0:QUOTIENT_W];
  wire [QUOTIENT_W-1:0] stage_bits[0:QUOTIENT_W];
  wire [DENOMINATOR_W-1:0] stage_denominator[0:QUOTIENT_W];
  wire [TAG_W-1:0] stage_tag[0:QUOTIENT_W];
  wire stage_saturated[0:QUOTIENT_W];
  wire stage_zero_denominator[0:QUOTIENT_W];

  // Without saturation the high part is below the denominator and fits its width
  assign stage_valid[0]            = valid_reg;
  assign stage_remainder[0]        = high_wide[DENOMINATOR_W-1:0];
  assign stage_bits[0]             = scaled[QUOTIENT_W-1:0];
  assign stage_denominator[0]      = denominator_reg;
  assign stage_tag[0]              = tag_reg;
  assign stage_saturated[0]        = overflow;
  assign stage_zero_denominator[0] = zero_denominator;

  genvar step;
  generate
    for (step = 0; step < QUOTIENT_W; step = step + 1) begin : g_step
      mcf_divider_stage #(
          .DENOMINATOR_W(DENOMINATOR_W),
          .QUOTIENT_W   (QUOTIENT_W),
          .TAG_W        (TAG_W)
      ) u_stage (
          .clk                 (clk),
          .rst_n               (rst_n),
          .in_valid            (stage_valid[step]),
          .in_remainder        (stage_remainder[step]),
          .in_bits             (stage_bits[step]),
          .in_denominator      (stage_denominator[step]),
          .in_tag              (stage_tag[step]),
          .in_saturated        (stage_saturated[step]),
          .in_zero_denominator (stage_zero_denominator[step]),
          .out_valid           (stage_valid[step+1]),
          .out_remainder       (stage_remainder[step+1]),
          .out_bits            (stage_bits[step+1]),
          .out_denominator     (stage_denominator[step+1]),
          .out_tag             (stage_tag[step+1]),
          .out_saturated       (stage_saturated[step+1]),
          .out_zero_denominator(stage_zero_denominator[step+1])
      );
    end
  endgenerate

  // Output register
  reg                  result_valid_reg;
  reg [QUOTIENT_W-1:0] quotient_reg;
  reg                  saturated_reg;
  reg                  zero_denominator_reg;
  reg [     TAG_W-1:0] result_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid_reg <= 1'b0;
    end else begin
      result_valid_reg <= stage_valid[QUOTIENT_W];
    end
  end

  always @(posedge clk) begin
    quotient_reg <= stage_saturated[QUOTIENT_W] ? {QUOTIENT_W{1'b1}} : stage_bits[QUOTIENT_W];
    saturated_reg <= stage_saturated[QUOTIENT_W];
    zero_denominator_reg <= stage_zero_denominator[QUOTIENT_W];
    result_tag_reg <= stage_tag[QUOTIENT_W];
  end

  assign m_valid            = result_valid_reg;
  assign m_quotient         = quotient_reg;
  assign m_saturated        = saturated_reg;
  assign m_zero_denominator = zero_denominator_reg;
  assign m_tag              = result_tag_reg;

endmodule
