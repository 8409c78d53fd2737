`include "mcf_defs.vh"

// One cycle of a token bucket: accrue RATE / 65536, pay two tokens on a spend,
// cap at DEPTH. The count never exceeds DEPTH, so only the equal and the
// one-below cases can reach the cap and no magnitude compare follows the add.
module mcf_token_step (
    input wire [15:0] whole,
    input wire [15:0] fraction,
    input wire [15:0] rate,
    input wire [15:0] depth,
    input wire        spend,

    output wire [15:0] next_whole,
    output wire [15:0] next_fraction
);

  wire [16:0] fraction_sum = {1'b0, fraction} + {1'b0, rate};
  wire        carry = fraction_sum[16];
  wire [15:0] depth_minus_one = depth - 16'd1;
  wire [15:0] paid_whole = whole + {15'd0, carry} - (spend ? 16'd2 : 16'd0);
  wire        at_cap = !spend && ((whole == depth) || (carry && (whole == depth_minus_one)));

  assign next_whole    = at_cap ? depth : paid_whole;
  assign next_fraction = at_cap ? 16'd0 : fraction_sum[15:0];

endmodule
