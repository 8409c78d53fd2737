`include "mcf_defs.vh"

// Assertions of one FFT stage: no collisions, and butterflies pair words of one job
module mcf_fft_stage_checker #(
    parameter STAGE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic       in_valid,
    input logic [1:0] in_size,
    input logic [9:0] in_position,
    input logic       bypass,
    input logic       combine,
    input logic       line_valid,
    input logic [1:0] line_size,
    input logic [9:0] line_position,

    input logic                  out_valid,
    input logic [`MCF_BIN_W-1:0] out_data0,
    input logic [`MCF_BIN_W-1:0] out_data1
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

  localparam logic [9:0] DELAY = 10'd512 >> STAGE;
  wire [9:0] last_position = 10'h3ff >> (2'd3 - in_size);

  // A skipping job never meets data still leaving the line.
  no_collision :
  assert property (@(posedge clk) disable iff (off) bypass |-> !line_valid);

  pair_of_one_job :
  assert property (@(posedge clk) disable iff (off)
      combine |-> line_valid && line_size == in_size && line_position == in_position - DELAY);

  job_contiguous :
  assert property (@(posedge clk) disable iff (off)
      in_valid && in_position != last_position |=> in_valid && in_position == $past(
      in_position
  ) + 1'b1);

  // Invalid words leave as zero, so no unknown line content reaches the next
  // unit. The butterfly registers are not reset, so the check waits two
  // cycles after reset. The last stage is left out because its held
  // difference can stay on the output of an invalid word (a known value).
  logic [1:0] settle_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_reg <= 2'd0;
    end else if (settle_reg != 2'd2) begin
      settle_reg <= settle_reg + 2'd1;
    end
  end

  if (DELAY > 10'd1) begin : g_invalid_zero
    invalid_word_zero :
    assert property (@(posedge clk) disable iff (off)
        settle_reg == 2'd2 && !out_valid |-> out_data0 == '0 && out_data1 == '0);
  end

endmodule

bind mcf_fft_stage mcf_fft_stage_checker #(.STAGE(STAGE)) u_checker (.*);
