`include "mcf_defs.vh"

// Memory-fed first radix-2 stage. A first-half word (x[2m], x[2m+1]) is held
// until its second-half partner (x[2m+N/2], x[2m+1+N/2]) arrives, then the two
// sample pairs go through one butterfly on consecutive cycles. Sums feed lane
// 0 and differences, turned by W_N^n, feed lane 1, one sample per cycle each
// in natural order n.
module mcf_fft_first_stage (
    input wire clk,
    input wire rst_n,

    input wire                         rotated_valid,
    input wire [`MCF_WORD_INDEX_W-1:0] rotated_index,
    input wire [      `MCF_FEED_W-1:0] rotated_data,
    input wire [                  1:0] rotated_size,

    output wire                  lane_valid,
    output wire [           1:0] lane_size,
    output wire [           9:0] lane_position,
    output wire [`MCF_BIN_W-1:0] lane_data0,
    output wire [`MCF_BIN_W-1:0] lane_data1
);

  localparam DATA_W = `MCF_FFT_W;
  localparam SAMPLE_W = `MCF_SAMPLE_W;
  localparam [DATA_W-1:0] MOST_NEGATIVE = {1'b1, {(DATA_W - 1) {1'b0}}};

  // Keep samples symmetric so that the -j turn never overflows
  function [DATA_W-1:0] clamp;
    input [DATA_W-1:0] value;
    begin
      clamp = (value == MOST_NEGATIVE) ? MOST_NEGATIVE + 1'b1 : value;
    end
  endfunction

  function [SAMPLE_W-1:0] clamp_sample;
    input [SAMPLE_W-1:0] sample;
    begin
      clamp_sample = {clamp(sample[SAMPLE_W-1:DATA_W]), clamp(sample[DATA_W-1:0])};
    end
  endfunction

  // Input word
  wire [`MCF_WORD_INDEX_W-1:0] quarter = {{(`MCF_WORD_INDEX_W - 7) {1'b0}}, 7'd64} << rotated_size;
  reg word_valid_reg;
  reg word_second_reg;
  reg [1:0] word_size_reg;
  reg [8:0] word_index_reg;
  reg [SAMPLE_W-1:0] word_sample0_reg;
  reg [SAMPLE_W-1:0] word_sample1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_valid_reg <= 1'b0;
    end else begin
      word_valid_reg <= rotated_valid;
    end
    word_second_reg  <= rotated_index >= quarter;
    word_size_reg    <= rotated_size;
    word_index_reg   <= rotated_index[8:0];
    word_sample0_reg <= clamp_sample(rotated_data[SAMPLE_W-1:0]);
    word_sample1_reg <= clamp_sample(rotated_data[2*SAMPLE_W-1:SAMPLE_W]);
  end

  // Pair assembly
  reg [SAMPLE_W-1:0] first_sample0_reg;
  reg [SAMPLE_W-1:0] first_sample1_reg;
  reg [SAMPLE_W-1:0] second_sample1_reg;
  reg [8:0] pair_index_reg;
  reg [1:0] pair_size_reg;
  reg pending_reg;

  wire issue_first = word_valid_reg && word_second_reg;
  wire issue_second = pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
    end else begin
      pending_reg <= issue_first;
    end
  end

  always @(posedge clk) begin
    if (word_valid_reg && !word_second_reg) begin
      first_sample0_reg <= word_sample0_reg;
      first_sample1_reg <= word_sample1_reg;
      pair_index_reg    <= word_index_reg;
    end
    if (issue_first) begin
      second_sample1_reg <= word_sample1_reg;
      pair_size_reg <= word_size_reg;
    end
  end

  wire [SAMPLE_W-1:0] operand_a = issue_first ? first_sample0_reg : first_sample1_reg;
  wire [SAMPLE_W-1:0] operand_b = issue_first ? word_sample0_reg : second_sample1_reg;

  // Control through the butterfly
  reg [1:0] issue_valid_reg;
  reg [1:0] issue_size_reg[0:1];
  reg [9:0] issue_position_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 2'b00;
    end else begin
      issue_valid_reg <= {issue_valid_reg[0], issue_first || issue_second};
    end
    issue_size_reg[0] <= issue_first ? word_size_reg : pair_size_reg;
    issue_position_reg[0] <= {pair_index_reg, !issue_first};
    issue_size_reg[1] <= issue_size_reg[0];
    issue_position_reg[1] <= issue_position_reg[0];
  end

  wire [`MCF_BIN_W-1:0] sum_data;
  wire [`MCF_BIN_W-1:0] difference_data;

  mcf_fft_butterfly #(
      .HOLD_DIFFERENCE(0)
  ) u_butterfly (
      .clk       (clk),
      .in_a      ({{`MCF_TAG_W{1'b0}}, operand_a}),
      .in_b      ({{`MCF_TAG_W{1'b0}}, operand_b}),
      .combine   (1'b1),
      .rotate    (1'b0),
      .pass_b    (1'b0),
      .out_data  (sum_data),
      .write_data(difference_data)
  );

  mcf_fft_rotator #(
      .FIRST(1),
      .STAGE(1)
  ) u_rotator (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (issue_valid_reg[1]),
      .in_size     (issue_size_reg[1]),
      .in_position (issue_position_reg[1]),
      .in_data0    (sum_data),
      .in_data1    (difference_data),
      .out_valid   (lane_valid),
      .out_size    (lane_size),
      .out_position(lane_position),
      .out_data0   (lane_data0),
      .out_data1   (lane_data1)
  );

endmodule
