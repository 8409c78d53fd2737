`include "mcf_defs.vh"

// Derotator: one NCO context per channel, two samples a cycle.
//
// Record samples are multiplied by exp(-j phase), where the phase continues
// across prefixes and the gaps between start marks, then scaled by 2^shift and
// rounded to 18 bits. The odd analysis pass applies the half-bin shift
// exp(-j pi n / N) and the even pass goes through unchanged. Every feed word
// leaves exactly LATENCY cycles later, with its flags, index and a job that is
// stamped with the frequency and epoch used.
module mcf_derotator #(
    parameter NUM_CHANNELS  = 16,
    parameter NUM_RETENTION = 4
) (
    input wire clk,
    input wire rst_n,

    // Feed from the scheduler
    input wire                         feed_valid,
    input wire                         feed_first,
    input wire                         feed_last,
    input wire [`MCF_WORD_INDEX_W-1:0] feed_index,
    input wire [      `MCF_FEED_W-1:0] feed_data,
    input wire [       `MCF_JOB_W-1:0] feed_job,

    // Derotated words to the FFT and the retention buffers
    output wire                         rotated_valid,
    output wire                         rotated_first,
    output wire                         rotated_last,
    output wire [`MCF_WORD_INDEX_W-1:0] rotated_index,
    output wire [      `MCF_FEED_W-1:0] rotated_data,
    output reg  [       `MCF_JOB_W-1:0] rotated_job,

    // Frequency writes and epoch raises
    input wire                        frequency_write_valid,
    input wire [  `MCF_CHANNEL_W-1:0] frequency_write_channel,
    input wire [`MCF_FREQUENCY_W-1:0] frequency_write_value,
    input wire                        estimate_write_valid,
    input wire [  `MCF_CHANNEL_W-1:0] estimate_write_channel,
    input wire [`MCF_FREQUENCY_W-1:0] estimate_write_value,
    input wire                        estimate_write_raise,
    input wire                        epoch_raise_valid,
    input wire [  `MCF_CHANNEL_W-1:0] epoch_raise_channel,

    output wire [NUM_CHANNELS*`MCF_FREQUENCY_W-1:0] channel_frequency,
    output wire [    NUM_CHANNELS*`MCF_EPOCH_W-1:0] channel_epoch,

    // Tracking record job reading its channel's epoch
    output wire                      tracking_start_valid,
    output wire [`MCF_CHANNEL_W-1:0] tracking_start_channel
);

  // Stage numbers count cycles after the feed word
  localparam PHASE_STAGE = 6;
  localparam ROTATE_STAGE = 11;
  localparam LATENCY = 16;

  localparam IW = `MCF_WORD_INDEX_W;
  localparam SW = `MCF_SAMPLE_W;
  localparam FW = `MCF_FEED_W;
  localparam INW = `MCF_IN_SAMPLE_W;
  localparam STAMP_LOW = 93;
  localparam COSINE_W = 19;

  // Input samples in the 18-bit format
  function [SW-1:0] widen;
    input [2*INW-1:0] raw;
    begin
      widen = {{2{raw[2*INW-1]}}, raw[2*INW-1:INW], {2{raw[INW-1]}}, raw[INW-1:0]};
    end
  endfunction

  wire feed_record = feed_job[`MCF_JOB_KIND] == `MCF_KIND_RECORD;
  wire [FW-1:0] feed_samples = feed_record ? {widen(
      feed_data[2*2*INW-1:2*INW]
  ), widen(
      feed_data[2*INW-1:0]
  )} : feed_data;
  wire [3:0] feed_shift = feed_record ? feed_job[`MCF_JOB_SHIFT] : 4'd0;
  wire feed_identity = !feed_record && feed_job[`MCF_JOB_PASS] == `MCF_PASS_EVEN;

  // Word flags
  reg [LATENCY:1] valid_line_reg;
  reg [LATENCY:1] first_line_reg;
  reg [LATENCY:1] last_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_line_reg <= {LATENCY{1'b0}};
      first_line_reg <= {LATENCY{1'b0}};
      last_line_reg  <= {LATENCY{1'b0}};
    end else begin
      valid_line_reg <= {valid_line_reg[LATENCY-1:1], feed_valid};
      first_line_reg <= {first_line_reg[LATENCY-1:1], feed_valid && feed_first};
      last_line_reg  <= {last_line_reg[LATENCY-1:1], feed_valid && feed_last};
    end
  end

  // Word data lines
  reg [IW-1:0] index_line_reg[1:LATENCY];
  reg [FW-1:0] sample_line_reg[1:ROTATE_STAGE];
  reg [3:0] shift_line_reg[1:ROTATE_STAGE];
  reg [PHASE_STAGE:1] identity_line_reg;
  integer stage;

  always @(posedge clk) begin
    index_line_reg[1]  <= feed_index;
    sample_line_reg[1] <= feed_samples;
    shift_line_reg[1]  <= feed_shift;
    identity_line_reg  <= {identity_line_reg[PHASE_STAGE-1:1], feed_identity};
    for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
      index_line_reg[stage] <= index_line_reg[stage-1];
    end
    for (stage = 2; stage <= ROTATE_STAGE; stage = stage + 1) begin
      sample_line_reg[stage] <= sample_line_reg[stage-1];
      shift_line_reg[stage]  <= shift_line_reg[stage-1];
    end
  end

  // Job of the words in flight
  reg [STAMP_LOW-1:0] job_hold_reg;

  always @(posedge clk) begin
    if (feed_valid && feed_first) begin
      job_hold_reg <= feed_job[STAMP_LOW-1:0];
    end
  end

  // Phases
  wire [`MCF_FREQUENCY_W-1:0] stamp_frequency;
  wire [    `MCF_EPOCH_W-1:0] stamp_epoch;
  wire [`MCF_FREQUENCY_W-1:0] phase_even;
  wire [`MCF_FREQUENCY_W-1:0] phase_odd;

  mcf_phase_unit #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .NUM_RETENTION(NUM_RETENTION)
  ) u_phase_unit (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .feed_valid             (feed_valid),
      .feed_first             (feed_first),
      .feed_index             (feed_index),
      .feed_job               (feed_job),
      .frequency_write_valid  (frequency_write_valid),
      .frequency_write_channel(frequency_write_channel),
      .frequency_write_value  (frequency_write_value),
      .estimate_write_valid   (estimate_write_valid),
      .estimate_write_channel (estimate_write_channel),
      .estimate_write_value   (estimate_write_value),
      .estimate_write_raise   (estimate_write_raise),
      .epoch_raise_valid      (epoch_raise_valid),
      .epoch_raise_channel    (epoch_raise_channel),
      .channel_frequency      (channel_frequency),
      .channel_epoch          (channel_epoch),
      .stamp_frequency        (stamp_frequency),
      .stamp_epoch            (stamp_epoch),
      .tracking_start_valid   (tracking_start_valid),
      .tracking_start_channel (tracking_start_channel),
      .phase_even             (phase_even),
      .phase_odd              (phase_odd)
  );

  // Cosine and sine per sample
  wire signed [COSINE_W-1:0] cosine_even;
  wire signed [COSINE_W-1:0] sine_even;
  wire signed [COSINE_W-1:0] cosine_odd;
  wire signed [COSINE_W-1:0] sine_odd;

  mcf_nco #(
      .COSINE_W(COSINE_W)
  ) u_nco_even (
      .clk     (clk),
      .phase   (phase_even),
      .identity(identity_line_reg[PHASE_STAGE]),
      .cosine  (cosine_even),
      .sine    (sine_even)
  );

  mcf_nco #(
      .COSINE_W(COSINE_W)
  ) u_nco_odd (
      .clk     (clk),
      .phase   (phase_odd),
      .identity(identity_line_reg[PHASE_STAGE]),
      .cosine  (cosine_odd),
      .sine    (sine_odd)
  );

  // Rotation, shift and rounding
  wire [SW-1:0] rotated_even;
  wire [SW-1:0] rotated_odd;

  mcf_rotator #(
      .COSINE_W(COSINE_W)
  ) u_rotator_even (
      .clk    (clk),
      .sample (sample_line_reg[ROTATE_STAGE][SW-1:0]),
      .cosine (cosine_even),
      .sine   (sine_even),
      .shift  (shift_line_reg[ROTATE_STAGE]),
      .rotated(rotated_even)
  );

  mcf_rotator #(
      .COSINE_W(COSINE_W)
  ) u_rotator_odd (
      .clk    (clk),
      .sample (sample_line_reg[ROTATE_STAGE][FW-1:SW]),
      .cosine (cosine_odd),
      .sine   (sine_odd),
      .shift  (shift_line_reg[ROTATE_STAGE]),
      .rotated(rotated_odd)
  );

  // Output
  always @(posedge clk) begin
    if (valid_line_reg[LATENCY-1] && first_line_reg[LATENCY-1]) begin
      rotated_job <= {stamp_frequency, stamp_epoch, job_hold_reg};
    end
  end

  assign rotated_valid = valid_line_reg[LATENCY];
  assign rotated_first = first_line_reg[LATENCY];
  assign rotated_last  = last_line_reg[LATENCY];
  assign rotated_index = index_line_reg[LATENCY];
  assign rotated_data  = {rotated_odd, rotated_even};

endmodule
