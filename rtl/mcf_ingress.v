`include "mcf_defs.vh"

// Ingress: accepts every input beat, polices and frames it in its channel's
// context, writes the useful words into the channel's granule ring and posts a
// descriptor for each complete symbol. A beat passes two input registers, is
// handled in one cycle by its channel and written to the input memory from the
// next register, and the descriptor then takes four more stages for peak,
// period and deadline. Commits from the register block are registered once on
// entry, in step with the second input register, so a commit still lands
// between the same two beats as it would unregistered.
module mcf_ingress #(
    parameter NUM_CHANNELS = 16,
    parameter INPUT_WORDS  = 40960
) (
    input wire clk,
    input wire rst_n,

    // Sample input
    input  wire                      s_axis_tvalid,
    output wire                      s_axis_tready,
    input  wire [`MCF_IN_WORD_W-1:0] s_axis_tdata,
    input  wire [`MCF_CHANNEL_W-1:0] s_axis_tdest,
    input  wire [`MCF_IN_USER_W-1:0] s_axis_tuser,

    input wire [`MCF_TIME_W-1:0] time_now,

    // Commit and apply
    input  wire                                      commit_valid,
    input  wire [                `MCF_CHANNEL_W-1:0] commit_channel,
    input  wire [                    `MCF_CFG_W-1:0] commit_config,
    input  wire [                `MCF_GRANULE_W-1:0] commit_granules,
    input  wire                                      commit_new_ring,
    input  wire                                      commit_immediate,
    output wire                                      commit_ready,
    output wire [          `MCF_GRANULE_COUNT_W-1:0] free_granules,
    output wire [                  NUM_CHANNELS-1:0] slot_draining,
    output reg                                       apply_valid,
    output reg  [                `MCF_CHANNEL_W-1:0] apply_channel,
    output wire [                  NUM_CHANNELS-1:0] channel_enable,
    output wire [                  NUM_CHANNELS-1:0] channel_mode,
    output wire [NUM_CHANNELS*`MCF_GENERATION_W-1:0] channel_generation,

    // Input memory write
    output reg                         memory_write_valid,
    output reg [`MCF_INPUT_ADDR_W-1:0] memory_write_address,
    output reg [   `MCF_IN_WORD_W-1:0] memory_write_data,

    // Granule chain copy
    output wire                      chain_write_valid,
    output wire [`MCF_GRANULE_W-1:0] chain_write_granule,
    output wire [`MCF_GRANULE_W-1:0] chain_write_next,

    // Symbol descriptors
    output reg                     symbol_valid,
    output reg  [ `MCF_DESC_W-1:0] symbol_descriptor,
    input  wire [NUM_CHANNELS-1:0] queue_full,

    // Tracking symbol posted, in step with apply_valid
    output wire                      tracking_post_valid,
    output wire [`MCF_CHANNEL_W-1:0] tracking_post_channel,

    // Ring release by the feeder
    input wire                      release_valid,
    input wire [`MCF_CHANNEL_W-1:0] release_channel,
    input wire                      release_slot,
    input wire [               3:0] release_granules,

    // Counter events
    output wire [   `MCF_INGRESS_EVENTS-1:0] event_valid,
    output wire [`MCF_INGRESS_EVENTS*`MCF_CHANNEL_W-1:0] event_channel
);

  localparam CW = `MCF_CHANNEL_W;
  localparam GW = `MCF_GRANULE_W;
  localparam AW = `MCF_INPUT_ADDR_W;
  localparam TW = `MCF_TIME_W;
  localparam PW = `MCF_PERIOD_W;
  localparam GRANULES = INPUT_WORDS / `MCF_GRANULE_WORDS;
  localparam SAMPLE_W = `MCF_IN_SAMPLE_W;
  localparam EVENT_W = `MCF_INGRESS_EVENTS - 1;
  localparam SLACK_W = PW + 2;
  localparam INDEX_W = (NUM_CHANNELS <= 2) ? 1 : $clog2(NUM_CHANNELS);
  localparam [CW:0] CHANNEL_LIMIT = NUM_CHANNELS[CW:0];
  localparam [SLACK_W-1:0] LATENCY_EXTRA = `MCF_LATENCY_EXTRA;
  localparam [SLACK_W-1:0] HOLD_BOUND = `MCF_HOLD_BOUND;

  // Ready whenever out of reset
  assign s_axis_tready = rst_n;

  // Input registers. The time is taken with the transfer, so the extra stage
  // moves no period or deadline.
  reg                      in_valid_reg;
  reg [            CW-1:0] in_channel_reg;
  reg                      in_start_reg;
  reg                      in_pilot_reg;
  reg [               1:0] in_type_reg;
  reg [`MCF_IN_WORD_W-1:0] in_data_reg;
  reg [            TW-1:0] in_time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_axis_tvalid;
    end
  end

  always @(posedge clk) begin
    in_channel_reg <= s_axis_tdest;
    in_start_reg <= s_axis_tuser[`MCF_IN_USER_START];
    in_pilot_reg   <= (s_axis_tuser[`MCF_IN_USER_TYPE] == `MCF_TYPE_ACQUISITION) ||
        (s_axis_tuser[`MCF_IN_USER_TYPE] == `MCF_TYPE_TRACKING);
    in_type_reg <= s_axis_tuser[`MCF_IN_USER_TYPE];
    in_data_reg <= s_axis_tdata;
    in_time_reg <= time_now;
  end

  reg                      a_valid_reg;
  reg [            CW-1:0] a_channel_reg;
  reg                      a_start_reg;
  reg                      a_pilot_reg;
  reg [               1:0] a_type_reg;
  reg [`MCF_IN_WORD_W-1:0] a_data_reg;
  reg [            TW-1:0] a_time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    a_channel_reg <= in_channel_reg;
    a_start_reg   <= in_start_reg;
    a_pilot_reg   <= in_pilot_reg;
    a_type_reg    <= in_type_reg;
    a_data_reg    <= in_data_reg;
    a_time_reg    <= in_time_reg;
  end

  // Commit register. Cutting the commit here keeps the register block's
  // handshake logic out of the token buckets of all channels.
  reg                  commit_valid_reg;
  reg [        CW-1:0] commit_channel_reg;
  reg [`MCF_CFG_W-1:0] commit_config_reg;
  reg [        GW-1:0] commit_granules_reg;
  reg                  commit_new_ring_reg;
  reg                  commit_immediate_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_valid_reg <= 1'b0;
    end else begin
      commit_valid_reg <= commit_valid;
    end
  end

  always @(posedge clk) begin
    commit_channel_reg   <= commit_channel;
    commit_config_reg    <= commit_config;
    commit_granules_reg  <= commit_granules;
    commit_new_ring_reg  <= commit_new_ring;
    commit_immediate_reg <= commit_immediate;
  end

  // Channel contexts
  wire [NUM_CHANNELS-1:0] channel_armed;
  wire [NUM_CHANNELS-1:0] channel_active_slot;
  wire [NUM_CHANNELS-1:0] channel_apply;
  wire [NUM_CHANNELS*GW-1:0] channel_write_granule;
  wire [NUM_CHANNELS-1:0] channel_write_valid;
  wire [NUM_CHANNELS*AW-1:0] channel_write_address;
  wire [NUM_CHANNELS-1:0] channel_useful;
  wire [NUM_CHANNELS-1:0] channel_first_useful;
  wire [NUM_CHANNELS-1:0] channel_post;
  wire [NUM_CHANNELS*2-1:0] channel_post_type;
  wire [NUM_CHANNELS*2-1:0] channel_post_size;
  wire [NUM_CHANNELS*3-1:0] channel_post_order;
  wire [NUM_CHANNELS*`MCF_GENERATION_W-1:0] channel_post_generation;
  wire [NUM_CHANNELS-1:0] channel_post_restart;
  wire [NUM_CHANNELS-1:0] channel_post_slot;
  wire [NUM_CHANNELS*10-1:0] channel_post_prefix;
  wire [NUM_CHANNELS*`MCF_SYMBOL_W-1:0] channel_post_symbol;
  wire [NUM_CHANNELS*AW-1:0] channel_post_first;
  wire [NUM_CHANNELS*AW-1:0] channel_post_middle;
  wire [NUM_CHANNELS*32-1:0] channel_post_start_count;
  wire [NUM_CHANNELS*TW-1:0] channel_post_start_time;
  wire [NUM_CHANNELS*EVENT_W-1:0] channel_events;
  wire [NUM_CHANNELS*2-1:0] channel_splice_request;
  wire [NUM_CHANNELS*2*GW-1:0] channel_slot_head;
  wire [NUM_CHANNELS*2*GW-1:0] channel_slot_tail;
  wire [NUM_CHANNELS*2*GW-1:0] channel_slot_granules;

  // Allocator
  wire [GW-1:0] reserve_head;
  wire allocator_busy;
  wire build_done_valid;
  wire [CW-1:0] build_done_channel;
  wire build_done_slot;
  wire [GW-1:0] build_done_tail;
  reg splice_valid;
  reg [CW-1:0] splice_channel;
  reg splice_slot;
  reg [GW-1:0] splice_head;
  reg [GW-1:0] splice_tail;
  reg [GW-1:0] splice_granules;
  wire splice_ready;
  reg [GW-1:0] lookup_granule;
  wire [GW-1:0] lookup_next;

  // A pilot start mark of an armed channel applies its pending commit in the
  // cycle it is handled. Commits wait while such a start mark sits in either
  // input register. In the first one it would be handled together with the
  // registered commit, so apply_valid would carry two channels. In the second
  // one it is handled now, and the register block must see its apply before it
  // loads the settings of another commit. Commits also wait while a ring is built.
  wire apply_in_first = in_valid_reg && in_start_reg && in_pilot_reg &&
      ({1'b0, in_channel_reg} < CHANNEL_LIMIT) && channel_armed[in_channel_reg[INDEX_W-1:0]];
  wire apply_in_second = a_valid_reg && a_start_reg && a_pilot_reg &&
      ({1'b0, a_channel_reg} < CHANNEL_LIMIT) && channel_armed[a_channel_reg[INDEX_W-1:0]];
  assign commit_ready = !allocator_busy && !commit_valid_reg && !apply_in_first && !apply_in_second;

  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_channel
      wire beat_here = a_valid_reg && (a_channel_reg == channel);
      wire commit_here = commit_valid_reg && (commit_channel_reg == channel);

      mcf_ingress_channel u_channel (
          .clk              (clk),
          .rst_n            (rst_n),
          .beat_valid       (beat_here),
          .beat_start       (a_start_reg),
          .beat_pilot       (a_pilot_reg),
          .beat_type        (a_type_reg),
          .beat_time        (a_time_reg),
          .next_granule     (lookup_next),
          .queue_full       (queue_full[channel]),
          .commit_valid     (commit_here),
          .commit_config    (commit_config_reg),
          .commit_granules  (commit_granules_reg),
          .commit_new_ring  (commit_new_ring_reg),
          .commit_immediate (commit_immediate_reg),
          .commit_head      (reserve_head),
          .build_done_valid (build_done_valid && (build_done_channel == channel)),
          .build_done_slot  (build_done_slot),
          .build_done_tail  (build_done_tail),
          .release_valid    (release_valid && (release_channel == channel)),
          .release_slot     (release_slot),
          .release_granules (release_granules),
          .splice_grant     (splice_valid && splice_ready && (splice_channel == channel)),
          .splice_grant_slot(splice_slot),
          .enable           (channel_enable[channel]),
          .mode             (channel_mode[channel]),
          .active_slot      (channel_active_slot[channel]),
          .armed            (channel_armed[channel]),
          .draining         (slot_draining[channel]),
          .apply_now        (channel_apply[channel]),
          .generation       (channel_generation[channel*`MCF_GENERATION_W+:`MCF_GENERATION_W]),
          .write_granule    (channel_write_granule[channel*GW+:GW]),
          .write_valid      (channel_write_valid[channel]),
          .write_address    (channel_write_address[channel*AW+:AW]),
          .useful_beat      (channel_useful[channel]),
          .first_useful     (channel_first_useful[channel]),
          .post_valid       (channel_post[channel]),
          .post_type        (channel_post_type[channel*2+:2]),
          .post_size        (channel_post_size[channel*2+:2]),
          .post_order       (channel_post_order[channel*3+:3]),
          .post_generation  (channel_post_generation[channel*`MCF_GENERATION_W+:`MCF_GENERATION_W]),
          .post_restart     (channel_post_restart[channel]),
          .post_slot        (channel_post_slot[channel]),
          .post_prefix      (channel_post_prefix[channel*10+:10]),
          .post_symbol      (channel_post_symbol[channel*`MCF_SYMBOL_W+:`MCF_SYMBOL_W]),
          .post_first       (channel_post_first[channel*AW+:AW]),
          .post_middle      (channel_post_middle[channel*AW+:AW]),
          .post_start_count (channel_post_start_count[channel*32+:32]),
          .post_start_time  (channel_post_start_time[channel*TW+:TW]),
          .events           (channel_events[channel*EVENT_W+:EVENT_W]),
          .splice_request   (channel_splice_request[channel*2+:2]),
          .slot_head        (channel_slot_head[channel*2*GW+:2*GW]),
          .slot_tail        (channel_slot_tail[channel*2*GW+:2*GW]),
          .slot_granules    (channel_slot_granules[channel*2*GW+:2*GW])
      );
    end
  endgenerate

  // Ring return, lowest channel and slot first
  integer request_index;
  always @(*) begin
    splice_valid    = 1'b0;
    splice_channel  = {CW{1'b0}};
    splice_slot     = 1'b0;
    splice_head     = {GW{1'b0}};
    splice_tail     = {GW{1'b0}};
    splice_granules = {GW{1'b0}};
    for (
        request_index = 2 * NUM_CHANNELS - 1; request_index >= 0; request_index = request_index - 1
    ) begin
      if (channel_splice_request[request_index]) begin
        splice_valid    = 1'b1;
        splice_channel  = request_index[CW:1];
        splice_slot     = request_index[0];
        splice_head     = channel_slot_head[request_index*GW+:GW];
        splice_tail     = channel_slot_tail[request_index*GW+:GW];
        splice_granules = channel_slot_granules[request_index*GW+:GW];
      end
    end
  end

  // Writer look-up for the beat's channel
  integer lookup_index;
  always @(*) begin
    lookup_granule = {GW{1'b0}};
    for (lookup_index = 0; lookup_index < NUM_CHANNELS; lookup_index = lookup_index + 1) begin
      if (a_channel_reg == lookup_index[CW-1:0]) begin
        lookup_granule = channel_write_granule[lookup_index*GW+:GW];
      end
    end
  end

  mcf_granule_allocator #(
      .GRANULES(GRANULES)
  ) u_allocator (
      .clk                (clk),
      .rst_n              (rst_n),
      .reserve_valid      (commit_valid_reg && commit_new_ring_reg),
      .reserve_granules   (commit_granules_reg),
      .reserve_channel    (commit_channel_reg),
      .reserve_slot       (!channel_active_slot[commit_channel_reg[INDEX_W-1:0]]),
      .reserve_head       (reserve_head),
      .busy               (allocator_busy),
      .build_done_valid   (build_done_valid),
      .build_done_channel (build_done_channel),
      .build_done_slot    (build_done_slot),
      .build_done_tail    (build_done_tail),
      .splice_valid       (splice_valid),
      .splice_head        (splice_head),
      .splice_tail        (splice_tail),
      .splice_granules    (splice_granules),
      .splice_ready       (splice_ready),
      .lookup_granule     (lookup_granule),
      .lookup_next        (lookup_next),
      .chain_write_valid  (chain_write_valid),
      .chain_write_granule(chain_write_granule),
      .chain_write_next   (chain_write_next),
      .free_granules      (free_granules)
  );

  // Apply notice
  integer          apply_index;
  reg              apply_any;
  reg     [CW-1:0] apply_which;
  always @(*) begin
    apply_any   = 1'b0;
    apply_which = {CW{1'b0}};
    for (apply_index = 0; apply_index < NUM_CHANNELS; apply_index = apply_index + 1) begin
      if (channel_apply[apply_index]) begin
        apply_any   = 1'b1;
        apply_which = apply_index[CW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      apply_valid   <= 1'b0;
      apply_channel <= {CW{1'b0}};
    end else begin
      apply_valid   <= apply_any;
      apply_channel <= apply_which;
    end
  end

  // Beat results of the channel in the framing stage
  integer                   beat_index;
  reg                       beat_write;
  reg     [         AW-1:0] beat_address;
  reg                       beat_useful;
  reg                       beat_first_useful;
  reg                       beat_post;
  reg     [`MCF_DESC_W-1:0] beat_descriptor;
  reg     [         TW-1:0] beat_start_time;
  reg     [    EVENT_W-1:0] beat_events;
  always @(*) begin
    beat_write        = 1'b0;
    beat_address      = {AW{1'b0}};
    beat_useful       = 1'b0;
    beat_first_useful = 1'b0;
    beat_post         = 1'b0;
    beat_descriptor   = {`MCF_DESC_W{1'b0}};
    beat_start_time   = {TW{1'b0}};
    beat_events       = {EVENT_W{1'b0}};
    for (beat_index = 0; beat_index < NUM_CHANNELS; beat_index = beat_index + 1) begin
      if (a_channel_reg == beat_index[CW-1:0]) begin
        beat_write = channel_write_valid[beat_index];
        beat_address = channel_write_address[beat_index*AW+:AW];
        beat_useful = channel_useful[beat_index];
        beat_first_useful = channel_first_useful[beat_index];
        beat_post = channel_post[beat_index];
        beat_events = channel_events[beat_index*EVENT_W+:EVENT_W];
        beat_start_time = channel_post_start_time[beat_index*TW+:TW];
        beat_descriptor[`MCF_DESC_CHANNEL] = beat_index[CW-1:0];
        beat_descriptor[`MCF_DESC_TYPE] = channel_post_type[beat_index*2+:2];
        beat_descriptor[`MCF_DESC_SIZE] = channel_post_size[beat_index*2+:2];
        beat_descriptor[`MCF_DESC_ORDER] = channel_post_order[beat_index*3+:3];
        beat_descriptor[`MCF_DESC_GENERATION] =
            channel_post_generation[beat_index*`MCF_GENERATION_W+:`MCF_GENERATION_W];
        beat_descriptor[`MCF_DESC_RESTART] = channel_post_restart[beat_index];
        beat_descriptor[`MCF_DESC_SLOT] = channel_post_slot[beat_index];
        beat_descriptor[`MCF_DESC_CP] = channel_post_prefix[beat_index*10+:10];
        beat_descriptor[`MCF_DESC_SYMBOL] =
            channel_post_symbol[beat_index*`MCF_SYMBOL_W+:`MCF_SYMBOL_W];
        beat_descriptor[`MCF_DESC_FIRST] = channel_post_first[beat_index*AW+:AW];
        beat_descriptor[`MCF_DESC_MIDDLE] = channel_post_middle[beat_index*AW+:AW];
        beat_descriptor[`MCF_DESC_START_COUNT] = channel_post_start_count[beat_index*32+:32];
      end
    end
    // Beats for channels past NUM_CHANNELS count as disabled
    if ({1'b0, a_channel_reg} >= CHANNEL_LIMIT) begin
      beat_events[`MCF_COUNT_DROP_DISABLED] = 1'b1;
    end
    if (!a_valid_reg) begin
      beat_events = {EVENT_W{1'b0}};
    end
  end

  // Largest magnitude of the beat's four components
  function [SAMPLE_W-1:0] magnitude;
    input [SAMPLE_W-1:0] value;
    begin
      magnitude = value[SAMPLE_W-1] ? (~value + 1'b1) : value;
    end
  endfunction

  function [SAMPLE_W-1:0] larger;
    input [SAMPLE_W-1:0] left;
    input [SAMPLE_W-1:0] right;
    begin
      larger = (left >= right) ? left : right;
    end
  endfunction

  // Stage B to C: memory write, events and the symbol's fields
  reg                   b_useful_reg;
  reg                   b_first_useful_reg;
  reg                   b_post_reg;
  reg [         CW-1:0] b_channel_reg;
  reg [    EVENT_W-1:0] b_events_reg;
  reg [ 4*SAMPLE_W-1:0] b_magnitude_reg;
  reg [`MCF_DESC_W-1:0] b_descriptor_reg;
  reg [         TW-1:0] b_start_time_reg;
  reg [         TW-1:0] b_last_time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      memory_write_valid <= 1'b0;
      b_useful_reg       <= 1'b0;
      b_first_useful_reg <= 1'b0;
      b_post_reg         <= 1'b0;
      b_events_reg       <= {EVENT_W{1'b0}};
    end else begin
      memory_write_valid <= beat_write;
      b_useful_reg       <= beat_useful;
      b_first_useful_reg <= beat_first_useful;
      b_post_reg         <= beat_post;
      b_events_reg       <= beat_events;
    end
  end

  always @(posedge clk) begin
    memory_write_address <= beat_address;
    memory_write_data <= a_data_reg;
    b_channel_reg <= a_channel_reg;
    b_magnitude_reg <= {
      magnitude(a_data_reg[63:48]),
      magnitude(a_data_reg[47:32]),
      magnitude(a_data_reg[31:16]),
      magnitude(a_data_reg[15:0])
    };
    b_descriptor_reg <= beat_descriptor;
    b_start_time_reg <= beat_start_time;
    b_last_time_reg <= a_time_reg;
  end

  assign tracking_post_valid = b_post_reg && b_descriptor_reg[`MCF_DESC_TYPE] == `MCF_TYPE_TRACKING;
  assign tracking_post_channel = b_channel_reg;

  // Stage C: beat peak and symbol period
  reg                    c_useful_reg;
  reg                    c_first_useful_reg;
  reg                    c_post_reg;
  reg  [    INDEX_W-1:0] c_channel_reg;
  reg  [   SAMPLE_W-1:0] c_peak_reg;
  reg  [         PW-1:0] c_period_reg;
  reg  [`MCF_DESC_W-1:0] c_descriptor_reg;
  reg  [         TW-1:0] c_last_time_reg;

  wire [         TW-1:0] period_raw = b_last_time_reg - b_start_time_reg;
  wire [         PW-1:0] period_clamped = (|period_raw[TW-1:PW]) ? {PW{1'b1}} : period_raw[PW-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      c_useful_reg       <= 1'b0;
      c_first_useful_reg <= 1'b0;
      c_post_reg         <= 1'b0;
    end else begin
      c_useful_reg       <= b_useful_reg;
      c_first_useful_reg <= b_first_useful_reg;
      c_post_reg         <= b_post_reg;
    end
  end

  always @(posedge clk) begin
    c_channel_reg <= b_channel_reg[INDEX_W-1:0];
    c_peak_reg <= larger(
        larger(
            b_magnitude_reg[0+:SAMPLE_W], b_magnitude_reg[SAMPLE_W+:SAMPLE_W]
        ),
        larger(
            b_magnitude_reg[2*SAMPLE_W+:SAMPLE_W], b_magnitude_reg[3*SAMPLE_W+:SAMPLE_W])
    );
    c_period_reg <= period_clamped;
    c_descriptor_reg <= b_descriptor_reg;
    c_last_time_reg <= b_last_time_reg;
  end

  // Stage D: running peak of each channel, latency slack 2T + extra
  reg [SAMPLE_W-1:0] peak_reg[0:NUM_CHANNELS-1];
  wire [SAMPLE_W-1:0] peak_previous = peak_reg[c_channel_reg];
  wire [SAMPLE_W-1:0] peak_update = c_first_useful_reg ? c_peak_reg : larger(
      peak_previous, c_peak_reg
  );

  always @(posedge clk) begin
    if (c_useful_reg) begin
      peak_reg[c_channel_reg] <= peak_update;
    end
  end

  reg                   d_post_reg;
  reg [   SAMPLE_W-1:0] d_peak_reg;
  reg [    SLACK_W-1:0] d_slack_reg;
  reg [         PW-1:0] d_period_reg;
  reg [`MCF_DESC_W-1:0] d_descriptor_reg;
  reg [         TW-1:0] d_last_time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      d_post_reg <= 1'b0;
    end else begin
      d_post_reg <= c_post_reg;
    end
  end

  always @(posedge clk) begin
    d_peak_reg       <= peak_update;
    d_slack_reg      <= {1'b0, c_period_reg, 1'b0} + LATENCY_EXTRA;
    d_period_reg     <= c_period_reg;
    d_descriptor_reg <= c_descriptor_reg;
    d_last_time_reg  <= c_last_time_reg;
  end

  // Stage E: norm shift and capped slack
  function [3:0] norm_shift;
    input [SAMPLE_W-1:0] peak;
    integer bit_index;
    begin
      norm_shift = 4'd15;
      for (bit_index = 0; bit_index < SAMPLE_W - 1; bit_index = bit_index + 1) begin
        if (peak[bit_index]) begin
          norm_shift = 4'd15 - bit_index[3:0];
        end
      end
      if (peak[SAMPLE_W-1]) begin
        norm_shift = 4'd0;
      end
    end
  endfunction

  reg                   e_post_reg;
  reg [            3:0] e_shift_reg;
  reg [    SLACK_W-1:0] e_slack_reg;
  reg [         PW-1:0] e_period_reg;
  reg [`MCF_DESC_W-1:0] e_descriptor_reg;
  reg [         TW-1:0] e_last_time_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e_post_reg <= 1'b0;
    end else begin
      e_post_reg <= d_post_reg;
    end
  end

  always @(posedge clk) begin
    e_shift_reg      <= norm_shift(d_peak_reg);
    e_slack_reg      <= (d_slack_reg > HOLD_BOUND) ? HOLD_BOUND : d_slack_reg;
    e_period_reg     <= d_period_reg;
    e_descriptor_reg <= d_descriptor_reg;
    e_last_time_reg  <= d_last_time_reg;
  end

  // Stage F: deadline and descriptor out
  always @(posedge clk) begin
    if (!rst_n) begin
      symbol_valid <= 1'b0;
    end else begin
      symbol_valid <= e_post_reg;
    end
  end

  always @(posedge clk) begin
    symbol_descriptor <= e_descriptor_reg;
    symbol_descriptor[`MCF_DESC_SHIFT] <= e_shift_reg;
    symbol_descriptor[`MCF_DESC_DEADLINE]  <= e_last_time_reg + {{(TW - SLACK_W) {1'b0}}, e_slack_reg};
    symbol_descriptor[`MCF_DESC_PERIOD] <= e_period_reg;
  end

  // Counter events
  genvar event_index;
  generate
    for (event_index = 0; event_index < EVENT_W; event_index = event_index + 1) begin : g_event
      assign event_valid[event_index] = b_events_reg[event_index];
      assign event_channel[event_index*CW+:CW] = b_channel_reg;
    end
  endgenerate
  assign event_valid[`MCF_COUNT_SYMBOL_ACCEPTED] = symbol_valid;
  assign event_channel[`MCF_COUNT_SYMBOL_ACCEPTED*CW+:CW] = symbol_descriptor[`MCF_DESC_CHANNEL];

endmodule
