`include "mcf_defs.vh"

// Token bucket bounds
module mcf_token_bucket_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        enable,
    input wire [15:0] depth,
    input wire [15:0] load_depth,
    input wire        fill,
    input wire        clamp,
    input wire        spend,
    input wire        has_tokens,
    input wire [15:0] whole_reg,
    input wire [15:0] fraction_reg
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

  // Never above DEPTH, and a full bucket has no fraction
  assert property (@(posedge clk) disable iff (off)
      enable && !clamp && !fill |=> whole_reg <= $past(
      depth
  ));
  assert property (@(posedge clk) disable iff (off) enable && clamp && !fill |=> whole_reg <= $past(
      load_depth
  ));
  assert property (@(posedge clk) disable iff (off) fill |=> whole_reg == $past(
      load_depth
  ) && fraction_reg == 16'd0);
  assert property (@(posedge clk) disable iff (off)
      enable && !clamp && !fill |=> whole_reg != $past(
      depth
  ) || fraction_reg == 16'd0);

  // Payment only from at least two tokens, and never in a fill cycle
  assert property (@(posedge clk) disable iff (off) spend |-> has_tokens && whole_reg >= 16'd2);
  assert property (@(posedge clk) disable iff (off) !(fill && spend));

endmodule

bind mcf_token_bucket mcf_token_bucket_checker u_bucket_checker (.*);
