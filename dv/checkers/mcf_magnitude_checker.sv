// Magnitude latency, tags and error bound
module mcf_magnitude_checker #(
    parameter WIDTH   = 24,
    parameter TAG_W   = 8,
    parameter LATENCY = 14
) (
    input logic clk,
    input logic rst_n,

    input logic                    in_valid,
    input logic signed [WIDTH-1:0] in_i,
    input logic signed [WIDTH-1:0] in_q,
    input logic        [TAG_W-1:0] in_tag,

    input logic             out_valid,
    input logic [  WIDTH:0] out_magnitude,
    input logic [TAG_W-1:0] out_tag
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

  localparam int WIDE_W = 2 * WIDTH + 36;

  // Requests in flight
  logic [LATENCY-1:0] pending_valid;
  logic [TAG_W-1:0] pending_tag[LATENCY];
  logic [2*WIDTH-1:0] pending_square[LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= '0;
    end else begin
      pending_valid <= {pending_valid[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    pending_tag[0]    <= in_tag;
    pending_square[0] <= (2 * WIDTH)'(in_i * in_i + in_q * in_q);
    for (int index = 1; index < LATENCY; index++) begin
      pending_tag[index]    <= pending_tag[index-1];
      pending_square[index] <= pending_square[index-1];
    end
  end

  // |m - r| < 2^-16 r + 1 with r^2 = I^2 + Q^2, scaled by 2^32 to stay in integers
  logic [WIDE_W-1:0] square;
  logic [WIDE_W-1:0] below;
  logic [WIDE_W-1:0] above;
  logic              inside_bound;

  always_comb begin
    square = WIDE_W'(pending_square[LATENCY-1]);
    below  = WIDE_W'(out_magnitude) - WIDE_W'(1);
    above  = WIDE_W'(out_magnitude) + WIDE_W'(1);
    inside_bound = (above * above << 32) > square * WIDE_W'(64'd4294836225);
    if (out_magnitude != '0) begin
      inside_bound = inside_bound && (below * below << 32) < square * WIDE_W'(64'd4295098369);
    end
  end

  result_for_every_input :
  assert property (@(posedge clk) disable iff (off) pending_valid[LATENCY-1] |-> out_valid);

  no_result_without_input :
  assert property (@(posedge clk) disable iff (off) out_valid |-> pending_valid[LATENCY-1]);

  tag_carried :
  assert property (@(posedge clk) disable iff (off)
      out_valid |-> out_tag == pending_tag[LATENCY-1]);

  error_bound :
  assert property (@(posedge clk) disable iff (off) out_valid |-> inside_bound);

endmodule

bind mcf_magnitude mcf_magnitude_checker #(
    .WIDTH  (WIDTH),
    .TAG_W  (TAG_W),
    .LATENCY(LATENCY)
) u_checker (.*);
