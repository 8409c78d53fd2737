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

  // Never above DEPTH, and a full bucket has no fraction
  assert property (@(posedge clk) disable iff (!rst_n)
      enable && !clamp && !fill |=> whole_reg <= $past(
      depth
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      enable && clamp && !fill |=> whole_reg <= $past(
      load_depth
  ));
  assert property (@(posedge clk) disable iff (!rst_n) fill |=> whole_reg == $past(
      load_depth
  ) && fraction_reg == 16'd0);
  assert property (@(posedge clk) disable iff (!rst_n)
      enable && !clamp && !fill |=> whole_reg != $past(
      depth
  ) || fraction_reg == 16'd0);

  // Payment only from at least two tokens, and never in a fill cycle
  assert property (@(posedge clk) disable iff (!rst_n) spend |-> has_tokens && whole_reg >= 16'd2);
  assert property (@(posedge clk) disable iff (!rst_n) !(fill && spend));

endmodule

bind mcf_token_bucket mcf_token_bucket_checker u_bucket_checker (.*);
