`include "mcf_defs.vh"

// Registers of one channel block: the shadow settings written by the host, the
// pending copy taken when a commit is handed to the ingress, and the active copy
// loaded from it when the ingress applies the commit. It also holds the event
// bits and counters of the channel and selects the first level of the read mux,
// which is registered so the block-wide mux only has to pick one of 16 words.
module mcf_channel_registers #(
    parameter CHANNEL = 0
) (
    input wire clk,
    input wire rst_n,

    // Host access
    input  wire        write_enable,
    input  wire [ 5:0] write_word,
    input  wire [31:0] write_data,
    input  wire [ 3:0] write_strobe,
    input  wire        read_capture,
    input  wire [ 5:0] read_word,
    output reg  [31:0] read_data,

    // Commit and apply
    input wire                      commit_fire,
    input wire [              32:0] commit_config,
    input wire [`MCF_ACQ_CFG_W-1:0] commit_acquisition,
    input wire [`MCF_TRK_CFG_W-1:0] commit_tracking,
    input wire [`MCF_GRANULE_W-1:0] commit_granules,
    input wire                      commit_immediate,
    input wire                      verdict_valid,
    input wire                      verdict_accepted,
    input wire [ `MCF_REASON_W-1:0] verdict_reason,
    input wire                      checking,
    input wire                      apply,

    // Live state of the other units
    input wire                        slot_draining,
    input wire                        channel_enable,
    input wire [    `MCF_STATE_W-1:0] channel_state,
    input wire [`MCF_FREQUENCY_W-1:0] channel_frequency,
    input wire [   `MCF_CREDIT_W-1:0] credit_count,

    // Events
    input  wire [               `MCF_COUNTERS-1:0] event_valid,
    input  wire [`MCF_COUNTERS*`MCF_CHANNEL_W-1:0] event_channel,
    input  wire                                    counter_clear,
    input  wire [                             6:0] irq_enable,
    output wire                                    irq_status,

    // Settings
    output wire [      `MCF_CFG_W-1:0] shadow_config,
    output wire [  `MCF_ACQ_CFG_W-1:0] shadow_acquisition,
    output wire [  `MCF_TRK_CFG_W-1:0] shadow_tracking,
    output wire                        active_enable,
    output wire [  `MCF_GRANULE_W-1:0] active_granules,
    output wire [  `MCF_ACQ_CFG_W-1:0] acquisition_config,
    output wire [  `MCF_TRK_CFG_W-1:0] tracking_config,
    output wire                        awaiting_apply,
    output wire                        table_locked,
    output wire [                15:0] effective_rate,
    output wire                        epoch_condition,
    output wire [`MCF_FREQUENCY_W-1:0] nco_frequency
);

  // Word offsets in the channel block
  localparam [5:0] WORD_CONFIG = 6'd0;
  localparam [5:0] WORD_PREFIX = 6'd1;
  localparam [5:0] WORD_RATE = 6'd2;
  localparam [5:0] WORD_DEPTH = 6'd3;
  localparam [5:0] WORD_ACQ_CONFIG = 6'd4;
  localparam [5:0] WORD_ACQ_THRESHOLD = 6'd5;
  localparam [5:0] WORD_TRACK_CONFIG = 6'd6;
  localparam [5:0] WORD_TRACK_GAINS = 6'd7;
  localparam [5:0] WORD_TRACK_LIMITS = 6'd8;
  localparam [5:0] WORD_TRACK_FLOOR = 6'd9;
  localparam [5:0] WORD_STATUS = 6'd11;
  localparam [5:0] WORD_NCO_FREQUENCY = 6'd12;
  localparam [5:0] WORD_NCO_CURRENT = 6'd13;
  localparam [5:0] WORD_CREDIT = 6'd14;
  localparam [5:0] WORD_EVENT = 6'd15;
  localparam [5:0] WORD_ACTIVE_CONFIG = 6'd16;
  localparam [5:0] WORD_ACTIVE_PREFIX = 6'd17;
  localparam [5:0] WORD_ACTIVE_RATE = 6'd18;
  localparam [5:0] WORD_RING = 6'd19;
  localparam [5:0] WORD_COUNTER = 6'd32;

  // Event bits
  localparam EVENT_W = 7;
  localparam EVENT_ACCEPTED = 0;
  localparam EVENT_REJECTED = 1;
  localparam EVENT_ACQ_DONE = 2;
  localparam EVENT_ACQ_FAILED = 3;
  localparam EVENT_LOCKED = 4;
  localparam EVENT_LOCK_LOST = 5;
  localparam EVENT_ERROR = 6;

  // Every id except SYMBOL_ACCEPTED, RECORD_SENT and ACQ_SUCCESS
  localparam [`MCF_COUNTERS-1:0] ERROR_COUNTERS = 18'h3F67F;

  // The ingress keeps its own DEPTH, so the copies here stop at RATE
  localparam APPLIED_W = 33;
  localparam SETTINGS_W = APPLIED_W + `MCF_ACQ_CFG_W + `MCF_TRK_CFG_W + `MCF_GRANULE_W;

  reg [`MCF_CFG_W-1:0] shadow_config_reg;
  reg [`MCF_ACQ_CFG_W-1:0] shadow_acquisition_reg;
  reg [`MCF_TRK_CFG_W-1:0] shadow_tracking_reg;
  reg [SETTINGS_W-1:0] pending_reg;
  reg [SETTINGS_W-1:0] active_reg;
  reg awaiting_reg;
  reg immediate_reg;
  reg [`MCF_REASON_W-1:0] reason_reg;
  reg [`MCF_FREQUENCY_W-1:0] nco_frequency_reg;
  reg [EVENT_W-1:0] event_reg;
  reg [`MCF_STATE_W-1:0] state_reg;
  reg locked_entered_reg;

  // Settings words are {granules, tracking, acquisition, config}
  wire [APPLIED_W-1:0] active_config_word = active_reg[APPLIED_W-1:0];

  // Rate counted against the limit: a pending decrease only counts once it is applied
  wire [15:0] active_rate =
      active_config_word[`MCF_CFG_ENABLE] ? active_config_word[`MCF_CFG_RATE] : 16'd0;
  wire [15:0] pending_rate =
      (awaiting_reg && pending_reg[`MCF_CFG_ENABLE]) ? pending_reg[`MCF_CFG_RATE] : 16'd0;

  assign shadow_config = shadow_config_reg;
  assign shadow_acquisition = shadow_acquisition_reg;
  assign shadow_tracking = shadow_tracking_reg;
  assign active_enable = active_config_word[`MCF_CFG_ENABLE];
  assign acquisition_config = active_reg[APPLIED_W+:`MCF_ACQ_CFG_W];
  assign tracking_config = active_reg[APPLIED_W+`MCF_ACQ_CFG_W+:`MCF_TRK_CFG_W];
  assign active_granules = active_reg[SETTINGS_W-1-:`MCF_GRANULE_W];
  assign awaiting_apply = awaiting_reg;
  assign table_locked = awaiting_reg && !immediate_reg;
  assign effective_rate = (pending_rate > active_rate) ? pending_rate : active_rate;
  assign epoch_condition    = (pending_reg[`MCF_CFG_MODE] != active_config_word[`MCF_CFG_MODE])
      || (pending_reg[`MCF_CFG_ENABLE] && !active_config_word[`MCF_CFG_ENABLE]);
  assign nco_frequency = nco_frequency_reg;

  // Byte lane mask of the write
  wire [31:0] lane_mask = {
    {8{write_strobe[3]}}, {8{write_strobe[2]}}, {8{write_strobe[1]}}, {8{write_strobe[0]}}
  };

  // Register views of the shadow settings
  wire [31:0] view_config = {25'd0, shadow_config_reg[6:0]};
  wire [31:0] view_prefix = {22'd0, shadow_config_reg[`MCF_CFG_CP]};
  wire [31:0] view_rate = {16'd0, shadow_config_reg[`MCF_CFG_RATE]};
  wire [31:0] view_depth = {16'd0, shadow_config_reg[`MCF_CFG_DEPTH]};
  wire [31:0] view_acq_config = {
    19'd0,
    shadow_acquisition_reg[`MCF_ACQ_CFG_RANGE],
    2'd0,
    shadow_acquisition_reg[`MCF_ACQ_CFG_PILOTS]
  };
  wire [31:0] view_acq_threshold = {
    shadow_acquisition_reg[`MCF_ACQ_CFG_SPLIT], shadow_acquisition_reg[`MCF_ACQ_CFG_DETECT]
  };
  wire [31:0] view_track_config = {
    16'd0,
    shadow_tracking_reg[`MCF_TRK_CFG_LOSS_COUNT],
    shadow_tracking_reg[`MCF_TRK_CFG_LOCK_COUNT],
    3'd0,
    shadow_tracking_reg[`MCF_TRK_CFG_PILOTS]
  };
  wire [31:0] view_track_gains = {
    shadow_tracking_reg[`MCF_TRK_CFG_KI], shadow_tracking_reg[`MCF_TRK_CFG_KP]
  };
  wire [31:0] view_track_limits = {
    shadow_tracking_reg[`MCF_TRK_CFG_LARGE], shadow_tracking_reg[`MCF_TRK_CFG_SMALL]
  };
  wire [31:0] view_track_floor = {16'd0, shadow_tracking_reg[`MCF_TRK_CFG_FLOOR]};

  // Host view of the word being written, merged with the written lanes
  reg [31:0] write_view;
  always @(*) begin
    case (write_word)
      WORD_CONFIG:        write_view = view_config;
      WORD_PREFIX:        write_view = view_prefix;
      WORD_RATE:          write_view = view_rate;
      WORD_DEPTH:         write_view = view_depth;
      WORD_ACQ_CONFIG:    write_view = view_acq_config;
      WORD_ACQ_THRESHOLD: write_view = view_acq_threshold;
      WORD_TRACK_CONFIG:  write_view = view_track_config;
      WORD_TRACK_GAINS:   write_view = view_track_gains;
      WORD_TRACK_LIMITS:  write_view = view_track_limits;
      WORD_TRACK_FLOOR:   write_view = view_track_floor;
      default:            write_view = nco_frequency_reg;
    endcase
  end

  wire [31:0] merged = (write_view & ~lane_mask) | (write_data & lane_mask);

  // Shadow settings
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_config_reg      <= {`MCF_CFG_W{1'b0}};
      shadow_acquisition_reg <= {`MCF_ACQ_CFG_W{1'b0}};
      shadow_tracking_reg    <= {`MCF_TRK_CFG_W{1'b0}};
      nco_frequency_reg      <= {`MCF_FREQUENCY_W{1'b0}};
    end else if (write_enable) begin
      case (write_word)
        WORD_CONFIG:        shadow_config_reg[6:0] <= merged[6:0];
        WORD_PREFIX:        shadow_config_reg[`MCF_CFG_CP] <= merged[9:0];
        WORD_RATE:          shadow_config_reg[`MCF_CFG_RATE] <= merged[15:0];
        WORD_DEPTH:         shadow_config_reg[`MCF_CFG_DEPTH] <= merged[15:0];
        WORD_ACQ_CONFIG: begin
          shadow_acquisition_reg[`MCF_ACQ_CFG_PILOTS] <= merged[5:0];
          shadow_acquisition_reg[`MCF_ACQ_CFG_RANGE]  <= merged[12:8];
        end
        WORD_ACQ_THRESHOLD: begin
          shadow_acquisition_reg[`MCF_ACQ_CFG_DETECT] <= merged[15:0];
          shadow_acquisition_reg[`MCF_ACQ_CFG_SPLIT]  <= merged[31:16];
        end
        WORD_TRACK_CONFIG: begin
          shadow_tracking_reg[`MCF_TRK_CFG_PILOTS]     <= merged[4:0];
          shadow_tracking_reg[`MCF_TRK_CFG_LOCK_COUNT] <= merged[11:8];
          shadow_tracking_reg[`MCF_TRK_CFG_LOSS_COUNT] <= merged[15:12];
        end
        WORD_TRACK_GAINS: begin
          shadow_tracking_reg[`MCF_TRK_CFG_KP] <= merged[15:0];
          shadow_tracking_reg[`MCF_TRK_CFG_KI] <= merged[31:16];
        end
        WORD_TRACK_LIMITS: begin
          shadow_tracking_reg[`MCF_TRK_CFG_SMALL] <= merged[15:0];
          shadow_tracking_reg[`MCF_TRK_CFG_LARGE] <= merged[31:16];
        end
        WORD_TRACK_FLOOR:   shadow_tracking_reg[`MCF_TRK_CFG_FLOOR] <= merged[15:0];
        WORD_NCO_FREQUENCY: nco_frequency_reg <= merged;
        default:            ;
      endcase
    end
  end

  // Pending and active copies
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg   <= {SETTINGS_W{1'b0}};
      active_reg    <= {SETTINGS_W{1'b0}};
      awaiting_reg  <= 1'b0;
      immediate_reg <= 1'b0;
    end else begin
      if (commit_fire) begin
        pending_reg   <= {commit_granules, commit_tracking, commit_acquisition, commit_config};
        immediate_reg <= commit_immediate;
      end
      if (apply) begin
        active_reg <= pending_reg;
      end
      if (commit_fire) begin
        awaiting_reg <= 1'b1;
      end else if (apply) begin
        awaiting_reg <= 1'b0;
      end
    end
  end

  // Commit outcome
  always @(posedge clk) begin
    if (!rst_n) begin
      reason_reg <= `MCF_REASON_NONE;
    end else if (verdict_valid) begin
      reason_reg <= verdict_reason;
    end
  end

  // Event counters
  wire [   `MCF_COUNTERS-1:0] event_hit;
  wire [`MCF_COUNTERS*16-1:0] counters;

  mcf_event_counters #(
      .CHANNEL(CHANNEL)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .event_valid  (event_valid),
      .event_channel(event_channel),
      .clear        (counter_clear),
      .event_hit    (event_hit),
      .counters     (counters)
  );

  // Event bits. The state shows a decision one cycle after it, and the counters
  // two cycles after their pulse, so the entry into LOCKED waits one more cycle to
  // set its bit three cycles after the decision like LOCK_LOST.
  wire locked_entered = (channel_state == `MCF_STATE_LOCKED) && (state_reg != `MCF_STATE_LOCKED);

  wire [EVENT_W-1:0] event_set;
  assign event_set[EVENT_ACCEPTED] = verdict_valid && verdict_accepted;
  assign event_set[EVENT_REJECTED] = verdict_valid && !verdict_accepted;
  assign event_set[EVENT_ACQ_DONE] = event_hit[`MCF_COUNT_ACQ_SUCCESS];
  assign event_set[EVENT_ACQ_FAILED] = event_hit[`MCF_COUNT_ACQ_NO_PILOT] || event_hit[`MCF_COUNT_ACQ_SPLIT];
  assign event_set[EVENT_LOCKED] = locked_entered_reg;
  assign event_set[EVENT_LOCK_LOST] = event_hit[`MCF_COUNT_LOCK_LOSS];
  assign event_set[EVENT_ERROR] = |(event_hit & ERROR_COUNTERS);

  wire event_write = write_enable && (write_word == WORD_EVENT) && write_strobe[0];
  wire [EVENT_W-1:0] event_clear = event_write ? write_data[EVENT_W-1:0] : {EVENT_W{1'b0}};

  // A hardware set wins over a host clear in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      event_reg <= {EVENT_W{1'b0}};
      state_reg <= `MCF_STATE_HOST;
    end else begin
      event_reg <= (event_reg & ~event_clear) | event_set;
      state_reg <= channel_state;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      locked_entered_reg <= 1'b0;
    end else begin
      locked_entered_reg <= locked_entered;
    end
  end

  assign irq_status = |(event_reg & irq_enable);

  // First level of the read mux
  wire [31:0] view_status = {
    23'd0, channel_enable, channel_state, slot_draining, reason_reg, checking, awaiting_reg
  };

  reg [31:0] read_select;
  always @(*) begin
    read_select = 32'd0;
    case (read_word)
      WORD_CONFIG:        read_select = view_config;
      WORD_PREFIX:        read_select = view_prefix;
      WORD_RATE:          read_select = view_rate;
      WORD_DEPTH:         read_select = view_depth;
      WORD_ACQ_CONFIG:    read_select = view_acq_config;
      WORD_ACQ_THRESHOLD: read_select = view_acq_threshold;
      WORD_TRACK_CONFIG:  read_select = view_track_config;
      WORD_TRACK_GAINS:   read_select = view_track_gains;
      WORD_TRACK_LIMITS:  read_select = view_track_limits;
      WORD_TRACK_FLOOR:   read_select = view_track_floor;
      WORD_STATUS:        read_select = view_status;
      WORD_NCO_FREQUENCY: read_select = nco_frequency_reg;
      WORD_NCO_CURRENT:   read_select = channel_frequency;
      WORD_CREDIT:        read_select = {24'd0, credit_count};
      WORD_EVENT:         read_select = {25'd0, event_reg};
      WORD_ACTIVE_CONFIG: read_select = {25'd0, active_config_word[6:0]};
      WORD_ACTIVE_PREFIX: read_select = {22'd0, active_config_word[`MCF_CFG_CP]};
      WORD_ACTIVE_RATE:   read_select = {16'd0, active_config_word[`MCF_CFG_RATE]};
      WORD_RING:          read_select = {23'd0, active_reg[SETTINGS_W-1-:`MCF_GRANULE_W]};
      default: begin
        if ((read_word >= WORD_COUNTER) && (read_word < WORD_COUNTER + `MCF_COUNTERS)) begin
          read_select = {16'd0, counters[(read_word-WORD_COUNTER)*16+:16]};
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (read_capture) begin
      read_data <= read_select;
    end
  end

endmodule
