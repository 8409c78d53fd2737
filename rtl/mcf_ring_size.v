`include "mcf_defs.vh"

// Ring size in granules for one channel configuration.
// G = ceil(S / 256) with S = N + DEPTH + min(2 (N + CP) + ceil(RATE * 2458 / 65536),
// ceil(RATE * 36864 / 65536)). Both constant multiplies are shift-and-add and
// every ceiling adds the divisor minus one before the shift, so the result
// appears RING_SIZE_LATENCY = 4 cycles after the inputs.
module mcf_ring_size (
    input wire clk,

    input  wire [               1:0] size,
    input  wire [               9:0] prefix,
    input  wire [              15:0] rate,
    input  wire [              15:0] depth,
    output reg  [`MCF_GRANULE_W-1:0] granules
);

  localparam PRODUCT_W = 28;
  localparam HOLD_W = 20;
  localparam SUM_W = 17;

  // Stage 1: partial products and symbol length
  reg [PRODUCT_W-1:0] latency_part_high_reg;
  reg [PRODUCT_W-1:0] latency_part_low_reg;
  // The low bits of the rounded sums only matter through their carry
  /* verilator lint_off UNUSEDSIGNAL */
  reg [   HOLD_W-1:0] hold_product_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [         12:0] length_reg;
  reg [         11:0] size_samples_reg;
  reg [         15:0] depth_reg;

  // RATE * 2458 = RATE * (2048 + 256 + 128) + RATE * (16 + 8 + 2), RATE * 9 = RATE * (8 + 1)
  always @(posedge clk) begin
    latency_part_high_reg <= ({12'd0, rate} << 11) + ({12'd0, rate} << 8) + ({12'd0, rate} << 7);
    latency_part_low_reg  <= ({12'd0, rate} << 4) + ({12'd0, rate} << 3) + ({12'd0, rate} << 1)
        + 28'd65535;
    hold_product_reg <= ({4'd0, rate} << 3) + {4'd0, rate} + 20'd15;
    size_samples_reg <= 12'd256 << size;
    depth_reg <= depth;
    length_reg <= {1'b0, 12'd256 << size} + {3'd0, prefix};
  end

  // Stage 2: the two ceilings
  reg [SUM_W-1:0] latency_samples_reg;
  reg [SUM_W-1:0] hold_samples_reg;
  reg [   13:0] double_length_reg;
  reg [   11:0] size_samples_2_reg;
  reg [   15:0] depth_2_reg;

  // The rounding constants of both ceilings were added in stage 1
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] latency_rounded = latency_part_high_reg + latency_part_low_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    latency_samples_reg <= {5'd0, latency_rounded[PRODUCT_W-1:16]};
    hold_samples_reg    <= {1'b0, hold_product_reg[HOLD_W-1:4]};
    double_length_reg   <= {length_reg, 1'b0};
    size_samples_2_reg  <= size_samples_reg;
    depth_2_reg         <= depth_reg;
  end

  // Stage 3: minimum of the latency and hold terms
  reg [SUM_W-1:0] retained_samples_reg;
  reg [   16:0] burst_samples_3_reg;

  wire [SUM_W-1:0] latency_total = latency_samples_reg + {3'd0, double_length_reg};

  always @(posedge clk) begin
    retained_samples_reg <= (latency_total < hold_samples_reg) ? latency_total : hold_samples_reg;
    burst_samples_3_reg  <= {5'd0, size_samples_2_reg} + {1'b0, depth_2_reg};
  end

  // Stage 4: whole granules of 256 samples
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W:0] ring_samples =
      {1'b0, retained_samples_reg} + {1'b0, burst_samples_3_reg} + 18'd255;

  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    granules <= ring_samples[`MCF_GRANULE_W+7:8];
  end

endmodule
