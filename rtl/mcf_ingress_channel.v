`include "mcf_defs.vh"

// Context of one ingress channel: applied and pending configuration, token
// bucket, framing, ring writer and two ring slots. All of it is read and
// written in the one cycle that handles a beat, so the channel's next beat in
// the following cycle sees the update with no forwarding. Commits, releases,
// splices and build results go through the same next-state logic after the beat.
module mcf_ingress_channel (
    input wire clk,
    input wire rst_n,

    // Beat of this channel in the framing stage
    input wire                      beat_valid,
    input wire                      beat_start,
    input wire                      beat_pilot,
    input wire [               1:0] beat_type,
    input wire [   `MCF_TIME_W-1:0] beat_time,
    input wire [`MCF_GRANULE_W-1:0] next_granule,
    input wire                      queue_full,

    // Commit of this channel
    input wire                      commit_valid,
    input wire [    `MCF_CFG_W-1:0] commit_config,
    input wire [`MCF_GRANULE_W-1:0] commit_granules,
    input wire                      commit_new_ring,
    input wire                      commit_immediate,
    input wire [`MCF_GRANULE_W-1:0] commit_head,

    // Allocator results and scheduler releases
    input wire                      build_done_valid,
    input wire                      build_done_slot,
    input wire [`MCF_GRANULE_W-1:0] build_done_tail,
    input wire                      release_valid,
    input wire                      release_slot,
    input wire [               3:0] release_granules,
    input wire                      splice_grant,
    input wire                      splice_grant_slot,

    // Applied state
    output wire enable,
    output wire mode,
    output wire active_slot,
    output wire armed,
    output wire draining,
    output reg apply_now,
    output wire [`MCF_GENERATION_W-1:0] generation,

    // Ring writer
    output wire [   `MCF_GRANULE_W-1:0] write_granule,
    output reg                          write_valid,
    output reg  [`MCF_INPUT_ADDR_W-1:0] write_address,
    output reg                          useful_beat,
    output reg                          first_useful,

    // Completed symbol
    output reg                          post_valid,
    output wire [                  1:0] post_type,
    output wire [                  1:0] post_size,
    output wire [                  2:0] post_order,
    output wire [`MCF_GENERATION_W-1:0] post_generation,
    output wire                         post_restart,
    output wire                         post_slot,
    output wire [                  9:0] post_prefix,
    output wire [    `MCF_SYMBOL_W-1:0] post_symbol,
    output wire [`MCF_INPUT_ADDR_W-1:0] post_first,
    output wire [`MCF_INPUT_ADDR_W-1:0] post_middle,
    output wire [                 31:0] post_start_count,
    output wire [      `MCF_TIME_W-1:0] post_start_time,

    // Counter events, bit k is counter id k
    output reg [`MCF_INGRESS_EVENTS-2:0] events,

    // Ring return
    output wire [                 1:0] splice_request,
    output wire [`MCF_GRANULE_W*2-1:0] slot_head,
    output wire [`MCF_GRANULE_W*2-1:0] slot_tail,
    output wire [`MCF_GRANULE_W*2-1:0] slot_granules
);

  localparam GW = `MCF_GRANULE_W;
  localparam AW = `MCF_INPUT_ADDR_W;
  localparam OFFSET_W = 7;
  localparam HELD_W = 10;
  localparam OUTSTANDING_W = 5;

  // Framing states
  localparam [1:0] FRAME_IDLE = 2'd0;
  localparam [1:0] FRAME_PREFIX = 2'd1;
  localparam [1:0] FRAME_USEFUL = 2'd2;
  localparam [1:0] FRAME_DISCARD = 2'd3;

  // Ring slot states
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_SPARE = 2'd1;
  localparam [1:0] SLOT_ACTIVE = 2'd2;
  localparam [1:0] SLOT_DRAINING = 2'd3;

  // Applied configuration
  reg enable_reg;
  reg mode_reg;
  reg [1:0] size_reg;
  reg [2:0] order_reg;
  reg [9:0] prefix_reg;
  reg [15:0] rate_reg;
  reg [15:0] depth_reg;

  // Pending commit
  reg pending_reg;
  reg armed_reg;
  reg [`MCF_CFG_W-1:0] pending_config_reg;
  reg pending_new_ring_reg;

  // Channel counters
  reg [`MCF_GENERATION_W-1:0] generation_reg;
  reg restart_reg;
  reg [`MCF_SYMBOL_W-1:0] symbol_reg;
  reg [31:0] sample_count_reg;

  // Symbol in progress
  reg [1:0] frame_state_reg;
  reg [8:0] prefix_left_reg;
  reg [9:0] useful_index_reg;
  reg [1:0] frame_type_reg;
  reg [31:0] frame_start_count_reg;
  reg [`MCF_TIME_W-1:0] frame_start_time_reg;
  reg [AW-1:0] frame_first_reg;
  reg [AW-1:0] frame_middle_reg;
  reg [3:0] frame_taken_reg;

  // Ring writer and slots
  reg [GW-1:0] write_granule_reg;
  reg [OFFSET_W-1:0] write_offset_reg;
  reg active_slot_reg;
  reg [1:0] slot_state_reg[0:1];
  reg [GW-1:0] slot_granules_reg[0:1];
  reg [GW-1:0] slot_head_reg[0:1];
  reg [GW-1:0] slot_tail_reg[0:1];
  reg [HELD_W-1:0] slot_held_reg[0:1];
  reg [OUTSTANDING_W-1:0] slot_outstanding_reg[0:1];

  // Next state
  reg enable_next;
  reg mode_next;
  reg [1:0] size_next;
  reg [2:0] order_next;
  reg [9:0] prefix_next;
  reg [15:0] rate_next;
  reg [15:0] depth_next;
  reg pending_next;
  reg armed_next;
  reg [`MCF_CFG_W-1:0] pending_config_next;
  reg pending_new_ring_next;
  reg [`MCF_GENERATION_W-1:0] generation_next;
  reg restart_next;
  reg [`MCF_SYMBOL_W-1:0] symbol_next;
  reg [31:0] sample_count_next;
  reg [1:0] frame_state_next;
  reg [8:0] prefix_left_next;
  reg [9:0] useful_index_next;
  reg [1:0] frame_type_next;
  reg [31:0] frame_start_count_next;
  reg [`MCF_TIME_W-1:0] frame_start_time_next;
  reg [AW-1:0] frame_first_next;
  reg [AW-1:0] frame_middle_next;
  reg [3:0] frame_taken_next;
  reg [GW-1:0] write_granule_next;
  reg [OFFSET_W-1:0] write_offset_next;
  reg active_slot_next;
  reg [1:0] slot_state_next[0:1];
  reg [GW-1:0] slot_granules_next[0:1];
  reg [GW-1:0] slot_head_next[0:1];
  reg [GW-1:0] slot_tail_next[0:1];
  reg [HELD_W-1:0] slot_held_next[0:1];
  reg [OUTSTANDING_W-1:0] slot_outstanding_next[0:1];

  // Token bucket controls
  reg bucket_fill;
  reg bucket_clamp;
  reg bucket_spend;
  reg [15:0] bucket_load_rate;
  reg [15:0] bucket_load_depth;
  wire bucket_has_tokens;

  // Working values
  reg useful_now;
  reg entering;
  reg [8:0] prefix_half;
  reg [9:0] half_minus_one;
  reg [9:0] quarter;
  reg spare_slot;
  integer slot;
  integer reset_slot;

  // Slot counts after this cycle's release, with and without a posted symbol.
  // They come from registers and ports only, so the beat's decisions just select.
  // A posting beat is never a start beat and enters a granule at offset 0.
  wire [HELD_W-1:0] released_held[0:1];
  wire [HELD_W-1:0] posted_held[0:1];
  wire [OUTSTANDING_W-1:0] released_outstanding[0:1];
  wire [OUTSTANDING_W-1:0] posted_outstanding[0:1];
  wire [3:0] posted_taken = frame_taken_reg + {3'd0, write_offset_reg == {OFFSET_W{1'b0}}};

  genvar count_slot;
  generate
    for (count_slot = 0; count_slot < 2; count_slot = count_slot + 1) begin : g_count
      wire released = release_valid && (release_slot == count_slot);
      assign released_held[count_slot] = slot_held_reg[count_slot] -
          (released ? {6'd0, release_granules} : {HELD_W{1'b0}});
      assign posted_held[count_slot] = released_held[count_slot] + {6'd0, posted_taken};
      assign released_outstanding[count_slot] = slot_outstanding_reg[count_slot] -
          {{(OUTSTANDING_W - 1) {1'b0}}, released};
      assign posted_outstanding[count_slot] = released_outstanding[count_slot] + 1'b1;
    end
  endgenerate

  // Ring-full checks from registers only, ahead of the beat's decisions. A ring
  // is full when every one of its granules is held.
  wire [HELD_W-1:0] continue_held = slot_held_reg[active_slot_reg] + {6'd0, frame_taken_reg} + 1'b1;
  wire full_continue = (continue_held > {1'b0, slot_granules_reg[active_slot_reg]});
  wire [1:0] full_fresh;
  assign full_fresh[0] = ((slot_held_reg[0] + 1'b1) > {1'b0, slot_granules_reg[0]});
  assign full_fresh[1] = ((slot_held_reg[1] + 1'b1) > {1'b0, slot_granules_reg[1]});

  mcf_token_bucket u_bucket (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable_next),
      .rate      (rate_reg),
      .depth     (depth_reg),
      .load_rate (bucket_load_rate),
      .load_depth(bucket_load_depth),
      .fill      (bucket_fill),
      .clamp     (bucket_clamp),
      .spend     (bucket_spend),
      .has_tokens(bucket_has_tokens)
  );

  always @(*) begin
    enable_next            = enable_reg;
    mode_next              = mode_reg;
    size_next              = size_reg;
    order_next             = order_reg;
    prefix_next            = prefix_reg;
    rate_next              = rate_reg;
    depth_next             = depth_reg;
    pending_next           = pending_reg;
    pending_config_next    = pending_config_reg;
    pending_new_ring_next  = pending_new_ring_reg;
    generation_next        = generation_reg;
    restart_next           = restart_reg;
    symbol_next            = symbol_reg;
    sample_count_next      = sample_count_reg;
    frame_state_next       = frame_state_reg;
    prefix_left_next       = prefix_left_reg;
    useful_index_next      = useful_index_reg;
    frame_type_next        = frame_type_reg;
    frame_start_count_next = frame_start_count_reg;
    frame_start_time_next  = frame_start_time_reg;
    frame_first_next       = frame_first_reg;
    frame_middle_next      = frame_middle_reg;
    frame_taken_next       = frame_taken_reg;
    write_granule_next     = write_granule_reg;
    write_offset_next      = write_offset_reg;
    active_slot_next       = active_slot_reg;
    for (slot = 0; slot < 2; slot = slot + 1) begin
      slot_state_next[slot]       = slot_state_reg[slot];
      slot_granules_next[slot]    = slot_granules_reg[slot];
      slot_head_next[slot]        = slot_head_reg[slot];
      slot_tail_next[slot]        = slot_tail_reg[slot];
      slot_held_next[slot]        = released_held[slot];
      slot_outstanding_next[slot] = released_outstanding[slot];
    end

    apply_now         = 1'b0;
    write_valid       = 1'b0;
    write_address     = {write_granule_reg, write_offset_reg};
    useful_beat       = 1'b0;
    first_useful      = 1'b0;
    post_valid        = 1'b0;
    events            = {(`MCF_INGRESS_EVENTS - 1) {1'b0}};
    bucket_fill       = 1'b0;
    bucket_clamp      = 1'b0;
    bucket_spend      = 1'b0;
    bucket_load_rate  = pending_config_reg[`MCF_CFG_RATE];
    bucket_load_depth = pending_config_reg[`MCF_CFG_DEPTH];
    useful_now        = 1'b0;
    entering          = 1'b0;
    spare_slot        = !active_slot_reg;
    prefix_half       = prefix_reg[9:1];
    case (size_reg)
      `MCF_SIZE_256: begin
        half_minus_one = 10'd127;
        quarter        = 10'd64;
      end
      `MCF_SIZE_512: begin
        half_minus_one = 10'd255;
        quarter        = 10'd128;
      end
      `MCF_SIZE_1024: begin
        half_minus_one = 10'd511;
        quarter        = 10'd256;
      end
      default: begin
        half_minus_one = 10'd1023;
        quarter        = 10'd512;
      end
    endcase

    // Beat
    if (beat_valid) begin
      if (!enable_reg) begin
        events[`MCF_COUNT_DROP_DISABLED] = 1'b1;
      end else begin
        sample_count_next = sample_count_reg + 32'd2;

        // A start mark ends an unfinished symbol
        if (beat_start && (frame_state_reg == FRAME_PREFIX || frame_state_reg == FRAME_USEFUL)) begin
          events[`MCF_COUNT_DISCARD_SHORT] = 1'b1;
          write_granule_next = frame_first_reg[AW-1:OFFSET_W];
          write_offset_next = frame_first_reg[OFFSET_W-1:0];
          frame_taken_next = 4'd0;
          frame_state_next = FRAME_IDLE;
        end

        // Pending commit applies at a pilot or tracking start mark
        if (beat_start && beat_pilot && armed_reg) begin
          apply_now             = 1'b1;
          mode_next             = pending_config_reg[`MCF_CFG_MODE];
          size_next             = pending_config_reg[`MCF_CFG_SIZE];
          order_next            = pending_config_reg[`MCF_CFG_ORDER];
          prefix_next           = pending_config_reg[`MCF_CFG_CP];
          rate_next             = pending_config_reg[`MCF_CFG_RATE];
          depth_next            = pending_config_reg[`MCF_CFG_DEPTH];
          generation_next       = generation_reg + 1'b1;
          pending_next          = 1'b0;
          pending_new_ring_next = 1'b0;
          bucket_clamp          = 1'b1;
          if (pending_new_ring_reg) begin
            slot_state_next[active_slot_reg] = SLOT_DRAINING;
            slot_state_next[spare_slot]      = SLOT_ACTIVE;
            active_slot_next                 = spare_slot;
            write_granule_next               = slot_head_reg[spare_slot];
            write_offset_next                = {OFFSET_W{1'b0}};
          end
        end

        prefix_half  = prefix_next[9:1];

        // Policing and framing
        bucket_spend = bucket_has_tokens;
        if (!bucket_has_tokens) begin
          events[`MCF_COUNT_DROP_POLICED] = 1'b1;
          if (beat_start) begin
            frame_type_next  = beat_type;
            frame_state_next = FRAME_DISCARD;
            if (beat_type == `MCF_TYPE_RESERVED) begin
              events[`MCF_COUNT_DISCARD_RESERVED] = 1'b1;
            end else begin
              events[`MCF_COUNT_DISCARD_POLICED] = 1'b1;
            end
          end else if (frame_state_reg == FRAME_PREFIX || frame_state_reg == FRAME_USEFUL) begin
            events[`MCF_COUNT_DISCARD_POLICED] = 1'b1;
            write_granule_next = frame_first_reg[AW-1:OFFSET_W];
            write_offset_next = frame_first_reg[OFFSET_W-1:0];
            frame_taken_next = 4'd0;
            frame_state_next = FRAME_DISCARD;
          end
        end else if (beat_start) begin
          frame_type_next = beat_type;
          if (beat_type == `MCF_TYPE_RESERVED) begin
            events[`MCF_COUNT_DISCARD_RESERVED] = 1'b1;
            frame_state_next = FRAME_DISCARD;
          end else begin
            frame_start_count_next = sample_count_reg;
            frame_start_time_next  = beat_time;
            frame_first_next       = {write_granule_next, write_offset_next};
            frame_taken_next       = 4'd0;
            useful_index_next      = 10'd0;
            if (prefix_half == 9'd0) begin
              useful_now = 1'b1;
            end else if (prefix_half == 9'd1) begin
              frame_state_next = FRAME_USEFUL;
            end else begin
              frame_state_next = FRAME_PREFIX;
              prefix_left_next = prefix_half - 9'd1;
            end
          end
        end else begin
          case (frame_state_reg)
            FRAME_IDLE: events[`MCF_COUNT_DROP_IDLE] = 1'b1;
            FRAME_PREFIX: begin
              prefix_left_next = prefix_left_reg - 9'd1;
              if (prefix_left_reg == 9'd1) begin
                frame_state_next = FRAME_USEFUL;
              end
            end
            FRAME_USEFUL: useful_now = 1'b1;
            default: ;
          endcase
        end

        // Useful word into the ring
        if (useful_now) begin
          // Symbols start on a granule boundary, so a start beat always enters one
          entering = beat_start || (write_offset_reg == {OFFSET_W{1'b0}});
          if (entering && (beat_start ? full_fresh[active_slot_next] : full_continue)) begin
            events[`MCF_COUNT_DISCARD_OVERRUN] = 1'b1;
            write_granule_next = frame_first_next[AW-1:OFFSET_W];
            write_offset_next = frame_first_next[OFFSET_W-1:0];
            frame_taken_next = 4'd0;
            frame_state_next = FRAME_DISCARD;
          end else begin
            write_valid   = 1'b1;
            write_address = {write_granule_next, write_offset_next};
            useful_beat   = 1'b1;
            first_useful  = (useful_index_next == 10'd0);
            if (entering) begin
              frame_taken_next = frame_taken_next + 4'd1;
            end
            if (!beat_start && (useful_index_reg == quarter)) begin
              frame_middle_next = {write_granule_next, write_offset_next};
            end
            if (!beat_start && (write_offset_reg == {OFFSET_W{1'b1}})) begin
              write_granule_next = next_granule;
            end
            write_offset_next = write_offset_next + 1'b1;
            if (!beat_start && (useful_index_reg == half_minus_one)) begin
              frame_state_next = FRAME_IDLE;
              if (queue_full) begin
                events[`MCF_COUNT_DISCARD_OVERRUN] = 1'b1;
                write_granule_next = frame_first_next[AW-1:OFFSET_W];
                write_offset_next = frame_first_next[OFFSET_W-1:0];
              end else begin
                post_valid                             = 1'b1;
                slot_held_next[active_slot_reg]        = posted_held[active_slot_reg];
                slot_outstanding_next[active_slot_reg] = posted_outstanding[active_slot_reg];
                symbol_next                            = symbol_reg + 1'b1;
                restart_next                           = 1'b0;
              end
              frame_taken_next = 4'd0;
            end else begin
              frame_state_next  = FRAME_USEFUL;
              useful_index_next = useful_index_next + 10'd1;
            end
          end
        end
      end
    end

    // Commit
    if (commit_valid) begin
      if (commit_new_ring) begin
        slot_state_next[spare_slot]       = SLOT_SPARE;
        slot_granules_next[spare_slot]    = commit_granules;
        slot_head_next[spare_slot]        = commit_head;
        slot_tail_next[spare_slot]        = commit_head;
        slot_held_next[spare_slot]        = {HELD_W{1'b0}};
        slot_outstanding_next[spare_slot] = {OUTSTANDING_W{1'b0}};
      end
      if (commit_immediate) begin
        apply_now       = 1'b1;
        enable_next     = commit_config[`MCF_CFG_ENABLE];
        mode_next       = commit_config[`MCF_CFG_MODE];
        size_next       = commit_config[`MCF_CFG_SIZE];
        order_next      = commit_config[`MCF_CFG_ORDER];
        prefix_next     = commit_config[`MCF_CFG_CP];
        rate_next       = commit_config[`MCF_CFG_RATE];
        depth_next      = commit_config[`MCF_CFG_DEPTH];
        generation_next = generation_reg + 1'b1;
        pending_next    = 1'b0;

        // The symbol in progress is dropped without a count
        if (frame_state_next == FRAME_PREFIX || frame_state_next == FRAME_USEFUL) begin
          write_granule_next = frame_first_next[AW-1:OFFSET_W];
          write_offset_next  = frame_first_next[OFFSET_W-1:0];
          frame_taken_next   = 4'd0;
        end
        frame_state_next = FRAME_IDLE;

        if (!commit_config[`MCF_CFG_ENABLE]) begin
          // Disable drains the ring and cancels a pending new ring
          for (slot = 0; slot < 2; slot = slot + 1) begin
            if (slot_state_next[slot] == SLOT_ACTIVE || slot_state_next[slot] == SLOT_SPARE) begin
              slot_state_next[slot] = SLOT_DRAINING;
            end
          end
        end else begin
          bucket_fill       = 1'b1;
          bucket_load_rate  = commit_config[`MCF_CFG_RATE];
          bucket_load_depth = commit_config[`MCF_CFG_DEPTH];
          if (!enable_reg) begin
            symbol_next  = {`MCF_SYMBOL_W{1'b0}};
            restart_next = 1'b1;
          end
          if (commit_new_ring) begin
            if (slot_state_next[active_slot_reg] == SLOT_ACTIVE) begin
              slot_state_next[active_slot_reg] = SLOT_DRAINING;
            end
            slot_state_next[spare_slot] = SLOT_ACTIVE;
            active_slot_next            = spare_slot;
            write_granule_next          = commit_head;
            write_offset_next           = {OFFSET_W{1'b0}};
          end
        end
      end else begin
        pending_next          = 1'b1;
        pending_config_next   = commit_config;
        pending_new_ring_next = commit_new_ring;
      end
    end
    armed_next = pending_reg && pending_next;

    // Ring finished by the allocator
    if (build_done_valid) begin
      slot_tail_next[build_done_slot] = build_done_tail;
    end

    // Drained ring handed back to the pool
    if (splice_grant) begin
      slot_state_next[splice_grant_slot] = SLOT_FREE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg            <= 1'b0;
      mode_reg              <= `MCF_MODE_HOST;
      size_reg              <= `MCF_SIZE_256;
      order_reg             <= 3'd0;
      prefix_reg            <= 10'd0;
      rate_reg              <= 16'd0;
      depth_reg             <= 16'd0;
      pending_reg           <= 1'b0;
      armed_reg             <= 1'b0;
      pending_config_reg    <= {`MCF_CFG_W{1'b0}};
      pending_new_ring_reg  <= 1'b0;
      generation_reg        <= {`MCF_GENERATION_W{1'b0}};
      restart_reg           <= 1'b1;
      symbol_reg            <= {`MCF_SYMBOL_W{1'b0}};
      sample_count_reg      <= 32'd0;
      frame_state_reg       <= FRAME_IDLE;
      prefix_left_reg       <= 9'd0;
      useful_index_reg      <= 10'd0;
      frame_type_reg        <= `MCF_TYPE_DATA;
      frame_start_count_reg <= 32'd0;
      frame_start_time_reg  <= {`MCF_TIME_W{1'b0}};
      frame_first_reg       <= {AW{1'b0}};
      frame_middle_reg      <= {AW{1'b0}};
      frame_taken_reg       <= 4'd0;
      write_granule_reg     <= {GW{1'b0}};
      write_offset_reg      <= {OFFSET_W{1'b0}};
      active_slot_reg       <= 1'b0;
      for (reset_slot = 0; reset_slot < 2; reset_slot = reset_slot + 1) begin
        slot_state_reg[reset_slot]       <= SLOT_FREE;
        slot_granules_reg[reset_slot]    <= {GW{1'b0}};
        slot_head_reg[reset_slot]        <= {GW{1'b0}};
        slot_tail_reg[reset_slot]        <= {GW{1'b0}};
        slot_held_reg[reset_slot]        <= {HELD_W{1'b0}};
        slot_outstanding_reg[reset_slot] <= {OUTSTANDING_W{1'b0}};
      end
    end else begin
      enable_reg            <= enable_next;
      mode_reg              <= mode_next;
      size_reg              <= size_next;
      order_reg             <= order_next;
      prefix_reg            <= prefix_next;
      rate_reg              <= rate_next;
      depth_reg             <= depth_next;
      pending_reg           <= pending_next;
      armed_reg             <= armed_next;
      pending_config_reg    <= pending_config_next;
      pending_new_ring_reg  <= pending_new_ring_next;
      generation_reg        <= generation_next;
      restart_reg           <= restart_next;
      symbol_reg            <= symbol_next;
      sample_count_reg      <= sample_count_next;
      frame_state_reg       <= frame_state_next;
      prefix_left_reg       <= prefix_left_next;
      useful_index_reg      <= useful_index_next;
      frame_type_reg        <= frame_type_next;
      frame_start_count_reg <= frame_start_count_next;
      frame_start_time_reg  <= frame_start_time_next;
      frame_first_reg       <= frame_first_next;
      frame_middle_reg      <= frame_middle_next;
      frame_taken_reg       <= frame_taken_next;
      write_granule_reg     <= write_granule_next;
      write_offset_reg      <= write_offset_next;
      active_slot_reg       <= active_slot_next;
      for (reset_slot = 0; reset_slot < 2; reset_slot = reset_slot + 1) begin
        slot_state_reg[reset_slot]       <= slot_state_next[reset_slot];
        slot_granules_reg[reset_slot]    <= slot_granules_next[reset_slot];
        slot_head_reg[reset_slot]        <= slot_head_next[reset_slot];
        slot_tail_reg[reset_slot]        <= slot_tail_next[reset_slot];
        slot_held_reg[reset_slot]        <= slot_held_next[reset_slot];
        slot_outstanding_reg[reset_slot] <= slot_outstanding_next[reset_slot];
      end
    end
  end

  // Applied state
  assign enable = enable_reg;
  assign mode = mode_reg;
  assign active_slot = active_slot_reg;
  assign armed = armed_reg && enable_reg;
  assign draining = (slot_state_reg[0] == SLOT_DRAINING) || (slot_state_reg[1] == SLOT_DRAINING);
  assign write_granule = write_granule_reg;
  assign generation = generation_reg;

  // Completed symbol, taken from the state before this beat's update
  assign post_type = frame_type_reg;
  assign post_size = size_reg;
  assign post_order = order_reg;
  assign post_generation = generation_reg;
  assign post_restart = restart_reg;
  assign post_slot = active_slot_reg;
  assign post_prefix = prefix_reg;
  assign post_symbol = symbol_reg;
  assign post_first = frame_first_reg;
  assign post_middle = frame_middle_next;
  assign post_start_count = frame_start_count_reg;
  assign post_start_time = frame_start_time_reg;

  // Ring return
  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < 2; slot_index = slot_index + 1) begin : g_slot
      assign splice_request[slot_index] = (slot_state_reg[slot_index] == SLOT_DRAINING) &&
          (slot_held_reg[slot_index] == {HELD_W{1'b0}}) &&
          (slot_outstanding_reg[slot_index] == {OUTSTANDING_W{1'b0}});
      assign slot_head[slot_index*GW+:GW] = slot_head_reg[slot_index];
      assign slot_tail[slot_index*GW+:GW] = slot_tail_reg[slot_index];
      assign slot_granules[slot_index*GW+:GW] = slot_granules_reg[slot_index];
    end
  endgenerate

endmodule
