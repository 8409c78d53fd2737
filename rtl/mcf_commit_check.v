`include "mcf_defs.vh"

// Commit admission. COMMIT writes queue the channel in arrival order, and one
// check at a time takes a snapshot of the channel's shadow settings, reads the
// shadow pilot table in sequence and computes the ring size, then picks the first
// failing rule (RANGE, GAINS, PENDING, RATE, DRAINING, MEMORY). An accepted commit is
// offered to the ingress and held until commit_ready. Its verdict follows one
// cycle after the handover, when the ingress has taken the registered commit, so
// CHECKING drops only once an immediate commit is applied, and the next check
// sees the free pool already reduced by this one.
module mcf_commit_check #(
    parameter NUM_CHANNELS = 16
) (
    input wire clk,
    input wire rst_n,

    // Commit requests from the host
    input  wire                      request_valid,
    input  wire [`MCF_CHANNEL_W-1:0] request_channel,
    output wire [  NUM_CHANNELS-1:0] checking,

    // Channel state
    input wire [    NUM_CHANNELS*`MCF_CFG_W-1:0] shadow_config,
    input wire [NUM_CHANNELS*`MCF_ACQ_CFG_W-1:0] shadow_acquisition,
    input wire [NUM_CHANNELS*`MCF_TRK_CFG_W-1:0] shadow_tracking,
    input wire [               NUM_CHANNELS-1:0] awaiting_apply,
    input wire [               NUM_CHANNELS-1:0] active_enable,
    input wire [NUM_CHANNELS*`MCF_GRANULE_W-1:0] active_granules,
    input wire [            NUM_CHANNELS*16-1:0] effective_rate,
    input wire [                           20:0] total_rate,
    input wire [       `MCF_GRANULE_COUNT_W-1:0] free_granules,
    input wire [               NUM_CHANNELS-1:0] slot_draining,

    // Shadow pilot table, read latency 1
    input  wire                          tables_ready,
    output wire                          scan_valid,
    output wire [    `MCF_CHANNEL_W-1:0] scan_channel,
    output wire [`MCF_TABLE_INDEX_W-1:0] scan_index,
    output wire                          scan_busy,
    input  wire [   `MCF_POSITION_W-1:0] scan_data,

    // Commit to the ingress
    output wire                      commit_valid,
    output wire [`MCF_CHANNEL_W-1:0] commit_channel,
    output wire [    `MCF_CFG_W-1:0] commit_config,
    output wire [`MCF_GRANULE_W-1:0] commit_granules,
    output wire                      commit_new_ring,
    output wire                      commit_immediate,
    input  wire                      commit_ready,
    output wire [`MCF_ACQ_CFG_W-1:0] commit_acquisition,
    output wire [`MCF_TRK_CFG_W-1:0] commit_tracking,

    // Outcome of each check
    output reg                      verdict_valid,
    output reg [`MCF_CHANNEL_W-1:0] verdict_channel,
    output reg                      verdict_accepted,
    output reg [ `MCF_REASON_W-1:0] verdict_reason
);

  localparam CW = `MCF_CHANNEL_W;
  localparam GW = `MCF_GRANULE_W;
  localparam COUNT_W = $clog2(NUM_CHANNELS + 1);
  localparam INDEX_W = (NUM_CHANNELS <= 2) ? 1 : $clog2(NUM_CHANNELS);

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_LOAD = 3'd1;
  localparam [2:0] STATE_SCAN = 3'd2;
  localparam [2:0] STATE_DECIDE = 3'd3;
  localparam [2:0] STATE_OFFER = 3'd4;
  localparam [2:0] STATE_HANDOVER = 3'd5;

  // Cycles from the snapshot until the ring size and the rate sum have settled
  localparam [3:0] SETTLE_CYCLES = 4'd7;

  localparam [5:0] ACQ_PILOT_LIMIT = 6'd32;
  localparam [4:0] TRACK_PILOT_LIMIT = 5'd16;
  localparam [5:0] TRACK_TABLE_BASE = 6'd32;
  localparam [20:0] RATE_LIMIT = 21'd65536;
  localparam [15:0] RATE_MIN = 16'd1024;
  localparam [15:0] RATE_MAX = 16'd16384;
  // Bursts of all 16 channels together stay within the hold bound's margin
  localparam [15:0] DEPTH_MAX = 16'd128;
  localparam [17:0] GAIN_SUM_LIMIT = 18'd131072;

  reg [2:0] state_reg;
  reg [CW-1:0] channel_reg;
  reg [NUM_CHANNELS-1:0] checking_reg;

  // Request queue, at most one entry per channel because CHECKING filters repeats
  wire queue_push = request_valid && !checking_reg[request_channel[INDEX_W-1:0]];
  wire queue_valid;
  wire [CW-1:0] queue_channel;
  wire queue_pop = (state_reg == STATE_IDLE) && queue_valid;

  // Queue status is only observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_ready;
  wire [COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mcf_fifo #(
      .WIDTH(CW),
      .DEPTH(NUM_CHANNELS)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push),
      .push_ready(queue_ready),
      .push_data (request_channel),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_channel),
      .count     (queue_count)
  );

  // Snapshot of the shadow settings
  reg [`MCF_CFG_W-1:0] config_reg;
  reg [`MCF_ACQ_CFG_W-1:0] acquisition_reg;
  reg [`MCF_TRK_CFG_W-1:0] tracking_reg;

  wire enable = config_reg[`MCF_CFG_ENABLE];
  wire [1:0] size = config_reg[`MCF_CFG_SIZE];
  wire [2:0] order = config_reg[`MCF_CFG_ORDER];
  wire [9:0] prefix = config_reg[`MCF_CFG_CP];
  wire [15:0] rate = config_reg[`MCF_CFG_RATE];
  wire [15:0] depth = config_reg[`MCF_CFG_DEPTH];
  wire [5:0] acq_pilots = acquisition_reg[`MCF_ACQ_CFG_PILOTS];
  wire [4:0] track_pilots = tracking_reg[`MCF_TRK_CFG_PILOTS];
  wire [3:0] lock_count = tracking_reg[`MCF_TRK_CFG_LOCK_COUNT];
  wire [3:0] loss_count = tracking_reg[`MCF_TRK_CFG_LOSS_COUNT];

  // RANGE over the fields. The range D needs no check because its 5-bit field
  // cannot exceed 31.
  wire [10:0] quarter_size = 11'd64 << size;
  wire field_fail = (order > 3'd4) || prefix[0] || ({1'b0, prefix} > quarter_size)
      || (rate < RATE_MIN) || (rate > RATE_MAX) || (depth < 16'd2) || (depth > DEPTH_MAX)
      || (acq_pilots > ACQ_PILOT_LIMIT) || (track_pilots > TRACK_PILOT_LIMIT)
      || (lock_count == 4'd0) || (loss_count == 4'd0);

  // GAINS: the loop of an automatic channel is stable only for KI > 0 and
  // 2 KP + KI < 2 in unsigned 0.16
  wire mode = config_reg[`MCF_CFG_MODE];
  wire [15:0] proportional_gain = tracking_reg[`MCF_TRK_CFG_KP];
  wire [15:0] integral_gain = tracking_reg[`MCF_TRK_CFG_KI];
  wire [17:0] gain_sum = {1'b0, proportional_gain, 1'b0} + {2'b00, integral_gain};
  wire gains_fail = (mode == `MCF_MODE_AUTO)
      && ((integral_gain == 16'd0) || (gain_sum >= GAIN_SUM_LIMIT));

  // Table scan: the first P acquisition positions, then the first tracking ones
  wire [5:0] acq_scan_count = (acq_pilots > ACQ_PILOT_LIMIT) ? 6'd0 : acq_pilots;
  wire [5:0] track_scan_end = TRACK_TABLE_BASE
      + ((track_pilots > TRACK_PILOT_LIMIT) ? 6'd0 : {1'b0, track_pilots});

  reg [5:0] scan_index_reg;
  reg scan_track_reg;
  reg scan_done_reg;
  reg [3:0] settle_reg;

  wire scan_acq_issue = !scan_track_reg && (scan_index_reg < acq_scan_count);
  wire scan_track_issue = scan_track_reg && (scan_index_reg < track_scan_end);
  wire scan_issue = (state_reg == STATE_SCAN) && enable && tables_ready && !scan_done_reg
      && (scan_acq_issue || scan_track_issue);

  assign scan_valid   = scan_issue;
  assign scan_channel = channel_reg;
  assign scan_index   = scan_index_reg;
  // The table stays held from the snapshot until the ingress has taken the
  // commit, so no host write lands between the scan and the PENDING lock of an
  // accepted commit, or between an immediate commit and its apply
  assign scan_busy    = (state_reg != STATE_IDLE);

  // Returned positions
  reg                       result_valid_reg;
  reg                       result_track_reg;
  reg                       result_first_track_reg;
  reg [`MCF_POSITION_W-1:0] previous_position_reg;
  reg                       table_fail_reg;

  reg                       position_too_large;
  always @(*) begin
    case (size)
      2'd0:    position_too_large = |scan_data[11:8];
      2'd1:    position_too_large = |scan_data[11:9];
      2'd2:    position_too_large = |scan_data[11:10];
      default: position_too_large = scan_data[11];
    endcase
  end

  wire position_fail = position_too_large
      || (result_track_reg && !result_first_track_reg && (scan_data <= previous_position_reg));

  // Ring size of the snapshot
  wire [GW-1:0] granules;

  mcf_ring_size u_ring_size (
      .clk     (clk),
      .size    (size),
      .prefix  (prefix),
      .rate    (rate),
      .depth   (depth),
      .granules(granules)
  );

  // Sum of the other channels' rates plus this one. The own rate is taken live
  // and delayed like the total, because a pending decrease of this channel can
  // apply during the check and a snapshot would then undercount the others.
  reg [15:0] own_rate_reg;
  reg [15:0] own_rate_aligned_reg;
  reg [20:0] others_rate_reg;
  reg        rate_fail_reg;
  reg        field_fail_reg;
  reg        gains_fail_reg;

  always @(posedge clk) begin
    own_rate_reg         <= effective_rate[channel_reg*16+:16];
    own_rate_aligned_reg <= own_rate_reg;
    others_rate_reg      <= total_rate - {5'd0, own_rate_aligned_reg};
    rate_fail_reg        <= (others_rate_reg + {5'd0, rate}) > RATE_LIMIT;
    field_fail_reg       <= field_fail;
    gains_fail_reg       <= gains_fail;
  end

  // Decision inputs of the checked channel
  wire                     pending_now = awaiting_apply[channel_reg[INDEX_W-1:0]];
  wire                     enabled_now = active_enable[channel_reg[INDEX_W-1:0]];
  wire [           GW-1:0] granules_now = active_granules[channel_reg*GW+:GW];
  wire                     draining_now = slot_draining[channel_reg[INDEX_W-1:0]];
  wire                     new_ring = !enabled_now || (granules != granules_now);
  wire                     memory_fail = {1'b0, granules} > free_granules;

  reg  [`MCF_REASON_W-1:0] reason;
  always @(*) begin
    if (field_fail_reg || table_fail_reg) begin
      reason = `MCF_REASON_RANGE;
    end else if (gains_fail_reg) begin
      reason = `MCF_REASON_GAINS;
    end else if (pending_now) begin
      reason = `MCF_REASON_PENDING;
    end else if (rate_fail_reg) begin
      reason = `MCF_REASON_RATE;
    end else if (new_ring && draining_now) begin
      reason = `MCF_REASON_DRAINING;
    end else if (new_ring && memory_fail) begin
      reason = `MCF_REASON_MEMORY;
    end else begin
      reason = `MCF_REASON_NONE;
    end
  end

  // Offer to the ingress
  reg           offer_reg;
  reg  [GW-1:0] offer_granules_reg;
  reg           offer_new_ring_reg;
  reg           offer_immediate_reg;

  wire          commit_fire = offer_reg && commit_ready;

  assign commit_valid       = commit_fire;
  assign commit_channel     = channel_reg;
  assign commit_config      = config_reg;
  assign commit_granules    = offer_granules_reg;
  assign commit_new_ring    = offer_new_ring_reg;
  assign commit_immediate   = offer_immediate_reg;
  assign commit_acquisition = acquisition_reg;
  assign commit_tracking    = tracking_reg;

  // Sequencer
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg              <= STATE_IDLE;
      channel_reg            <= {CW{1'b0}};
      scan_index_reg         <= 6'd0;
      scan_track_reg         <= 1'b0;
      scan_done_reg          <= 1'b0;
      settle_reg             <= 4'd0;
      result_valid_reg       <= 1'b0;
      result_track_reg       <= 1'b0;
      result_first_track_reg <= 1'b0;
      table_fail_reg         <= 1'b0;
      offer_reg              <= 1'b0;
      offer_granules_reg     <= {GW{1'b0}};
      offer_new_ring_reg     <= 1'b0;
      offer_immediate_reg    <= 1'b0;
      verdict_valid          <= 1'b0;
      verdict_channel        <= {CW{1'b0}};
      verdict_accepted       <= 1'b0;
      verdict_reason         <= `MCF_REASON_NONE;
    end else begin
      verdict_valid    <= 1'b0;
      result_valid_reg <= scan_issue;
      result_track_reg <= scan_track_reg;

      if (scan_issue) begin
        result_first_track_reg <= scan_track_reg && (scan_index_reg == TRACK_TABLE_BASE);
      end

      if (result_valid_reg && position_fail) begin
        table_fail_reg <= 1'b1;
      end

      case (state_reg)
        STATE_IDLE: begin
          if (queue_valid) begin
            channel_reg <= queue_channel;
            state_reg   <= STATE_LOAD;
          end
        end

        STATE_LOAD: begin
          scan_index_reg <= 6'd0;
          scan_track_reg <= 1'b0;
          scan_done_reg  <= 1'b0;
          settle_reg     <= 4'd0;
          table_fail_reg <= 1'b0;
          state_reg      <= STATE_SCAN;
        end

        STATE_SCAN: begin
          if (settle_reg != SETTLE_CYCLES) begin
            settle_reg <= settle_reg + 4'd1;
          end

          if (!enable) begin
            // A disabling commit skips every check and is applied at once
            offer_reg           <= 1'b1;
            offer_granules_reg  <= {GW{1'b0}};
            offer_new_ring_reg  <= 1'b0;
            offer_immediate_reg <= 1'b1;
            state_reg           <= STATE_OFFER;
          end else if (tables_ready && !scan_done_reg) begin
            if (scan_issue) begin
              scan_index_reg <= scan_index_reg + 6'd1;
            end else if (!scan_track_reg) begin
              scan_index_reg <= TRACK_TABLE_BASE;
              scan_track_reg <= 1'b1;
            end else begin
              scan_done_reg <= 1'b1;
            end
          end else if (scan_done_reg && !result_valid_reg && (settle_reg == SETTLE_CYCLES)) begin
            state_reg <= STATE_DECIDE;
          end
        end

        STATE_DECIDE: begin
          if (reason == `MCF_REASON_NONE) begin
            offer_reg           <= 1'b1;
            offer_granules_reg  <= granules;
            offer_new_ring_reg  <= new_ring;
            offer_immediate_reg <= !enabled_now;
            state_reg           <= STATE_OFFER;
          end else begin
            verdict_valid    <= 1'b1;
            verdict_channel  <= channel_reg;
            verdict_accepted <= 1'b0;
            verdict_reason   <= reason;
            state_reg        <= STATE_IDLE;
          end
        end

        STATE_OFFER: begin
          if (commit_ready) begin
            offer_reg <= 1'b0;
            state_reg <= STATE_HANDOVER;
          end
        end

        STATE_HANDOVER: begin
          verdict_valid    <= 1'b1;
          verdict_channel  <= channel_reg;
          verdict_accepted <= 1'b1;
          verdict_reason   <= `MCF_REASON_NONE;
          state_reg        <= STATE_IDLE;
        end

        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  // Snapshot and position registers need no reset
  always @(posedge clk) begin
    if (state_reg == STATE_LOAD) begin
      config_reg      <= shadow_config[channel_reg*`MCF_CFG_W+:`MCF_CFG_W];
      acquisition_reg <= shadow_acquisition[channel_reg*`MCF_ACQ_CFG_W+:`MCF_ACQ_CFG_W];
      tracking_reg    <= shadow_tracking[channel_reg*`MCF_TRK_CFG_W+:`MCF_TRK_CFG_W];
    end
    if (result_valid_reg && result_track_reg) begin
      previous_position_reg <= scan_data;
    end
  end

  // CHECKING covers the queue, the check and the wait for commit_ready, and it
  // drops together with the verdict so STATUS never shows a stale REASON
  integer channel;
  always @(posedge clk) begin
    if (!rst_n) begin
      checking_reg <= {NUM_CHANNELS{1'b0}};
    end else begin
      for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin
        if (queue_push && (request_channel == channel[CW-1:0])) begin
          checking_reg[channel] <= 1'b1;
        end else if (verdict_valid && (verdict_channel == channel[CW-1:0])) begin
          checking_reg[channel] <= 1'b0;
        end
      end
    end
  end

  assign checking = checking_reg;

endmodule
