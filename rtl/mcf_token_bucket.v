`include "mcf_defs.vh"

// Token bucket of one channel. Tokens count samples with 16 fraction bits.
// Each enabled cycle adds RATE / 65536 and caps at DEPTH, and a paid beat
// takes two. The next state is formed for the applied and for a newly applied
// configuration side by side, and the apply decision only selects at the end.
module mcf_token_bucket (
    input wire clk,
    input wire rst_n,

    input wire        enable,
    input wire [15:0] rate,
    input wire [15:0] depth,
    input wire [15:0] load_rate,
    input wire [15:0] load_depth,
    input wire        fill,
    input wire        clamp,
    input wire        spend,

    output wire has_tokens
);

  reg [15:0] whole_reg;
  reg [15:0] fraction_reg;

  // Clamping to a new DEPTH of at least two never takes the last two tokens,
  // so the payment check needs no clamp.
  assign has_tokens = |whole_reg[15:1];

  // Step of the applied configuration
  wire [15:0] kept_whole;
  wire [15:0] kept_fraction;

  mcf_token_step u_kept_step (
      .whole        (whole_reg),
      .fraction     (fraction_reg),
      .rate         (rate),
      .depth        (depth),
      .spend        (spend),
      .next_whole   (kept_whole),
      .next_fraction(kept_fraction)
  );

  // Step of a configuration applied at this beat, from the clamped count
  wire        over_depth = (whole_reg >= load_depth);
  wire [15:0] clamped_whole = over_depth ? load_depth : whole_reg;
  wire [15:0] clamped_fraction = over_depth ? 16'd0 : fraction_reg;
  wire [15:0] loaded_whole;
  wire [15:0] loaded_fraction;

  mcf_token_step u_loaded_step (
      .whole        (clamped_whole),
      .fraction     (clamped_fraction),
      .rate         (load_rate),
      .depth        (load_depth),
      .spend        (spend),
      .next_whole   (loaded_whole),
      .next_fraction(loaded_fraction)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      whole_reg    <= 16'd0;
      fraction_reg <= 16'd0;
    end else if (fill) begin
      whole_reg    <= load_depth;
      fraction_reg <= 16'd0;
    end else if (enable) begin
      whole_reg    <= clamp ? loaded_whole : kept_whole;
      fraction_reg <= clamp ? loaded_fraction : kept_fraction;
    end
  end

endmodule
