`include "mcf_defs.vh"

// Scheduler: picks the next FFT job by earliest deadline and feeds it.
// Candidates are each channel's head record, which needs a credit and room in
// the reorder store, and each retention buffer's pending analysis pass.
// Records that arrived while their channel had no credit are held back by a
// per-channel floor once the credits return. The comparison tree runs all the
// time, and the winner is committed a few cycles before the current job's
// last word, so the next job follows with no gap.
module mcf_scheduler #(
    parameter NUM_CHANNELS  = 16,
    parameter INPUT_WORDS   = 40960,
    parameter NUM_RETENTION = 4,

    // Smallest job in words and reorder store size, reduced only for formal runs
    parameter MIN_HALF_WORDS = 128,
    parameter REORDER_WORDS  = 4096
) (
    input wire clk,
    input wire rst_n,

    output wire [`MCF_TIME_W-1:0] time_now,

    // Symbol descriptors
    input  wire                    symbol_valid,
    input  wire [ `MCF_DESC_W-1:0] symbol_descriptor,
    output wire [NUM_CHANNELS-1:0] queue_full,

    // Credits
    input  wire                                  s_axis_credit_tvalid,
    output wire                                  s_axis_credit_tready,
    input  wire [             `MCF_CREDIT_W-1:0] s_axis_credit_tdata,
    input  wire [            `MCF_CHANNEL_W-1:0] s_axis_credit_tdest,
    input  wire                                  credit_load_valid,
    input  wire [            `MCF_CHANNEL_W-1:0] credit_load_channel,
    input  wire [             `MCF_CREDIT_W-1:0] credit_load_value,
    input  wire                                  credit_add_valid,
    input  wire [            `MCF_CHANNEL_W-1:0] credit_add_channel,
    input  wire [         `MCF_CREDIT_ADD_W-1:0] credit_add_value,
    output wire [NUM_CHANNELS*`MCF_CREDIT_W-1:0] credit_count,

    // Channel state
    input wire                      apply_valid,
    input wire [`MCF_CHANNEL_W-1:0] apply_channel,
    input wire [  NUM_CHANNELS-1:0] channel_enable,
    input wire [  NUM_CHANNELS-1:0] channel_acquiring,
    input wire [              15:0] reserve_timeout,

    // Input memory
    output wire                         memory_read_valid,
    output wire [`MCF_INPUT_ADDR_W-1:0] memory_read_address,
    input  wire [   `MCF_IN_WORD_W-1:0] memory_read_data,

    // Granule chain copy and ring release
    input  wire                      chain_write_valid,
    input  wire [`MCF_GRANULE_W-1:0] chain_write_granule,
    input  wire [`MCF_GRANULE_W-1:0] chain_write_next,
    output wire                      release_valid,
    output wire [`MCF_CHANNEL_W-1:0] release_channel,
    output wire                      release_slot,
    output wire [               3:0] release_granules,

    // Retention reads
    output wire                             retention_read_valid,
    output wire [  `MCF_RETENTION_ID_W-1:0] retention_read_buffer,
    output wire [`MCF_RETENTION_ADDR_W-1:0] retention_read_address,
    input  wire [          `MCF_PAIR_W-1:0] retention_read_data,

    // Feed to the derotator
    output wire                         feed_valid,
    output wire                         feed_first,
    output wire                         feed_last,
    output wire [`MCF_WORD_INDEX_W-1:0] feed_index,
    output wire [      `MCF_FEED_W-1:0] feed_data,
    output wire [       `MCF_JOB_W-1:0] feed_job,

    // FFT side
    input wire                  reorder_release_valid,
    input wire                  result_valid,
    input wire                  result_last,
    // Only the kind, copy and buffer fields of the result job matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`MCF_JOB_W-1:0] result_job,
    /* verilator lint_on UNUSEDSIGNAL */

    // Acquisition handshakes
    output wire                           analysis_done_valid,
    output wire [`MCF_RETENTION_ID_W-1:0] analysis_done_buffer,
    output wire                           analysis_done_pass,
    output wire [     `MCF_CHANNEL_W-1:0] analysis_done_channel,
    input  wire                           odd_request_valid,
    input  wire [`MCF_RETENTION_ID_W-1:0] odd_request_buffer,
    input  wire                           buffer_release_valid,
    input  wire [`MCF_RETENTION_ID_W-1:0] buffer_release_buffer,
    input  wire [      NUM_RETENTION-1:0] estimator_busy,

    // Ownership
    output wire [               NUM_RETENTION-1:0] retention_owned,
    output wire [NUM_RETENTION*`MCF_CHANNEL_W-1:0] retention_owner,
    output wire [               NUM_RETENTION-1:0] retention_aborted,

    // Events and performance
    output wire                      credit_overflow_valid,
    output wire [`MCF_CHANNEL_W-1:0] credit_overflow_channel,
    output wire                      acq_skipped_valid,
    output wire [`MCF_CHANNEL_W-1:0] acq_skipped_channel,
    output wire                      acq_aborted_valid,
    output wire [`MCF_CHANNEL_W-1:0] acq_aborted_channel,
    output wire                      perf_busy,
    output wire                      perf_ready
);

  localparam CW = `MCF_CHANNEL_W;
  localparam TW = `MCF_TIME_W;
  localparam DW = `MCF_DESC_W;
  localparam JW = `MCF_JOB_W;
  localparam KW = `MCF_CREDIT_W;
  localparam AW = `MCF_CREDIT_ADD_W;
  localparam EW = DW + 1;
  localparam SUM_W = KW + 3;
  localparam CANDIDATES = NUM_CHANNELS + NUM_RETENTION;
  localparam LEVELS = (CANDIDATES <= 2) ? 1 : $clog2(CANDIDATES);
  localparam INDEX_W = LEVELS;
  localparam CHANNEL_INDEX_W = (NUM_CHANNELS <= 2) ? 1 : $clog2(NUM_CHANNELS);
  localparam BUFFER_INDEX_W = (NUM_RETENTION <= 2) ? 1 : $clog2(NUM_RETENTION);
  localparam LOOKAHEAD = 4;
  localparam FREE_W = `MCF_REORDER_ADDR_W + 1;

  // Commit waits until the tree has seen the state left by the previous one
  localparam SETTLE = LEVELS + 3;
  localparam SETTLE_W = 4;

  // Time base
  reg [TW-1:0] time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      time_reg <= {TW{1'b0}};
    end else begin
      time_reg <= time_reg + 1'b1;
    end
  end

  assign time_now = time_reg;

  // Descriptor queues, each entry with a backlog flag above the descriptor
  wire [NUM_CHANNELS-1:0] head_valid;
  wire [NUM_CHANNELS*EW-1:0] head_data;
  wire [NUM_CHANNELS-1:0] queue_occupied;
  wire [NUM_CHANNELS-1:0] credit_available;
  wire [CW-1:0] symbol_channel = symbol_descriptor[`MCF_DESC_CHANNEL];
  wire                        push_valid = symbol_valid &&
      ({1'b0, symbol_channel} < NUM_CHANNELS[CW:0]) &&
                                           !queue_full[symbol_channel[CHANNEL_INDEX_W-1:0]];
  wire push_flag = !credit_available[symbol_channel[CHANNEL_INDEX_W-1:0]];
  wire commit_record;
  wire [CW-1:0] commit_channel;

  mcf_job_queue #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .WIDTH       (EW)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (push_valid),
      .push_channel  (symbol_channel),
      .push_data     ({push_flag, symbol_descriptor}),
      .pop_valid     (commit_record),
      .pop_channel   (commit_channel),
      .head_valid    (head_valid),
      .head_data     (head_data),
      .queue_occupied(queue_occupied),
      .queue_full    (queue_full)
  );

  // Reorder space
  reg  [             FREE_W-1:0] reorder_free_reg;
  reg  [`MCF_REORDER_ADDR_W-1:0] reorder_pointer_reg;
  reg  [                    3:0] room_reg;
  wire [                    1:0] commit_size;
  wire [                   10:0] commit_half = MIN_HALF_WORDS[10:0] << commit_size;

  always @(posedge clk) begin
    if (!rst_n) begin
      reorder_free_reg    <= REORDER_WORDS[FREE_W-1:0];
      reorder_pointer_reg <= {`MCF_REORDER_ADDR_W{1'b0}};
      room_reg            <= 4'd0;
    end else begin
      reorder_free_reg <= reorder_free_reg - (commit_record ? {2'd0, commit_half} : {FREE_W{1'b0}}) +
          {{(FREE_W - 1) {1'b0}}, reorder_release_valid};
      if (commit_record) begin
        reorder_pointer_reg <= reorder_pointer_reg + {1'b0, commit_half};
      end
      room_reg <= {
        reorder_free_reg >= {2'd0, MIN_HALF_WORDS[10:0] << 3},
        reorder_free_reg >= {2'd0, MIN_HALF_WORDS[10:0] << 2},
        reorder_free_reg >= {2'd0, MIN_HALF_WORDS[10:0] << 1},
        reorder_free_reg >= {2'd0, MIN_HALF_WORDS[10:0]}
      };
    end
  end

  // Credits
  reg [KW-1:0] credit_reg[0:NUM_CHANNELS-1];
  reg [NUM_CHANNELS-1:0] credit_overflow;
  reg overflow_valid_reg;
  reg [CW-1:0] overflow_channel_reg;
  wire credit_transfer = s_axis_credit_tvalid && s_axis_credit_tready;

  assign s_axis_credit_tready = rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_valid_reg <= 1'b0;
    end else begin
      overflow_valid_reg <= |credit_overflow;
    end
  end

  always @(posedge clk) begin
    overflow_channel_reg <= s_axis_credit_tdest;
  end

  assign credit_overflow_valid   = overflow_valid_reg;
  assign credit_overflow_channel = overflow_channel_reg;

  // Count limited to 0..255
  function [KW-1:0] limit;
    input [SUM_W-1:0] sum;
    begin
      if (sum[SUM_W-1]) begin
        limit = {KW{1'b0}};
      end else if (sum[SUM_W-2:KW] != {(SUM_W - 1 - KW) {1'b0}}) begin
        limit = {KW{1'b1}};
      end else begin
        limit = sum[KW-1:0];
      end
    end
  endfunction

  // Deadline floors, effective deadlines and candidate leaves
  reg  [    NUM_CHANNELS-1:0] floor_pending_reg;
  reg  [    NUM_CHANNELS-1:0] head_seen_reg;
  reg  [    NUM_CHANNELS-1:0] floor_valid_reg;
  reg  [              TW-1:0] floor_reg                [0:NUM_CHANNELS-1];
  reg  [                15:0] head_expiry_reg          [0:NUM_CHANNELS-1];
  reg                         floor_update_valid_reg;
  reg  [              CW-1:0] floor_update_channel_reg;
  reg  [              TW-1:0] floor_update_value_reg;
  reg  [              CW-1:0] sweep_reg;
  reg  [      CANDIDATES-1:0] leaf_valid_reg;
  reg  [   CANDIDATES*TW-1:0] leaf_key_reg;
  wire [    NUM_CHANNELS-1:0] record_eligible;
  wire [    NUM_CHANNELS-1:0] pilot_waiting;

  wire [   NUM_RETENTION-1:0] analysis_pending;
  wire [   NUM_RETENTION-1:0] analysis_pass;
  wire [NUM_RETENTION*TW-1:0] analysis_deadline;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg <= {CW{1'b0}};
    end else if ({1'b0, sweep_reg} == NUM_CHANNELS[CW:0] - 1'b1) begin
      sweep_reg <= {CW{1'b0}};
    end else begin
      sweep_reg <= sweep_reg + 1'b1;
    end
  end

  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_channel
      localparam [CW-1:0] CHANNEL_ID = channel;

      // Only the flag, type, deadline, period and size of the head are read here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [EW-1:0] head = head_data[channel*EW+:EW];
      wire [TW-1:0] floor_age = time_reg - floor_reg[channel];
      /* verilator lint_on UNUSEDSIGNAL */
      wire head_flag = head[DW];
      wire [TW-1:0] deadline = head[`MCF_DESC_DEADLINE];
      wire [19:0] twice_period_extra = {1'b0, head[`MCF_DESC_PERIOD], 1'b0} + `MCF_LATENCY_EXTRA;
      wire [TW-1:0] floor_gap = floor_reg[channel] - deadline;
      wire [TW-1:0] update_gap = floor_update_value_reg - floor_reg[channel];
      wire [1:0] size = head[`MCF_DESC_SIZE];

      // Credit arithmetic. A host load replaces the count, an add and a transfer
      // add to it. The sum is formed without the start of a record, which arrives
      // late in the cycle and only picks one of the two limited results.
      wire transfer_hit = credit_transfer && (s_axis_credit_tdest == channel);
      wire load_hit = credit_load_valid && (credit_load_channel == channel);
      wire add_hit = credit_add_valid && (credit_add_channel == channel) && !load_hit;
      wire pop_hit = commit_record && (commit_channel == channel);
      wire take_hit = pop_hit && !load_hit;
      wire [SUM_W-1:0] credit_base = load_hit ? {{(SUM_W - KW) {1'b0}}, credit_load_value} :
          {{(SUM_W - KW) {1'b0}}, credit_reg[channel]};
      wire [SUM_W-1:0] transfer_term = transfer_hit ?
          {{(SUM_W - KW) {1'b0}}, s_axis_credit_tdata} : {SUM_W{1'b0}};
      wire [SUM_W-1:0] add_term = add_hit ?
          {{(SUM_W - AW) {credit_add_value[AW-1]}}, credit_add_value} : {SUM_W{1'b0}};
      wire [SUM_W-1:0] credit_sum = credit_base + transfer_term + add_term;
      wire [SUM_W-1:0] credit_less = credit_sum - 1'b1;
      wire credit_high = !credit_sum[SUM_W-1] &&
          (credit_sum[SUM_W-2:KW] != {(SUM_W - 1 - KW) {1'b0}});
      wire credit_less_high = !credit_less[SUM_W-1] &&
          (credit_less[SUM_W-2:KW] != {(SUM_W - 1 - KW) {1'b0}});
      wire [KW-1:0] credit_kept = limit(credit_sum);
      wire [KW-1:0] credit_taken = limit(credit_less);

      // A floor is placed when the count leaves zero with records waiting
      wire            floor_start = floor_pending_reg[channel] && credit_available[channel] &&
                                    head_valid[channel] && head_seen_reg[channel];
      wire floor_drop = floor_pending_reg[channel] && credit_available[channel] &&
          !queue_occupied[channel];
      wire            floor_raise = floor_update_valid_reg &&
          (floor_update_channel_reg == channel) &&
          (!floor_valid_reg[channel] || !update_gap[TW-1]);
      wire            floor_expire = (sweep_reg == CHANNEL_ID) && floor_valid_reg[channel] &&
                                     (floor_age[TW-1:TW-2] == 2'b01);

      always @(*) begin
        credit_overflow[channel] = transfer_hit && (take_hit ? credit_less_high : credit_high);
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          credit_reg[channel]        <= {KW{1'b0}};
          floor_pending_reg[channel] <= 1'b0;
          head_seen_reg[channel]     <= 1'b0;
          floor_valid_reg[channel]   <= 1'b0;
          floor_reg[channel]         <= {TW{1'b0}};
        end else begin
          credit_reg[channel]    <= take_hit ? credit_taken : credit_kept;
          head_seen_reg[channel] <= head_valid[channel] && !pop_hit;

          if (!credit_available[channel]) begin
            floor_pending_reg[channel] <= 1'b1;
          end else if (floor_start || floor_drop) begin
            floor_pending_reg[channel] <= 1'b0;
          end

          if (floor_start) begin
            floor_reg[channel]       <= time_reg + {8'd0, head_expiry_reg[channel]};
            floor_valid_reg[channel] <= 1'b1;
          end else if (floor_raise) begin
            floor_reg[channel]       <= floor_update_value_reg;
            floor_valid_reg[channel] <= 1'b1;
          end else if (floor_expire) begin
            floor_valid_reg[channel] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        head_expiry_reg[channel] <= (twice_period_extra > `MCF_HOLD_BOUND) ?
            `MCF_HOLD_BOUND : twice_period_extra[15:0];
      end

      assign credit_available[channel] = (credit_reg[channel] != {KW{1'b0}});
      assign record_eligible[channel] = head_valid[channel] && credit_available[channel] &&
          !floor_pending_reg[channel] && room_reg[size];
      assign pilot_waiting[channel] = head_valid[channel] && !credit_available[channel] &&
          (head[`MCF_DESC_TYPE] == `MCF_TYPE_ACQUISITION);
      assign credit_count[channel*KW+:KW] = credit_reg[channel];

      always @(posedge clk) begin
        if (!rst_n) begin
          leaf_valid_reg[channel] <= 1'b0;
        end else begin
          leaf_valid_reg[channel] <= record_eligible[channel];
        end
      end

      // Only a backlog record is held back by the floor
      always @(posedge clk) begin
        leaf_key_reg[channel*TW+:TW] <= (head_flag && floor_valid_reg[channel] &&
                                         !floor_gap[TW-1] &&
                                         (floor_gap != {TW{1'b0}})) ? floor_reg[channel] : deadline;
      end
    end
  endgenerate

  genvar buffer;
  generate
    for (buffer = 0; buffer < NUM_RETENTION; buffer = buffer + 1) begin : g_buffer_leaf
      always @(posedge clk) begin
        if (!rst_n) begin
          leaf_valid_reg[NUM_CHANNELS+buffer] <= 1'b0;
        end else begin
          leaf_valid_reg[NUM_CHANNELS+buffer] <= analysis_pending[buffer];
        end
      end

      always @(posedge clk) begin
        leaf_key_reg[(NUM_CHANNELS+buffer)*TW+:TW] <= analysis_deadline[buffer*TW+:TW];
      end
    end
  endgenerate

  // Comparison tree
  wire               winner_valid;
  wire [INDEX_W-1:0] winner_index;
  wire [     TW-1:0] winner_key;

  mcf_edf_tree #(
      .NUM_CANDIDATES(CANDIDATES),
      .KEY_W         (TW),
      .LEVELS        (LEVELS),
      .INDEX_W       (INDEX_W)
  ) u_tree (
      .clk            (clk),
      .rst_n          (rst_n),
      .candidate_valid(leaf_valid_reg),
      .candidate_key  (leaf_key_reg),
      .winner_valid   (winner_valid),
      .winner_index   (winner_index),
      .winner_key     (winner_key)
  );

  // Commit
  reg [SETTLE_W-1:0] settle_reg;
  reg next_valid_reg;
  reg next_ready_reg;
  reg next_request_reg;
  reg [JW-1:0] next_job_reg;
  reg [`MCF_INPUT_ADDR_W-1:0] next_first_reg;
  reg [`MCF_INPUT_ADDR_W-1:0] next_middle_reg;
  reg next_slot_reg;
  reg [JW-1:0] analysis_job_reg[0:NUM_RETENTION-1];

  wire feeder_near_end;
  wire load_ready;
  wire winner_record = ({1'b0, winner_index} < NUM_CHANNELS[INDEX_W:0]);
  wire [CW-1:0] winner_channel;
  wire [`MCF_RETENTION_ID_W-1:0] winner_buffer;

  // The winner's index names a channel or, past the channels, a buffer
  /* verilator lint_off UNUSEDSIGNAL */
  wire [INDEX_W-1:0] winner_offset = winner_index - NUM_CHANNELS[INDEX_W-1:0];
  wire [EW-1:0] winner_head = head_data[winner_channel*EW+:EW];
  wire [CW+INDEX_W-1:0] winner_wide = {{CW{1'b0}}, winner_index};
  /* verilator lint_on UNUSEDSIGNAL */

  assign winner_channel = winner_wide[CW-1:0];
  assign winner_buffer  = winner_offset[`MCF_RETENTION_ID_W-1:0];
  wire                winner_still = winner_record ? record_eligible[winner_channel[CHANNEL_INDEX_W-1:0]] :
                                                     analysis_pending[winner_buffer[BUFFER_INDEX_W-1:0]];
  wire                commit_fire = winner_valid && winner_still && (settle_reg == {SETTLE_W{1'b0}}) &&
                                    !next_valid_reg && feeder_near_end;
  wire commit_analysis = commit_fire && !winner_record;

  assign commit_record  = commit_fire && winner_record;
  assign commit_channel = winner_channel;
  assign commit_size    = winner_head[`MCF_DESC_SIZE];

  // Record job from the head descriptor
  reg [JW-1:0] record_job;

  always @(*) begin
    record_job                        = {JW{1'b0}};
    record_job[`MCF_JOB_KIND]         = `MCF_KIND_RECORD;
    record_job[`MCF_JOB_CHANNEL]      = winner_channel;
    record_job[`MCF_JOB_TYPE]         = winner_head[`MCF_DESC_TYPE];
    record_job[`MCF_JOB_SIZE]         = winner_head[`MCF_DESC_SIZE];
    record_job[`MCF_JOB_ORDER]        = winner_head[`MCF_DESC_ORDER];
    record_job[`MCF_JOB_GENERATION]   = winner_head[`MCF_DESC_GENERATION];
    record_job[`MCF_JOB_RESTART]      = winner_head[`MCF_DESC_RESTART];
    record_job[`MCF_JOB_SHIFT]        = winner_head[`MCF_DESC_SHIFT];
    record_job[`MCF_JOB_CP]           = winner_head[`MCF_DESC_CP];
    record_job[`MCF_JOB_SYMBOL]       = winner_head[`MCF_DESC_SYMBOL];
    record_job[`MCF_JOB_START_COUNT]  = winner_head[`MCF_DESC_START_COUNT];
    record_job[`MCF_JOB_REORDER_BASE] = reorder_pointer_reg;
  end

  // Analysis job from the stored pilot
  reg [JW-1:0] analysis_job;

  always @(*) begin
    analysis_job                = analysis_job_reg[winner_buffer[BUFFER_INDEX_W-1:0]];
    analysis_job[`MCF_JOB_PASS] = analysis_pass[winner_buffer[BUFFER_INDEX_W-1:0]];
  end

  // Retention grant for acquisition pilots, one cycle after commit
  wire                           grant_valid;
  wire [`MCF_RETENTION_ID_W-1:0] grant_buffer;
  wire                           prepare = next_valid_reg && !next_ready_reg;
  wire                           grant_request = prepare && next_request_reg;
  wire                           load_fire = next_valid_reg && next_ready_reg && load_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      settle_reg             <= {SETTLE_W{1'b0}};
      next_valid_reg         <= 1'b0;
      next_ready_reg         <= 1'b0;
      next_request_reg       <= 1'b0;
      floor_update_valid_reg <= 1'b0;
    end else begin
      if (commit_fire) begin
        settle_reg <= SETTLE[SETTLE_W-1:0];
      end else if (settle_reg != {SETTLE_W{1'b0}}) begin
        settle_reg <= settle_reg - 1'b1;
      end

      if (commit_fire) begin
        next_valid_reg <= 1'b1;
        next_ready_reg <= 1'b0;
        next_request_reg <= winner_record && (winner_head[`MCF_DESC_TYPE] == `MCF_TYPE_ACQUISITION);
      end else if (load_fire) begin
        next_valid_reg <= 1'b0;
      end else if (prepare) begin
        next_ready_reg <= 1'b1;
      end

      floor_update_valid_reg <= commit_record && winner_head[DW];
    end
  end

  always @(posedge clk) begin
    if (commit_fire) begin
      next_job_reg    <= winner_record ? record_job : analysis_job;
      next_first_reg  <= winner_head[`MCF_DESC_FIRST];
      next_middle_reg <= winner_head[`MCF_DESC_MIDDLE];
      next_slot_reg   <= winner_head[`MCF_DESC_SLOT];
      if (!winner_record) begin
        next_first_reg  <= {`MCF_INPUT_ADDR_W{1'b0}};
        next_middle_reg <= {`MCF_INPUT_ADDR_W{1'b0}};
      end
    end else if (grant_request && grant_valid) begin
      next_job_reg[`MCF_JOB_COPY]   <= 1'b1;
      next_job_reg[`MCF_JOB_BUFFER] <= grant_buffer;
    end
    floor_update_channel_reg <= winner_channel;
    floor_update_value_reg   <= winner_key + {6'd0, winner_head[`MCF_DESC_PERIOD]};
  end

  genvar store;
  generate
    for (store = 0; store < NUM_RETENTION; store = store + 1) begin : g_store
      always @(posedge clk) begin
        if (grant_request && grant_valid && (grant_buffer == store)) begin
          analysis_job_reg[store]                        <= next_job_reg;
          analysis_job_reg[store][`MCF_JOB_KIND]         <= `MCF_KIND_ANALYSIS;
          analysis_job_reg[store][`MCF_JOB_BUFFER]       <= grant_buffer;
          analysis_job_reg[store][`MCF_JOB_REORDER_BASE] <= {`MCF_REORDER_ADDR_W{1'b0}};
        end
      end
    end
  endgenerate

  // Retention ownership
  wire result_end = result_valid && result_last;

  mcf_retention_owner #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .NUM_RETENTION(NUM_RETENTION)
  ) u_owner (
      .clk(clk),
      .rst_n(rst_n),
      .time_now(time_reg),
      .reserve_timeout(reserve_timeout),
      .symbol_valid(push_valid),
      .symbol_channel(symbol_channel),
      .symbol_period(symbol_descriptor[`MCF_DESC_PERIOD]),
      .pilot_waiting(pilot_waiting),
      .grant_request_valid(grant_request),
      .grant_request_channel(next_job_reg[`MCF_JOB_CHANNEL]),
      .grant_valid(grant_valid),
      .grant_buffer(grant_buffer),
      .analysis_dispatch_valid(commit_analysis),
      .analysis_dispatch_buffer(winner_buffer),
      .copy_done_valid         (result_end && (result_job[`MCF_JOB_KIND] == `MCF_KIND_RECORD) &&
                                result_job[`MCF_JOB_COPY]),
      .copy_done_buffer(result_job[`MCF_JOB_BUFFER]),
      .analysis_end_valid(result_end && (result_job[`MCF_JOB_KIND] == `MCF_KIND_ANALYSIS)),
      .analysis_end_buffer(result_job[`MCF_JOB_BUFFER]),
      .odd_request_valid(odd_request_valid),
      .odd_request_buffer(odd_request_buffer),
      .buffer_release_valid(buffer_release_valid),
      .buffer_release_buffer(buffer_release_buffer),
      .estimator_busy(estimator_busy),
      .apply_valid(apply_valid),
      .apply_channel(apply_channel),
      .channel_enable(channel_enable),
      .channel_acquiring(channel_acquiring),
      .pending(analysis_pending),
      .pending_pass(analysis_pass),
      .pending_deadline(analysis_deadline),
      .retention_owned(retention_owned),
      .retention_owner(retention_owner),
      .retention_aborted(retention_aborted),
      .analysis_done_valid(analysis_done_valid),
      .analysis_done_buffer(analysis_done_buffer),
      .analysis_done_pass(analysis_done_pass),
      .analysis_done_channel(analysis_done_channel),
      .acq_skipped_valid(acq_skipped_valid),
      .acq_skipped_channel(acq_skipped_channel),
      .acq_aborted_valid(acq_aborted_valid),
      .acq_aborted_channel(acq_aborted_channel)
  );

  // Feeder
  mcf_feeder #(
      .INPUT_WORDS   (INPUT_WORDS),
      .MIN_HALF_WORDS(MIN_HALF_WORDS),
      .LOOKAHEAD     (LOOKAHEAD)
  ) u_feeder (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .load_valid            (next_valid_reg && next_ready_reg),
      .load_ready            (load_ready),
      .load_job              (next_job_reg),
      .load_first            (next_first_reg),
      .load_middle           (next_middle_reg),
      .load_slot             (next_slot_reg),
      .near_end              (feeder_near_end),
      .chain_write_valid     (chain_write_valid),
      .chain_write_granule   (chain_write_granule),
      .chain_write_next      (chain_write_next),
      .memory_read_valid     (memory_read_valid),
      .memory_read_address   (memory_read_address),
      .memory_read_data      (memory_read_data),
      .retention_read_valid  (retention_read_valid),
      .retention_read_buffer (retention_read_buffer),
      .retention_read_address(retention_read_address),
      .retention_read_data   (retention_read_data),
      .feed_valid            (feed_valid),
      .feed_first            (feed_first),
      .feed_last             (feed_last),
      .feed_index            (feed_index),
      .feed_data             (feed_data),
      .feed_job              (feed_job),
      .release_valid         (release_valid),
      .release_channel       (release_channel),
      .release_slot          (release_slot),
      .release_granules      (release_granules)
  );

  // Performance
  reg any_eligible_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      any_eligible_reg <= 1'b0;
    end else begin
      any_eligible_reg <= |leaf_valid_reg;
    end
  end

  assign perf_busy  = feed_valid;
  assign perf_ready = feed_valid || any_eligible_reg;

endmodule
