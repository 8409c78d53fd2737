`include "mcf_defs.vh"

// Fine offset of a request from the peak bin and both neighbors of each of
// its pilots, for the acquisition and the tracking source. A frame of four
// cycles gives each source its own two-cycle slot, so neither ever waits for
// the other. In its slot a source enters one triple, which runs through the
// magnitudes, ratios, divider, inverse table and weighted sums without a
// stall, or the final division of a request, in a slot reserved when that
// request's last triple came in.
module mcf_fine_estimator (
    input wire clk,
    input wire rst_n,

    input  wire                             acq_valid,
    output wire                             acq_ready,
    input  wire                             acq_first,
    input  wire                             acq_last,
    input  wire        [  2*`MCF_EST_W-1:0] acq_lower,
    input  wire        [  2*`MCF_EST_W-1:0] acq_peak,
    input  wire        [  2*`MCF_EST_W-1:0] acq_upper,
    input  wire signed [`MCF_EST_EXP_W-1:0] acq_exponent,
    input  wire        [               2:0] acq_order,
    input  wire                             acq_doubled,
    input  wire        [`MCF_EST_TAG_W-1:0] acq_tag,

    input  wire                             trk_valid,
    output wire                             trk_ready,
    input  wire                             trk_first,
    input  wire                             trk_last,
    input  wire        [  2*`MCF_EST_W-1:0] trk_lower,
    input  wire        [  2*`MCF_EST_W-1:0] trk_peak,
    input  wire        [  2*`MCF_EST_W-1:0] trk_upper,
    input  wire signed [`MCF_EST_EXP_W-1:0] trk_exponent,
    input  wire        [               2:0] trk_order,
    input  wire        [`MCF_EST_TAG_W-1:0] trk_tag,

    output wire                             est_valid,
    output wire                             est_source,
    output wire        [`MCF_EST_TAG_W-1:0] est_tag,
    output wire signed [  `MCF_DELTA_W-1:0] est_delta,
    output wire                             est_empty,
    output wire                             est_neighbor_above,
    output wire        [   `MCF_PEAK_W-1:0] est_peak_max,
    output wire        [               1:0] busy
);

  localparam EST_W = `MCF_EST_W;
  localparam EXP_W = `MCF_EST_EXP_W;
  localparam TAG_W = `MCF_EST_TAG_W;
  localparam DELTA_W = `MCF_DELTA_W;
  localparam PEAK_W = `MCF_PEAK_W;
  localparam SOURCES = 2;

  // Two extra fraction bits for the magnitudes
  localparam MAGNITUDE_FRACTION_W = 2;
  localparam MAGNITUDE_IN_W = EST_W + MAGNITUDE_FRACTION_W;
  localparam MAGNITUDE_W = MAGNITUDE_IN_W + 1;
  localparam SHIFT_W = 5;
  localparam SCALE_W = 10;
  localparam WEIGHT_W = 20;
  localparam OFFSET_W = 23;
  localparam SUM_W = 29;
  localparam FINAL_W = SUM_W + 3;

  // Divider: 20 t below 32 and offsets below 4, with 18 fraction bits
  localparam NUMERATOR_W = 36;
  localparam DENOMINATOR_W = SUM_W;
  localparam QUOTIENT_INTEGER_W = 5;
  localparam QUOTIENT_FRACTION_W = 18;
  localparam QUOTIENT_W = QUOTIENT_INTEGER_W + QUOTIENT_FRACTION_W;

  // A request's sums reach its source's final registers FINAL_DELAY cycles
  // after its last side division. We take the final division FINAL_FRAMES
  // frames after the last triple, when the sums are in place and before the
  // source's next request can replace them.
  localparam DIVIDER_LATENCY = QUOTIENT_W + 2;
  localparam INTERPOLATE_LATENCY = 6;
  localparam ACCUMULATE_LATENCY = 7;
  localparam FINAL_DELAY = DIVIDER_LATENCY + INTERPOLATE_LATENCY + ACCUMULATE_LATENCY;
  localparam FINAL_FRAMES = (FINAL_DELAY + 3) >> 2;

  // Requests per source between the first triple and the estimate
  localparam REQUESTS = 4;

  localparam [1:0] KIND_UPPER = 2'd0;
  localparam [1:0] KIND_LOWER = 2'd1;
  localparam [1:0] KIND_HANNING = 2'd2;
  localparam [1:0] KIND_FINAL = 2'd3;

  // Item through the normalization: source, final, first, last, order,
  // doubled and exponent, from the top bit down
  localparam ITEM_W = 8 + EXP_W;
  localparam ITEM_EXPONENT = 0;
  localparam ITEM_DOUBLED = EXP_W;

  // Magnitude tag: item fields with the exponent less the shift, and the
  // second cycle of the slot
  localparam MTAG_W = 9 + SCALE_W + SHIFT_W;
  localparam MTAG_SECOND = 0;
  localparam MTAG_SHIFT = 1;
  localparam MTAG_SCALE = 1 + SHIFT_W;
  localparam MTAG_DOUBLED = 1 + SHIFT_W + SCALE_W;
  localparam MTAG_ORDER = MTAG_DOUBLED + 1;
  localparam MTAG_LAST = MTAG_DOUBLED + 4;
  localparam MTAG_FINAL = MTAG_DOUBLED + 6;

  // Divider tag
  localparam DTAG_W = 12 + WEIGHT_W + SCALE_W + PEAK_W;
  localparam DTAG_PEAK = 0;
  localparam DTAG_SCALE = PEAK_W;
  localparam DTAG_WEIGHT = PEAK_W + SCALE_W;
  localparam DTAG_FLAGS = PEAK_W + SCALE_W + WEIGHT_W;
  localparam DTAG_ABOVE = DTAG_FLAGS;
  localparam DTAG_EMPTY = DTAG_FLAGS + 1;
  localparam DTAG_NEGATIVE = DTAG_FLAGS + 2;
  localparam DTAG_DOUBLED = DTAG_FLAGS + 3;
  localparam DTAG_ORDER = DTAG_FLAGS + 4;
  localparam DTAG_LAST = DTAG_FLAGS + 7;
  localparam DTAG_FIRST = DTAG_FLAGS + 8;
  localparam DTAG_SOURCE = DTAG_FLAGS + 9;
  localparam DTAG_KIND = DTAG_FLAGS + 10;

  // Pass-through of the interpolation
  localparam PASS_W = 4 + WEIGHT_W + SCALE_W + PEAK_W;
  localparam PASS_PEAK = 0;
  localparam PASS_SCALE = PEAK_W;
  localparam PASS_WEIGHT = PEAK_W + SCALE_W;
  localparam PASS_ABOVE = PEAK_W + SCALE_W + WEIGHT_W;
  localparam PASS_LAST = PASS_ABOVE + 1;
  localparam PASS_FIRST = PASS_ABOVE + 2;
  localparam PASS_SOURCE = PASS_ABOVE + 3;

  // Frame: acquisition slot in cycles 0 and 1, tracking slot in 2 and 3
  reg [1:0] frame_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_reg <= 2'd0;
    end else begin
      frame_reg <= frame_reg + 2'd1;
    end
  end

  // Sources side by side, acquisition at index 0
  wire [SOURCES-1:0] source_valid = {trk_valid, acq_valid};
  wire [SOURCES-1:0] source_first = {trk_first, acq_first};
  wire [SOURCES-1:0] source_last = {trk_last, acq_last};
  wire [SOURCES*TAG_W-1:0] source_tag = {trk_tag, acq_tag};
  wire [SOURCES-1:0] source_slot = {frame_reg == 2'd2, frame_reg == 2'd0};
  wire [SOURCES-1:0] source_ready;
  wire [SOURCES-1:0] source_final;
  wire [SOURCES-1:0] source_take = source_valid & source_ready;
  wire [SOURCES-1:0] source_busy;
  wire [SOURCES*TAG_W-1:0] head_tag;

  // Estimate strobe and source, which also pop the tag queues
  reg est_valid_reg;
  reg est_source_reg;

  // Request contexts
  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_source
      reg in_request_reg;
      reg [FINAL_FRAMES-1:0] reserve_reg;
      wire final_due = reserve_reg[FINAL_FRAMES-1];
      wire tag_room;

      // Tag queue status is only observed by the bound checker
      /* verilator lint_off UNUSEDSIGNAL */
      wire [$clog2(REQUESTS+1)-1:0] tag_count;
      /* verilator lint_on UNUSEDSIGNAL */

      assign source_ready[source] = rst_n && source_slot[source] && !final_due &&
          (in_request_reg || tag_room);
      assign source_final[source] = source_slot[source] && final_due;

      always @(posedge clk) begin
        if (!rst_n) begin
          in_request_reg <= 1'b0;
          reserve_reg    <= {FINAL_FRAMES{1'b0}};
        end else begin
          if (source_take[source]) begin
            in_request_reg <= !source_last[source];
          end
          if (source_slot[source]) begin
            reserve_reg <= {
              reserve_reg[FINAL_FRAMES-2:0], source_take[source] && source_last[source]
            };
          end
        end
      end

      mcf_fifo #(
          .WIDTH(TAG_W),
          .DEPTH(REQUESTS)
      ) u_tags (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(source_take[source] && source_first[source]),
          .push_ready(tag_room),
          .push_data (source_tag[source*TAG_W+:TAG_W]),
          .pop_valid (source_busy[source]),
          .pop_ready (est_valid_reg && (est_source_reg == source)),
          .pop_data  (head_tag[source*TAG_W+:TAG_W]),
          .count     (tag_count)
      );
    end
  endgenerate

  assign acq_ready = source_ready[0];
  assign trk_ready = source_ready[1];
  assign busy      = source_busy;

  // Entry register
  wire issue_source = source_slot[1];
  wire issue = (|source_take) || (|source_final);

  reg entry_valid_reg;
  reg [2*EST_W-1:0] entry_lower_reg;
  reg [2*EST_W-1:0] entry_peak_reg;
  reg [2*EST_W-1:0] entry_upper_reg;
  reg [ITEM_W-1:0] entry_item_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= 1'b0;
    end else begin
      entry_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      if (issue_source) begin
        entry_lower_reg <= trk_lower;
        entry_peak_reg <= trk_peak;
        entry_upper_reg <= trk_upper;
        entry_item_reg <= {
          1'b1, source_final[1], trk_first, trk_last, trk_order, 1'b0, trk_exponent
        };
      end else begin
        entry_lower_reg <= acq_lower;
        entry_peak_reg <= acq_peak;
        entry_upper_reg <= acq_upper;
        entry_item_reg <= {
          1'b0, source_final[0], acq_first, acq_last, acq_order, acq_doubled, acq_exponent
        };
      end
    end
  end

  // Normalization
  wire               normal_valid;
  wire [2*EST_W-1:0] normal_lower;
  wire [2*EST_W-1:0] normal_peak;
  wire [2*EST_W-1:0] normal_upper;
  wire [SHIFT_W-1:0] normal_shift;
  wire [ ITEM_W-1:0] normal_item;

  mcf_estimator_normalize #(
      .INFO_W(ITEM_W)
  ) u_normalize (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_valid_reg),
      .in_lower (entry_lower_reg),
      .in_peak  (entry_peak_reg),
      .in_upper (entry_upper_reg),
      .in_info  (entry_item_reg),
      .out_valid(normal_valid),
      .out_lower(normal_lower),
      .out_peak (normal_peak),
      .out_upper(normal_upper),
      .out_shift(normal_shift),
      .out_info (normal_item)
  );

  wire signed [EXP_W-1:0] normal_exponent = normal_item[ITEM_EXPONENT+:EXP_W];
  wire signed [SCALE_W-1:0] normal_scale = {
    {(SCALE_W - EXP_W) {normal_exponent[EXP_W-1]}}, normal_exponent
  } - $signed(
      {{(SCALE_W - SHIFT_W) {1'b0}}, normal_shift}
  );
  wire [MTAG_W-1:0] normal_tag = {
    normal_item[ITEM_W-1:ITEM_DOUBLED], normal_scale, normal_shift, 1'b0
  };

  // Magnitude feed: peak and upper in the first cycle of the slot, lower in
  // the second
  reg normal_second_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      normal_second_reg <= 1'b0;
    end else begin
      normal_second_reg <= normal_valid;
    end
  end

  reg feed_valid_reg;
  reg feed_upper_valid_reg;
  reg [MAGNITUDE_IN_W-1:0] feed_i_reg;
  reg [MAGNITUDE_IN_W-1:0] feed_q_reg;
  reg [MAGNITUDE_IN_W-1:0] feed_upper_i_reg;
  reg [MAGNITUDE_IN_W-1:0] feed_upper_q_reg;
  reg [MTAG_W-1:0] feed_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      feed_valid_reg       <= 1'b0;
      feed_upper_valid_reg <= 1'b0;
    end else begin
      feed_valid_reg       <= normal_valid || normal_second_reg;
      feed_upper_valid_reg <= normal_valid;
    end
  end

  always @(posedge clk) begin
    if (normal_valid) begin
      feed_i_reg       <= {normal_peak[EST_W-1:0], {MAGNITUDE_FRACTION_W{1'b0}}};
      feed_q_reg       <= {normal_peak[2*EST_W-1:EST_W], {MAGNITUDE_FRACTION_W{1'b0}}};
      feed_upper_i_reg <= {normal_upper[EST_W-1:0], {MAGNITUDE_FRACTION_W{1'b0}}};
      feed_upper_q_reg <= {normal_upper[2*EST_W-1:EST_W], {MAGNITUDE_FRACTION_W{1'b0}}};
      feed_tag_reg     <= normal_tag;
    end else if (normal_second_reg) begin
      feed_i_reg   <= {normal_lower[EST_W-1:0], {MAGNITUDE_FRACTION_W{1'b0}}};
      feed_q_reg   <= {normal_lower[2*EST_W-1:EST_W], {MAGNITUDE_FRACTION_W{1'b0}}};
      feed_tag_reg <= {normal_tag[MTAG_W-1:1], 1'b1};
    end
  end

  // Magnitudes
  wire magnitude_valid;
  wire [MAGNITUDE_W-1:0] magnitude;
  wire [MTAG_W-1:0] magnitude_tag;
  wire upper_valid;
  wire [MAGNITUDE_W-1:0] upper_magnitude;

  mcf_magnitude #(
      .WIDTH(MAGNITUDE_IN_W),
      .TAG_W(MTAG_W)
  ) u_peak_magnitude (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (feed_valid_reg),
      .in_i         (feed_i_reg),
      .in_q         (feed_q_reg),
      .in_tag       (feed_tag_reg),
      .out_valid    (magnitude_valid),
      .out_magnitude(magnitude),
      .out_tag      (magnitude_tag)
  );

  mcf_magnitude #(
      .WIDTH(MAGNITUDE_IN_W),
      .TAG_W(1)
  ) u_upper_magnitude (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (feed_upper_valid_reg),
      .in_i         (feed_upper_i_reg),
      .in_q         (feed_upper_q_reg),
      .in_tag       (1'b0),
      .out_valid    (upper_valid),
      .out_magnitude(upper_magnitude),
      /* verilator lint_off PINCONNECTEMPTY */
      .out_tag      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire                     magnitude_second = magnitude_tag[MTAG_SECOND];
  wire                     magnitude_final = magnitude_tag[MTAG_FINAL];

  // Neighbor ratios
  wire                     ratio_valid;
  wire                     ratio_second;
  wire                     ratio_division;
  wire                     ratio_hanning;
  wire [  NUMERATOR_W-1:0] ratio_numerator;
  wire [DENOMINATOR_W-1:0] ratio_denominator;
  wire                     ratio_negative;
  wire                     ratio_above;
  wire [              2:0] ratio_order;
  wire                     ratio_doubled;
  wire [              3:0] ratio_info;

  mcf_estimator_ratio #(
      .MAGNITUDE_W  (MAGNITUDE_W),
      .INFO_W       (4),
      .NUMERATOR_W  (NUMERATOR_W),
      .DENOMINATOR_W(DENOMINATOR_W)
  ) u_ratio (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (magnitude_valid),
      .in_second      (magnitude_second),
      .in_magnitude   (magnitude),
      .in_upper_valid (upper_valid),
      .in_upper       (upper_magnitude),
      .in_order       (magnitude_tag[MTAG_ORDER+:3]),
      .in_doubled     (magnitude_tag[MTAG_DOUBLED]),
      .in_info        (magnitude_tag[MTAG_W-1:MTAG_LAST]),
      .out_valid      (ratio_valid),
      .out_second     (ratio_second),
      .out_division   (ratio_division),
      .out_hanning    (ratio_hanning),
      .out_numerator  (ratio_numerator),
      .out_denominator(ratio_denominator),
      .out_negative   (ratio_negative),
      .out_above      (ratio_above),
      .out_order      (ratio_order),
      .out_doubled    (ratio_doubled),
      .out_info       (ratio_info)
  );

  // Weights, ready when the upper division is requested
  wire [WEIGHT_W-1:0] weight;
  wire signed [SCALE_W-1:0] weight_scale;
  wire [PEAK_W-1:0] weight_peak;

  mcf_estimator_weight #(
      .MAGNITUDE_W(MAGNITUDE_W),
      .FRACTION_W (MAGNITUDE_FRACTION_W),
      .SCALE_W    (SCALE_W),
      .WEIGHT_W   (WEIGHT_W)
  ) u_weight (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (magnitude_valid && !magnitude_second && !magnitude_final),
      .in_magnitude(magnitude),
      .in_scale    (magnitude_tag[MTAG_SCALE+:SCALE_W]),
      .in_shift    (magnitude_tag[MTAG_SHIFT+:SHIFT_W]),
      .out_weight  (weight),
      .out_scale   (weight_scale),
      .out_peak    (weight_peak)
  );

  // Final registers
  wire [SOURCES*FINAL_W-1:0] final_numerator;
  wire [SOURCES*SUM_W-1:0] final_denominator;
  wire [SOURCES-1:0] final_negative;
  wire [SOURCES-1:0] final_empty;
  wire [SOURCES-1:0] final_above;
  wire [SOURCES*PEAK_W-1:0] final_peak;

  // Divider requests: the sides of a triple, or a request's final division
  // in the second cycle of its reserved slot
  wire ratio_source = ratio_info[3];
  wire ratio_final = ratio_info[2];
  wire final_take = ratio_valid && ratio_second && ratio_final;
  wire triple_division = ratio_division && !ratio_final;

  reg [1:0] request_kind;
  reg [NUMERATOR_W-1:0] request_numerator;
  reg [DENOMINATOR_W-1:0] request_denominator;
  reg [DTAG_W-1:0] request_tag;

  always @(*) begin
    if (final_take) begin
      request_kind = KIND_FINAL;
    end else if (ratio_hanning) begin
      request_kind = KIND_HANNING;
    end else if (ratio_second) begin
      request_kind = KIND_LOWER;
    end else begin
      request_kind = KIND_UPPER;
    end
  end

  always @(*) begin
    if (final_take) begin
      request_numerator = {
        {(NUMERATOR_W - FINAL_W) {1'b0}}, final_numerator[ratio_source*FINAL_W+:FINAL_W]
      };
      request_denominator = final_denominator[ratio_source*SUM_W+:SUM_W];
      request_tag = {
        request_kind,
        ratio_source,
        2'b00,
        4'b0000,
        final_negative[ratio_source],
        final_empty[ratio_source],
        final_above[ratio_source],
        {(WEIGHT_W + SCALE_W) {1'b0}},
        final_peak[ratio_source*PEAK_W+:PEAK_W]
      };
    end else begin
      request_numerator = ratio_numerator;
      request_denominator = ratio_denominator;
      request_tag = {
        request_kind,
        ratio_info[3],
        ratio_info[1:0],
        ratio_order,
        ratio_doubled,
        ratio_negative,
        1'b0,
        ratio_above,
        weight,
        weight_scale,
        weight_peak
      };
    end
  end

  wire divided_valid;
  wire [QUOTIENT_W-1:0] quotient;
  wire divided_saturated;
  wire divided_zero;
  wire [DTAG_W-1:0] divided_tag;

  mcf_divider #(
      .NUMERATOR_W  (NUMERATOR_W),
      .DENOMINATOR_W(DENOMINATOR_W),
      .INTEGER_W    (QUOTIENT_INTEGER_W),
      .FRACTION_W   (QUOTIENT_FRACTION_W),
      .TAG_W        (DTAG_W)
  ) u_divider (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_valid           (final_take || triple_division),
      .s_numerator       (request_numerator),
      .s_denominator     (request_denominator),
      .s_tag             (request_tag),
      .m_valid           (divided_valid),
      .m_quotient        (quotient),
      .m_saturated       (divided_saturated),
      .m_zero_denominator(divided_zero),
      .m_tag             (divided_tag)
  );

  wire [1:0] divided_kind = divided_tag[DTAG_KIND+:2];
  wire divided_final = (divided_kind == KIND_FINAL);

  // Side offsets
  wire interpolated_valid;
  wire [1:0] interpolated_kind;
  wire signed [OFFSET_W-1:0] interpolated_offset;
  wire [PASS_W-1:0] interpolated_pass;

  mcf_estimator_interpolate #(
      .QUOTIENT_W(QUOTIENT_W),
      .FRACTION_W(QUOTIENT_FRACTION_W),
      .OFFSET_W  (OFFSET_W),
      .PASS_W    (PASS_W)
  ) u_interpolate (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(divided_valid && !divided_final),
      .in_quotient(quotient),
      .in_saturated(divided_saturated),
      .in_zero_denominator(divided_zero),
      .in_kind(divided_kind),
      .in_order(divided_tag[DTAG_ORDER+:3]),
      .in_doubled(divided_tag[DTAG_DOUBLED]),
      .in_negative(divided_tag[DTAG_NEGATIVE]),
      .in_pass({
        divided_tag[DTAG_SOURCE],
        divided_tag[DTAG_FIRST],
        divided_tag[DTAG_LAST],
        divided_tag[DTAG_ABOVE],
        divided_tag[DTAG_WEIGHT+:WEIGHT_W],
        divided_tag[DTAG_SCALE+:SCALE_W],
        divided_tag[DTAG_PEAK+:PEAK_W]
      }),
      .out_valid(interpolated_valid),
      .out_kind(interpolated_kind),
      .out_offset(interpolated_offset),
      .out_pass(interpolated_pass)
  );

  // Weighted sums
  mcf_estimator_accumulate #(
      .OFFSET_W   (OFFSET_W),
      .WEIGHT_W   (WEIGHT_W),
      .SCALE_W    (SCALE_W),
      .NUMERATOR_W(FINAL_W),
      .SUM_W      (SUM_W)
  ) u_accumulate (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (interpolated_valid),
      .in_kind          (interpolated_kind),
      .in_offset        (interpolated_offset),
      .in_source        (interpolated_pass[PASS_SOURCE]),
      .in_first         (interpolated_pass[PASS_FIRST]),
      .in_last          (interpolated_pass[PASS_LAST]),
      .in_weight        (interpolated_pass[PASS_WEIGHT+:WEIGHT_W]),
      .in_scale         (interpolated_pass[PASS_SCALE+:SCALE_W]),
      .in_above         (interpolated_pass[PASS_ABOVE]),
      .in_peak          (interpolated_pass[PASS_PEAK+:PEAK_W]),
      .final_numerator  (final_numerator),
      .final_denominator(final_denominator),
      .final_negative   (final_negative),
      .final_empty      (final_empty),
      .final_above      (final_above),
      .final_peak       (final_peak)
  );

  // Estimate. The quotient has one fraction bit more than delta, which we
  // round half up after applying the sign. Every pilot offset lies within
  // -3..3, so delta needs no limiter to stay inside -4..4.
  wire finish = divided_valid && divided_final;
  wire finish_source = divided_tag[DTAG_SOURCE];
  wire finish_negative = divided_tag[DTAG_NEGATIVE];
  wire [QUOTIENT_W+1:0] quotient_wide = {2'b00, quotient};
  wire [QUOTIENT_W+1:0] rounding_operand = finish_negative ? ~quotient_wide : quotient_wide;

  wire [QUOTIENT_W+1:0] rounding_step = {{QUOTIENT_W{1'b0}}, finish_negative, !finish_negative};

  // The rounding bit and the sign extension above delta are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUOTIENT_W+1:0] rounded = rounding_operand + rounding_step;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [TAG_W-1:0] est_tag_reg;
  reg [DELTA_W-1:0] est_delta_reg;
  reg est_empty_reg;
  reg est_above_reg;
  reg [PEAK_W-1:0] est_peak_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      est_valid_reg <= 1'b0;
    end else begin
      est_valid_reg <= finish;
    end
  end

  always @(posedge clk) begin
    if (finish) begin
      est_source_reg <= finish_source;
      est_tag_reg    <= head_tag[finish_source*TAG_W+:TAG_W];
      est_delta_reg  <= divided_tag[DTAG_EMPTY] ? {DELTA_W{1'b0}} : rounded[DELTA_W:1];
      est_empty_reg  <= divided_tag[DTAG_EMPTY];
      est_above_reg  <= divided_tag[DTAG_ABOVE];
      est_peak_reg   <= divided_tag[DTAG_PEAK+:PEAK_W];
    end
  end

  assign est_valid          = est_valid_reg;
  assign est_source         = est_source_reg;
  assign est_tag            = est_tag_reg;
  assign est_delta          = est_delta_reg;
  assign est_empty          = est_empty_reg;
  assign est_neighbor_above = est_above_reg;
  assign est_peak_max       = est_peak_reg;

endmodule
