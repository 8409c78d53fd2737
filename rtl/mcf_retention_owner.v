`include "mcf_defs.vh"

// Retention buffer ownership and the analysis candidates.
// An acquisition pilot of an acquiring channel is granted a buffer at
// dispatch, either the one reserved for it or the lowest free one. A channel
// that finds none is skipped and queues by age, and the next freed buffer is
// reserved for the oldest queued channel. The reservation is dropped as soon
// as the holder can't use it or has let its own symbol periods run out. An
// abort cancels the pending analysis but keeps the buffer owned until no job
// of it is in flight and the estimator has let go of it.
module mcf_retention_owner #(
    parameter NUM_CHANNELS  = 16,
    parameter NUM_RETENTION = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [`MCF_TIME_W-1:0] time_now,
    input wire [           15:0] reserve_timeout,

    // Accepted symbols and channels held up by a pilot without credit
    input wire                      symbol_valid,
    input wire [`MCF_CHANNEL_W-1:0] symbol_channel,
    input wire [ `MCF_PERIOD_W-1:0] symbol_period,
    input wire [  NUM_CHANNELS-1:0] pilot_waiting,

    // Grant at dispatch of an acquisition pilot
    input  wire                           grant_request_valid,
    input  wire [     `MCF_CHANNEL_W-1:0] grant_request_channel,
    output wire                           grant_valid,
    output wire [`MCF_RETENTION_ID_W-1:0] grant_buffer,

    // Job progress
    input wire                           analysis_dispatch_valid,
    input wire [`MCF_RETENTION_ID_W-1:0] analysis_dispatch_buffer,
    input wire                           copy_done_valid,
    input wire [`MCF_RETENTION_ID_W-1:0] copy_done_buffer,
    input wire                           analysis_end_valid,
    input wire [`MCF_RETENTION_ID_W-1:0] analysis_end_buffer,

    // Estimator side
    input wire                           odd_request_valid,
    input wire [`MCF_RETENTION_ID_W-1:0] odd_request_buffer,
    input wire                           buffer_release_valid,
    input wire [`MCF_RETENTION_ID_W-1:0] buffer_release_buffer,
    input wire [      NUM_RETENTION-1:0] estimator_busy,

    // Channel state
    input wire                      apply_valid,
    input wire [`MCF_CHANNEL_W-1:0] apply_channel,
    input wire [  NUM_CHANNELS-1:0] channel_enable,
    input wire [  NUM_CHANNELS-1:0] channel_acquiring,

    // Analysis candidates
    output wire [            NUM_RETENTION-1:0] pending,
    output wire [            NUM_RETENTION-1:0] pending_pass,
    output wire [NUM_RETENTION*`MCF_TIME_W-1:0] pending_deadline,

    // Ownership
    output wire [               NUM_RETENTION-1:0] retention_owned,
    output wire [NUM_RETENTION*`MCF_CHANNEL_W-1:0] retention_owner,
    output wire [               NUM_RETENTION-1:0] retention_aborted,

    // Events
    output wire                           analysis_done_valid,
    output wire [`MCF_RETENTION_ID_W-1:0] analysis_done_buffer,
    output wire                           analysis_done_pass,
    output wire [     `MCF_CHANNEL_W-1:0] analysis_done_channel,
    output wire                           acq_skipped_valid,
    output wire [     `MCF_CHANNEL_W-1:0] acq_skipped_channel,
    output wire                           acq_aborted_valid,
    output wire [     `MCF_CHANNEL_W-1:0] acq_aborted_channel
);

  localparam CW = `MCF_CHANNEL_W;
  localparam BW = `MCF_RETENTION_ID_W;
  localparam TW = `MCF_TIME_W;
  localparam PW = `MCF_PERIOD_W;
  localparam INDEX_W = (NUM_CHANNELS <= 2) ? 1 : $clog2(NUM_CHANNELS);
  localparam BUFFER_INDEX_W = (NUM_RETENTION <= 2) ? 1 : $clog2(NUM_RETENTION);

  // Buffer states
  localparam STATE_W = 3;
  localparam STATE_FREE = 3'd0;
  localparam STATE_RESERVED = 3'd1;
  localparam STATE_COPY = 3'd2;
  localparam STATE_PENDING = 3'd3;
  localparam STATE_RUNNING = 3'd4;
  localparam STATE_HOLD = 3'd5;

  reg [STATE_W-1:0] state_reg[0:NUM_RETENTION-1];
  reg [CW-1:0] owner_reg[0:NUM_RETENTION-1];
  reg [NUM_RETENTION-1:0] aborted_reg;
  reg [NUM_RETENTION-1:0] pass_reg;
  reg [TW-1:0] deadline_reg[0:NUM_RETENTION-1];
  reg [15:0] age_reg[0:NUM_RETENTION-1];
  reg [PW-1:0] elapsed_reg[0:NUM_RETENTION-1];
  reg [PW-1:0] period_reg[0:NUM_CHANNELS-1];

  // Skip queue as membership bits and an age matrix, older_reg[i*N+j] = i joined before j
  reg [NUM_CHANNELS-1:0] member_reg;
  reg [NUM_CHANNELS*NUM_CHANNELS-1:0] older_reg;

  reg analysis_done_valid_reg;
  reg [BW-1:0] analysis_done_buffer_reg;
  reg analysis_done_pass_reg;
  reg [CW-1:0] analysis_done_channel_reg;
  reg skipped_valid_reg;
  reg [CW-1:0] skipped_channel_reg;
  reg aborted_valid_reg;
  reg [CW-1:0] aborted_channel_reg;

  wire [NUM_CHANNELS-1:0] live_member = member_reg & channel_acquiring & channel_enable;

  // Buffer status
  reg [NUM_RETENTION-1:0] owned;
  reg [NUM_RETENTION-1:0] free;
  reg [NUM_RETENTION-1:0] owned_by_requester;
  reg [NUM_RETENTION-1:0] reserved_for_requester;
  reg [NUM_RETENTION-1:0] abort_now;
  reg [NUM_RETENTION-1:0] abort_hit;
  reg [NUM_RETENTION-1:0] reserve_cancel;
  integer buffer;

  always @(*) begin
    for (buffer = 0; buffer < NUM_RETENTION; buffer = buffer + 1) begin
      owned[buffer] = (state_reg[buffer] != STATE_FREE) && (state_reg[buffer] != STATE_RESERVED);
      free[buffer] = (state_reg[buffer] == STATE_FREE);
      owned_by_requester[buffer] = owned[buffer] && (owner_reg[buffer] == grant_request_channel);
      reserved_for_requester[buffer] = (state_reg[buffer] == STATE_RESERVED) &&
          (owner_reg[buffer] == grant_request_channel);
      abort_now[buffer] = owned[buffer] &&
          ((apply_valid && (apply_channel == owner_reg[buffer])) ||
           !channel_enable[owner_reg[buffer][INDEX_W-1:0]]);
      abort_hit[buffer] = abort_now[buffer] && !aborted_reg[buffer];
      reserve_cancel[buffer] = (state_reg[buffer] == STATE_RESERVED) &&
          (!channel_enable[owner_reg[buffer][INDEX_W-1:0]] ||
           !channel_acquiring[owner_reg[buffer][INDEX_W-1:0]] ||
           (apply_valid && (apply_channel == owner_reg[buffer])) ||
           pilot_waiting[owner_reg[buffer][INDEX_W-1:0]] ||
           (age_reg[buffer] >= reserve_timeout));
    end
  end

  // Oldest queued channel
  reg [NUM_CHANNELS-1:0] oldest;
  integer channel, other;
  integer queue_channel;

  always @(*) begin
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin
      oldest[channel] = live_member[channel];
      for (other = 0; other < NUM_CHANNELS; other = other + 1) begin
        if (live_member[other] && older_reg[other*NUM_CHANNELS+channel]) begin
          oldest[channel] = 1'b0;
        end
      end
    end
  end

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

  function [CW-1:0] lowest_channel;
    input [NUM_CHANNELS-1:0] set;
    integer position;
    begin
      lowest_channel = {CW{1'b0}};
      for (position = NUM_CHANNELS - 1; position >= 0; position = position - 1) begin
        if (set[position]) begin
          lowest_channel = position[CW-1:0];
        end
      end
    end
  endfunction

  // Grant decision
  wire          request_ok = grant_request_valid && channel_acquiring[grant_request_channel[INDEX_W-1:0]] &&
                             channel_enable[grant_request_channel[INDEX_W-1:0]] &&
                             !(apply_valid && (apply_channel == grant_request_channel));
  wire holds_buffer = |owned_by_requester;
  wire holds_live = |(owned_by_requester & ~aborted_reg);
  wire [BW:0] reserved_pick = lowest(reserved_for_requester);
  wire [BW:0] free_pick = lowest(free);
  wire queue_allows = !(|live_member) || oldest[grant_request_channel[INDEX_W-1:0]];
  wire grant_reserved = request_ok && !holds_buffer && reserved_pick[BW];
  wire          grant_free = request_ok && !holds_buffer && !reserved_pick[BW] && free_pick[BW] &&
                             queue_allows;
  wire skip = request_ok && !holds_live && !grant_reserved && !grant_free;
  wire queue_join = skip && !member_reg[grant_request_channel[INDEX_W-1:0]] && !reserved_pick[BW];

  assign grant_valid  = grant_reserved || grant_free;
  assign grant_buffer = grant_reserved ? reserved_pick[BW-1:0] : free_pick[BW-1:0];

  // Reservation of one free buffer per cycle for the oldest queued channel
  wire             reserve_fire = !grant_request_valid && (|live_member) && free_pick[BW];
  wire    [CW-1:0] reserve_channel = lowest_channel(oldest);

  // Owner of the lowest aborted buffer
  reg     [CW-1:0] abort_owner;
  integer          candidate;

  always @(*) begin
    abort_owner = owner_reg[0];
    for (candidate = NUM_RETENTION - 1; candidate >= 0; candidate = candidate - 1) begin
      if (abort_hit[candidate]) begin
        abort_owner = owner_reg[candidate];
      end
    end
  end

  // Period of each channel's latest accepted symbol
  genvar period_channel;
  generate
    for (
        period_channel = 0; period_channel < NUM_CHANNELS; period_channel = period_channel + 1
    ) begin : g_period
      always @(posedge clk) begin
        if (!rst_n) begin
          period_reg[period_channel] <= {PW{1'b0}};
        end else if (symbol_valid && (symbol_channel == period_channel)) begin
          period_reg[period_channel] <= symbol_period;
        end
      end
    end
  endgenerate

  // Buffer state machines
  genvar index;
  generate
    for (index = 0; index < NUM_RETENTION; index = index + 1) begin : g_buffer
      wire granted = grant_valid && (grant_buffer == index);
      wire reserved = reserve_fire && (free_pick[BW-1:0] == index);
      wire dispatched = analysis_dispatch_valid && (analysis_dispatch_buffer == index);
      wire copied = copy_done_valid && (copy_done_buffer == index);
      wire ended = analysis_end_valid && (analysis_end_buffer == index);
      wire odd = odd_request_valid && (odd_request_buffer == index);
      wire released = buffer_release_valid && (buffer_release_buffer == index);
      wire drained = aborted_reg[index] && !estimator_busy[index];
      wire [PW-1:0] holder_period = period_reg[owner_reg[index][INDEX_W-1:0]];
      wire period_end = ({1'b0, elapsed_reg[index]} + 1'b1) >= {1'b0, holder_period};

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg[index]   <= STATE_FREE;
          owner_reg[index]   <= {CW{1'b0}};
          aborted_reg[index] <= 1'b0;
          pass_reg[index]    <= `MCF_PASS_EVEN;
          age_reg[index]     <= 16'd0;
          elapsed_reg[index] <= {PW{1'b0}};
        end else begin
          if (abort_hit[index]) begin
            aborted_reg[index] <= 1'b1;
          end
          case (state_reg[index])
            STATE_FREE: begin
              if (granted) begin
                state_reg[index]   <= STATE_COPY;
                owner_reg[index]   <= grant_request_channel;
                aborted_reg[index] <= 1'b0;
              end else if (reserved) begin
                state_reg[index]   <= STATE_RESERVED;
                owner_reg[index]   <= reserve_channel;
                age_reg[index]     <= 16'd0;
                elapsed_reg[index] <= {PW{1'b0}};
              end
            end
            STATE_RESERVED: begin
              if (granted) begin
                state_reg[index]   <= STATE_COPY;
                aborted_reg[index] <= 1'b0;
              end else if (reserve_cancel[index]) begin
                state_reg[index] <= STATE_FREE;
              end else if (period_end) begin
                elapsed_reg[index] <= {PW{1'b0}};
                if (age_reg[index] != 16'hFFFF) begin
                  age_reg[index] <= age_reg[index] + 1'b1;
                end
              end else begin
                elapsed_reg[index] <= elapsed_reg[index] + 1'b1;
              end
            end
            STATE_COPY: begin
              if (copied) begin
                state_reg[index] <= aborted_reg[index] ? STATE_HOLD : STATE_PENDING;
                pass_reg[index]  <= `MCF_PASS_EVEN;
              end
            end
            STATE_PENDING: begin
              if (dispatched) begin
                state_reg[index] <= STATE_RUNNING;
              end else if (drained) begin
                state_reg[index] <= STATE_FREE;
              end
            end
            STATE_RUNNING: begin
              if (ended) begin
                state_reg[index] <= STATE_HOLD;
              end
            end
            STATE_HOLD: begin
              if (released || drained) begin
                state_reg[index] <= STATE_FREE;
              end else if (odd && !aborted_reg[index]) begin
                state_reg[index] <= STATE_PENDING;
                pass_reg[index]  <= `MCF_PASS_ODD;
              end
            end
            default: begin
              state_reg[index] <= STATE_FREE;
            end
          endcase
        end
      end

      always @(posedge clk) begin
        if (((state_reg[index] == STATE_COPY) && copied) ||
            ((state_reg[index] == STATE_HOLD) && odd)) begin
          deadline_reg[index] <= time_now + `MCF_ANALYSIS_SLACK;
        end
      end

      assign pending[index] = (state_reg[index] == STATE_PENDING) && !aborted_reg[index];
      assign pending_pass[index] = pass_reg[index];
      assign pending_deadline[index*TW+:TW] = deadline_reg[index];
      assign retention_owned[index] = owned[index];
      assign retention_owner[index*CW+:CW] = owner_reg[index];
      assign retention_aborted[index] = owned[index] && (aborted_reg[index] || abort_now[index]);
    end
  endgenerate

  // Skip queue
  always @(posedge clk) begin
    if (!rst_n) begin
      member_reg <= {NUM_CHANNELS{1'b0}};
      older_reg  <= {(NUM_CHANNELS * NUM_CHANNELS) {1'b0}};
    end else begin
      member_reg <= live_member;
      if (queue_join) begin
        member_reg[grant_request_channel[INDEX_W-1:0]] <= 1'b1;
        for (
            queue_channel = 0; queue_channel < NUM_CHANNELS; queue_channel = queue_channel + 1
        ) begin
          older_reg[queue_channel*NUM_CHANNELS+{28'd0, grant_request_channel}] <= live_member[queue_channel];
          older_reg[{28'd0, grant_request_channel}*NUM_CHANNELS+queue_channel] <= 1'b0;
        end
      end else if (grant_free || grant_reserved) begin
        member_reg[grant_request_channel[INDEX_W-1:0]] <= 1'b0;
      end else if (reserve_fire) begin
        member_reg[reserve_channel[INDEX_W-1:0]] <= 1'b0;
      end
    end
  end

  // Event pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      analysis_done_valid_reg <= 1'b0;
      skipped_valid_reg       <= 1'b0;
      aborted_valid_reg       <= 1'b0;
    end else begin
      analysis_done_valid_reg <= analysis_end_valid && !aborted_reg[analysis_end_buffer[BUFFER_INDEX_W-1:0]] &&
          (state_reg[analysis_end_buffer[BUFFER_INDEX_W-1:0]] == STATE_RUNNING);
      skipped_valid_reg <= skip;
      aborted_valid_reg <= |abort_hit;
    end
  end

  always @(posedge clk) begin
    analysis_done_buffer_reg  <= analysis_end_buffer;
    analysis_done_pass_reg    <= pass_reg[analysis_end_buffer[BUFFER_INDEX_W-1:0]];
    analysis_done_channel_reg <= owner_reg[analysis_end_buffer[BUFFER_INDEX_W-1:0]];
    skipped_channel_reg       <= grant_request_channel;
    aborted_channel_reg       <= abort_owner;
  end

  assign analysis_done_valid   = analysis_done_valid_reg;
  assign analysis_done_buffer  = analysis_done_buffer_reg;
  assign analysis_done_pass    = analysis_done_pass_reg;
  assign analysis_done_channel = analysis_done_channel_reg;
  assign acq_skipped_valid     = skipped_valid_reg;
  assign acq_skipped_channel   = skipped_channel_reg;
  assign acq_aborted_valid     = aborted_valid_reg;
  assign acq_aborted_channel   = aborted_channel_reg;

endmodule
