`include "mcf_defs.vh"

// Tracking loop: channel states, PI loop filter and lock decisions for every
// channel, with the contexts in flops. Estimates wait in a four-entry queue
// for one sequential datapath. Each estimate is decided once, in the commit
// step nine cycles after it leaves the queue (ten after it reaches an idle
// loop), against the generation, epoch and state of that cycle, and its NCO
// write, RESULT 2, lock counts and state change all follow that decision.
module mcf_track_loop #(
    parameter NUM_CHANNELS = 16
) (
    input wire clk,
    input wire rst_n,

    // Applied configuration
    input wire                      apply_valid,
    input wire [`MCF_CHANNEL_W-1:0] apply_channel,
    input wire [  NUM_CHANNELS-1:0] channel_enable,
    input wire [  NUM_CHANNELS-1:0] channel_mode,

    input wire [NUM_CHANNELS*`MCF_TRK_CFG_W-1:0] tracking_config,
    input wire [NUM_CHANNELS*`MCF_GENERATION_W-1:0] channel_generation,
    input wire [NUM_CHANNELS*`MCF_EPOCH_W-1:0] channel_epoch,

    // Acceptance of a commit that disables a channel, and the channels whose
    // disable is accepted but not yet applied
    input  wire                      disable_valid,
    input  wire [`MCF_CHANNEL_W-1:0] disable_channel,
    output wire [  NUM_CHANNELS-1:0] channel_disabling,

    // Oldest captured record of each channel marked stale, and the decisions
    // that take it
    input  wire [  NUM_CHANNELS-1:0] oldest_stale_generation,
    input  wire [  NUM_CHANNELS-1:0] oldest_stale_epoch,
    output wire                      decision_valid,
    output wire [`MCF_CHANNEL_W-1:0] decision_channel,

    // Acquisition write-back
    input wire                        acquired_valid,
    input wire [  `MCF_CHANNEL_W-1:0] acquired_channel,
    input wire [`MCF_FREQUENCY_W-1:0] acquired_frequency,

    // Estimates, tracking ones only
    input wire                             est_valid,
    input wire                             est_source,
    // The record's generation and epoch are compared, its size and
    // frequency used, and the spare top bits ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        [`MCF_EST_TAG_W-1:0] est_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire signed [  `MCF_DELTA_W-1:0] est_delta,
    input wire                             est_empty,
    input wire                             est_neighbor_above,
    input wire        [   `MCF_PEAK_W-1:0] est_peak_max,

    // NCO writes
    output reg                        estimate_write_valid,
    output reg [  `MCF_CHANNEL_W-1:0] estimate_write_channel,
    output reg [`MCF_FREQUENCY_W-1:0] estimate_write_value,
    output reg                        estimate_write_raise,

    output wire [NUM_CHANNELS-1:0] channel_acquiring,
    output wire [NUM_CHANNELS*`MCF_STATE_W-1:0] channel_state,

    // RESULT 2 and events
    output reg                      error_write_valid,
    output reg [`MCF_CHANNEL_W-1:0] error_write_channel,
    output reg [              31:0] error_write_value,
    output reg                      stale_epoch_valid,
    output reg [`MCF_CHANNEL_W-1:0] stale_epoch_channel,
    output reg                      stale_generation_valid,
    output reg [`MCF_CHANNEL_W-1:0] stale_generation_channel,
    output reg                      lock_loss_valid,
    output reg [`MCF_CHANNEL_W-1:0] lock_loss_channel
);

  localparam CW = `MCF_CHANNEL_W;
  localparam FW = `MCF_FREQUENCY_W;
  localparam SW = `MCF_STATE_W;
  localparam GW = `MCF_GENERATION_W;
  localparam EW = `MCF_EPOCH_W;
  localparam DW = `MCF_DELTA_W;
  localparam PW = `MCF_PEAK_W;
  localparam RUN_W = 4;
  localparam LIMIT_W = 24;
  localparam GAIN_W = 16;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_POINTER_W = 2;
  localparam QUEUE_COUNT_W = 3;

  // Datapath steps, one-hot
  localparam STEPS = 8;
  localparam STEP_CONTEXT = 0;
  localparam STEP_SUM = 1;
  localparam STEP_ERROR = 2;
  localparam STEP_PRODUCT = 3;
  localparam STEP_TERM = 4;
  localparam STEP_INTEGRAL = 5;
  localparam STEP_OUTPUT = 6;
  localparam STEP_COMMIT = 7;

  // Channel contexts
  reg [SW-1:0] state_reg[0:NUM_CHANNELS-1];
  reg [FW-1:0] integral_reg[0:NUM_CHANNELS-1];
  reg [FW-1:0] output_reg[0:NUM_CHANNELS-1];
  reg [RUN_W-1:0] small_run_reg[0:NUM_CHANNELS-1];
  reg [RUN_W-1:0] large_run_reg[0:NUM_CHANNELS-1];

  // State as seen outside. A channel that is not enabled and automatic is
  // host-tuned, and one that has just become so is acquiring.
  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_state
      wire automatic_mode = channel_enable[channel] && channel_mode[channel] == `MCF_MODE_AUTO;
      assign channel_state[channel*SW+:SW] = !automatic_mode ? `MCF_STATE_HOST :
          (state_reg[channel] == `MCF_STATE_HOST) ? `MCF_STATE_ACQUIRE : state_reg[channel];
      assign channel_acquiring[channel] = channel_state[channel*SW+:SW] == `MCF_STATE_ACQUIRE;
    end
  endgenerate

  function tracking_state;
    input [SW-1:0] state;
    begin
      tracking_state = state == `MCF_STATE_TRACK || state == `MCF_STATE_LOCKED;
    end
  endfunction

  // A disable aborts an attempt from its acceptance on, but its apply reaches
  // us two cycles later. Until then the channel is marked as disabling here.
  reg disable_reg;
  reg [CW-1:0] disable_channel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      disable_reg <= 1'b0;
    end else begin
      disable_reg <= disable_valid;
    end
  end

  always @(posedge clk) begin
    disable_channel_reg <= disable_channel;
  end

  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_disabling
      assign channel_disabling[channel] = (disable_valid && disable_channel == channel) ||
          (disable_reg && disable_channel_reg == channel);
    end
  endgenerate

  // Write-back lookup
  wire est_tracking = est_valid && est_source;
  reg [SW-1:0] writeback_state;
  reg writeback_disabling;
  integer lookup_index;

  always @(*) begin
    writeback_state = `MCF_STATE_HOST;
    writeback_disabling = 1'b0;
    for (lookup_index = 0; lookup_index < NUM_CHANNELS; lookup_index = lookup_index + 1) begin
      if (acquired_channel == lookup_index[CW-1:0]) begin
        writeback_state = channel_state[lookup_index*SW+:SW];
        writeback_disabling = channel_disabling[lookup_index];
      end
    end
  end

  // A write-back that meets an apply of its channel, or a disable of it that
  // is accepted but not yet applied, is dropped, as both abort the attempt.
  wire writeback_accept = acquired_valid && writeback_state != `MCF_STATE_HOST &&
      !writeback_disabling && !(apply_valid && apply_channel == acquired_channel);

  // Epoch raises of applies. The derotator shows an apply's raise two cycles
  // after the apply, while generation, enable and mode change with it, so we
  // keep the raise in flight here to see the whole apply at once.
  reg [NUM_CHANNELS-1:0] enable_before_reg;
  reg [NUM_CHANNELS-1:0] mode_before_reg;
  reg apply_raise_reg;
  reg [CW-1:0] apply_raise_channel_reg;
  reg apply_enable_before;
  reg apply_mode_before;
  reg apply_enable_now;
  reg apply_mode_now;
  integer apply_index;

  always @(*) begin
    apply_enable_before = 1'b0;
    apply_mode_before = `MCF_MODE_HOST;
    apply_enable_now = 1'b0;
    apply_mode_now = `MCF_MODE_HOST;
    for (apply_index = 0; apply_index < NUM_CHANNELS; apply_index = apply_index + 1) begin
      if (apply_channel == apply_index[CW-1:0]) begin
        apply_enable_before = enable_before_reg[apply_index];
        apply_mode_before = mode_before_reg[apply_index];
        apply_enable_now = channel_enable[apply_index];
        apply_mode_now = channel_mode[apply_index];
      end
    end
  end

  wire apply_raise = apply_valid &&
      (apply_mode_now != apply_mode_before || (apply_enable_now && !apply_enable_before));

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_before_reg <= {NUM_CHANNELS{1'b0}};
      mode_before_reg   <= {NUM_CHANNELS{`MCF_MODE_HOST}};
      apply_raise_reg   <= 1'b0;
    end else begin
      enable_before_reg <= channel_enable;
      mode_before_reg   <= channel_mode;
      apply_raise_reg   <= apply_raise;
    end
  end

  always @(posedge clk) begin
    apply_raise_channel_reg <= apply_channel;
  end

  // Datapath state
  reg [STEPS-1:0] step_reg;
  reg [CW-1:0] op_channel_reg;
  reg decision_loss_reg;
  wire busy = |step_reg;
  wire commit_fire = step_reg[STEP_COMMIT] && !acquired_valid;

  // Estimate queue
  reg [CW-1:0] queue_channel_reg[0:QUEUE_DEPTH-1];
  reg [1:0] queue_size_reg[0:QUEUE_DEPTH-1];
  reg [FW-1:0] queue_frequency_reg[0:QUEUE_DEPTH-1];
  reg [DW-1:0] queue_delta_reg[0:QUEUE_DEPTH-1];
  reg [PW-1:0] queue_peak_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_empty_reg;
  reg [QUEUE_DEPTH-1:0] queue_neighbor_reg;
  reg [GW-1:0] queue_generation_reg[0:QUEUE_DEPTH-1];
  reg [EW-1:0] queue_epoch_reg[0:QUEUE_DEPTH-1];
  reg [QUEUE_POINTER_W-1:0] queue_write_reg;
  reg [QUEUE_POINTER_W-1:0] queue_read_reg;
  reg [QUEUE_COUNT_W-1:0] queue_count_reg;

  wire queue_full = queue_count_reg == QUEUE_DEPTH[QUEUE_COUNT_W-1:0];
  wire queue_push = est_tracking && !queue_full;
  // An estimate that finds the queue full is lost, which the bound checker flags
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_overflow = est_tracking && queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire queue_pop = queue_count_reg != {QUEUE_COUNT_W{1'b0}} && !busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_write_reg <= {QUEUE_POINTER_W{1'b0}};
      queue_read_reg  <= {QUEUE_POINTER_W{1'b0}};
      queue_count_reg <= {QUEUE_COUNT_W{1'b0}};
    end else begin
      if (queue_push) begin
        queue_write_reg <= queue_write_reg + 1'b1;
      end
      if (queue_pop) begin
        queue_read_reg <= queue_read_reg + 1'b1;
      end
      queue_count_reg <= queue_count_reg + {{(QUEUE_COUNT_W - 1) {1'b0}}, queue_push} -
          {{(QUEUE_COUNT_W - 1) {1'b0}}, queue_pop};
    end
  end

  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      if (queue_push && queue_write_reg == entry[QUEUE_POINTER_W-1:0]) begin
        queue_channel_reg[entry]    <= est_tag[`MCF_TRK_TAG_CHANNEL];
        queue_size_reg[entry]       <= est_tag[`MCF_TRK_TAG_SIZE];
        queue_generation_reg[entry] <= est_tag[`MCF_TRK_TAG_GENERATION];
        queue_epoch_reg[entry]      <= est_tag[`MCF_TRK_TAG_EPOCH];
        queue_frequency_reg[entry]  <= est_tag[`MCF_TRK_TAG_FREQUENCY];
        queue_delta_reg[entry]      <= est_delta;
        queue_peak_reg[entry]       <= est_peak_max;
        queue_empty_reg[entry]      <= est_empty;
        queue_neighbor_reg[entry]   <= est_neighbor_above;
      end
    end
  end

  // Steps
  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= {STEPS{1'b0}};
    end else if (queue_pop) begin
      step_reg <= {{(STEPS - 1) {1'b0}}, 1'b1};
    end else if (step_reg[STEP_COMMIT]) begin
      if (commit_fire) begin
        step_reg <= {STEPS{1'b0}};
      end
    end else begin
      step_reg <= step_reg << 1;
    end
  end

  // Estimate taken from the queue
  reg [1:0] op_size_reg;
  reg [FW-1:0] op_frequency_reg;
  reg signed [DW-1:0] op_delta_reg;
  reg [PW-1:0] op_peak_reg;
  reg [GW-1:0] op_generation_reg;
  reg [EW-1:0] op_epoch_reg;
  reg op_empty_reg;
  reg op_neighbor_reg;

  always @(posedge clk) begin
    if (queue_pop) begin
      op_channel_reg    <= queue_channel_reg[queue_read_reg];
      op_size_reg       <= queue_size_reg[queue_read_reg];
      op_generation_reg <= queue_generation_reg[queue_read_reg];
      op_epoch_reg      <= queue_epoch_reg[queue_read_reg];
      op_frequency_reg  <= queue_frequency_reg[queue_read_reg];
      op_delta_reg      <= queue_delta_reg[queue_read_reg];
      op_peak_reg       <= queue_peak_reg[queue_read_reg];
      op_empty_reg      <= queue_empty_reg[queue_read_reg];
      op_neighbor_reg   <= queue_neighbor_reg[queue_read_reg];
    end
  end

  // Context and settings of the estimate's channel
  reg [SW-1:0] context_state;
  reg [GW-1:0] context_generation;
  reg [EW-1:0] context_epoch;
  reg context_stale_generation;
  reg context_stale_epoch;
  reg [FW-1:0] context_integral;
  reg [FW-1:0] context_output;
  reg [RUN_W-1:0] context_small_run;
  reg [RUN_W-1:0] context_large_run;
  // The pilot count in the settings belongs to the capture
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`MCF_TRK_CFG_W-1:0] context_config;
  /* verilator lint_on UNUSEDSIGNAL */
  integer context_index;

  always @(*) begin
    context_state = `MCF_STATE_HOST;
    context_generation = {GW{1'b0}};
    context_epoch = {EW{1'b0}};
    context_stale_generation = 1'b0;
    context_stale_epoch = 1'b0;
    context_integral = {FW{1'b0}};
    context_output = {FW{1'b0}};
    context_small_run = {RUN_W{1'b0}};
    context_large_run = {RUN_W{1'b0}};
    context_config = {`MCF_TRK_CFG_W{1'b0}};
    for (context_index = 0; context_index < NUM_CHANNELS; context_index = context_index + 1) begin
      if (op_channel_reg == context_index[CW-1:0]) begin
        context_state = channel_state[context_index*SW+:SW];
        context_generation = channel_generation[context_index*GW+:GW];
        context_epoch = channel_epoch[context_index*EW+:EW];
        context_stale_generation = oldest_stale_generation[context_index];
        context_stale_epoch = oldest_stale_epoch[context_index];
        context_integral = integral_reg[context_index];
        context_output = output_reg[context_index];
        context_small_run = small_run_reg[context_index];
        context_large_run = large_run_reg[context_index];
        context_config = tracking_config[context_index*`MCF_TRK_CFG_W+:`MCF_TRK_CFG_W];
      end
    end
  end

  // Step 1: context, settings, and E = delta_f x 2^(7 - c)
  reg [SW-1:0] state_step_reg;
  reg [FW-1:0] integral_step_reg;
  reg [FW-1:0] output_step_reg;
  reg [RUN_W-1:0] small_run_step_reg;
  reg [RUN_W-1:0] large_run_step_reg;
  reg [GAIN_W-1:0] proportional_gain_reg;
  reg [GAIN_W-1:0] integral_gain_reg;
  reg [RUN_W-1:0] lock_count_reg;
  reg [RUN_W-1:0] loss_count_reg;
  reg [GAIN_W-1:0] small_setting_reg;
  reg [GAIN_W-1:0] large_setting_reg;
  reg [GAIN_W-1:0] floor_setting_reg;
  reg [FW-1:0] offset_word_reg;

  wire [FW-1:0] delta_wide = {{(FW - DW) {op_delta_reg[DW-1]}}, op_delta_reg};

  always @(posedge clk) begin
    if (step_reg[STEP_CONTEXT]) begin
      state_step_reg        <= context_state;
      integral_step_reg     <= context_integral;
      output_step_reg       <= context_output;
      small_run_step_reg    <= context_small_run;
      large_run_step_reg    <= context_large_run;
      proportional_gain_reg <= context_config[`MCF_TRK_CFG_KP];
      integral_gain_reg     <= context_config[`MCF_TRK_CFG_KI];
      lock_count_reg        <= context_config[`MCF_TRK_CFG_LOCK_COUNT];
      loss_count_reg        <= context_config[`MCF_TRK_CFG_LOSS_COUNT];
      small_setting_reg     <= context_config[`MCF_TRK_CFG_SMALL];
      large_setting_reg     <= context_config[`MCF_TRK_CFG_LARGE];
      floor_setting_reg     <= context_config[`MCF_TRK_CFG_FLOOR];
      offset_word_reg       <= delta_wide << (3'd7 - {1'b0, op_size_reg});
    end
  end

  // Step 2: f_j + E, limits in frequency words, and the magnitude floor
  reg [FW-1:0] sum_reg;
  reg [LIMIT_W-1:0] small_limit_reg;
  reg [LIMIT_W-1:0] large_limit_reg;
  reg floor_low_reg;

  wire [LIMIT_W-1:0] small_wide = {{(LIMIT_W - GAIN_W) {1'b0}}, small_setting_reg};
  wire [LIMIT_W-1:0] large_wide = {{(LIMIT_W - GAIN_W) {1'b0}}, large_setting_reg};
  wire [PW-1:0] floor_magnitude = {{(PW - GAIN_W - 4) {1'b0}}, floor_setting_reg, 4'd0};

  always @(posedge clk) begin
    if (step_reg[STEP_SUM]) begin
      sum_reg         <= op_frequency_reg + offset_word_reg;
      small_limit_reg <= small_wide << (4'd8 - {2'd0, op_size_reg});
      large_limit_reg <= large_wide << (4'd8 - {2'd0, op_size_reg});
      floor_low_reg   <= op_peak_reg < floor_magnitude;
    end
  end

  // Step 3: eps = f_j + E - F, and the negative limits
  wire signed [  FW:0] small_bound = {{(FW + 1 - LIMIT_W) {1'b0}}, small_limit_reg};
  wire signed [  FW:0] large_bound = {{(FW + 1 - LIMIT_W) {1'b0}}, large_limit_reg};

  reg signed  [FW-1:0] error_reg;
  reg signed  [  FW:0] small_negative_reg;
  reg signed  [  FW:0] large_negative_reg;

  always @(posedge clk) begin
    if (step_reg[STEP_ERROR]) begin
      error_reg          <= sum_reg - output_step_reg;
      small_negative_reg <= -small_bound;
      large_negative_reg <= -large_bound;
    end
  end

  // Step 4: error classes, RESULT 2 and the partial products of both gains
  wire signed [FW:0] error_wide = {error_reg[FW-1], error_reg};
  wire signed [GAIN_W-1:0] error_high = error_reg[FW-1:GAIN_W];
  wire [GAIN_W-1:0] error_low = error_reg[GAIN_W-1:0];

  // RESULT 2 is eps x 2^(4 + c), saturated to 32 bits
  wire [FW+6:0] result_shifted = {{7{error_reg[FW-1]}}, error_reg} << (3'd4 + {1'b0, op_size_reg});
  wire result_fits = result_shifted[FW+6:FW-1] == {8{1'b0}} || result_shifted[FW+6:FW-1] == {8{1'b1}};
  wire [FW-1:0] result_limit = error_reg[FW-1] ? {1'b1, {(FW - 1) {1'b0}}} : {1'b0, {(FW - 1) {1'b1}}};

  reg small_reg;
  reg large_reg;
  reg [FW-1:0] result_reg;
  // The low halves of the low products fall below the floor of the division
  reg [FW-1:0] integral_high_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*GAIN_W-1:0] integral_low_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [FW-1:0] proportional_high_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [2*GAIN_W-1:0] proportional_low_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (step_reg[STEP_PRODUCT]) begin
      small_reg             <= error_wide < small_bound && error_wide > small_negative_reg;
      large_reg             <= error_wide > large_bound || error_wide < large_negative_reg;
      result_reg            <= result_fits ? result_shifted[FW-1:0] : result_limit;
      integral_high_reg     <= error_high * $signed({1'b0, integral_gain_reg});
      integral_low_reg      <= error_low * integral_gain_reg;
      proportional_high_reg <= error_high * $signed({1'b0, proportional_gain_reg});
      proportional_low_reg  <= error_low * proportional_gain_reg;
    end
  end

  // Step 5: floor(K x eps / 65,536) for both gains, and the decisions
  wire [RUN_W-1:0] run_full = {RUN_W{1'b1}};
  wire [RUN_W-1:0] small_run_next = !small_reg ? {RUN_W{1'b0}} :
      (small_run_step_reg == run_full) ? run_full : small_run_step_reg + 1'b1;
  wire [RUN_W-1:0] large_run_next = !large_reg ? {RUN_W{1'b0}} :
      (large_run_step_reg == run_full) ? run_full : large_run_step_reg + 1'b1;
  wire [RUN_W-1:0] run_one = {{(RUN_W - 1) {1'b0}}, 1'b1};
  wire [RUN_W-1:0] lock_limit = (lock_count_reg == {RUN_W{1'b0}}) ? run_one : lock_count_reg;
  wire [RUN_W-1:0] loss_limit = (loss_count_reg == {RUN_W{1'b0}}) ? run_one : loss_count_reg;

  reg [FW-1:0] integral_term_reg;
  reg [FW-1:0] proportional_term_reg;
  reg [RUN_W-1:0] small_run_next_reg;
  reg [RUN_W-1:0] large_run_next_reg;
  reg decision_hold_reg;
  reg decision_lock_reg;

  // Without pilots there is no error to act on, so an empty estimate that
  // keeps the lock leaves the loop alone.
  wire loss = op_neighbor_reg || floor_low_reg ||
      (!op_empty_reg && large_reg && large_run_next >= loss_limit);

  always @(posedge clk) begin
    if (step_reg[STEP_TERM]) begin
      integral_term_reg <= integral_high_reg +
          {{GAIN_W{1'b0}}, integral_low_reg[2*GAIN_W-1:GAIN_W]};
      proportional_term_reg <= proportional_high_reg +
          {{GAIN_W{1'b0}}, proportional_low_reg[2*GAIN_W-1:GAIN_W]};
      small_run_next_reg <= small_run_next;
      large_run_next_reg <= large_run_next;
      decision_loss_reg <= loss;
      decision_hold_reg <= !loss && op_empty_reg;
      decision_lock_reg <= state_step_reg == `MCF_STATE_TRACK && small_reg &&
          small_run_next >= lock_limit;
    end
  end

  // Step 6: I
  reg [FW-1:0] integral_next_reg;

  always @(posedge clk) begin
    if (step_reg[STEP_INTEGRAL]) begin
      integral_next_reg <= integral_step_reg + integral_term_reg;
    end
  end

  // Step 7: F
  reg [FW-1:0] output_next_reg;

  always @(posedge clk) begin
    if (step_reg[STEP_OUTPUT]) begin
      output_next_reg <= integral_next_reg + proportional_term_reg;
    end
  end

  // Step 8: the decision. It waits out a write-back cycle, which owns the NCO
  // port, and so sees the write-back's raise in flight in the next cycle. An
  // epoch raise counts from the cycle it is issued, before the derotator
  // shows it.
  wire raise_in_flight = (estimate_write_valid && estimate_write_raise &&
      estimate_write_channel == op_channel_reg) ||
      (apply_raise && apply_channel == op_channel_reg) ||
      (apply_raise_reg && apply_raise_channel_reg == op_channel_reg);
  // The compares see the last few raises. A record that waited through a
  // whole turn of the generation or epoch compares equal again, and only its
  // stale mark tells it apart.
  wire stale_generation = op_generation_reg != context_generation || context_stale_generation;
  wire stale_epoch = op_epoch_reg != context_epoch || raise_in_flight || context_stale_epoch;
  wire decision_accept = !stale_generation && !stale_epoch && tracking_state(context_state);
  wire loss_commit = commit_fire && decision_accept && decision_loss_reg;
  wire update_commit = commit_fire && decision_accept && !decision_loss_reg && !decision_hold_reg;
  wire context_write = loss_commit || update_commit;
  wire [SW-1:0] commit_state = decision_loss_reg ? `MCF_STATE_ACQUIRE :
      decision_lock_reg ? `MCF_STATE_LOCKED : state_step_reg;

  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_context
      wire writeback_here = writeback_accept && acquired_channel == channel;
      wire commit_here = context_write && op_channel_reg == channel;

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg[channel] <= `MCF_STATE_HOST;
          small_run_reg[channel] <= {RUN_W{1'b0}};
          large_run_reg[channel] <= {RUN_W{1'b0}};
        end else if (writeback_here) begin
          state_reg[channel] <= `MCF_STATE_TRACK;
          small_run_reg[channel] <= {RUN_W{1'b0}};
          large_run_reg[channel] <= {RUN_W{1'b0}};
        end else if (commit_here) begin
          state_reg[channel] <= commit_state;
          small_run_reg[channel] <= decision_loss_reg ? {RUN_W{1'b0}} : small_run_next_reg;
          large_run_reg[channel] <= decision_loss_reg ? {RUN_W{1'b0}} : large_run_next_reg;
        end else begin
          state_reg[channel] <= channel_state[channel*SW+:SW];
        end
      end

      always @(posedge clk) begin
        if (writeback_here) begin
          integral_reg[channel] <= acquired_frequency;
          output_reg[channel]   <= acquired_frequency;
        end else if (commit_here && !decision_loss_reg) begin
          integral_reg[channel] <= integral_next_reg;
          output_reg[channel]   <= output_next_reg;
        end
      end
    end
  endgenerate

  assign decision_valid   = commit_fire;
  assign decision_channel = op_channel_reg;

  // NCO port
  always @(posedge clk) begin
    if (!rst_n) begin
      estimate_write_valid <= 1'b0;
    end else begin
      estimate_write_valid <= writeback_accept || context_write;
    end
  end

  always @(posedge clk) begin
    if (writeback_accept) begin
      estimate_write_channel <= acquired_channel;
      estimate_write_value   <= acquired_frequency;
      estimate_write_raise   <= 1'b1;
    end else begin
      estimate_write_channel <= op_channel_reg;
      estimate_write_value   <= decision_loss_reg ? output_step_reg : output_next_reg;
      estimate_write_raise   <= decision_loss_reg;
    end
  end

  // RESULT 2 and events
  always @(posedge clk) begin
    if (!rst_n) begin
      error_write_valid      <= 1'b0;
      stale_epoch_valid      <= 1'b0;
      stale_generation_valid <= 1'b0;
      lock_loss_valid        <= 1'b0;
    end else begin
      error_write_valid      <= update_commit;
      stale_generation_valid <= commit_fire && stale_generation;
      stale_epoch_valid      <= commit_fire && !stale_generation && stale_epoch;
      lock_loss_valid        <= loss_commit;
    end
  end

  always @(posedge clk) begin
    error_write_channel      <= op_channel_reg;
    error_write_value        <= result_reg;
    stale_epoch_channel      <= op_channel_reg;
    stale_generation_channel <= op_channel_reg;
    lock_loss_channel        <= op_channel_reg;
  end

endmodule
