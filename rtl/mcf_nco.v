`include "mcf_defs.vh"

// Phase to cosine and sine for one sample, five registered stages.
//
// The quarter-wave table holds the sine at the centre of each of 256 steps and
// its slope, so a first-order term in the phase offset from the step centre
// corrects the lookup. The quadrant then swaps and negates the pair. An
// identity request forces the pair to (1, 0) so that a sample passes exactly.
module mcf_nco #(
    parameter COSINE_W = 19
) (
    input wire clk,

    // The last 10 phase bits lie below the resolution of the offset term
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`MCF_FREQUENCY_W-1:0] phase,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                        identity,

    output reg signed [COSINE_W-1:0] cosine,
    output reg signed [COSINE_W-1:0] sine
);

  localparam ADDRESS_W = 8;
  localparam TABLE_SINE_W = 19;
  localparam SLOPE_W = 15;
  localparam SLOPE_LOW_W = 8;
  localparam OFFSET_W = 13;
  localparam PARTIAL_W = OFFSET_W + SLOPE_LOW_W + 1;
  localparam HIGH_PARTIAL_W = OFFSET_W + SLOPE_W - SLOPE_LOW_W + 1;
  localparam CORRECTION_W = OFFSET_W + SLOPE_W + 1;
  localparam SUM_W = TABLE_SINE_W + 16 + 2;
  localparam signed [COSINE_W-1:0] UNITY = 19'sd131072;

  // Table lookup
  wire [ADDRESS_W-1:0] address = phase[29:22];
  wire [TABLE_SINE_W+SLOPE_W-1:0] entry_direct;
  wire [TABLE_SINE_W+SLOPE_W-1:0] entry_mirror;

  mcf_nco_table u_table_direct (
      .address(address),
      .value  (entry_direct)
  );

  mcf_nco_table u_table_mirror (
      .address(~address),
      .value  (entry_mirror)
  );

  reg [TABLE_SINE_W-1:0] sine_direct_reg;
  reg [TABLE_SINE_W-1:0] sine_mirror_reg;
  reg [SLOPE_W-1:0] slope_direct_reg;
  reg [SLOPE_W-1:0] slope_mirror_reg;
  reg signed [OFFSET_W-1:0] offset_reg;
  reg [1:0] quadrant_reg;
  reg identity_reg;

  always @(posedge clk) begin
    sine_direct_reg  <= entry_direct[SLOPE_W+:TABLE_SINE_W];
    slope_direct_reg <= entry_direct[SLOPE_W-1:0];
    sine_mirror_reg  <= entry_mirror[SLOPE_W+:TABLE_SINE_W];
    slope_mirror_reg <= entry_mirror[SLOPE_W-1:0];
    offset_reg       <= {~phase[21], phase[20:10], 1'b1};
    quadrant_reg     <= phase[31:30];
    identity_reg     <= identity;
  end

  // Slope multiply, partial products
  reg signed [PARTIAL_W-1:0] sine_low_reg;
  reg signed [HIGH_PARTIAL_W-1:0] sine_high_reg;
  reg signed [PARTIAL_W-1:0] cosine_low_reg;
  reg signed [HIGH_PARTIAL_W-1:0] cosine_high_reg;
  reg [TABLE_SINE_W-1:0] sine_base_reg;
  reg [TABLE_SINE_W-1:0] cosine_base_reg;
  reg [1:0] quadrant_multiply_reg;
  reg identity_multiply_reg;

  always @(posedge clk) begin
    sine_low_reg <= offset_reg * $signed({1'b0, slope_mirror_reg[SLOPE_LOW_W-1:0]});
    sine_high_reg <= offset_reg * $signed({1'b0, slope_mirror_reg[SLOPE_W-1:SLOPE_LOW_W]});
    cosine_low_reg <= offset_reg * $signed({1'b0, slope_direct_reg[SLOPE_LOW_W-1:0]});
    cosine_high_reg <= offset_reg * $signed({1'b0, slope_direct_reg[SLOPE_W-1:SLOPE_LOW_W]});
    sine_base_reg <= sine_direct_reg;
    cosine_base_reg <= sine_mirror_reg;
    quadrant_multiply_reg <= quadrant_reg;
    identity_multiply_reg <= identity_reg;
  end

  // Slope multiply, sum
  wire signed [CORRECTION_W-1:0] sine_low_wide = {
    {(CORRECTION_W - PARTIAL_W) {sine_low_reg[PARTIAL_W-1]}}, sine_low_reg
  };
  wire signed [CORRECTION_W-1:0] sine_high_wide = {
    {(CORRECTION_W - HIGH_PARTIAL_W - SLOPE_LOW_W) {sine_high_reg[HIGH_PARTIAL_W-1]}},
    sine_high_reg,
    {SLOPE_LOW_W{1'b0}}
  };
  wire signed [CORRECTION_W-1:0] cosine_low_wide = {
    {(CORRECTION_W - PARTIAL_W) {cosine_low_reg[PARTIAL_W-1]}}, cosine_low_reg
  };
  wire signed [CORRECTION_W-1:0] cosine_high_wide = {
    {(CORRECTION_W - HIGH_PARTIAL_W - SLOPE_LOW_W) {cosine_high_reg[HIGH_PARTIAL_W-1]}},
    cosine_high_reg,
    {SLOPE_LOW_W{1'b0}}
  };

  reg signed [CORRECTION_W-1:0] sine_correction_reg;
  reg signed [CORRECTION_W-1:0] cosine_correction_reg;
  reg [TABLE_SINE_W-1:0] sine_sum_base_reg;
  reg [TABLE_SINE_W-1:0] cosine_sum_base_reg;
  reg [1:0] quadrant_sum_reg;
  reg identity_sum_reg;

  always @(posedge clk) begin
    sine_correction_reg <= sine_low_wide + sine_high_wide;
    cosine_correction_reg <= cosine_low_wide + cosine_high_wide;
    sine_sum_base_reg <= sine_base_reg;
    cosine_sum_base_reg <= cosine_base_reg;
    quadrant_sum_reg <= quadrant_multiply_reg;
    identity_sum_reg <= identity_multiply_reg;
  end

  // Correction and rounding to the output scale of 2^17
  wire signed [SUM_W-1:0] rounding = {{(SUM_W - 18) {1'b0}}, 1'b1, 17'd0};
  wire signed [SUM_W-1:0] sine_base_wide = {2'b00, sine_sum_base_reg, 16'd0};
  wire signed [SUM_W-1:0] cosine_base_wide = {2'b00, cosine_sum_base_reg, 16'd0};
  wire signed [SUM_W-1:0] sine_correction_wide = {
    {(SUM_W - CORRECTION_W) {sine_correction_reg[CORRECTION_W-1]}}, sine_correction_reg
  };
  wire signed [SUM_W-1:0] cosine_correction_wide = {
    {(SUM_W - CORRECTION_W) {cosine_correction_reg[CORRECTION_W-1]}}, cosine_correction_reg
  };

  // The low 18 bits of each sum are the fraction dropped by rounding
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] sine_sum = sine_base_wide + sine_correction_wide + rounding;
  wire signed [SUM_W-1:0] cosine_sum = cosine_base_wide - cosine_correction_wide + rounding;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [COSINE_W-1:0] sine_quarter_reg;
  reg signed [COSINE_W-1:0] cosine_quarter_reg;
  reg [1:0] quadrant_round_reg;
  reg identity_round_reg;

  always @(posedge clk) begin
    sine_quarter_reg   <= sine_sum[18+:COSINE_W];
    cosine_quarter_reg <= cosine_sum[18+:COSINE_W];
    quadrant_round_reg <= quadrant_sum_reg;
    identity_round_reg <= identity_sum_reg;
  end

  // Quadrant
  always @(posedge clk) begin
    if (identity_round_reg) begin
      cosine <= UNITY;
      sine   <= {COSINE_W{1'b0}};
    end else begin
      case (quadrant_round_reg)
        2'd0: begin
          cosine <= cosine_quarter_reg;
          sine   <= sine_quarter_reg;
        end
        2'd1: begin
          cosine <= -sine_quarter_reg;
          sine   <= cosine_quarter_reg;
        end
        2'd2: begin
          cosine <= -cosine_quarter_reg;
          sine   <= -sine_quarter_reg;
        end
        default: begin
          cosine <= sine_quarter_reg;
          sine   <= -cosine_quarter_reg;
        end
      endcase
    end
  end

endmodule
