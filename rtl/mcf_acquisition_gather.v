`include "mcf_defs.vh"

// Fine-estimate gather: for every pilot of an attempt we read the Q-grid bins
// around its peak k_i = Q p_i + d* from the retention buffer, align them to the
// largest of them and apply the window taps at spacing Q, which gives the
// windowed peak and both neighbours as one triple for the fine estimator.
// Positions are fetched ahead and the reads run one word a cycle. One I and Q
// tap pair serves the three sides in turn, so a triple takes three cycles,
// which is faster than the estimator takes triples. An output slot is reserved
// before a pilot's reads start, so a stalled estimator never stalls the datapath.
module mcf_acquisition_gather (
    input wire clk,
    input wire rst_n,

    // Attempt, accepted while start_ready
    input  wire                                  start_valid,
    output wire                                  start_ready,
    input  wire        [`MCF_RETENTION_ID_W-1:0] start_buffer,
    input  wire        [     `MCF_CHANNEL_W-1:0] start_channel,
    input  wire        [                    1:0] start_size,
    input  wire        [                    2:0] start_order,
    input  wire                                  start_doubled,
    input  wire signed [       `MCF_SHIFT_W-1:0] start_shift,
    input  wire        [     `MCF_ACQ_INDEX_W:0] start_pilots,
    output wire                                  done_valid,
    output wire        [`MCF_RETENTION_ID_W-1:0] done_buffer,

    // Acquisition pilot positions, latency 1
    output wire                        table_read_valid,
    input  wire                        table_read_ready,
    output wire [  `MCF_CHANNEL_W-1:0] table_read_channel,
    output wire [`MCF_ACQ_INDEX_W-1:0] table_read_index,
    input  wire [ `MCF_POSITION_W-1:0] table_read_data,

    // Retention buffer, latency 1
    output wire                             read_valid,
    output wire [  `MCF_RETENTION_ID_W-1:0] read_buffer,
    output wire [`MCF_RETENTION_ADDR_W-1:0] read_address,
    input  wire [          `MCF_PAIR_W-1:0] read_data,

    // Triples to the fine estimator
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
    output wire        [`MCF_EST_TAG_W-1:0] acq_tag
);

  localparam CW = `MCF_CHANNEL_W;
  localparam BW = `MCF_RETENTION_ID_W;
  localparam AW = `MCF_RETENTION_ADDR_W;
  localparam PW = `MCF_PAIR_W;
  localparam BIN_W = `MCF_BIN_W;
  localparam SAMPLE_W = `MCF_FFT_W;
  localparam TAG_W = `MCF_TAG_W;
  localparam SHIFT_W = `MCF_SHIFT_W;
  localparam PILOTS_W = `MCF_ACQ_INDEX_W + 1;
  localparam EST_W = `MCF_EST_W;
  localparam EXP_W = `MCF_EST_EXP_W;
  localparam HALF_W = 10;
  localparam GRID_W = 12;
  localparam WORD_COUNT_W = 4;

  // Bins of one pilot: up to 2(M+2) words at Q = 2, at most 24 slots, of which
  // the 2QM+3 around the peak are used
  localparam SLOT_W = 5;
  localparam SPAN = 9;
  localparam VECTOR = 2 * SPAN + 1;
  localparam LEVEL_W = 6;

  // Sides of a triple, in the order they pass the taps
  localparam SIDES = 3;
  localparam SIDE_W = 2;
  localparam [SIDE_W-1:0] SIDE_LOWER = 2'd0;
  localparam [SIDE_W-1:0] SIDE_PEAK = 2'd1;
  localparam [SIDE_W-1:0] SIDE_UPPER = 2'd2;

  // Aligned bins put the largest level at 2^32, and the taps keep 12 of its
  // fraction bits, so outputs carry 2^(level - 20) per LSB
  localparam ALIGNED_W = 34;
  localparam TOP_LEVEL = 32;
  localparam FRACTION_W = 12;
  localparam EXPONENT_OFFSET = TOP_LEVEL - FRACTION_W;
  localparam TAPS_LATENCY = 6;

  localparam POSITION_DEPTH = 4;
  localparam POSITION_COUNT_W = 3;
  localparam ENTRY_W = 2 + 2 + HALF_W;
  localparam OUTPUT_DEPTH = 8;
  localparam OUTPUT_COUNT_W = 4;
  localparam OUTPUT_W = 2 + 3 + 1 + BW + EXP_W + 6 * EST_W;

  // Level of a bin, the bit length of its larger component plus its tag
  function [LEVEL_W-1:0] bin_level;
    input [BIN_W-1:0] bin;
    reg [SAMPLE_W-1:0] magnitude;
    reg [LEVEL_W-1:0] length;
    integer bit_index;
    begin
      magnitude = (bin[`MCF_BIN_I] ^ {SAMPLE_W{bin[SAMPLE_W-1]}}) |
          (bin[`MCF_BIN_Q] ^ {SAMPLE_W{bin[2*SAMPLE_W-1]}});
      length = {LEVEL_W{1'b0}};
      for (bit_index = 0; bit_index < SAMPLE_W; bit_index = bit_index + 1) begin
        if (magnitude[bit_index]) begin
          length = bit_index[LEVEL_W-1:0] + 1'b1;
        end
      end
      if (bin[2*SAMPLE_W-1:0] == {(2 * SAMPLE_W) {1'b0}}) begin
        bin_level = {LEVEL_W{1'b0}};
      end else begin
        bin_level = length + {{(LEVEL_W - TAG_W) {1'b0}}, bin[`MCF_BIN_TAG]};
      end
    end
  endfunction

  // Attempt
  reg active_reg;
  reg [BW-1:0] buffer_reg;
  reg [CW-1:0] channel_reg;
  reg [1:0] size_reg;
  reg [2:0] order_reg;
  reg doubled_reg;
  reg signed [SHIFT_W-1:0] shift_reg;
  reg [PILOTS_W-1:0] pilots_reg;

  wire start_fire = start_valid && start_ready;
  wire walk_finish;

  assign start_ready = !active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else if (start_fire) begin
      active_reg <= 1'b1;
    end else if (walk_finish) begin
      active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start_fire) begin
      buffer_reg  <= start_buffer;
      channel_reg <= start_channel;
      size_reg    <= start_size;
      order_reg   <= start_order;
      doubled_reg <= start_doubled;
      shift_reg   <= start_shift;
      pilots_reg  <= start_pilots;
    end
  end

  // Position fetch
  reg [PILOTS_W-1:0] fetch_index_reg;
  reg fetched_valid_reg;
  reg [PILOTS_W-1:0] fetched_index_reg;
  wire [POSITION_COUNT_W-1:0] position_count;

  wire fetch_room = ({1'b0, position_count} + {{POSITION_COUNT_W{1'b0}}, fetched_valid_reg}) <
      POSITION_DEPTH[POSITION_COUNT_W:0];
  wire fetch_fire = table_read_valid && table_read_ready;

  assign table_read_valid   = active_reg && (fetch_index_reg < pilots_reg) && fetch_room;
  assign table_read_channel = channel_reg;
  assign table_read_index   = fetch_index_reg[`MCF_ACQ_INDEX_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_index_reg   <= {PILOTS_W{1'b0}};
      fetched_valid_reg <= 1'b0;
    end else begin
      if (start_fire) begin
        fetch_index_reg <= {PILOTS_W{1'b0}};
      end else if (fetch_fire) begin
        fetch_index_reg <= fetch_index_reg + 1'b1;
      end
      fetched_valid_reg <= fetch_fire;
    end
  end

  always @(posedge clk) begin
    fetched_index_reg <= fetch_index_reg;
  end

  // First bin of the pilot's window, k_i - QM - 1 modulo QN
  wire [GRID_W-1:0] peak_bin = doubled_reg ? {table_read_data[GRID_W-2:0], 1'b0} :
      table_read_data[GRID_W-1:0];
  wire [3:0] reach = (doubled_reg ? {order_reg, 1'b0} : {1'b0, order_reg}) + 1'b1;
  wire [GRID_W-1:0] first_bin = peak_bin + {{(GRID_W - SHIFT_W) {shift_reg[SHIFT_W-1]}}, shift_reg} -
      {{(GRID_W - 4) {1'b0}}, reach};
  wire [GRID_W-1:0] grid_mask = ~({GRID_W{1'b1}} << (4'd8 + {2'b00, size_reg} + {3'b000, doubled_reg}));
  wire [GRID_W-1:0] first_grid = first_bin & grid_mask;
  wire [HALF_W-1:0] first_word = doubled_reg ? first_grid[HALF_W+1:2] : first_grid[HALF_W:1];
  wire [1:0] first_offset = doubled_reg ? first_grid[1:0] : {1'b0, first_grid[0]};
  wire fetched_first = (fetched_index_reg == {PILOTS_W{1'b0}});
  wire fetched_last = (fetched_index_reg == pilots_reg - 1'b1);

  wire position_valid;
  wire position_pop;
  wire [ENTRY_W-1:0] position_entry;

  mcf_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (POSITION_DEPTH),
      .COUNT_W(POSITION_COUNT_W)
  ) u_positions (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fetched_valid_reg),
      // Never full, by the fetch room check
      /* verilator lint_off PINCONNECTEMPTY */
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data ({fetched_first, fetched_last, first_offset, first_word}),
      .pop_valid (position_valid),
      .pop_ready (position_pop),
      .pop_data  (position_entry),
      .count     (position_count)
  );

  // Word walk, one read a cycle, pilots back to back
  reg walk_valid_reg;
  reg [WORD_COUNT_W-1:0] walk_word_reg;
  reg [WORD_COUNT_W-1:0] walk_end_reg;
  reg [HALF_W-1:0] walk_base_reg;
  reg [1:0] walk_offset_reg;
  reg walk_first_reg;
  reg walk_last_reg;
  reg [OUTPUT_COUNT_W-1:0] reserved_reg;
  wire output_pop;

  reg walk_lead_reg;

  wire walk_read = walk_valid_reg && !walk_lead_reg;
  wire walk_end = walk_read && (walk_word_reg == walk_end_reg);
  wire output_room = reserved_reg < OUTPUT_DEPTH[OUTPUT_COUNT_W-1:0];
  wire walk_load = position_valid && output_room && (!walk_valid_reg || walk_end);
  wire [1:0] entry_offset = position_entry[HALF_W+1:HALF_W];
  wire [WORD_COUNT_W-1:0] order_words = {1'b0, order_reg} + 1'b1;
  wire [WORD_COUNT_W-1:0] entry_end = !doubled_reg ? order_words :
      (entry_offset[1] ? {order_words[WORD_COUNT_W-2:0], 1'b1} :
       {order_reg, 1'b1});

  // A pilot of two words waits one cycle before its reads, so the last reads
  // of two pilots are at least SIDES cycles apart and the side sequence keeps up
  wire entry_lead = (entry_end < SIDES - 1);

  assign position_pop = walk_load;
  assign walk_finish  = walk_end && walk_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_valid_reg <= 1'b0;
      walk_lead_reg  <= 1'b0;
      reserved_reg   <= {OUTPUT_COUNT_W{1'b0}};
    end else begin
      walk_lead_reg <= walk_load && entry_lead;
      if (walk_load) begin
        walk_valid_reg <= 1'b1;
      end else if (walk_end) begin
        walk_valid_reg <= 1'b0;
      end
      reserved_reg <= reserved_reg + {{(OUTPUT_COUNT_W - 1) {1'b0}}, walk_load} -
          {{(OUTPUT_COUNT_W - 1) {1'b0}}, output_pop};
    end
  end

  always @(posedge clk) begin
    if (walk_load) begin
      walk_word_reg   <= {WORD_COUNT_W{1'b0}};
      walk_end_reg    <= entry_end;
      walk_base_reg   <= position_entry[HALF_W-1:0];
      walk_offset_reg <= entry_offset;
      walk_first_reg  <= position_entry[ENTRY_W-1];
      walk_last_reg   <= position_entry[ENTRY_W-2];
    end else if (walk_read) begin
      walk_word_reg <= walk_word_reg + 1'b1;
    end
  end

  // Word address: bins in the upper half at Q = 1, quads of an even and an
  // odd word at Q = 2
  wire [HALF_W-1:0] half_mask = ~({HALF_W{1'b1}} << (4'd7 +{2'b00, size_reg}));
  wire [HALF_W-1:0] walk_step = doubled_reg ? {{(HALF_W - WORD_COUNT_W + 1) {1'b0}},
      walk_word_reg[WORD_COUNT_W-1:1]} : {{(HALF_W - WORD_COUNT_W) {1'b0}}, walk_word_reg};
  wire [HALF_W-1:0] walk_index = (walk_base_reg + walk_step) & half_mask;
  wire [AW-1:0] half_base = {{(AW - 8) {1'b0}}, 8'd128} << size_reg;
  wire walk_odd_word = doubled_reg && walk_word_reg[0];

  assign read_valid   = walk_read;
  assign read_buffer  = buffer_reg;
  assign read_address = (walk_odd_word ? {AW{1'b0}} : half_base) + {1'b0, walk_index};

  reg done_valid_reg;
  reg [BW-1:0] done_buffer_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= walk_finish;
    end
  end

  always @(posedge clk) begin
    done_buffer_reg <= buffer_reg;
  end

  assign done_valid  = done_valid_reg;
  assign done_buffer = done_buffer_reg;

  // Read word in flight
  reg pending_valid_reg;
  reg [WORD_COUNT_W-1:0] pending_word_reg;
  reg pending_end_reg;
  reg [1:0] pending_offset_reg;
  reg pending_first_reg;
  reg pending_last_reg;
  reg [2:0] pending_order_reg;
  reg pending_doubled_reg;
  reg [BW-1:0] pending_buffer_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_reg <= 1'b0;
    end else begin
      pending_valid_reg <= walk_read;
    end
  end

  always @(posedge clk) begin
    pending_word_reg    <= walk_word_reg;
    pending_end_reg     <= walk_end;
    pending_offset_reg  <= walk_offset_reg;
    pending_first_reg   <= walk_first_reg;
    pending_last_reg    <= walk_last_reg;
    pending_order_reg   <= order_reg;
    pending_doubled_reg <= doubled_reg;
    pending_buffer_reg  <= buffer_reg;
  end

  // Returned word and the levels of its two bins
  reg word_valid_reg;
  reg [WORD_COUNT_W-1:0] word_index_reg;
  reg word_end_reg;
  reg [1:0] word_offset_reg;
  reg word_first_reg;
  reg word_last_reg;
  reg [2:0] word_order_reg;
  reg word_doubled_reg;
  reg [BW-1:0] word_buffer_reg;
  reg [PW-1:0] word_data_reg;
  reg [LEVEL_W-1:0] word_low_level_reg;
  reg [LEVEL_W-1:0] word_high_level_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_valid_reg <= 1'b0;
    end else begin
      word_valid_reg <= pending_valid_reg;
    end
  end

  always @(posedge clk) begin
    word_index_reg      <= pending_word_reg;
    word_end_reg        <= pending_end_reg;
    word_offset_reg     <= pending_offset_reg;
    word_first_reg      <= pending_first_reg;
    word_last_reg       <= pending_last_reg;
    word_order_reg      <= pending_order_reg;
    word_doubled_reg    <= pending_doubled_reg;
    word_buffer_reg     <= pending_buffer_reg;
    word_data_reg       <= read_data;
    word_low_level_reg  <= bin_level(read_data[BIN_W-1:0]);
    word_high_level_reg <= bin_level(read_data[PW-1:BIN_W]);
  end

  // Slots of the word's bins, and the slots the window uses
  wire [SLOT_W-1:0] low_slot = word_doubled_reg ?
      {word_index_reg[WORD_COUNT_W-1:1], 1'b0, word_index_reg[0]} :
      {word_index_reg, 1'b0};
  wire [SLOT_W-1:0] high_slot = low_slot + (word_doubled_reg ? 5'd2 : 5'd1);
  wire [SLOT_W-1:0] word_reach = (word_doubled_reg ? {1'b0, word_order_reg, 1'b0} :
      {2'b00, word_order_reg}) + 1'b1;
  wire [SLOT_W-1:0] window_low = {3'b000, word_offset_reg};
  wire [SLOT_W-1:0] window_high = window_low + {word_reach[SLOT_W-2:0], 1'b0};
  wire low_used = (low_slot >= window_low) && (low_slot <= window_high);
  wire high_used = (high_slot >= window_low) && (high_slot <= window_high);

  // Window position of a used slot, v[t] = bin k_i + t - SPAN. The difference
  // wraps for unused slots, which are never written.
  wire [SLOT_W-1:0] position_base = SPAN[SLOT_W-1:0] - word_reach - window_low;
  wire [SLOT_W-1:0] low_position = low_slot + position_base;
  wire [SLOT_W-1:0] high_position = high_slot + position_base;

  // Collected window, written bin by bin as the words come in. Positions
  // outside the window keep older bins, which only meet zero taps.
  reg [BIN_W-1:0] collect_reg[0:VECTOR-1];
  integer collect_position;

  always @(posedge clk) begin
    for (
        collect_position = 0; collect_position < VECTOR; collect_position = collect_position + 1
    ) begin
      if (word_valid_reg && low_used && low_position == collect_position[SLOT_W-1:0]) begin
        collect_reg[collect_position] <= word_data_reg[BIN_W-1:0];
      end else if (word_valid_reg && high_used &&
                   high_position == collect_position[SLOT_W-1:0]) begin
        collect_reg[collect_position] <= word_data_reg[PW-1:BIN_W];
      end
    end
  end

  // Largest level over the window, kept while the words come in
  reg [LEVEL_W-1:0] running_level_reg;

  wire [LEVEL_W-1:0] low_level = low_used ? word_low_level_reg : {LEVEL_W{1'b0}};
  wire [LEVEL_W-1:0] high_level = high_used ? word_high_level_reg : {LEVEL_W{1'b0}};
  wire [LEVEL_W-1:0] word_level = (low_level > high_level) ? low_level : high_level;
  wire [LEVEL_W-1:0] previous_level = (word_index_reg == {WORD_COUNT_W{1'b0}}) ?
      {LEVEL_W{1'b0}} : running_level_reg;
  wire [LEVEL_W-1:0] window_level = (word_level > previous_level) ? word_level : previous_level;

  always @(posedge clk) begin
    if (word_valid_reg) begin
      running_level_reg <= window_level;
    end
  end

  // Pilot complete, its last bin is in the collected window next cycle
  reg complete_valid_reg;
  reg complete_first_reg;
  reg complete_last_reg;
  reg [2:0] complete_order_reg;
  reg complete_doubled_reg;
  reg [BW-1:0] complete_buffer_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      complete_valid_reg <= 1'b0;
    end else begin
      complete_valid_reg <= word_valid_reg && word_end_reg;
    end
  end

  always @(posedge clk) begin
    if (word_valid_reg && word_end_reg) begin
      complete_first_reg   <= word_first_reg;
      complete_last_reg    <= word_last_reg;
      complete_order_reg   <= word_order_reg;
      complete_doubled_reg <= word_doubled_reg;
      complete_buffer_reg  <= word_buffer_reg;
    end
  end

  // Window held for the three sides, while the next pilot is collected
  reg [BIN_W-1:0] hold_reg[0:VECTOR-1];
  reg hold_first_reg;
  reg hold_last_reg;
  reg [2:0] hold_order_reg;
  reg hold_doubled_reg;
  reg [BW-1:0] hold_buffer_reg;
  reg [LEVEL_W-1:0] hold_level_reg;
  integer hold_position;

  always @(posedge clk) begin
    if (complete_valid_reg) begin
      hold_first_reg   <= complete_first_reg;
      hold_last_reg    <= complete_last_reg;
      hold_order_reg   <= complete_order_reg;
      hold_doubled_reg <= complete_doubled_reg;
      hold_buffer_reg  <= complete_buffer_reg;
      hold_level_reg   <= running_level_reg;
      for (hold_position = 0; hold_position < VECTOR; hold_position = hold_position + 1) begin
        hold_reg[hold_position] <= collect_reg[hold_position];
      end
    end
  end

  // Side sequence, lower, peak and upper neighbour on one I and Q tap pair.
  // The walk spaces pilots by at least SIDES cycles, so a held window is
  // replaced only after its last side has been taken.
  reg side_valid_reg;
  reg [SIDE_W-1:0] side_reg;

  wire side_final = (side_reg == SIDE_UPPER);

  always @(posedge clk) begin
    if (!rst_n) begin
      side_valid_reg <= 1'b0;
      side_reg <= SIDE_LOWER;
    end else if (complete_valid_reg) begin
      side_valid_reg <= 1'b1;
      side_reg <= SIDE_LOWER;
    end else if (side_valid_reg) begin
      side_valid_reg <= !side_final;
      side_reg <= side_reg + 1'b1;
    end
  end

  // Tap inputs of the side, tap m on bin s + Qm
  reg [BIN_W-1:0] tap_bin[0:8];
  integer tap;

  always @(*) begin
    for (tap = 0; tap < 9; tap = tap + 1) begin
      if (hold_doubled_reg) begin
        tap_bin[tap] = hold_reg[{3'b000, side_reg}+{tap[SLOT_W-2:0], 1'b0}];
      end else begin
        tap_bin[tap] = hold_reg[{3'b000, side_reg}+tap[SLOT_W-1:0]+5'd4];
      end
    end
  end

  // Alignment to the window's largest level
  function [ALIGNED_W-1:0] align_value;
    input [SAMPLE_W-1:0] value;
    input [TAG_W-1:0] tag;
    input [LEVEL_W-1:0] level;
    reg [LEVEL_W-1:0] amount;
    begin
      amount = {{(LEVEL_W - TAG_W) {1'b0}}, tag} + TOP_LEVEL[LEVEL_W-1:0] - level;
      align_value = {{(ALIGNED_W - SAMPLE_W) {value[SAMPLE_W-1]}}, value} << amount;
    end
  endfunction

  reg aligned_valid_reg;
  reg [SIDE_W-1:0] aligned_side_reg;
  reg aligned_first_reg;
  reg aligned_last_reg;
  reg [2:0] aligned_order_reg;
  reg aligned_doubled_reg;
  reg [BW-1:0] aligned_buffer_reg;
  reg [EXP_W-1:0] aligned_exponent_reg;
  reg [9*ALIGNED_W-1:0] aligned_i_reg;
  reg [9*ALIGNED_W-1:0] aligned_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aligned_valid_reg <= 1'b0;
    end else begin
      aligned_valid_reg <= side_valid_reg;
    end
  end

  integer align_tap;

  always @(posedge clk) begin
    aligned_side_reg <= side_reg;
    aligned_first_reg <= hold_first_reg;
    aligned_last_reg <= hold_last_reg;
    aligned_order_reg <= hold_order_reg;
    aligned_doubled_reg <= hold_doubled_reg;
    aligned_buffer_reg <= hold_buffer_reg;
    aligned_exponent_reg <= {{(EXP_W - LEVEL_W) {1'b0}}, hold_level_reg} -
        EXPONENT_OFFSET[EXP_W-1:0];
    for (align_tap = 0; align_tap < 9; align_tap = align_tap + 1) begin
      aligned_i_reg[align_tap*ALIGNED_W+:ALIGNED_W] <= align_value(
          tap_bin[align_tap][`MCF_BIN_I], tap_bin[align_tap][`MCF_BIN_TAG], hold_level_reg
      );
      aligned_q_reg[align_tap*ALIGNED_W+:ALIGNED_W] <= align_value(
          tap_bin[align_tap][`MCF_BIN_Q], tap_bin[align_tap][`MCF_BIN_TAG], hold_level_reg
      );
    end
  end

  wire [`MCF_OUT_W-1:0] windowed_i;
  wire [`MCF_OUT_W-1:0] windowed_q;

  mcf_window_taps #(
      .ALIGNED_W (ALIGNED_W),
      .FRACTION_W(FRACTION_W)
  ) u_taps_i (
      .clk    (clk),
      .enable (1'b1),
      .order  (aligned_order_reg),
      .samples(aligned_i_reg),
      .result (windowed_i)
  );

  mcf_window_taps #(
      .ALIGNED_W (ALIGNED_W),
      .FRACTION_W(FRACTION_W)
  ) u_taps_q (
      .clk    (clk),
      .enable (1'b1),
      .order  (aligned_order_reg),
      .samples(aligned_q_reg),
      .result (windowed_q)
  );

  // Side and triple information beside the taps
  localparam INFO_W = 2 + 3 + 1 + BW + EXP_W;

  reg [TAPS_LATENCY-1:0] taps_valid_reg;
  reg [TAPS_LATENCY*SIDE_W-1:0] taps_side_reg;
  reg [TAPS_LATENCY*INFO_W-1:0] taps_info_reg;

  wire [INFO_W-1:0] aligned_info = {
    aligned_first_reg,
    aligned_last_reg,
    aligned_order_reg,
    aligned_doubled_reg,
    aligned_buffer_reg,
    aligned_exponent_reg
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      taps_valid_reg <= {TAPS_LATENCY{1'b0}};
    end else begin
      taps_valid_reg <= {taps_valid_reg[TAPS_LATENCY-2:0], aligned_valid_reg};
    end
  end

  always @(posedge clk) begin
    taps_side_reg <= {taps_side_reg[(TAPS_LATENCY-1)*SIDE_W-1:0], aligned_side_reg};
    taps_info_reg <= {taps_info_reg[(TAPS_LATENCY-1)*INFO_W-1:0], aligned_info};
  end

  // Lower and peak wait for the upper neighbour
  wire taps_out_valid = taps_valid_reg[TAPS_LATENCY-1];
  wire [SIDE_W-1:0] taps_out_side = taps_side_reg[TAPS_LATENCY*SIDE_W-1-:SIDE_W];
  wire [INFO_W-1:0] taps_out_info = taps_info_reg[TAPS_LATENCY*INFO_W-1-:INFO_W];
  wire triple_push = taps_out_valid && (taps_out_side == SIDE_UPPER);
  reg [2*`MCF_OUT_W-1:0] lower_reg;
  reg [2*`MCF_OUT_W-1:0] peak_reg;

  always @(posedge clk) begin
    if (taps_out_valid && taps_out_side == SIDE_LOWER) begin
      lower_reg <= {windowed_q, windowed_i};
    end
    if (taps_out_valid && taps_out_side == SIDE_PEAK) begin
      peak_reg <= {windowed_q, windowed_i};
    end
  end

  // Output queue, room reserved at the walk
  wire [OUTPUT_W-1:0] output_entry;

  mcf_fifo #(
      .WIDTH  (OUTPUT_W),
      .DEPTH  (OUTPUT_DEPTH),
      .COUNT_W(OUTPUT_COUNT_W)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(triple_push),
      // Never full, by the reservation
      /* verilator lint_off PINCONNECTEMPTY */
      .push_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data({taps_out_info, windowed_q, windowed_i, peak_reg, lower_reg}),
      .pop_valid(acq_valid),
      .pop_ready(acq_ready),
      .pop_data(output_entry),
      // The reservation count stands for the occupancy
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign output_pop = acq_valid && acq_ready;

  assign acq_lower = output_entry[2*EST_W-1:0];
  assign acq_peak = output_entry[4*EST_W-1:2*EST_W];
  assign acq_upper = output_entry[6*EST_W-1:4*EST_W];
  assign acq_exponent = output_entry[6*EST_W+:EXP_W];
  assign acq_tag = {{(`MCF_EST_TAG_W - BW) {1'b0}}, output_entry[6*EST_W+EXP_W+:BW]};
  assign acq_doubled = output_entry[6*EST_W+EXP_W+BW];
  assign acq_order = output_entry[6*EST_W+EXP_W+BW+1+:3];
  assign acq_last = output_entry[OUTPUT_W-2];
  assign acq_first = output_entry[OUTPUT_W-1];

endmodule
