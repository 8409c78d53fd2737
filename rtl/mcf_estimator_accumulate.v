`include "mcf_defs.vh"

// Weighted sums of one request per source. Each side offset is multiplied by
// its pilot's weight w, and the sums of w, w delta+ and w delta- are kept in
// block floating point, where a larger weight exponent shifts the running sums
// down and a smaller one shifts the new terms. After the last pilot we pick
// the side and leave the chosen sum, as sign and magnitude, with the weight
// sum in the source's final registers.
module mcf_estimator_accumulate #(
    parameter OFFSET_W    = 23,
    parameter WEIGHT_W    = 20,
    parameter SCALE_W     = 10,
    parameter NUMERATOR_W = 32,
    parameter SUM_W       = 29
) (
    input wire clk,
    input wire rst_n,

    input wire                          in_valid,
    input wire        [            1:0] in_kind,
    input wire signed [   OFFSET_W-1:0] in_offset,
    input wire                          in_source,
    input wire                          in_first,
    input wire                          in_last,
    input wire        [   WEIGHT_W-1:0] in_weight,
    input wire signed [    SCALE_W-1:0] in_scale,
    input wire                          in_above,
    input wire        [`MCF_PEAK_W-1:0] in_peak,

    output wire [2*NUMERATOR_W-1:0] final_numerator,
    output wire [      2*SUM_W-1:0] final_denominator,
    output wire [              1:0] final_negative,
    output wire [              1:0] final_empty,
    output wire [              1:0] final_above,
    output wire [2*`MCF_PEAK_W-1:0] final_peak
);

  localparam [1:0] KIND_UPPER = 2'd0;
  localparam [1:0] KIND_LOWER = 2'd1;

  localparam PEAK_W = `MCF_PEAK_W;
  localparam GUARD_W = 4;
  localparam OFFSET_FRACTION_W = OFFSET_W - 3;
  localparam WEIGHT_HIGH_W = WEIGHT_W - WEIGHT_W / 2;
  localparam WEIGHT_LOW_W = WEIGHT_W / 2;
  localparam PARTIAL_W = WEIGHT_HIGH_W + OFFSET_W + 1;
  localparam PRODUCT_W = WEIGHT_W + OFFSET_W + 1;
  localparam TERM_W = OFFSET_W + WEIGHT_W + GUARD_W - OFFSET_FRACTION_W + 1;
  localparam PILOT_W = SUM_W - WEIGHT_W - GUARD_W;
  localparam OFFSET_SUM_W = TERM_W + PILOT_W;
  localparam WEIGHT_TERM_W = WEIGHT_W + GUARD_W;
  localparam SHIFT_W = 6;
  localparam [SHIFT_W-1:0] SHIFT_NONE = {SHIFT_W{1'b0}};
  localparam [SHIFT_W-1:0] SHIFT_ALL = {SHIFT_W{1'b1}};
  localparam signed [SCALE_W:0] GAP_LIMIT = 31;

  // Weight exponents are 2x, and a gap of 32 or more in x empties a sum
  function [SHIFT_W-1:0] distance;
    input signed [SCALE_W:0] difference;
    begin
      if (difference > GAP_LIMIT) begin
        distance = SHIFT_ALL;
      end else begin
        distance = {difference[SHIFT_W-2:0], 1'b0};
      end
    end
  endfunction

  // Weight times offset, partial products first
  reg                        partial_valid_reg;
  reg        [          1:0] partial_kind_reg;
  reg signed [PARTIAL_W-1:0] high_reg;
  reg signed [PARTIAL_W-1:0] low_reg;
  reg                        partial_source_reg;
  reg                        partial_first_reg;
  reg                        partial_last_reg;
  reg        [ WEIGHT_W-1:0] partial_weight_reg;
  reg signed [  SCALE_W-1:0] partial_scale_reg;
  reg                        partial_above_reg;
  reg        [   PEAK_W-1:0] partial_peak_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      partial_valid_reg <= 1'b0;
    end else begin
      partial_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      partial_kind_reg   <= in_kind;
      high_reg           <= $signed({1'b0, in_weight[WEIGHT_W-1:WEIGHT_LOW_W]}) * in_offset;
      low_reg            <= $signed({1'b0, in_weight[WEIGHT_LOW_W-1:0]}) * in_offset;
      partial_source_reg <= in_source;
      partial_first_reg  <= in_first;
      partial_last_reg   <= in_last;
      partial_weight_reg <= in_weight;
      partial_scale_reg  <= in_scale;
      partial_above_reg  <= in_above;
      partial_peak_reg   <= in_peak;
    end
  end

  // Term with four guard bits below the weight LSB
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PRODUCT_W-1:0] product = {
    {(PRODUCT_W - PARTIAL_W - WEIGHT_LOW_W) {high_reg[PARTIAL_W-1]}}, high_reg, {WEIGHT_LOW_W{1'b0}}
  } + {{(PRODUCT_W - PARTIAL_W) {low_reg[PARTIAL_W-1]}}, low_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  reg term_valid_reg;
  reg [1:0] term_kind_reg;
  reg signed [TERM_W-1:0] term_reg;
  reg term_source_reg;
  reg term_first_reg;
  reg term_last_reg;
  reg [WEIGHT_W-1:0] term_weight_reg;
  reg signed [SCALE_W-1:0] term_scale_reg;
  reg term_above_reg;
  reg [PEAK_W-1:0] term_peak_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      term_valid_reg <= 1'b0;
    end else begin
      term_valid_reg <= partial_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (partial_valid_reg) begin
      term_kind_reg   <= partial_kind_reg;
      term_reg        <= product[OFFSET_FRACTION_W-GUARD_W+:TERM_W];
      term_source_reg <= partial_source_reg;
      term_first_reg  <= partial_first_reg;
      term_last_reg   <= partial_last_reg;
      term_weight_reg <= partial_weight_reg;
      term_scale_reg  <= partial_scale_reg;
      term_above_reg  <= partial_above_reg;
      term_peak_reg   <= partial_peak_reg;
    end
  end

  // The upper side leads the lower one by a cycle
  reg signed [TERM_W-1:0] upper_term_reg;

  always @(posedge clk) begin
    if (term_valid_reg && term_kind_reg == KIND_UPPER) begin
      upper_term_reg <= term_reg;
    end
  end

  // Sums per source
  reg signed [SCALE_W-1:0] scale_reg[0:1];
  reg [1:0] nonzero_reg;
  reg [SUM_W-1:0] weight_sum_reg[0:1];
  reg signed [OFFSET_SUM_W-1:0] plus_sum_reg[0:1];
  reg signed [OFFSET_SUM_W-1:0] minus_sum_reg[0:1];
  reg [PEAK_W-1:0] peak_max_reg[0:1];
  reg [1:0] above_any_reg;

  // Exponent of the sums and the two shifts. A zero weight leaves the
  // exponent alone, so that a silent pilot with a large exponent cannot push
  // the others out of the sums.
  wire item_valid = term_valid_reg && (term_kind_reg != KIND_UPPER);
  wire item_source = term_source_reg;
  wire item_nonzero = (term_weight_reg != {WEIGHT_W{1'b0}});
  wire live = !term_first_reg && nonzero_reg[item_source];
  wire signed [SCALE_W-1:0] previous_scale = scale_reg[item_source];
  wire signed [SCALE_W:0] gap = {term_scale_reg[SCALE_W-1], term_scale_reg} -
      {previous_scale[SCALE_W-1], previous_scale};
  wire rising = !gap[SCALE_W] && (gap != {(SCALE_W + 1) {1'b0}});

  reg [SHIFT_W-1:0] sum_shift;
  reg [SHIFT_W-1:0] term_shift;
  reg signed [SCALE_W-1:0] next_scale;

  always @(*) begin
    if (!item_nonzero) begin
      sum_shift  = SHIFT_NONE;
      term_shift = SHIFT_ALL;
      next_scale = previous_scale;
    end else if (!live) begin
      sum_shift  = SHIFT_ALL;
      term_shift = SHIFT_NONE;
      next_scale = term_scale_reg;
    end else if (rising) begin
      sum_shift  = distance(gap);
      term_shift = SHIFT_NONE;
      next_scale = term_scale_reg;
    end else begin
      sum_shift  = SHIFT_NONE;
      term_shift = distance(-gap);
      next_scale = previous_scale;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      nonzero_reg <= 2'b00;
    end else if (item_valid) begin
      nonzero_reg[item_source] <= live || item_nonzero;
    end
  end

  always @(posedge clk) begin
    if (item_valid) begin
      scale_reg[item_source] <= next_scale;
    end
  end

  // Alignment. Hanning at Q = 2 has one estimate per pilot, which goes into
  // both sums, so the side rule returns it unchanged.
  wire signed [TERM_W-1:0] plus_term = (term_kind_reg == KIND_LOWER) ? upper_term_reg : term_reg;

  reg align_valid_reg;
  reg align_source_reg;
  reg align_clear_reg;
  reg align_last_reg;
  reg [SHIFT_W-1:0] align_sum_shift_reg;
  reg [SHIFT_W-1:0] align_term_shift_reg;
  reg [WEIGHT_TERM_W-1:0] align_weight_reg;
  reg signed [TERM_W-1:0] align_plus_reg;
  reg signed [TERM_W-1:0] align_minus_reg;
  reg align_above_reg;
  reg [PEAK_W-1:0] align_peak_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      align_valid_reg <= 1'b0;
    end else begin
      align_valid_reg <= item_valid;
    end
  end

  always @(posedge clk) begin
    if (item_valid) begin
      align_source_reg     <= item_source;
      align_clear_reg      <= term_first_reg;
      align_last_reg       <= term_last_reg;
      align_sum_shift_reg  <= sum_shift;
      align_term_shift_reg <= term_shift;
      align_weight_reg     <= {term_weight_reg, {GUARD_W{1'b0}}};
      align_plus_reg       <= plus_term;
      align_minus_reg      <= term_reg;
      align_above_reg      <= term_above_reg;
      align_peak_reg       <= term_peak_reg;
    end
  end

  wire align_source = align_source_reg;
  wire [SUM_W-1:0] weight_sum = weight_sum_reg[align_source];
  wire signed [OFFSET_SUM_W-1:0] plus_sum = plus_sum_reg[align_source];
  wire signed [OFFSET_SUM_W-1:0] minus_sum = minus_sum_reg[align_source];
  wire [PEAK_W-1:0] peak_max = peak_max_reg[align_source];
  wire [SUM_W-1:0] weight_term_wide = {{PILOT_W{1'b0}}, align_weight_reg};
  wire signed [OFFSET_SUM_W-1:0] plus_term_wide = {
    {PILOT_W{align_plus_reg[TERM_W-1]}}, align_plus_reg
  };
  wire signed [OFFSET_SUM_W-1:0] minus_term_wide = {
    {PILOT_W{align_minus_reg[TERM_W-1]}}, align_minus_reg
  };

  // Shifts round toward minus infinity
  wire signed [OFFSET_SUM_W-1:0] plus_sum_shifted = plus_sum >>> align_sum_shift_reg;
  wire signed [OFFSET_SUM_W-1:0] minus_sum_shifted = minus_sum >>> align_sum_shift_reg;
  wire signed [OFFSET_SUM_W-1:0] plus_term_shifted = plus_term_wide >>> align_term_shift_reg;
  wire signed [OFFSET_SUM_W-1:0] minus_term_shifted = minus_term_wide >>> align_term_shift_reg;

  reg shift_valid_reg;
  reg shift_source_reg;
  reg shift_last_reg;
  reg [SUM_W-1:0] shift_weight_sum_reg;
  reg signed [OFFSET_SUM_W-1:0] shift_plus_sum_reg;
  reg signed [OFFSET_SUM_W-1:0] shift_minus_sum_reg;
  reg [SUM_W-1:0] shift_weight_term_reg;
  reg signed [OFFSET_SUM_W-1:0] shift_plus_term_reg;
  reg signed [OFFSET_SUM_W-1:0] shift_minus_term_reg;
  reg shift_above_reg;
  reg [PEAK_W-1:0] shift_peak_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      shift_valid_reg <= 1'b0;
    end else begin
      shift_valid_reg <= align_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (align_valid_reg) begin
      shift_source_reg <= align_source_reg;
      shift_last_reg <= align_last_reg;
      shift_weight_sum_reg <= align_clear_reg ? {SUM_W{1'b0}} : weight_sum >> align_sum_shift_reg;
      shift_plus_sum_reg <= align_clear_reg ? {OFFSET_SUM_W{1'b0}} : plus_sum_shifted;
      shift_minus_sum_reg <= align_clear_reg ? {OFFSET_SUM_W{1'b0}} : minus_sum_shifted;
      shift_weight_term_reg <= weight_term_wide >> align_term_shift_reg;
      shift_plus_term_reg <= plus_term_shifted;
      shift_minus_term_reg <= minus_term_shifted;
      shift_above_reg <= align_above_reg || (!align_clear_reg && above_any_reg[align_source]);
      shift_peak_reg <= (align_clear_reg || align_peak_reg > peak_max) ? align_peak_reg : peak_max;
    end
  end

  // Sums
  always @(posedge clk) begin
    if (shift_valid_reg) begin
      weight_sum_reg[shift_source_reg] <= shift_weight_sum_reg + shift_weight_term_reg;
      plus_sum_reg[shift_source_reg]   <= shift_plus_sum_reg + shift_plus_term_reg;
      minus_sum_reg[shift_source_reg]  <= shift_minus_sum_reg + shift_minus_term_reg;
      peak_max_reg[shift_source_reg]   <= shift_peak_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      above_any_reg <= 2'b00;
    end else if (shift_valid_reg) begin
      above_any_reg[shift_source_reg] <= shift_above_reg;
    end
  end

  reg complete_valid_reg;
  reg complete_source_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      complete_valid_reg <= 1'b0;
    end else begin
      complete_valid_reg <= shift_valid_reg && shift_last_reg;
    end
  end

  always @(posedge clk) begin
    if (shift_valid_reg) begin
      complete_source_reg <= shift_source_reg;
    end
  end

  // Side choice: delta+ if delta+ + delta- >= 0, decided on the sums
  wire complete_source = complete_source_reg;
  wire signed [OFFSET_SUM_W:0] side_sum = {
    plus_sum_reg[complete_source][OFFSET_SUM_W-1], plus_sum_reg[complete_source]
  } + {
    minus_sum_reg[complete_source][OFFSET_SUM_W-1], minus_sum_reg[complete_source]
  };

  reg choose_valid_reg;
  reg choose_source_reg;
  reg choose_minus_reg;
  reg choose_empty_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      choose_valid_reg <= 1'b0;
    end else begin
      choose_valid_reg <= complete_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (complete_valid_reg) begin
      choose_source_reg <= complete_source;
      choose_minus_reg  <= side_sum[OFFSET_SUM_W];
      choose_empty_reg  <= !nonzero_reg[complete_source];
    end
  end

  // Sign and magnitude of the chosen sum into the final registers
  wire choose_source = choose_source_reg;
  wire signed [OFFSET_SUM_W-1:0] chosen = choose_minus_reg ? minus_sum_reg[choose_source] :
      plus_sum_reg[choose_source];
  wire chosen_negative = chosen[OFFSET_SUM_W-1];

  // At most 32 terms keep the magnitude below 2^31, so its top bit stays clear
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OFFSET_SUM_W-1:0] chosen_magnitude = chosen_negative ? -chosen : chosen;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [NUMERATOR_W-1:0] final_numerator_reg[0:1];
  reg [SUM_W-1:0] final_denominator_reg[0:1];
  reg [1:0] final_negative_reg;
  reg [1:0] final_empty_reg;
  reg [1:0] final_above_reg;
  reg [PEAK_W-1:0] final_peak_reg[0:1];

  // Load strobes, observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  reg [1:0] final_load_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      final_load_reg <= 2'b00;
    end else begin
      final_load_reg <= {choose_valid_reg && choose_source, choose_valid_reg && !choose_source};
    end
  end

  always @(posedge clk) begin
    if (choose_valid_reg) begin
      final_numerator_reg[choose_source]   <= chosen_magnitude[NUMERATOR_W-1:0];
      final_denominator_reg[choose_source] <= weight_sum_reg[choose_source];
      final_negative_reg[choose_source]    <= chosen_negative;
      final_empty_reg[choose_source]       <= choose_empty_reg;
      final_above_reg[choose_source]       <= above_any_reg[choose_source];
      final_peak_reg[choose_source]        <= peak_max_reg[choose_source];
    end
  end

  assign final_numerator   = {final_numerator_reg[1], final_numerator_reg[0]};
  assign final_denominator = {final_denominator_reg[1], final_denominator_reg[0]};
  assign final_negative    = final_negative_reg;
  assign final_empty       = final_empty_reg;
  assign final_above       = final_above_reg;
  assign final_peak        = {final_peak_reg[1], final_peak_reg[0]};

endmodule
