`include "mcf_defs.vh"

// Twiddle multiply between FFT stages, six cycles. After the first stage only
// lane 1 (the differences) turns by W_N^n. After lane stage STAGE, the second
// of a radix-2^2 pair with delay D, both lanes turn by W_4D^(n3 (k1 + 2 k2)),
// where n3 is the position modulo D, k2 its bit worth D and k1 its bit worth 2D.
module mcf_fft_rotator #(
    parameter FIRST = 0,
    parameter STAGE = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                  in_valid,
    input wire [           1:0] in_size,
    input wire [           9:0] in_position,
    input wire [`MCF_BIN_W-1:0] in_data0,
    input wire [`MCF_BIN_W-1:0] in_data1,

    output wire                  out_valid,
    output wire [           1:0] out_size,
    output wire [           9:0] out_position,
    output wire [`MCF_BIN_W-1:0] out_data0,
    output wire [`MCF_BIN_W-1:0] out_data1
);

  localparam LATENCY = 6;
  localparam TWIDDLE_LATENCY = 3;
  localparam DELAY = 1 << (9 - STAGE);
  localparam CONTROL_W = 2 + 10;

  // Twiddle exponent in units of 2 pi / 2048
  wire [10:0] position_wide = {1'b0, in_position};
  wire [ 9:0] offset = in_position & (DELAY[9:0] - 10'd1);
  wire [ 1:0] factor;
  wire [10:0] product = {1'b0, offset} * {9'd0, factor};
  reg  [10:0] exponent_reg;

  generate
    if (FIRST != 0) begin : g_first_factor
      assign factor = 2'd0;
    end else begin : g_pair_factor
      assign factor = {in_position[9-STAGE], in_position[10-STAGE]};
    end
  endgenerate

  always @(posedge clk) begin
    if (FIRST != 0) begin
      exponent_reg <= position_wide << (2'd3 - in_size);
    end else begin
      exponent_reg <= product << STAGE;
    end
  end

  wire signed [18:0] twiddle_real;
  wire signed [18:0] twiddle_imag;

  mcf_twiddle_table u_table (
      .clk         (clk),
      .exponent    (exponent_reg),
      .twiddle_real(twiddle_real),
      .twiddle_imag(twiddle_imag)
  );

  // Data waits for its twiddle
  reg [`MCF_BIN_W-1:0] wait0_reg[0:TWIDDLE_LATENCY-1];
  reg [`MCF_BIN_W-1:0] wait1_reg[0:TWIDDLE_LATENCY-1];
  integer i;

  always @(posedge clk) begin
    wait0_reg[0] <= in_data0;
    wait1_reg[0] <= in_data1;
    for (i = 1; i < TWIDDLE_LATENCY; i = i + 1) begin
      wait0_reg[i] <= wait0_reg[i-1];
      wait1_reg[i] <= wait1_reg[i-1];
    end
  end

  mcf_complex_multiply u_multiply1 (
      .clk         (clk),
      .in_data     (wait1_reg[TWIDDLE_LATENCY-1]),
      .twiddle_real(twiddle_real),
      .twiddle_imag(twiddle_imag),
      .out_data    (out_data1)
  );

  generate
    if (FIRST != 0) begin : g_lane0_delay
      reg [`MCF_BIN_W-1:0] pass0_reg[0:LATENCY-TWIDDLE_LATENCY-1];
      integer j;

      always @(posedge clk) begin
        pass0_reg[0] <= wait0_reg[TWIDDLE_LATENCY-1];
        for (j = 1; j < LATENCY - TWIDDLE_LATENCY; j = j + 1) begin
          pass0_reg[j] <= pass0_reg[j-1];
        end
      end

      assign out_data0 = pass0_reg[LATENCY-TWIDDLE_LATENCY-1];
    end else begin : g_lane0_multiply
      mcf_complex_multiply u_multiply0 (
          .clk         (clk),
          .in_data     (wait0_reg[TWIDDLE_LATENCY-1]),
          .twiddle_real(twiddle_real),
          .twiddle_imag(twiddle_imag),
          .out_data    (out_data0)
      );
    end
  endgenerate

  // Control delay
  reg [CONTROL_W-1:0] control_reg[0:LATENCY-1];
  reg [LATENCY-1:0] valid_reg;

  integer stage;

  always @(posedge clk) begin
    control_reg[0] <= {in_size, in_position};
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      control_reg[stage] <= control_reg[stage-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid    = valid_reg[LATENCY-1];
  assign out_size     = control_reg[LATENCY-1][11:10];
  assign out_position = control_reg[LATENCY-1][9:0];

endmodule
