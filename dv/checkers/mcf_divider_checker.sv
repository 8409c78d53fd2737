`include "mcf_defs.vh"

// Divider timing, tags, flags and quotient bounds
module mcf_divider_checker #(
    parameter NUMERATOR_W   = 40,
    parameter DENOMINATOR_W = 40,
    parameter INTEGER_W     = 2,
    parameter FRACTION_W    = 22,
    parameter TAG_W         = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                     s_valid,
    input logic [  NUMERATOR_W-1:0] s_numerator,
    input logic [DENOMINATOR_W-1:0] s_denominator,
    input logic [        TAG_W-1:0] s_tag,

    input logic                            m_valid,
    input logic [INTEGER_W+FRACTION_W-1:0] m_quotient,
    input logic                            m_saturated,
    input logic                            m_zero_denominator,
    input logic [               TAG_W-1:0] m_tag
);

  // Assertions start with the first reset, because the simulator may see a
  // clock edge before it with every flop at a random value
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire off = !rst_n || !reset_seen;

  localparam int QUOTIENT_W = INTEGER_W + FRACTION_W;
  localparam int LATENCY = QUOTIENT_W + 2;
  localparam int WIDE_W = NUMERATOR_W + DENOMINATOR_W + QUOTIENT_W + 2;

  // Requests in flight
  logic [      LATENCY-1:0] pending_valid;
  logic [        TAG_W-1:0] pending_tag        [LATENCY];
  logic [  NUMERATOR_W-1:0] pending_numerator  [LATENCY];
  logic [DENOMINATOR_W-1:0] pending_denominator[LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= '0;
    end else begin
      pending_valid <= {pending_valid[LATENCY-2:0], s_valid};
    end
  end

  always_ff @(posedge clk) begin
    pending_tag[0]         <= s_tag;
    pending_numerator[0]   <= s_numerator;
    pending_denominator[0] <= s_denominator;
    for (int index = 1; index < LATENCY; index++) begin
      pending_tag[index]         <= pending_tag[index-1];
      pending_numerator[index]   <= pending_numerator[index-1];
      pending_denominator[index] <= pending_denominator[index-1];
    end
  end

  // Expected flags and quotient bounds of the oldest request
  logic [WIDE_W-1:0] scaled;
  logic [WIDE_W-1:0] denominator;
  logic [WIDE_W-1:0] low_product;
  logic [WIDE_W-1:0] high_product;
  logic              expect_zero;
  logic              expect_saturated;

  always_comb begin
    scaled           = WIDE_W'(pending_numerator[LATENCY-1]) << FRACTION_W;
    denominator      = WIDE_W'(pending_denominator[LATENCY-1]);
    low_product      = WIDE_W'(m_quotient) * denominator;
    high_product     = low_product + denominator;
    expect_zero      = (pending_denominator[LATENCY-1] == '0);
    expect_saturated = (scaled >= (denominator << QUOTIENT_W));
  end

  // Exactly one result per request, LATENCY cycles later
  result_for_every_request :
  assert property (@(posedge clk) disable iff (off) pending_valid[LATENCY-1] |-> m_valid);

  no_result_without_request :
  assert property (@(posedge clk) disable iff (off) m_valid |-> pending_valid[LATENCY-1]);

  tag_carried :
  assert property (@(posedge clk) disable iff (off) m_valid |-> m_tag == pending_tag[LATENCY-1]);

  // Zero denominator and saturation
  zero_denominator_flag :
  assert property (@(posedge clk) disable iff (off) m_valid |-> m_zero_denominator == expect_zero);

  zero_denominator_saturates :
  assert property (@(posedge clk) disable iff (off)
      m_valid && m_zero_denominator |-> m_saturated && (&m_quotient));

  saturation_flag :
  assert property (@(posedge clk) disable iff (off) m_valid |-> m_saturated == expect_saturated);

  saturated_quotient_all_ones :
  assert property (@(posedge clk) disable iff (off) m_valid && m_saturated |-> (&m_quotient));

  // Floor of the exact quotient
  quotient_floor :
  assert property (@(posedge clk) disable iff (off)
      m_valid && !m_saturated |-> low_product <= scaled && scaled < high_product);

endmodule

bind mcf_divider mcf_divider_checker #(
    .NUMERATOR_W  (NUMERATOR_W),
    .DENOMINATOR_W(DENOMINATOR_W),
    .INTEGER_W    (INTEGER_W),
    .FRACTION_W   (FRACTION_W),
    .TAG_W        (TAG_W)
) u_checker (.*);
