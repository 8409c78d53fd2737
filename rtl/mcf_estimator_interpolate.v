`include "mcf_defs.vh"

// Per-side offset of one pilot from its divider result. A table side gets
// 20 t, which we clamp to [0, 20] and interpolate between two neighboring
// points of the inverse table, T(t) = T_j + f (T_(j+1) - T_j). The lower side
// is negated. The Hanning closed form 3 |U - L| / (U + L) only takes its sign
// and runs through the same stages with a zero slope.
module mcf_estimator_interpolate #(
    parameter QUOTIENT_W = 23,
    parameter FRACTION_W = 18,
    parameter OFFSET_W   = 23,
    parameter PASS_W     = 63
) (
    input wire clk,
    input wire rst_n,

    input wire                  in_valid,
    input wire [QUOTIENT_W-1:0] in_quotient,
    input wire                  in_saturated,
    input wire                  in_zero_denominator,
    input wire [           1:0] in_kind,
    input wire [           2:0] in_order,
    input wire                  in_doubled,
    input wire                  in_negative,
    input wire [    PASS_W-1:0] in_pass,

    output wire                       out_valid,
    output wire        [         1:0] out_kind,
    output wire signed [OFFSET_W-1:0] out_offset,
    output wire        [  PASS_W-1:0] out_pass
);

  localparam [1:0] KIND_LOWER = 2'd1;
  localparam [1:0] KIND_HANNING = 2'd2;

  localparam POINT_W = 5;
  localparam INTEGER_W = QUOTIENT_W - FRACTION_W;
  localparam STEP_W = FRACTION_W + 1;
  localparam HANNING_W = FRACTION_W + 2;
  localparam VALUE_W = 18;
  localparam VALUE_FRACTION_W = 17;
  localparam SLOPE_W = VALUE_W + 1;
  localparam STEP_HIGH_W = STEP_W - STEP_W / 2;
  localparam STEP_LOW_W = STEP_W / 2;
  localparam HIGH_W = STEP_HIGH_W + SLOPE_W + 1;
  localparam LOW_W = STEP_LOW_W + SLOPE_W + 1;
  localparam PRODUCT_W = STEP_W + SLOPE_W + 1;
  localparam OFFSET_FRACTION_W = OFFSET_W - 3;
  localparam PRODUCT_SHIFT = FRACTION_W + VALUE_FRACTION_W - OFFSET_FRACTION_W;
  localparam [INTEGER_W-1:0] LAST_INTERVAL = 5'd19;
  localparam [INTEGER_W-1:0] GRID_STEPS = 5'd20;

  // Grid point and fraction
  wire [INTEGER_W-1:0] whole = in_quotient[QUOTIENT_W-1:FRACTION_W];
  wire                 clamp = in_saturated || (whole >= GRID_STEPS);

  reg                  point_valid_reg;
  reg  [          1:0] point_kind_reg;
  reg  [  POINT_W-1:0] point_reg;
  reg  [  POINT_W-1:0] next_point_reg;
  reg  [   STEP_W-1:0] point_step_reg;
  reg  [HANNING_W-1:0] point_hanning_reg;
  reg                  point_negative_reg;
  reg  [          2:0] point_order_reg;
  reg                  point_doubled_reg;
  reg  [   PASS_W-1:0] point_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      point_valid_reg <= 1'b0;
    end else begin
      point_valid_reg <= in_valid;
    end
  end

  // A zero denominator saturates the divider, which the table side reads as
  // t = 1 and the Hanning side as an offset of 0
  always @(posedge clk) begin
    if (in_valid) begin
      point_kind_reg <= in_kind;
      point_reg <= clamp ? LAST_INTERVAL : whole;
      next_point_reg <= clamp ? GRID_STEPS : whole + 1'b1;
      point_step_reg <= clamp ? {1'b1, {FRACTION_W{1'b0}}} : {1'b0, in_quotient[FRACTION_W-1:0]};
      point_hanning_reg <= in_zero_denominator ? {HANNING_W{1'b0}} : in_quotient[HANNING_W-1:0];
      point_negative_reg <= in_negative;
      point_order_reg <= in_order;
      point_doubled_reg <= in_doubled;
      point_pass_reg <= in_pass;
    end
  end

  // Table points, registered inside the table
  wire signed [VALUE_W-1:0] point_value;
  wire signed [VALUE_W-1:0] next_value;

  mcf_inverse_table u_point_table (
      .clk    (clk),
      .order  (point_order_reg),
      .doubled(point_doubled_reg),
      .point  (point_reg),
      .value  (point_value)
  );

  mcf_inverse_table u_next_table (
      .clk    (clk),
      .order  (point_order_reg),
      .doubled(point_doubled_reg),
      .point  (next_point_reg),
      .value  (next_value)
  );

  reg                 lookup_valid_reg;
  reg [          1:0] lookup_kind_reg;
  reg [   STEP_W-1:0] lookup_step_reg;
  reg [HANNING_W-1:0] lookup_hanning_reg;
  reg                 lookup_negative_reg;
  reg [   PASS_W-1:0] lookup_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_reg <= 1'b0;
    end else begin
      lookup_valid_reg <= point_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (point_valid_reg) begin
      lookup_kind_reg     <= point_kind_reg;
      lookup_step_reg     <= point_step_reg;
      lookup_hanning_reg  <= point_hanning_reg;
      lookup_negative_reg <= point_negative_reg;
      lookup_pass_reg     <= point_pass_reg;
    end
  end

  // Base value and slope, both negated for the lower side
  wire lower = (lookup_kind_reg == KIND_LOWER);
  wire hanning = (lookup_kind_reg == KIND_HANNING);
  wire signed [SLOPE_W-1:0] point_wide = {point_value[VALUE_W-1], point_value};
  wire signed [SLOPE_W-1:0] next_wide = {next_value[VALUE_W-1], next_value};
  wire signed [SLOPE_W-1:0] rise = lower ? point_wide - next_wide : next_wide - point_wide;
  wire signed [OFFSET_W-1:0] table_base = {
    {(OFFSET_W - VALUE_W - 3) {point_value[VALUE_W-1]}}, point_value, 3'b000
  };
  wire signed [OFFSET_W-1:0] hanning_base = {
    {(OFFSET_W - HANNING_W - 2) {1'b0}}, lookup_hanning_reg, 2'b00
  };
  wire signed [OFFSET_W-1:0] unsigned_base = hanning ? hanning_base : table_base;
  wire flip = lower || (hanning && lookup_negative_reg);

  reg slope_valid_reg;
  reg [1:0] slope_kind_reg;
  reg signed [OFFSET_W-1:0] slope_base_reg;
  reg signed [SLOPE_W-1:0] slope_reg;
  reg [STEP_W-1:0] slope_step_reg;
  reg [PASS_W-1:0] slope_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slope_valid_reg <= 1'b0;
    end else begin
      slope_valid_reg <= lookup_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (lookup_valid_reg) begin
      slope_kind_reg <= lookup_kind_reg;
      slope_base_reg <= flip ? -unsigned_base : unsigned_base;
      slope_reg      <= hanning ? {SLOPE_W{1'b0}} : rise;
      slope_step_reg <= lookup_step_reg;
      slope_pass_reg <= lookup_pass_reg;
    end
  end

  // Fraction times slope, partial products first
  reg                       partial_valid_reg;
  reg        [         1:0] partial_kind_reg;
  reg signed [OFFSET_W-1:0] partial_base_reg;
  reg signed [  HIGH_W-1:0] high_reg;
  reg signed [   LOW_W-1:0] low_reg;
  reg        [  PASS_W-1:0] partial_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      partial_valid_reg <= 1'b0;
    end else begin
      partial_valid_reg <= slope_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (slope_valid_reg) begin
      partial_kind_reg <= slope_kind_reg;
      partial_base_reg <= slope_base_reg;
      high_reg         <= $signed({1'b0, slope_step_reg[STEP_W-1:STEP_LOW_W]}) * slope_reg;
      low_reg          <= $signed({1'b0, slope_step_reg[STEP_LOW_W-1:0]}) * slope_reg;
      partial_pass_reg <= slope_pass_reg;
    end
  end

  wire signed [PRODUCT_W-1:0] high_wide = {
    {(PRODUCT_W - HIGH_W - STEP_LOW_W) {high_reg[HIGH_W-1]}}, high_reg, {STEP_LOW_W{1'b0}}
  };
  wire signed [PRODUCT_W-1:0] low_wide = {{(PRODUCT_W - LOW_W) {low_reg[LOW_W-1]}}, low_reg};

  reg product_valid_reg;
  reg [1:0] product_kind_reg;
  reg signed [OFFSET_W-1:0] product_base_reg;
  reg signed [PRODUCT_W-1:0] product_reg;
  reg [PASS_W-1:0] product_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      product_valid_reg <= 1'b0;
    end else begin
      product_valid_reg <= partial_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (partial_valid_reg) begin
      product_kind_reg <= partial_kind_reg;
      product_base_reg <= partial_base_reg;
      product_reg      <= high_wide + low_wide;
      product_pass_reg <= partial_pass_reg;
    end
  end

  // Offset with 20 fraction bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] product_scaled = product_reg >>> PRODUCT_SHIFT;
  /* verilator lint_on UNUSEDSIGNAL */

  reg                         offset_valid_reg;
  reg         [          1:0] offset_kind_reg;
  reg signed  [ OFFSET_W-1:0] offset_reg;
  reg         [   PASS_W-1:0] offset_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      offset_valid_reg <= 1'b0;
    end else begin
      offset_valid_reg <= product_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (product_valid_reg) begin
      offset_kind_reg <= product_kind_reg;
      offset_reg      <= product_base_reg + product_scaled[OFFSET_W-1:0];
      offset_pass_reg <= product_pass_reg;
    end
  end

  assign out_valid  = offset_valid_reg;
  assign out_kind   = offset_kind_reg;
  assign out_offset = offset_reg;
  assign out_pass   = offset_pass_reg;

endmodule
