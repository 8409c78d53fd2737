`include "mcf_defs.vh"

// NCO contexts and the per-word phase of the two samples of a feed word.
//
// At a record job's first word we take the pending frequency and form the phase
// at the symbol's start mark from the previous mark, the previous frequency and
// the sample distance between the two marks. The useful part starts CP samples
// later. Both products are formed over two stages while the job's words move
// along, and every job register loads when the job's first word reaches it, so
// back-to-back jobs never disturb each other. An analysis job starts from phase
// zero with the half-bin step for its odd pass and with no rotation for its even
// pass. Phases leave six cycles after the feed word.
module mcf_phase_unit #(
    parameter NUM_CHANNELS  = 16,
    parameter NUM_RETENTION = 4
) (
    input wire clk,
    input wire rst_n,

    // Feed word and its job
    input wire                         feed_valid,
    input wire                         feed_first,
    input wire [`MCF_WORD_INDEX_W-1:0] feed_index,
    // Only the NCO fields of the job are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [       `MCF_JOB_W-1:0] feed_job,
    /* verilator lint_on UNUSEDSIGNAL */

    // Frequency and epoch updates
    input wire                        frequency_write_valid,
    input wire [  `MCF_CHANNEL_W-1:0] frequency_write_channel,
    input wire [`MCF_FREQUENCY_W-1:0] frequency_write_value,
    input wire                        estimate_write_valid,
    input wire [  `MCF_CHANNEL_W-1:0] estimate_write_channel,
    input wire [`MCF_FREQUENCY_W-1:0] estimate_write_value,
    input wire                        estimate_write_raise,
    input wire                        epoch_raise_valid,
    input wire [  `MCF_CHANNEL_W-1:0] epoch_raise_channel,

    // Current frequency and epoch of every channel
    output wire [NUM_CHANNELS*`MCF_FREQUENCY_W-1:0] channel_frequency,
    output wire [    NUM_CHANNELS*`MCF_EPOCH_W-1:0] channel_epoch,

    // Frequency and epoch stamped on the current job, from the second cycle on
    output reg [`MCF_FREQUENCY_W-1:0] stamp_frequency,
    output reg [    `MCF_EPOCH_W-1:0] stamp_epoch,

    // Tracking record job reading its channel's epoch
    output wire                      tracking_start_valid,
    output wire [`MCF_CHANNEL_W-1:0] tracking_start_channel,

    // Phases of samples 0 and 1 of the word fed six cycles earlier
    output reg [`MCF_FREQUENCY_W-1:0] phase_even,
    output reg [`MCF_FREQUENCY_W-1:0] phase_odd
);

  localparam CW = `MCF_CHANNEL_W;
  localparam FW = `MCF_FREQUENCY_W;
  localparam EW = `MCF_EPOCH_W;
  localparam BW = `MCF_RETENTION_ID_W;
  localparam IW = `MCF_WORD_INDEX_W;
  localparam CP_W = 10;
  localparam HALF = FW / 2;

  // Word flags
  reg start_stage1_reg;
  reg start_stage2_reg;
  reg start_stage3_reg;
  reg start_stage4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_stage1_reg <= 1'b0;
      start_stage2_reg <= 1'b0;
      start_stage3_reg <= 1'b0;
      start_stage4_reg <= 1'b0;
    end else begin
      start_stage1_reg <= feed_valid && feed_first;
      start_stage2_reg <= start_stage1_reg;
      start_stage3_reg <= start_stage2_reg;
      start_stage4_reg <= start_stage3_reg;
    end
  end

  // Job capture
  reg            job_record_reg;
  reg            job_tracking_reg;
  reg            job_odd_reg;
  reg            job_copy_reg;
  reg [  BW-1:0] job_buffer_reg;
  reg [  CW-1:0] job_channel_reg;
  reg [     1:0] job_size_reg;
  reg            job_restart_reg;
  reg [CP_W-1:0] job_prefix_reg;
  reg [  FW-1:0] job_start_count_reg;

  always @(posedge clk) begin
    if (feed_valid && feed_first) begin
      job_record_reg      <= feed_job[`MCF_JOB_KIND] == `MCF_KIND_RECORD;
      job_tracking_reg    <= feed_job[`MCF_JOB_TYPE] == `MCF_TYPE_TRACKING;
      job_odd_reg         <= feed_job[`MCF_JOB_PASS] == `MCF_PASS_ODD;
      job_copy_reg        <= feed_job[`MCF_JOB_COPY];
      job_buffer_reg      <= feed_job[`MCF_JOB_BUFFER];
      job_channel_reg     <= feed_job[`MCF_JOB_CHANNEL];
      job_size_reg        <= feed_job[`MCF_JOB_SIZE];
      job_restart_reg     <= feed_job[`MCF_JOB_RESTART];
      job_prefix_reg      <= feed_job[`MCF_JOB_CP];
      job_start_count_reg <= feed_job[`MCF_JOB_START_COUNT];
    end
  end

  // Channel contexts
  reg [FW-1:0] frequency_reg[0:NUM_CHANNELS-1];
  reg [FW-1:0] pending_value_reg[0:NUM_CHANNELS-1];
  reg [NUM_CHANNELS-1:0] pending_reg;
  reg [FW-1:0] mark_phase_reg[0:NUM_CHANNELS-1];
  reg [FW-1:0] mark_count_reg[0:NUM_CHANNELS-1];
  reg [EW-1:0] epoch_reg[0:NUM_CHANNELS-1];
  reg [FW-1:0] buffer_frequency_reg[0:NUM_RETENTION-1];
  reg [EW-1:0] buffer_epoch_reg[0:NUM_RETENTION-1];

  // Context read for the captured job
  reg [FW-1:0] context_frequency;
  reg [FW-1:0] context_pending_value;
  reg context_pending;
  reg [FW-1:0] context_phase;
  reg [FW-1:0] context_count;
  reg [EW-1:0] context_epoch;
  reg [FW-1:0] context_buffer_frequency;
  reg [EW-1:0] context_buffer_epoch;
  integer channel_index;
  integer buffer_index;

  always @(*) begin
    context_frequency = {FW{1'b0}};
    context_pending_value = {FW{1'b0}};
    context_pending = 1'b0;
    context_phase = {FW{1'b0}};
    context_count = {FW{1'b0}};
    context_epoch = {EW{1'b0}};
    for (channel_index = 0; channel_index < NUM_CHANNELS; channel_index = channel_index + 1) begin
      if (job_channel_reg == channel_index[CW-1:0]) begin
        context_frequency = frequency_reg[channel_index];
        context_pending_value = pending_value_reg[channel_index];
        context_pending = pending_reg[channel_index];
        context_phase = mark_phase_reg[channel_index];
        context_count = mark_count_reg[channel_index];
        context_epoch = epoch_reg[channel_index];
      end
    end
    context_buffer_frequency = {FW{1'b0}};
    context_buffer_epoch = {EW{1'b0}};
    for (buffer_index = 0; buffer_index < NUM_RETENTION; buffer_index = buffer_index + 1) begin
      if (job_buffer_reg == buffer_index[BW-1:0]) begin
        context_buffer_frequency = buffer_frequency_reg[buffer_index];
        context_buffer_epoch = buffer_epoch_reg[buffer_index];
      end
    end
  end

  // Job start values
  wire take = start_stage1_reg && job_record_reg;

  assign tracking_start_valid   = take && job_tracking_reg;
  assign tracking_start_channel = job_channel_reg;
  wire [FW-1:0] half_bin_step = {{(FW - 1) {1'b0}}, 1'b1} << (5'd23 - {3'd0, job_size_reg});
  wire [FW-1:0] analysis_frequency = job_odd_reg ? half_bin_step : {FW{1'b0}};
  wire [FW-1:0] record_frequency = context_pending ? context_pending_value : context_frequency;
  wire [FW-1:0] start_frequency = job_record_reg ? record_frequency : analysis_frequency;

  // Context update at a record job's start
  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_context
      wire hit_estimate = estimate_write_valid && estimate_write_channel == channel;
      wire hit_host = frequency_write_valid && frequency_write_channel == channel;
      wire hit_raise = epoch_raise_valid && epoch_raise_channel == channel;
      wire hit_take = take && job_channel_reg == channel;

      // An estimate wins over a host write in the same cycle, and a write in the
      // cycle of a take stays pending for the next record job
      always @(posedge clk) begin
        if (!rst_n) begin
          pending_value_reg[channel] <= {FW{1'b0}};
          pending_reg[channel] <= 1'b0;
        end else if (hit_estimate) begin
          pending_value_reg[channel] <= estimate_write_value;
          pending_reg[channel] <= 1'b1;
        end else if (hit_host) begin
          pending_value_reg[channel] <= frequency_write_value;
          pending_reg[channel] <= 1'b1;
        end else if (hit_take) begin
          pending_reg[channel] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          epoch_reg[channel] <= {EW{1'b0}};
        end else if ((hit_estimate && estimate_write_raise) || hit_raise) begin
          epoch_reg[channel] <= epoch_reg[channel] + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          frequency_reg[channel]  <= {FW{1'b0}};
          mark_count_reg[channel] <= {FW{1'b0}};
        end else if (hit_take) begin
          frequency_reg[channel]  <= record_frequency;
          mark_count_reg[channel] <= job_start_count_reg;
        end
      end

      assign channel_frequency[channel*FW+:FW] = frequency_reg[channel];
      assign channel_epoch[channel*EW+:EW] = epoch_reg[channel];
    end
  endgenerate

  genvar buffer;
  generate
    for (buffer = 0; buffer < NUM_RETENTION; buffer = buffer + 1) begin : g_buffer
      always @(posedge clk) begin
        if (!rst_n) begin
          buffer_frequency_reg[buffer] <= {FW{1'b0}};
          buffer_epoch_reg[buffer] <= {EW{1'b0}};
        end else if (take && job_copy_reg && job_buffer_reg == buffer) begin
          buffer_frequency_reg[buffer] <= record_frequency;
          buffer_epoch_reg[buffer] <= context_epoch;
        end
      end
    end
  endgenerate

  // Stamp
  always @(posedge clk) begin
    if (start_stage1_reg) begin
      stamp_frequency <= job_record_reg ? record_frequency : context_buffer_frequency;
      stamp_epoch     <= job_record_reg ? context_epoch : context_buffer_epoch;
    end
  end

  // Stage 2 job values
  reg [FW-1:0] previous_frequency_reg;
  reg [FW-1:0] distance_reg;
  reg [FW-1:0] previous_phase_reg;
  reg [FW-1:0] frequency_stage2_reg;
  reg [CP_W-1:0] prefix_stage2_reg;
  reg zero_stage2_reg;
  reg record_stage2_reg;
  reg [CW-1:0] channel_stage2_reg;

  always @(posedge clk) begin
    if (start_stage1_reg) begin
      previous_frequency_reg <= context_frequency;
      distance_reg           <= job_start_count_reg - context_count;
      previous_phase_reg     <= context_phase;
      frequency_stage2_reg   <= start_frequency;
      prefix_stage2_reg      <= job_record_reg ? job_prefix_reg : {CP_W{1'b0}};
      zero_stage2_reg        <= !job_record_reg || job_restart_reg;
      record_stage2_reg      <= job_record_reg;
      channel_stage2_reg     <= job_channel_reg;
    end
  end

  // Mark and prefix products, partial products
  reg [FW-1:0] mark_low_reg;
  reg [HALF-1:0] mark_cross_a_reg;
  reg [HALF-1:0] mark_cross_b_reg;
  reg [HALF+CP_W-1:0] prefix_low_reg;
  reg [HALF-1:0] prefix_high_reg;
  reg [FW-1:0] frequency_stage3_reg;
  reg [FW-1:0] previous_phase_stage3_reg;
  reg zero_stage3_reg;
  reg record_stage3_reg;
  reg [CW-1:0] channel_stage3_reg;

  wire [HALF-1:0] prefix_wide = {{(HALF - CP_W) {1'b0}}, prefix_stage2_reg};

  always @(posedge clk) begin
    if (start_stage2_reg) begin
      mark_low_reg <= previous_frequency_reg[HALF-1:0] * distance_reg[HALF-1:0];
      mark_cross_a_reg <= previous_frequency_reg[FW-1:HALF] * distance_reg[HALF-1:0];
      mark_cross_b_reg <= previous_frequency_reg[HALF-1:0] * distance_reg[FW-1:HALF];
      prefix_low_reg <= frequency_stage2_reg[HALF-1:0] * prefix_stage2_reg;
      prefix_high_reg <= frequency_stage2_reg[FW-1:HALF] * prefix_wide;
      frequency_stage3_reg <= frequency_stage2_reg;
      previous_phase_stage3_reg <= previous_phase_reg;
      zero_stage3_reg <= zero_stage2_reg;
      record_stage3_reg <= record_stage2_reg;
      channel_stage3_reg <= channel_stage2_reg;
    end
  end

  // Mark and prefix products, sums
  wire [FW-1:0] prefix_low_wide = {{(HALF - CP_W) {1'b0}}, prefix_low_reg};
  wire [FW-1:0] prefix_high_wide = {prefix_high_reg, {HALF{1'b0}}};

  reg [FW-1:0] mark_product_reg;
  reg [FW-1:0] prefix_product_reg;
  reg [FW-1:0] prefix_frequency_reg;
  reg [FW-1:0] previous_phase_stage4_reg;
  reg zero_stage4_reg;
  reg record_stage4_reg;
  reg [CW-1:0] channel_stage4_reg;

  always @(posedge clk) begin
    if (start_stage3_reg) begin
      mark_product_reg <= mark_low_reg + {mark_cross_a_reg + mark_cross_b_reg, {HALF{1'b0}}};
      prefix_product_reg <= prefix_low_wide + prefix_high_wide;
      prefix_frequency_reg <= prefix_low_wide + prefix_high_wide + frequency_stage3_reg;
      previous_phase_stage4_reg <= previous_phase_stage3_reg;
      zero_stage4_reg <= zero_stage3_reg;
      record_stage4_reg <= record_stage3_reg;
      channel_stage4_reg <= channel_stage3_reg;
    end
  end

  // Mark phase and the phases of useful samples 0 and 1
  wire [FW-1:0] mark_base = zero_stage4_reg ? {FW{1'b0}} : previous_phase_stage4_reg;
  wire [FW-1:0] mark_step = zero_stage4_reg ? {FW{1'b0}} : mark_product_reg;
  wire [FW-1:0] mark_phase = mark_base + mark_step;

  reg  [FW-1:0] start_phase_even_reg;
  reg  [FW-1:0] start_phase_odd_reg;

  always @(posedge clk) begin
    if (start_stage4_reg) begin
      start_phase_even_reg <= mark_base + mark_step + prefix_product_reg;
      start_phase_odd_reg  <= mark_base + mark_step + prefix_frequency_reg;
    end
  end

  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_mark
      always @(posedge clk) begin
        if (!rst_n) begin
          mark_phase_reg[channel] <= {FW{1'b0}};
        end else if (start_stage4_reg && record_stage4_reg && channel_stage4_reg == channel) begin
          mark_phase_reg[channel] <= mark_phase;
        end
      end
    end
  endgenerate

  // Word offset, frequency times the sample number 2 x index, partial products
  reg [IW-1:0] index_stage1_reg;
  reg [IW-1:0] index_stage2_reg;
  reg [HALF+IW:0] word_low_reg;
  reg [HALF-1:0] word_high_reg;

  wire [IW:0] sample_number = {index_stage2_reg, 1'b0};
  wire [HALF-1:0] sample_number_wide = {{(HALF - IW - 1) {1'b0}}, sample_number};

  always @(posedge clk) begin
    index_stage1_reg <= feed_index;
    index_stage2_reg <= index_stage1_reg;
    word_low_reg     <= frequency_stage2_reg[HALF-1:0] * sample_number;
    word_high_reg    <= frequency_stage2_reg[FW-1:HALF] * sample_number_wide;
  end

  // Word offset, sum
  reg [FW-1:0] word_offset_reg;
  reg [FW-1:0] word_offset_delay_reg;

  always @(posedge clk) begin
    word_offset_reg <= {{(HALF - IW - 1) {1'b0}}, word_low_reg} + {word_high_reg, {HALF{1'b0}}};
    word_offset_delay_reg <= word_offset_reg;
  end

  // Word phases
  always @(posedge clk) begin
    phase_even <= start_phase_even_reg + word_offset_delay_reg;
    phase_odd  <= start_phase_odd_reg + word_offset_delay_reg;
  end

endmodule
