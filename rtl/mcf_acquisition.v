`include "mcf_defs.vh"

// Acquisition controller. Every retention buffer whose Q = 1 pass completes
// starts an attempt, and attempts are served by age: the coarse search takes
// the oldest waiting one, a split peak sends it back for the odd pass and a
// second search at Q = 2, and the gather feeds the fine estimator in the same
// order. The search and the gather run on different buffers at once. Each
// estimate becomes a write-back unless the buffer's attempt was aborted by
// then, and a buffer is released only once nothing reads it any more.
module mcf_acquisition #(
    parameter NUM_CHANNELS  = 16,
    parameter NUM_RETENTION = 4
) (
    input wire clk,
    input wire rst_n,

    // Analysis results and completed passes
    input wire                           result_valid,
    input wire                           result_last,
    // Only kind, pass, buffer, size, order and frequency of the job are used
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [         `MCF_JOB_W-1:0] result_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                           analysis_done_valid,
    input wire [`MCF_RETENTION_ID_W-1:0] analysis_done_buffer,
    input wire                           analysis_done_pass,
    input wire [     `MCF_CHANNEL_W-1:0] analysis_done_channel,

    // Buffer hand-over to the scheduler
    output wire                           odd_request_valid,
    output wire [`MCF_RETENTION_ID_W-1:0] odd_request_buffer,
    output wire                           buffer_release_valid,
    output wire [`MCF_RETENTION_ID_W-1:0] buffer_release_buffer,
    output wire [      NUM_RETENTION-1:0] estimator_busy,
    input  wire [      NUM_RETENTION-1:0] retention_aborted,
    input  wire [       NUM_CHANNELS-1:0] channel_disabling,

    // Retention reads, latency 1
    output wire                             search_read_valid,
    output wire [  `MCF_RETENTION_ID_W-1:0] search_read_buffer,
    output wire [`MCF_RETENTION_ADDR_W-1:0] search_read_address,
    input  wire [          `MCF_PAIR_W-1:0] search_read_data,
    output wire                             estimate_read_valid,
    output wire [  `MCF_RETENTION_ID_W-1:0] estimate_read_buffer,
    output wire [`MCF_RETENTION_ADDR_W-1:0] estimate_read_address,
    input  wire [          `MCF_PAIR_W-1:0] estimate_read_data,

    // Active acquisition settings and pilot positions
    output wire                                   table_read_valid,
    input  wire                                   table_read_ready,
    output wire [             `MCF_CHANNEL_W-1:0] table_read_channel,
    output wire [         `MCF_TABLE_INDEX_W-1:0] table_read_index,
    input  wire [            `MCF_POSITION_W-1:0] table_read_data,
    input  wire [NUM_CHANNELS*`MCF_ACQ_CFG_W-1:0] acquisition_config,

    // Fine estimator, acquisition side
    output wire                             acq_valid,
    input  wire                             acq_ready,
    output wire                             acq_first,
    output wire                             acq_last,
    output wire        [  2*`MCF_EST_W-1:0] acq_lower,
    output wire        [  2*`MCF_EST_W-1:0] acq_peak,
    output wire        [  2*`MCF_EST_W-1:0] acq_upper,
    output wire signed [`MCF_EST_EXP_W-1:0] acq_exponent,
    output wire        [               2:0] acq_order,
    output wire                             acq_doubled,
    output wire        [`MCF_EST_TAG_W-1:0] acq_tag,
    input  wire                             est_valid,
    input  wire                             est_source,
    // The tag carries the buffer in its low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        [`MCF_EST_TAG_W-1:0] est_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire signed [  `MCF_DELTA_W-1:0] est_delta,
    input  wire                             est_empty,

    // Write-back
    output wire                           acquired_valid,
    output wire [     `MCF_CHANNEL_W-1:0] acquired_channel,
    output wire [   `MCF_FREQUENCY_W-1:0] acquired_frequency,
    output wire                           result_write_valid,
    output wire [     `MCF_CHANNEL_W-1:0] result_write_channel,
    output wire [`MCF_RESULT_INDEX_W-1:0] result_write_index,
    output wire [                   31:0] result_write_value,

    // Events
    output wire                      acq_success_valid,
    output wire [`MCF_CHANNEL_W-1:0] acq_success_channel,
    output wire                      acq_no_pilot_valid,
    output wire [`MCF_CHANNEL_W-1:0] acq_no_pilot_channel,
    output wire                      acq_split_valid,
    output wire [`MCF_CHANNEL_W-1:0] acq_split_channel
);

  localparam CW = `MCF_CHANNEL_W;
  localparam BW = `MCF_RETENTION_ID_W;
  localparam FW = `MCF_FREQUENCY_W;
  localparam SHIFT_W = `MCF_SHIFT_W;
  localparam DELTA_W = `MCF_DELTA_W;
  localparam CFG_W = `MCF_ACQ_CFG_W;
  localparam PILOTS_W = `MCF_ACQ_INDEX_W + 1;
  localparam CHANNEL_INDEX_W = (NUM_CHANNELS <= 2) ? 1 : $clog2(NUM_CHANNELS);
  localparam BUFFER_INDEX_W = (NUM_RETENTION <= 2) ? 1 : $clog2(NUM_RETENTION);
  localparam FRACTION_W = 17;
  localparam SUM_W = SHIFT_W + FRACTION_W + 1;

  // Attempt states of a buffer
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_QUEUED = 3'd1;
  localparam [STATE_W-1:0] STATE_SEARCHING = 3'd2;
  localparam [STATE_W-1:0] STATE_SEARCHED = 3'd3;
  localparam [STATE_W-1:0] STATE_ODD_WAIT = 3'd4;
  localparam [STATE_W-1:0] STATE_GATHER_WAIT = 3'd5;
  localparam [STATE_W-1:0] STATE_GATHERING = 3'd6;
  localparam [STATE_W-1:0] STATE_ESTIMATING = 3'd7;

  // Write-back steps
  localparam STEP_W = 3;
  localparam [STEP_W-1:0] STEP_IDLE = 3'd0;
  localparam [STEP_W-1:0] STEP_SUM = 3'd1;
  localparam [STEP_W-1:0] STEP_WORD = 3'd2;
  localparam [STEP_W-1:0] STEP_FREQUENCY = 3'd3;
  localparam [STEP_W-1:0] STEP_DECIDE = 3'd4;
  localparam [STEP_W-1:0] STEP_RESULT = 3'd5;

  localparam [`MCF_RESULT_INDEX_W-1:0] RESULT_WORD = 3'd0;
  localparam [`MCF_RESULT_INDEX_W-1:0] RESULT_SHIFT = 3'd1;

  // Lowest buffer of a set
  function [BW:0] lowest;
    input [NUM_RETENTION-1:0] set;
    integer position;
    begin
      lowest = {1'b0, {BW{1'b0}}};
      for (position = NUM_RETENTION - 1; position >= 0; position = position - 1) begin
        if (set[position]) begin
          lowest = {1'b1, position[BW-1:0]};
        end
      end
    end
  endfunction

  // Attempt context per buffer
  reg [STATE_W-1:0] state_reg[0:NUM_RETENTION-1];
  reg [NUM_RETENTION-1:0] aborted_reg;
  reg [NUM_RETENTION-1:0] doubled_reg;
  reg [CW-1:0] channel_reg[0:NUM_RETENTION-1];
  reg [1:0] size_reg[0:NUM_RETENTION-1];
  reg [2:0] order_reg[0:NUM_RETENTION-1];
  reg [FW-1:0] frequency_reg[0:NUM_RETENTION-1];
  reg [PILOTS_W-1:0] pilots_reg[0:NUM_RETENTION-1];
  reg [`MCF_SEARCH_W-1:0] outcome_reg[0:NUM_RETENTION-1];
  reg signed [SHIFT_W-1:0] shift_reg[0:NUM_RETENTION-1];

  // Age order of the attempts, older_reg[i * NUM_RETENTION + j]: i started before j
  reg [NUM_RETENTION*NUM_RETENTION-1:0] older_reg;

  // A disable aborts the attempt from its acceptance on, two cycles before the
  // retention owner sees its apply
  reg [NUM_RETENTION-1:0] disabling;
  integer disabling_buffer;

  always @(*) begin
    for (
        disabling_buffer = 0;
        disabling_buffer < NUM_RETENTION;
        disabling_buffer = disabling_buffer + 1
    ) begin
      disabling[disabling_buffer] = (state_reg[disabling_buffer] != STATE_IDLE) &&
          channel_disabling[channel_reg[disabling_buffer][CHANNEL_INDEX_W-1:0]];
    end
  end

  wire [NUM_RETENTION-1:0] aborted = aborted_reg | retention_aborted | disabling;
  reg [NUM_RETENTION-1:0] live;
  reg [NUM_RETENTION-1:0] queued;
  reg [NUM_RETENTION-1:0] searched;
  reg [NUM_RETENTION-1:0] before_gather;
  integer buffer;

  always @(*) begin
    for (buffer = 0; buffer < NUM_RETENTION; buffer = buffer + 1) begin
      live[buffer] = (state_reg[buffer] != STATE_IDLE);
      queued[buffer] = (state_reg[buffer] == STATE_QUEUED) && !aborted[buffer];
      searched[buffer] = (state_reg[buffer] == STATE_SEARCHED);
      before_gather[buffer] = live[buffer] && (state_reg[buffer] != STATE_GATHERING) &&
          (state_reg[buffer] != STATE_ESTIMATING);
    end
  end

  // Oldest attempt of a set
  function [NUM_RETENTION-1:0] oldest;
    input [NUM_RETENTION-1:0] set;
    input [NUM_RETENTION*NUM_RETENTION-1:0] order;
    integer candidate;
    integer other;
    begin
      oldest = {NUM_RETENTION{1'b0}};
      for (candidate = 0; candidate < NUM_RETENTION; candidate = candidate + 1) begin
        oldest[candidate] = set[candidate];
        for (other = 0; other < NUM_RETENTION; other = other + 1) begin
          if (set[other] && order[other*NUM_RETENTION+candidate]) begin
            oldest[candidate] = 1'b0;
          end
        end
      end
    end
  endfunction

  // Attempt start and the pass events
  wire result_end = result_valid && result_last &&
      result_job[`MCF_JOB_KIND] == `MCF_KIND_ANALYSIS &&
      result_job[`MCF_JOB_PASS] == `MCF_PASS_EVEN;
  wire [BW-1:0] result_buffer = result_job[`MCF_JOB_BUFFER];
  wire attempt_start = analysis_done_valid && analysis_done_pass == `MCF_PASS_EVEN;
  wire odd_done = analysis_done_valid && analysis_done_pass == `MCF_PASS_ODD;

  // Search requests, oldest queued attempt first
  reg search_request_valid_reg;
  reg [BW-1:0] search_request_buffer_reg;
  reg [CW-1:0] search_request_channel_reg;
  reg [1:0] search_request_size_reg;
  reg search_request_doubled_reg;
  reg [CFG_W-1:0] search_request_config_reg;

  wire search_start_ready;
  wire [BW:0] search_pick = lowest(oldest(queued, older_reg));
  wire [BW-1:0] search_buffer = search_pick[BW-1:0];
  wire search_load = !search_request_valid_reg && search_pick[BW];
  wire [CW-1:0] search_channel = channel_reg[search_buffer[BUFFER_INDEX_W-1:0]];
  wire [CFG_W-1:0] search_config =
      acquisition_config[search_channel[CHANNEL_INDEX_W-1:0]*CFG_W+:CFG_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      search_request_valid_reg <= 1'b0;
    end else if (search_load) begin
      search_request_valid_reg <= 1'b1;
    end else if (search_start_ready) begin
      search_request_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (search_load) begin
      search_request_buffer_reg  <= search_buffer;
      search_request_channel_reg <= search_channel;
      search_request_size_reg    <= size_reg[search_buffer[BUFFER_INDEX_W-1:0]];
      search_request_doubled_reg <= doubled_reg[search_buffer[BUFFER_INDEX_W-1:0]];
      search_request_config_reg  <= search_config;
    end
  end

  // Coarse search and its share of the pilot table port
  wire search_table_valid;
  wire search_table_ready;
  wire [CW-1:0] search_table_channel;
  wire [`MCF_ACQ_INDEX_W-1:0] search_table_index;
  wire search_done_valid;
  wire [BW-1:0] search_done_buffer;
  wire [`MCF_SEARCH_W-1:0] search_done_outcome;
  wire signed [SHIFT_W-1:0] search_done_shift;
  wire search_busy;
  wire [BW-1:0] search_busy_buffer;

  mcf_coarse_search #(
      .NUM_RETENTION(NUM_RETENTION)
  ) u_search (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_valid       (search_request_valid_reg),
      .start_ready       (search_start_ready),
      .start_buffer      (search_request_buffer_reg),
      .start_channel     (search_request_channel_reg),
      .start_size        (search_request_size_reg),
      .start_doubled     (search_request_doubled_reg),
      .start_config      (search_request_config_reg),
      .table_read_valid  (search_table_valid),
      .table_read_ready  (search_table_ready),
      .table_read_channel(search_table_channel),
      .table_read_index  (search_table_index),
      .table_read_data   (table_read_data),
      .read_valid        (search_read_valid),
      .read_buffer       (search_read_buffer),
      .read_address      (search_read_address),
      .read_data         (search_read_data),
      .done_valid        (search_done_valid),
      .done_buffer       (search_done_buffer),
      .done_outcome      (search_done_outcome),
      .done_shift        (search_done_shift),
      .busy              (search_busy),
      .busy_buffer       (search_busy_buffer)
  );

  // Search outcomes, acted on once the search has stopped reading the buffer
  reg [NUM_RETENTION-1:0] search_reading;
  integer reading_buffer;

  always @(*) begin
    for (
        reading_buffer = 0; reading_buffer < NUM_RETENTION; reading_buffer = reading_buffer + 1
    ) begin
      search_reading[reading_buffer] = search_busy &&
          (search_busy_buffer == reading_buffer[BW-1:0]);
    end
  end

  reg [STEP_W-1:0] step_reg;
  wire decide = (step_reg == STEP_DECIDE);
  wire [BW:0] resolve_pick = lowest(searched & ~search_reading);
  wire resolve_fire = resolve_pick[BW] && !decide;
  wire [BW-1:0] resolve_buffer = resolve_pick[BW-1:0];
  wire [BUFFER_INDEX_W-1:0] resolve_index = resolve_buffer[BUFFER_INDEX_W-1:0];
  wire resolve_live = resolve_fire && !aborted[resolve_index];
  wire [`MCF_SEARCH_W-1:0] resolve_outcome = outcome_reg[resolve_index];
  wire resolve_odd = resolve_live && resolve_outcome == `MCF_SEARCH_SPLIT;
  wire resolve_no_pilot = resolve_live && resolve_outcome == `MCF_SEARCH_NO_PILOT;
  wire resolve_split = resolve_live && resolve_outcome == `MCF_SEARCH_AMBIGUOUS;

  // Gather in age order. A found attempt waits until every older one is gathered or has ended,
  // also through an older one's odd pass, so estimates leave in the order the passes completed.
  wire gather_start_ready;
  wire gather_done_valid;
  wire [BW-1:0] gather_done_buffer;
  wire gather_table_valid;
  wire [CW-1:0] gather_table_channel;
  wire [`MCF_ACQ_INDEX_W-1:0] gather_table_index;

  wire [BW:0] gather_pick = lowest(oldest(before_gather, older_reg));
  wire [BW-1:0] gather_buffer = gather_pick[BW-1:0];
  wire [BUFFER_INDEX_W-1:0] gather_index = gather_buffer[BUFFER_INDEX_W-1:0];
  wire gather_start = gather_pick[BW] && gather_start_ready &&
      state_reg[gather_index] == STATE_GATHER_WAIT && !aborted[gather_index];

  mcf_acquisition_gather u_gather (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_valid       (gather_start),
      .start_ready       (gather_start_ready),
      .start_buffer      (gather_buffer),
      .start_channel     (channel_reg[gather_index]),
      .start_size        (size_reg[gather_index]),
      .start_order       (order_reg[gather_index]),
      .start_doubled     (doubled_reg[gather_index]),
      .start_shift       (shift_reg[gather_index]),
      .start_pilots      (pilots_reg[gather_index]),
      .done_valid        (gather_done_valid),
      .done_buffer       (gather_done_buffer),
      .table_read_valid  (gather_table_valid),
      .table_read_ready  (table_read_ready),
      .table_read_channel(gather_table_channel),
      .table_read_index  (gather_table_index),
      .table_read_data   (table_read_data),
      .read_valid        (estimate_read_valid),
      .read_buffer       (estimate_read_buffer),
      .read_address      (estimate_read_address),
      .read_data         (estimate_read_data),
      .acq_valid         (acq_valid),
      .acq_ready         (acq_ready),
      .acq_first         (acq_first),
      .acq_last          (acq_last),
      .acq_lower         (acq_lower),
      .acq_peak          (acq_peak),
      .acq_upper         (acq_upper),
      .acq_exponent      (acq_exponent),
      .acq_order         (acq_order),
      .acq_doubled       (acq_doubled),
      .acq_tag           (acq_tag)
  );

  // The gather has the table port first, because its positions pace the estimator
  assign table_read_valid   = gather_table_valid || search_table_valid;
  assign table_read_channel = gather_table_valid ? gather_table_channel : search_table_channel;
  assign table_read_index   = {1'b0, gather_table_valid ? gather_table_index : search_table_index};
  assign search_table_ready = table_read_ready && !gather_table_valid;

  // Estimates, at most one per live attempt
  localparam ESTIMATE_W = BW + DELTA_W + 1;

  wire estimate_valid;
  wire estimate_pop = estimate_valid && (step_reg == STEP_IDLE);
  wire [ESTIMATE_W-1:0] estimate_entry;

  mcf_fifo #(
      .WIDTH(ESTIMATE_W),
      .DEPTH(NUM_RETENTION)
  ) u_estimates (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(est_valid && est_source == 1'b0),
      // Never full, since every entry belongs to a different buffer
      /* verilator lint_off PINCONNECTEMPTY */
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data ({est_tag[BW-1:0], est_delta, est_empty}),
      .pop_valid (estimate_valid),
      .pop_ready (estimate_pop),
      .pop_data  (estimate_entry),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Write-back word F = (d* 2^17 + delta_f) << (7 - c - (Q - 1)) and f_p + F
  reg [BW-1:0] finish_buffer_reg;
  reg signed [DELTA_W-1:0] finish_delta_reg;
  reg finish_empty_reg;
  reg [CW-1:0] finish_channel_reg;
  reg signed [SUM_W-1:0] finish_sum_reg;
  reg [2:0] finish_scale_reg;
  reg [31:0] finish_word_reg;
  reg [31:0] finish_shift_word_reg;
  reg [FW-1:0] finish_frequency_reg;

  wire [BUFFER_INDEX_W-1:0] finish_index = finish_buffer_reg[BUFFER_INDEX_W-1:0];
  wire finish_live = decide && !aborted[finish_index];
  wire signed [SHIFT_W-1:0] finish_shift = shift_reg[finish_index];
  wire finish_doubled = doubled_reg[finish_index];

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= STEP_IDLE;
    end else begin
      case (step_reg)
        STEP_IDLE: begin
          if (estimate_valid) begin
            step_reg <= STEP_SUM;
          end
        end
        STEP_SUM: step_reg <= STEP_WORD;
        STEP_WORD: step_reg <= STEP_FREQUENCY;
        STEP_FREQUENCY: step_reg <= STEP_DECIDE;
        STEP_DECIDE: step_reg <= (finish_live && !finish_empty_reg) ? STEP_RESULT : STEP_IDLE;
        default: step_reg <= STEP_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (estimate_pop) begin
      finish_buffer_reg <= estimate_entry[ESTIMATE_W-1:DELTA_W+1];
      finish_delta_reg  <= estimate_entry[DELTA_W:1];
      finish_empty_reg  <= estimate_entry[0];
    end
    if (step_reg == STEP_SUM) begin
      finish_channel_reg <= channel_reg[finish_index];
      finish_sum_reg <= {finish_shift[SHIFT_W-1], finish_shift, {FRACTION_W{1'b0}}} +
          {{(SUM_W - DELTA_W) {finish_delta_reg[DELTA_W-1]}}, finish_delta_reg};
      finish_scale_reg <= 3'd7 - {1'b0, size_reg[finish_index]} - {2'b00, finish_doubled};
      finish_shift_word_reg <= {
        finish_delta_reg[DELTA_W-1:4],
        {(8 - 2) {1'b0}},
        finish_doubled,
        !finish_doubled,
        finish_shift[SHIFT_W-1],
        finish_shift
      };
    end
    if (step_reg == STEP_WORD) begin
      finish_word_reg <= {{(32 - SUM_W) {finish_sum_reg[SUM_W-1]}}, finish_sum_reg} <<
          finish_scale_reg;
    end
    if (step_reg == STEP_FREQUENCY) begin
      finish_frequency_reg <= frequency_reg[finish_index] + finish_word_reg;
    end
  end

  // Failures count one cycle after the attempt ends, like ACQ_SUCCESS after its
  // write-back, so every outcome reaches its EVENT bit with the same lag.
  wire no_pilot_now = (finish_live && finish_empty_reg) || resolve_no_pilot;
  wire split_now = resolve_split;
  reg no_pilot_reg;
  reg split_reg;
  reg [CW-1:0] no_pilot_channel_reg;
  reg [CW-1:0] split_channel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      no_pilot_reg <= 1'b0;
      split_reg    <= 1'b0;
    end else begin
      no_pilot_reg <= no_pilot_now;
      split_reg    <= split_now;
    end
  end

  always @(posedge clk) begin
    no_pilot_channel_reg <= decide ? finish_channel_reg : channel_reg[resolve_index];
    split_channel_reg    <= channel_reg[resolve_index];
  end

  // Outputs. An abort seen in the cycle of the decision still stops the write-back.
  assign acquired_valid = finish_live && !finish_empty_reg;
  assign acquired_channel = finish_channel_reg;
  assign acquired_frequency = finish_frequency_reg;
  assign result_write_valid = acquired_valid || (step_reg == STEP_RESULT);
  assign result_write_channel = finish_channel_reg;
  assign result_write_index = decide ? RESULT_SHIFT : RESULT_WORD;
  assign result_write_value = decide ? finish_shift_word_reg : finish_word_reg;
  assign acq_success_valid = (step_reg == STEP_RESULT);
  assign acq_success_channel = finish_channel_reg;
  assign acq_no_pilot_valid = no_pilot_reg;
  assign acq_no_pilot_channel = no_pilot_channel_reg;
  assign acq_split_valid = split_reg;
  assign acq_split_channel = split_channel_reg;
  assign buffer_release_valid = finish_live || resolve_no_pilot || resolve_split;
  assign buffer_release_buffer = decide ? finish_buffer_reg : resolve_buffer;
  assign odd_request_valid = resolve_odd;
  assign odd_request_buffer = resolve_buffer;

  // Attempt state per buffer
  genvar index;
  generate
    for (index = 0; index < NUM_RETENTION; index = index + 1) begin : g_buffer
      wire started = attempt_start && analysis_done_buffer == index;
      wire odd_completed = odd_done && analysis_done_buffer == index;
      wire search_claimed = search_load && search_buffer == index;
      wire search_finished = search_done_valid && search_done_buffer == index;
      wire resolved = resolve_fire && resolve_buffer == index;
      wire gather_claimed = gather_start && gather_buffer == index;
      wire gather_finished = gather_done_valid && gather_done_buffer == index;
      wire finished = decide && finish_buffer_reg == index;

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg[index]   <= STATE_IDLE;
          aborted_reg[index] <= 1'b0;
          doubled_reg[index] <= 1'b0;
        end else begin
          if (live[index] && (retention_aborted[index] || disabling[index])) begin
            aborted_reg[index] <= 1'b1;
          end
          case (state_reg[index])
            STATE_IDLE: begin
              if (started) begin
                state_reg[index]   <= STATE_QUEUED;
                aborted_reg[index] <= retention_aborted[index];
                doubled_reg[index] <= 1'b0;
              end
            end
            STATE_QUEUED: begin
              if (search_claimed) begin
                state_reg[index] <= STATE_SEARCHING;
              end else if (aborted[index]) begin
                state_reg[index] <= STATE_IDLE;
              end
            end
            STATE_SEARCHING: begin
              if (search_finished) begin
                state_reg[index] <= STATE_SEARCHED;
              end
            end
            STATE_SEARCHED: begin
              if (resolved) begin
                if (aborted[index]) begin
                  state_reg[index] <= STATE_IDLE;
                end else if (outcome_reg[index] == `MCF_SEARCH_FOUND) begin
                  state_reg[index] <= STATE_GATHER_WAIT;
                end else if (outcome_reg[index] == `MCF_SEARCH_SPLIT) begin
                  state_reg[index] <= STATE_ODD_WAIT;
                end else begin
                  state_reg[index] <= STATE_IDLE;
                end
              end
            end
            STATE_ODD_WAIT: begin
              if (aborted[index]) begin
                state_reg[index] <= STATE_IDLE;
              end else if (odd_completed) begin
                state_reg[index]   <= STATE_QUEUED;
                doubled_reg[index] <= 1'b1;
              end
            end
            STATE_GATHER_WAIT: begin
              if (gather_claimed) begin
                state_reg[index] <= STATE_GATHERING;
              end else if (aborted[index]) begin
                state_reg[index] <= STATE_IDLE;
              end
            end
            STATE_GATHERING: begin
              if (gather_finished) begin
                state_reg[index] <= STATE_ESTIMATING;
              end
            end
            default: begin
              if (finished) begin
                state_reg[index] <= STATE_IDLE;
              end
            end
          endcase
        end
      end

      always @(posedge clk) begin
        if (result_end && result_buffer == index) begin
          size_reg[index]      <= result_job[`MCF_JOB_SIZE];
          order_reg[index]     <= result_job[`MCF_JOB_ORDER];
          frequency_reg[index] <= result_job[`MCF_JOB_FREQUENCY];
        end
        if (started) begin
          channel_reg[index] <= analysis_done_channel;
        end
        if (search_claimed) begin
          pilots_reg[index] <= search_config[`MCF_ACQ_CFG_PILOTS];
        end
        if (search_finished) begin
          outcome_reg[index] <= search_done_outcome;
          shift_reg[index]   <= search_done_shift;
        end
      end

      assign estimator_busy[index] = live[index];
    end
  endgenerate

  // Age order, a new attempt is younger than every live one
  genvar row;
  genvar column;
  generate
    for (row = 0; row < NUM_RETENTION; row = row + 1) begin : g_row
      for (column = 0; column < NUM_RETENTION; column = column + 1) begin : g_column
        always @(posedge clk) begin
          if (!rst_n) begin
            older_reg[row*NUM_RETENTION+column] <= 1'b0;
          end else if (attempt_start && analysis_done_buffer == row) begin
            older_reg[row*NUM_RETENTION+column] <= 1'b0;
          end else if (attempt_start && analysis_done_buffer == column) begin
            older_reg[row*NUM_RETENTION+column] <= live[row];
          end
        end
      end
    end
  endgenerate

endmodule
