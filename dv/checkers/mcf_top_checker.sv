`include "mcf_defs.vh"

// Cover points that need more than one unit: aborts by cause and phase, resizes around jobs
module mcf_top_checker #(
    parameter NUM_CHANNELS  = 16,
    parameter NUM_RETENTION = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                      commit_valid,
    input logic [`MCF_CHANNEL_W-1:0] commit_channel,
    input logic [    `MCF_CFG_W-1:0] commit_config,
    input logic                      apply_valid,
    input logic [`MCF_CHANNEL_W-1:0] apply_channel,
    input logic [  NUM_CHANNELS-1:0] channel_enable,

    input logic [               NUM_RETENTION-1:0] retention_owned,
    input logic [NUM_RETENTION*`MCF_CHANNEL_W-1:0] retention_owner,
    input logic [               NUM_RETENTION-1:0] retention_aborted,
    input logic [                             2:0] acquisition_state[NUM_RETENTION],

    input logic                  feed_valid,
    input logic                  feed_first,
    input logic [`MCF_JOB_W-1:0] feed_job,
    input logic                  result_valid,
    input logic                  result_last,
    input logic [`MCF_JOB_W-1:0] result_job
);

  localparam int CW = `MCF_CHANNEL_W;

  // Assertions start with the first reset, because the simulator may see a
  // clock edge before it with every flop at a random value
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire off = !rst_n || !reset_seen;

  // Committed and applied configuration of every channel
  logic [`MCF_CFG_W-1:0] pending_config[NUM_CHANNELS];
  logic [`MCF_CFG_W-1:0] applied_config[NUM_CHANNELS];

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (!rst_n) begin
        pending_config[channel] <= '0;
        applied_config[channel] <= '0;
      end else begin
        if (commit_valid && int'(commit_channel) == channel) begin
          pending_config[channel] <= commit_config;
        end
        if (apply_valid && int'(apply_channel) == channel) begin
          applied_config[channel] <= pending_config[channel];
        end
      end
    end
  end

  wire [`MCF_CFG_W-1:0] apply_new = pending_config[apply_channel];
  wire [`MCF_CFG_W-1:0] apply_old = applied_config[apply_channel];
  wire disable_accepted = commit_valid && !commit_config[`MCF_CFG_ENABLE];
  wire apply_resize = apply_valid && apply_new[`MCF_CFG_ENABLE] &&
      apply_new[`MCF_CFG_SIZE] != apply_old[`MCF_CFG_SIZE];
  wire apply_mode = apply_valid && apply_new[`MCF_CFG_ENABLE] &&
      apply_new[`MCF_CFG_MODE] != apply_old[`MCF_CFG_MODE];

  // Record jobs of each channel between their first feed word and their last result, and
  // the size of the channel's latest one
  logic [3:0] jobs_in_fft[NUM_CHANNELS];
  logic [1:0] fed_size[NUM_CHANNELS];
  logic resize_hit;
  logic resize_large_hit;

  wire feed_record = feed_valid && feed_first && feed_job[`MCF_JOB_KIND] == `MCF_KIND_RECORD;
  wire result_record = result_valid && result_last && result_job[`MCF_JOB_KIND] == `MCF_KIND_RECORD;
  wire [`MCF_CHANNEL_W-1:0] feed_channel = feed_job[`MCF_JOB_CHANNEL];
  wire [1:0] feed_size = feed_job[`MCF_JOB_SIZE];

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (!rst_n) begin
        jobs_in_fft[channel] <= '0;
      end else begin
        jobs_in_fft[channel] <= jobs_in_fft[channel] +
            4'(feed_record && int'(feed_channel) == channel) -
            4'(result_record && int'(result_job[`MCF_JOB_CHANNEL]) == channel);
      end
    end
    if (feed_record) begin
      fed_size[feed_channel] <= feed_size;
    end
  end

  // A resized channel's first new job enters while its last old one is still in the FFT
  always_ff @(posedge clk) begin
    resize_hit <= feed_record && jobs_in_fft[feed_channel] != '0 &&
        fed_size[feed_channel] != feed_size;
    resize_large_hit <= feed_record && jobs_in_fft[feed_channel] != '0 &&
        fed_size[feed_channel] == `MCF_SIZE_2048 && feed_size == `MCF_SIZE_256;
  end

  // Aborts by cause and by the phase of the attempt
  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_QUEUED = 3'd1;
  localparam logic [2:0] STATE_SEARCHING = 3'd2;
  localparam logic [2:0] STATE_SEARCHED = 3'd3;
  localparam logic [2:0] STATE_ODD_WAIT = 3'd4;
  localparam logic [2:0] STATE_GATHER_WAIT = 3'd5;
  localparam logic [2:0] STATE_GATHERING = 3'd6;
  localparam logic [2:0] STATE_ESTIMATING = 3'd7;

  localparam int CAUSE_DISABLE = 0;
  localparam int CAUSE_RESIZE = 1;
  localparam int CAUSE_MODE = 2;
  localparam int PHASE_ANALYSIS = 0;
  localparam int PHASE_SEARCH = 1;
  localparam int PHASE_ODD_PASS = 2;
  localparam int PHASE_GATHER = 3;
  localparam int PHASE_ESTIMATE = 4;

  logic [NUM_RETENTION-1:0] aborted_before;

  always_ff @(posedge clk) begin
    aborted_before <= rst_n ? retention_aborted : '0;
  end

  logic [2:0] abort_seen[5];

  always_comb begin
    for (int phase = 0; phase < 5; phase++) begin
      abort_seen[phase] = '0;
    end
    for (int buffer = 0; buffer < NUM_RETENTION; buffer++) begin
      logic [CW-1:0] owner;
      logic [2:0] cause;
      int phase;
      owner = retention_owner[buffer*CW+:CW];
      cause = '0;
      // A disable aborts the attempt from its acceptance, two cycles before
      // its apply reaches the buffer, so its phase is taken at the acceptance
      if (retention_owned[buffer] && disable_accepted && commit_channel == owner) begin
        cause[CAUSE_DISABLE] = 1'b1;
      end else if (retention_owned[buffer] && retention_aborted[buffer] && !aborted_before[buffer]) begin
        if (apply_valid && apply_channel == owner) begin
          cause[CAUSE_RESIZE] = apply_resize;
          cause[CAUSE_MODE]   = apply_mode;
        end else begin
          cause[CAUSE_DISABLE] = !channel_enable[owner];
        end
      end
      case (acquisition_state[buffer])
        STATE_IDLE: phase = PHASE_ANALYSIS;
        STATE_QUEUED, STATE_SEARCHING, STATE_SEARCHED: phase = PHASE_SEARCH;
        STATE_ODD_WAIT: phase = PHASE_ODD_PASS;
        STATE_GATHER_WAIT, STATE_GATHERING: phase = PHASE_GATHER;
        default: phase = PHASE_ESTIMATE;
      endcase
      abort_seen[phase] = abort_seen[phase] | cause;
    end
  end

  // Cover points sample registered flags, because a local net of a bound checker
  // is sampled after the clock edge's updates in this simulator
  logic [2:0] abort_hit[5];

  always_ff @(posedge clk) begin
    for (int phase = 0; phase < 5; phase++) begin
      abort_hit[phase] <= abort_seen[phase];
    end
  end

  cover_abort_disable_analysis :
  cover property (@(posedge clk) disable iff (off) abort_hit[PHASE_ANALYSIS][CAUSE_DISABLE]);
  cover_abort_disable_search :
  cover property (@(posedge clk) disable iff (off) abort_hit[PHASE_SEARCH][CAUSE_DISABLE]);
  cover_abort_disable_odd_pass :
  cover property (@(posedge clk) disable iff (off) abort_hit[PHASE_ODD_PASS][CAUSE_DISABLE]);
  cover_abort_disable_gather :
  cover property (@(posedge clk) disable iff (off) abort_hit[PHASE_GATHER][CAUSE_DISABLE]);
  cover_abort_disable_estimate :
  cover property (@(posedge clk) disable iff (off) abort_hit[PHASE_ESTIMATE][CAUSE_DISABLE]);

  cover_abort_resize_analysis :
  cover property (@(posedge clk) disable iff (off) abort_hit[PHASE_ANALYSIS][CAUSE_RESIZE]);
  cover_abort_resize_search :
  cover property (@(posedge clk) disable iff (off) abort_hit[PHASE_SEARCH][CAUSE_RESIZE]);
  cover_abort_resize_odd_pass :
  cover property (@(posedge clk) disable iff (off) abort_hit[PHASE_ODD_PASS][CAUSE_RESIZE]);
  cover_abort_resize_gather :
  cover property (@(posedge clk) disable iff (off) abort_hit[PHASE_GATHER][CAUSE_RESIZE]);
  cover_abort_resize_estimate :
  cover property (@(posedge clk) disable iff (off) abort_hit[PHASE_ESTIMATE][CAUSE_RESIZE]);

  cover_abort_mode_analysis :
  cover property (@(posedge clk) disable iff (off) abort_hit[PHASE_ANALYSIS][CAUSE_MODE]);
  cover_abort_mode_search :
  cover property (@(posedge clk) disable iff (off) abort_hit[PHASE_SEARCH][CAUSE_MODE]);
  cover_abort_mode_odd_pass :
  cover property (@(posedge clk) disable iff (off) abort_hit[PHASE_ODD_PASS][CAUSE_MODE]);
  cover_abort_mode_gather :
  cover property (@(posedge clk) disable iff (off) abort_hit[PHASE_GATHER][CAUSE_MODE]);
  cover_abort_mode_estimate :
  cover property (@(posedge clk) disable iff (off) abort_hit[PHASE_ESTIMATE][CAUSE_MODE]);

  cover_resize_job_in_fft :
  cover property (@(posedge clk) disable iff (off) resize_hit);

  cover_resize_2048_to_256_job_in_fft :
  cover property (@(posedge clk) disable iff (off) resize_large_hit);

endmodule

bind mcf_top mcf_top_checker #(
    .NUM_CHANNELS (NUM_CHANNELS),
    .NUM_RETENTION(NUM_RETENTION)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .commit_valid     (commit_valid),
    .commit_channel   (commit_channel),
    .commit_config    (commit_config),
    .apply_valid      (apply_valid),
    .apply_channel    (apply_channel),
    .channel_enable   (channel_enable),
    .retention_owned  (retention_owned),
    .retention_owner  (retention_owner),
    .retention_aborted(retention_aborted),
    .acquisition_state(u_acquisition.state_reg),
    .feed_valid       (feed_valid),
    .feed_first       (feed_first),
    .feed_job         (feed_job),
    .result_valid     (result_valid),
    .result_last      (result_last),
    .result_job       (result_job)
);
