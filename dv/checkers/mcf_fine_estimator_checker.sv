`include "mcf_defs.vh"

// Estimator handshakes, request framing, estimate order and slot timing
module mcf_fine_estimator_checker #(
    parameter int MAX_PILOTS    = 32,
    parameter int REQUESTS      = 4,
    parameter int LATENCY_LIMIT = 160
) (
    input logic clk,
    input logic rst_n,

    input logic                             acq_valid,
    input logic                             acq_ready,
    input logic                             acq_first,
    input logic                             acq_last,
    input logic        [  2*`MCF_EST_W-1:0] acq_lower,
    input logic        [  2*`MCF_EST_W-1:0] acq_peak,
    input logic        [  2*`MCF_EST_W-1:0] acq_upper,
    input logic signed [`MCF_EST_EXP_W-1:0] acq_exponent,
    input logic        [               2:0] acq_order,
    input logic                             acq_doubled,
    input logic        [`MCF_EST_TAG_W-1:0] acq_tag,

    input logic                             trk_valid,
    input logic                             trk_ready,
    input logic                             trk_first,
    input logic                             trk_last,
    input logic        [  2*`MCF_EST_W-1:0] trk_lower,
    input logic        [  2*`MCF_EST_W-1:0] trk_peak,
    input logic        [  2*`MCF_EST_W-1:0] trk_upper,
    input logic signed [`MCF_EST_EXP_W-1:0] trk_exponent,
    input logic        [               2:0] trk_order,
    input logic        [`MCF_EST_TAG_W-1:0] trk_tag,

    input logic                             est_valid,
    input logic                             est_source,
    input logic        [`MCF_EST_TAG_W-1:0] est_tag,
    input logic signed [  `MCF_DELTA_W-1:0] est_delta,
    input logic                             est_empty,
    input logic        [               1:0] busy,

    input logic [1:0] final_load,
    input logic       final_take,
    input logic       final_source,
    input logic       magnitude_valid,
    input logic       magnitude_second,
    input logic       upper_valid
);

  localparam int TAG_W = `MCF_EST_TAG_W;
  localparam int PAYLOAD_W = 6 * `MCF_EST_W + `MCF_EST_EXP_W + 6 + TAG_W;
  localparam int QUEUE = 8;
  localparam int POINTER_W = $clog2(QUEUE);
  localparam int COUNT_W = $clog2(QUEUE + 1);
  localparam int AGE_W = 16;

  // Assertions start with the first reset, because the simulator may see a
  // clock edge before it with every flop at a random value
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire off = !rst_n || !reset_seen;

  wire [PAYLOAD_W-1:0] acq_payload = {
    acq_first,
    acq_last,
    acq_lower,
    acq_peak,
    acq_upper,
    acq_exponent,
    acq_order,
    acq_doubled,
    acq_tag
  };
  wire [PAYLOAD_W-1:0] trk_payload = {
    trk_first, trk_last, trk_lower, trk_peak, trk_upper, trk_exponent, trk_order, 1'b0, trk_tag
  };

  // Input handshakes hold their payload until taken
  acq_valid_held :
  assert property (@(posedge clk) disable iff (off) acq_valid && !acq_ready |=> acq_valid);

  acq_payload_held :
  assert property (@(posedge clk) disable iff (off)
      acq_valid && !acq_ready |=> acq_payload == $past(
      acq_payload
  ));

  trk_valid_held :
  assert property (@(posedge clk) disable iff (off) trk_valid && !trk_ready |=> trk_valid);

  trk_payload_held :
  assert property (@(posedge clk) disable iff (off)
      trk_valid && !trk_ready |=> trk_payload == $past(
      trk_payload
  ));

  // One slot per source and frame, never both in one cycle
  one_source_per_cycle :
  assert property (@(posedge clk) disable iff (off) !(acq_ready && trk_ready));

  acq_slot_spacing :
  assert property (@(posedge clk) disable iff (off) acq_ready |=> !acq_ready [* 3]);

  trk_slot_spacing :
  assert property (@(posedge clk) disable iff (off) trk_ready |=> !trk_ready [* 3]);

  // Request framing and estimates, per source
  wire [1:0] take = {trk_valid && trk_ready, acq_valid && acq_ready};
  wire [1:0] first = {trk_first, acq_first};
  wire [1:0] last = {trk_last, acq_last};
  wire [2*TAG_W-1:0] tags = {trk_tag, acq_tag};
  wire [5:0] orders = {trk_order, acq_order};
  wire [1:0] doubled = {1'b0, acq_doubled};

  genvar source;
  generate
    for (source = 0; source < 2; source++) begin : g_source
      logic in_request;
      logic [5:0] pilots;
      logic [2:0] held_order;
      logic held_doubled;
      logic [TAG_W-1:0] held_tag;

      // Tags of requests begun, and ages of requests whose last triple is in
      logic [TAG_W-1:0] tag_queue[QUEUE];
      logic [POINTER_W-1:0] tag_head;
      logic [POINTER_W-1:0] tag_tail;
      logic [COUNT_W-1:0] begun;
      logic [AGE_W-1:0] age_queue[QUEUE];
      logic [POINTER_W-1:0] age_head;
      logic [POINTER_W-1:0] age_tail;
      logic [COUNT_W-1:0] completed;
      logic [AGE_W-1:0] now;
      logic final_pending;

      wire estimate = est_valid && (est_source == source);
      wire begin_request = take[source] && first[source];
      wire end_request = take[source] && last[source];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          in_request    <= 1'b0;
          pilots        <= '0;
          tag_head      <= '0;
          tag_tail      <= '0;
          begun         <= '0;
          age_head      <= '0;
          age_tail      <= '0;
          completed     <= '0;
          now           <= '0;
          final_pending <= 1'b0;
        end else begin
          now <= now + 1'b1;
          if (take[source]) begin
            in_request <= !last[source];
            pilots <= first[source] ? 6'd1 : pilots + 1'b1;
          end
          if (begin_request) begin
            tag_queue[tag_tail] <= tags[source*TAG_W+:TAG_W];
            tag_tail <= tag_tail + 1'b1;
          end
          if (estimate) begin
            tag_head <= tag_head + 1'b1;
            age_head <= age_head + 1'b1;
          end
          begun <= begun + COUNT_W'(begin_request) - COUNT_W'(estimate);
          if (end_request) begin
            age_queue[age_tail] <= now;
            age_tail <= age_tail + 1'b1;
          end
          completed <= completed + COUNT_W'(end_request) - COUNT_W'(estimate);
          if (final_load[source]) begin
            final_pending <= 1'b1;
          end else if (final_take && final_source == source) begin
            final_pending <= 1'b0;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (begin_request) begin
          held_order   <= orders[source*3+:3];
          held_doubled <= doubled[source];
          held_tag     <= tags[source*TAG_W+:TAG_W];
        end
      end

      first_opens_request :
      assert property (@(posedge clk) disable iff (off)
          take[source] |-> first[source] == !in_request);

      request_fields_held :
      assert property (@(posedge clk) disable iff (off)
          take[source] && !first[source] |->
          orders[source*3+:3] == held_order && doubled[source] == held_doubled &&
          tags[source*TAG_W+:TAG_W] == held_tag);

      pilot_limit :
      assert property (@(posedge clk) disable iff (off)
          take[source] && !first[source] |-> int'(pilots) < MAX_PILOTS);

      // One estimate per request, in request order, within a bounded time
      estimate_after_last :
      assert property (@(posedge clk) disable iff (off) estimate |-> completed != '0);

      estimate_in_order :
      assert property (@(posedge clk) disable iff (off)
          estimate |-> est_tag == tag_queue[tag_head]);

      estimate_in_time :
      assert property (@(posedge clk) disable iff (off)
          completed != '0 |-> AGE_W'(now - age_queue[age_head]) <= AGE_W'(LATENCY_LIMIT));

      requests_bounded :
      assert property (@(posedge clk) disable iff (off) int'(begun) <= REQUESTS);

      busy_while_inside :
      assert property (@(posedge clk) disable iff (off) busy[source] == (begun != '0));

      // Final sums are read exactly once, after they are written
      final_written_once :
      assert property (@(posedge clk) disable iff (off) final_load[source] |-> !final_pending);

      final_read_written :
      assert property (@(posedge clk) disable iff (off)
          final_take && final_source == source |-> final_pending);
    end
  endgenerate

  // Both magnitude units see the first cycle of a slot together
  magnitudes_aligned :
  assert property (@(posedge clk) disable iff (off)
      upper_valid == (magnitude_valid && !magnitude_second));

  no_estimate_from_empty_with_delta :
  assert property (@(posedge clk) disable iff (off) est_valid && est_empty |-> est_delta == '0);

endmodule

bind mcf_fine_estimator mcf_fine_estimator_checker #(
    .REQUESTS(REQUESTS)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .acq_valid       (acq_valid),
    .acq_ready       (acq_ready),
    .acq_first       (acq_first),
    .acq_last        (acq_last),
    .acq_lower       (acq_lower),
    .acq_peak        (acq_peak),
    .acq_upper       (acq_upper),
    .acq_exponent    (acq_exponent),
    .acq_order       (acq_order),
    .acq_doubled     (acq_doubled),
    .acq_tag         (acq_tag),
    .trk_valid       (trk_valid),
    .trk_ready       (trk_ready),
    .trk_first       (trk_first),
    .trk_last        (trk_last),
    .trk_lower       (trk_lower),
    .trk_peak        (trk_peak),
    .trk_upper       (trk_upper),
    .trk_exponent    (trk_exponent),
    .trk_order       (trk_order),
    .trk_tag         (trk_tag),
    .est_valid       (est_valid),
    .est_source      (est_source),
    .est_tag         (est_tag),
    .est_delta       (est_delta),
    .est_empty       (est_empty),
    .busy            (busy),
    .final_load      (u_accumulate.final_load_reg),
    .final_take      (final_take),
    .final_source    (ratio_source),
    .magnitude_valid (magnitude_valid),
    .magnitude_second(magnitude_second),
    .upper_valid     (upper_valid)
);
