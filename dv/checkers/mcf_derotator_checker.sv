`include "mcf_defs.vh"

// Assertions on the derotator's feed, output and NCO contexts
module mcf_derotator_checker #(
    parameter NUM_CHANNELS  = 16,
    parameter NUM_RETENTION = 4,
    parameter LATENCY       = 16
) (
    input wire clk,
    input wire rst_n,

    input wire                         feed_valid,
    input wire                         feed_first,
    input wire                         feed_last,
    input wire [`MCF_WORD_INDEX_W-1:0] feed_index,
    input wire [      `MCF_FEED_W-1:0] feed_data,
    input wire [       `MCF_JOB_W-1:0] feed_job,

    input wire                         rotated_valid,
    input wire                         rotated_first,
    input wire                         rotated_last,
    input wire [`MCF_WORD_INDEX_W-1:0] rotated_index,
    input wire [      `MCF_FEED_W-1:0] rotated_data,
    input wire [       `MCF_JOB_W-1:0] rotated_job,

    input wire                        frequency_write_valid,
    input wire [  `MCF_CHANNEL_W-1:0] frequency_write_channel,
    input wire [`MCF_FREQUENCY_W-1:0] frequency_write_value,
    input wire                        estimate_write_valid,
    input wire [  `MCF_CHANNEL_W-1:0] estimate_write_channel,
    input wire [`MCF_FREQUENCY_W-1:0] estimate_write_value,
    input wire                        epoch_raise_valid,
    input wire [  `MCF_CHANNEL_W-1:0] epoch_raise_channel,

    input wire [NUM_CHANNELS*`MCF_FREQUENCY_W-1:0] channel_frequency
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

  localparam FW = `MCF_FREQUENCY_W;
  localparam STAMP_LOW = 93;
  localparam MIN_JOB_WORDS = 128;

  // Cycles since reset, saturating
  reg [5:0] settled_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      settled_reg <= 6'd0;
    end else if (settled_reg != 6'd63) begin
      settled_reg <= settled_reg + 1'b1;
    end
  end

  wire settled = settled_reg > LATENCY;

  // Job framing on the feed
  reg in_job_reg;
  reg [`MCF_WORD_INDEX_W:0] words_reg;
  reg [`MCF_JOB_W-1:0] feed_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_job_reg <= 1'b0;
      words_reg  <= '0;
    end else if (feed_valid) begin
      in_job_reg <= !feed_last;
      words_reg  <= feed_first ? 1 : words_reg + 1'b1;
      if (feed_first) begin
        feed_job_reg <= feed_job;
      end
    end
  end

  wire [`MCF_WORD_INDEX_W:0] job_words = (`MCF_WORD_INDEX_W + 1)'(MIN_JOB_WORDS) <<
      feed_job_reg[`MCF_JOB_SIZE];
  wire [`MCF_WORD_INDEX_W:0] first_words = (`MCF_WORD_INDEX_W + 1)'(MIN_JOB_WORDS) <<
      feed_job[`MCF_JOB_SIZE];

  // Feed framing, where first and last count only with valid
  assert_first_outside_job :
  assert property (@(posedge clk) disable iff (off) feed_valid && feed_first |-> !in_job_reg);

  assert_word_inside_job :
  assert property (@(posedge clk) disable iff (off) feed_valid && !feed_first |-> in_job_reg);

  assert_first_index :
  assert property (@(posedge clk) disable iff (off) feed_valid && feed_first |-> feed_index == 0);

  assert_job_length :
  assert property (@(posedge clk) disable iff (off)
      feed_valid && feed_last && !feed_first |-> words_reg + 1'b1 == job_words);

  assert_job_not_single :
  assert property (@(posedge clk) disable iff (off)
      feed_valid && feed_first |-> !feed_last && first_words >= MIN_JOB_WORDS);

  assert_job_stable :
  assert property (@(posedge clk) disable iff (off)
      feed_valid && !feed_first && in_job_reg |-> feed_job == feed_job_reg);

  assert_job_channel :
  assert property (@(posedge clk) disable iff (off)
      feed_valid && feed_first |-> int'(feed_job[`MCF_JOB_CHANNEL]) < NUM_CHANNELS);

  assert_job_buffer :
  assert property (@(posedge clk) disable iff (off)
      feed_valid && feed_first &&
      (feed_job[`MCF_JOB_KIND] == `MCF_KIND_ANALYSIS || feed_job[`MCF_JOB_COPY]) |->
      int'(feed_job[`MCF_JOB_BUFFER]) < NUM_RETENTION);

  assert_write_channels :
  assert property (@(posedge clk) disable iff (off)
      (frequency_write_valid |-> int'(frequency_write_channel) < NUM_CHANNELS) and
      (estimate_write_valid |-> int'(estimate_write_channel) < NUM_CHANNELS) and
      (epoch_raise_valid |-> int'(epoch_raise_channel) < NUM_CHANNELS));

  // Fixed latency
  assert_latency_valid :
  assert property (@(posedge clk) disable iff (off) settled |-> rotated_valid == $past(
      feed_valid, LATENCY
  ));

  assert_latency_flags :
  assert property (@(posedge clk) disable iff (off)
      settled && rotated_valid |->
      rotated_first == $past(
      feed_first, LATENCY
  ) && rotated_last == $past(
      feed_last, LATENCY
  ) && rotated_index == $past(
      feed_index, LATENCY
  ));

  assert_latency_job :
  assert property (@(posedge clk) disable iff (off)
      settled && rotated_valid |-> rotated_job[STAMP_LOW-1:0] == $past(
      feed_job[STAMP_LOW-1:0], LATENCY
  ));

  // Even analysis pass is exact
  assert_even_pass :
  assert property (@(posedge clk) disable iff (off)
      settled && rotated_valid && rotated_job[`MCF_JOB_KIND] == `MCF_KIND_ANALYSIS &&
      rotated_job[`MCF_JOB_PASS] == `MCF_PASS_EVEN |-> rotated_data == $past(
      feed_data, LATENCY
  ));

  // Record stamp is the channel's frequency in use
  wire [FW-1:0] rotated_channel_frequency = channel_frequency[rotated_job[`MCF_JOB_CHANNEL]*FW+:FW];

  assert_record_stamp :
  assert property (@(posedge clk) disable iff (off)
      rotated_valid && rotated_first && rotated_job[`MCF_JOB_KIND] == `MCF_KIND_RECORD |->
      rotated_job[`MCF_JOB_FREQUENCY] == rotated_channel_frequency);

  // Frequency in use changes only at a record job's start
  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_channel
      wire record_start = feed_valid && feed_first &&
          feed_job[`MCF_JOB_KIND] == `MCF_KIND_RECORD && feed_job[`MCF_JOB_CHANNEL] == channel;

      reg [1:0] record_start_reg;
      reg [FW-1:0] frequency_reg;

      always @(posedge clk) begin
        record_start_reg <= {record_start_reg[0], record_start};
        frequency_reg <= channel_frequency[channel*FW+:FW];
      end

      assert_frequency_at_boundary :
      assert property (@(posedge clk) disable iff (off)
          settled && channel_frequency[channel*FW+:FW] != frequency_reg |-> record_start_reg[1]);
    end
  endgenerate

  // Output flags
  assert_rotated_flags :
  assert property (@(posedge clk) disable iff (off)
      (rotated_first || rotated_last) |-> rotated_valid);

  cover_back_to_back :
  cover property (@(posedge clk) disable iff (off)
      rotated_valid && rotated_last ##1 rotated_valid && rotated_first);

  cover_odd_pass :
  cover property (@(posedge clk) disable iff (off)
      rotated_valid && rotated_job[`MCF_JOB_KIND] == `MCF_KIND_ANALYSIS &&
      rotated_job[`MCF_JOB_PASS] == `MCF_PASS_ODD);

endmodule

bind mcf_derotator mcf_derotator_checker #(
    .NUM_CHANNELS (NUM_CHANNELS),
    .NUM_RETENTION(NUM_RETENTION),
    .LATENCY      (LATENCY)
) u_checker (.*);
