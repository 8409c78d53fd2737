`include "mcf_defs.vh"

// Coarse search of an acquisition attempt. We correlate the bin magnitudes
// of a retention buffer with the channel's pilot positions over every shift
// of the range, two bins per cycle, with one accumulation lane per bin of a
// word. A pass over the per-shift sums then finds the peak and its two
// neighbors, and a short pipeline applies the outcome rules in their order.
module mcf_coarse_search #(
    // Sets the buffer range that the bound checker accepts
    /* verilator lint_off UNUSEDPARAM */
    parameter NUM_RETENTION = 4
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst_n,

    input  wire                           start_valid,
    output wire                           start_ready,
    input  wire [`MCF_RETENTION_ID_W-1:0] start_buffer,
    input  wire [     `MCF_CHANNEL_W-1:0] start_channel,
    input  wire [                    1:0] start_size,
    input  wire                           start_doubled,
    input  wire [     `MCF_ACQ_CFG_W-1:0] start_config,

    output wire                        table_read_valid,
    input  wire                        table_read_ready,
    output wire [  `MCF_CHANNEL_W-1:0] table_read_channel,
    output wire [`MCF_ACQ_INDEX_W-1:0] table_read_index,
    input  wire [ `MCF_POSITION_W-1:0] table_read_data,

    output wire                             read_valid,
    output wire [  `MCF_RETENTION_ID_W-1:0] read_buffer,
    output wire [`MCF_RETENTION_ADDR_W-1:0] read_address,
    input  wire [          `MCF_PAIR_W-1:0] read_data,

    output wire                                  done_valid,
    output wire        [`MCF_RETENTION_ID_W-1:0] done_buffer,
    output wire        [      `MCF_SEARCH_W-1:0] done_outcome,
    output wire signed [       `MCF_SHIFT_W-1:0] done_shift,
    output wire                                  busy,
    output wire        [`MCF_RETENTION_ID_W-1:0] busy_buffer
);

  localparam CW = `MCF_CHANNEL_W;
  localparam BW = `MCF_RETENTION_ID_W;
  localparam AW = `MCF_RETENTION_ADDR_W;
  localparam POSITION_W = `MCF_POSITION_W;
  localparam MAX_PILOTS = 32;
  localparam PILOT_W = 6;
  localparam RANGE_W = 5;
  localparam THRESHOLD_W = 16;
  localparam WORD_W = AW - 1;
  localparam INDEX_W = 9;
  localparam SHIFT_INDEX_W = INDEX_W - 1;
  localparam LANE_ADDRESS_W = 7;
  // Shift 2QD + 2 is the last one of a lane, at address 2D + 2 for Q = 2
  localparam LANE_DEPTH = 65;
  localparam CORRELATION_W = `MCF_FFT_W + (1 << `MCF_TAG_W) + 5;
  localparam TOTAL_W = CORRELATION_W + 7;
  localparam SCALED_PEAK_W = CORRELATION_W + 7;
  localparam DETECT_W = TOTAL_W + THRESHOLD_W;
  localparam SPLIT_W = CORRELATION_W + THRESHOLD_W;
  localparam CENTER_W = 7;

  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_ACCUMULATE = 3'd1;
  localparam [2:0] STATE_MAXIMUM = 3'd2;
  localparam [2:0] STATE_NEIGHBORS = 3'd3;
  localparam [2:0] STATE_DECIDE = 3'd4;

  reg [2:0] state_reg;
  wire start_accept = start_valid && state_reg == STATE_IDLE;

  // Request
  reg [BW-1:0] buffer_reg;
  reg [CW-1:0] channel_reg;
  reg [1:0] size_reg;
  reg doubled_reg;
  reg [PILOT_W-1:0] pilots_reg;
  reg [RANGE_W-1:0] range_reg;
  reg [THRESHOLD_W-1:0] detect_reg;
  reg [THRESHOLD_W-1:0] split_reg;
  reg [SHIFT_INDEX_W-1:0] last_index_reg;
  reg [CENTER_W-1:0] center_reg;
  reg [CENTER_W-1:0] window_shifts_reg;

  // Index c = QD + Q belongs to shift 0, so the sums run over indices 0 to
  // 2c and the peak range over 1 to 2c - 1
  wire [RANGE_W-1:0] start_range = start_config[`MCF_ACQ_CFG_RANGE];
  wire [CENTER_W-1:0] start_center = start_doubled ? {start_range, 1'b0} + 7'd2 :
      {2'b00, start_range} + 7'd1;

  always @(posedge clk) begin
    if (start_accept) begin
      buffer_reg        <= start_buffer;
      channel_reg       <= start_channel;
      size_reg          <= start_size;
      doubled_reg       <= start_doubled;
      pilots_reg        <= start_config[`MCF_ACQ_CFG_PILOTS];
      range_reg         <= start_range;
      detect_reg        <= start_config[`MCF_ACQ_CFG_DETECT];
      split_reg         <= start_config[`MCF_ACQ_CFG_SPLIT];
      center_reg        <= start_center;
      last_index_reg    <= {start_center, 1'b0};
      window_shifts_reg <= {start_center[CENTER_W-2:0], 1'b1} - 7'd2;
    end
  end

  wire [AW-1:0] half_words = {{(AW - 8) {1'b0}}, 8'd128} << size_reg;
  wire [WORD_W-1:0] word_mask = half_words[WORD_W-1:0] - {{(WORD_W - 1) {1'b0}}, 1'b1};
  wire [POSITION_W-1:0] position_mask = {half_words, 1'b0} - {{(POSITION_W - 1) {1'b0}}, 1'b1};
  wire [INDEX_W-1:0] step = doubled_reg ? 9'd4 : 9'd2;

  // Control
  wire accumulated;
  wire maximum_done;
  wire neighbors_done;
  reg [1:0] decide_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else begin
      case (state_reg)
        STATE_IDLE: begin
          if (start_accept) begin
            state_reg <= (start_config[`MCF_ACQ_CFG_PILOTS] == {PILOT_W{1'b0}}) ?
                STATE_DECIDE : STATE_ACCUMULATE;
          end
        end
        STATE_ACCUMULATE: begin
          if (accumulated) begin
            state_reg <= STATE_MAXIMUM;
          end
        end
        STATE_MAXIMUM: begin
          if (maximum_done) begin
            state_reg <= STATE_NEIGHBORS;
          end
        end
        STATE_NEIGHBORS: begin
          if (neighbors_done) begin
            state_reg <= STATE_DECIDE;
          end
        end
        STATE_DECIDE: begin
          if (decide_step_reg == 2'd3) begin
            state_reg <= STATE_IDLE;
          end
        end
        default: state_reg <= STATE_IDLE;
      endcase
    end
  end

  wire accumulating = state_reg == STATE_ACCUMULATE;

  // Pilot positions
  reg [PILOT_W-1:0] table_index_reg;
  reg capture_valid_reg;
  reg [`MCF_ACQ_INDEX_W-1:0] capture_index_reg;
  reg [PILOT_W-1:0] loaded_reg;
  reg [POSITION_W-1:0] position_reg[0:MAX_PILOTS-1];

  wire table_request = accumulating && table_index_reg < pilots_reg;
  wire table_accept = table_request && table_read_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_index_reg   <= {PILOT_W{1'b0}};
      capture_valid_reg <= 1'b0;
      loaded_reg        <= {PILOT_W{1'b0}};
    end else begin
      capture_valid_reg <= table_accept;
      if (start_accept) begin
        table_index_reg <= {PILOT_W{1'b0}};
        loaded_reg      <= {PILOT_W{1'b0}};
      end else begin
        if (table_accept) begin
          table_index_reg <= table_index_reg + 1'b1;
        end
        if (capture_valid_reg) begin
          loaded_reg <= loaded_reg + 1'b1;
        end
      end
    end
  end

  integer entry;

  always @(posedge clk) begin
    capture_index_reg <= table_index_reg[`MCF_ACQ_INDEX_W-1:0];
    for (entry = 0; entry < MAX_PILOTS; entry = entry + 1) begin
      if (capture_valid_reg && capture_index_reg == entry[`MCF_ACQ_INDEX_W-1:0]) begin
        position_reg[entry] <= table_read_data;
      end
    end
  end

  assign table_read_valid   = table_request;
  assign table_read_channel = channel_reg;
  assign table_read_index   = table_index_reg[`MCF_ACQ_INDEX_W-1:0];

  // Segment preparation
  // A segment is the run of words that holds one pilot's window. At Q = 2 a
  // pilot has two, the even bins in the upper half and then the odd bins in
  // the lower half, and both start at bin p - D - 1 of their half. The first
  // word may hold a bin below the window, which is why the start index can
  // be -1 or -2.
  reg [PILOT_W-1:0] prep_pilot_reg;
  reg prep_odd_reg;
  reg prep_valid_reg;
  reg [WORD_W-1:0] prep_word_reg;
  reg [INDEX_W-1:0] prep_index_reg;
  reg prep_upper_reg;
  reg prep_first_reg;
  reg prep_final_reg;
  wire walk_take;

  wire prep_fire = accumulating && prep_pilot_reg < loaded_reg && (!prep_valid_reg || walk_take);
  wire [POSITION_W-1:0] position = position_reg[prep_pilot_reg[`MCF_ACQ_INDEX_W-1:0]];
  wire prep_even = doubled_reg && !prep_odd_reg;
  // The mask clears the top bit, which only a 4,096-bin grid would use
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POSITION_W-1:0] window_start = (position - {{(POSITION_W - RANGE_W) {1'b0}}, range_reg} -
      {{(POSITION_W - 1) {1'b0}}, 1'b1}) & position_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INDEX_W-1:0] start_index;

  assign start_index = !window_start[0] ? {{(INDEX_W - 1) {1'b0}}, doubled_reg && prep_odd_reg} :
      prep_even ? 9'h1FE : 9'h1FF;

  always @(posedge clk) begin
    if (!rst_n) begin
      prep_valid_reg <= 1'b0;
    end else if (start_accept) begin
      prep_valid_reg <= 1'b0;
    end else if (prep_fire) begin
      prep_valid_reg <= 1'b1;
    end else if (walk_take) begin
      prep_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start_accept) begin
      prep_pilot_reg <= {PILOT_W{1'b0}};
      prep_odd_reg   <= 1'b0;
    end else if (prep_fire) begin
      if (prep_even) begin
        prep_odd_reg <= 1'b1;
      end else begin
        prep_odd_reg   <= 1'b0;
        prep_pilot_reg <= prep_pilot_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (prep_fire) begin
      prep_word_reg  <= window_start[WORD_W:1];
      prep_index_reg <= start_index;
      prep_upper_reg <= !doubled_reg || !prep_odd_reg;
      prep_first_reg <= prep_pilot_reg == {PILOT_W{1'b0}};
      prep_final_reg <= prep_pilot_reg == pilots_reg - 1'b1 && (!doubled_reg || prep_odd_reg);
    end
  end

  // Word walk
  reg walk_active_reg;
  reg [WORD_W-1:0] walk_word_reg;
  reg [INDEX_W-1:0] walk_index_reg;
  reg walk_upper_reg;
  reg walk_first_reg;
  reg walk_final_reg;

  wire [INDEX_W-1:0] walk_next_index = walk_index_reg + step;
  wire walk_end = walk_next_index > {1'b0, last_index_reg};

  assign walk_take = prep_valid_reg && (!walk_active_reg || walk_end);

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_active_reg <= 1'b0;
    end else if (walk_take) begin
      walk_active_reg <= 1'b1;
    end else if (walk_end) begin
      walk_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (walk_take) begin
      walk_word_reg  <= prep_word_reg;
      walk_index_reg <= prep_index_reg;
      walk_upper_reg <= prep_upper_reg;
      walk_first_reg <= prep_first_reg;
      walk_final_reg <= prep_final_reg;
    end else begin
      walk_word_reg  <= (walk_word_reg + 1'b1) & word_mask;
      walk_index_reg <= walk_next_index;
    end
  end

  assign read_valid   = walk_active_reg;
  assign read_buffer  = buffer_reg;
  assign read_address = (walk_upper_reg ? half_words : {AW{1'b0}}) | {1'b0, walk_word_reg};

  // Bin routing
  // The two bins of a word are Q shifts apart, so they always fall into
  // different lanes. Lane and address come from bit 0 of the index at
  // Q = 1 and from bit 1 at Q = 2.
  reg fetch_valid_reg;
  reg [INDEX_W-1:0] fetch_index_reg;
  reg fetch_first_reg;
  reg fetch_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_reg <= 1'b0;
    end else begin
      fetch_valid_reg <= walk_active_reg;
    end
  end

  always @(posedge clk) begin
    fetch_index_reg <= walk_index_reg;
    fetch_first_reg <= walk_first_reg;
    fetch_last_reg  <= walk_final_reg && walk_end;
  end

  function [LANE_ADDRESS_W-1:0] lane_address;
    input [SHIFT_INDEX_W-1:0] index;
    input doubled;
    begin
      lane_address = doubled ? {index[7:2], index[0]} : index[7:1];
    end
  endfunction

  function [INDEX_W-1:0] lane_index;
    input [LANE_ADDRESS_W-1:0] address;
    input upper;
    input doubled;
    begin
      lane_index = doubled ? {1'b0, address[6:1], upper, address[0]} : {1'b0, address, upper};
    end
  endfunction

  wire [INDEX_W-1:0] low_index = fetch_index_reg;
  wire [INDEX_W-1:0] high_index = fetch_index_reg + (doubled_reg ? 9'd2 : 9'd1);
  wire low_use = !low_index[INDEX_W-1];
  wire high_use = high_index <= {1'b0, last_index_reg};
  wire swap = doubled_reg ? low_index[1] : low_index[0];

  reg bin_valid_reg;
  reg bin_first_reg;
  reg bin_last_reg;
  reg [1:0] bin_use_reg;
  reg [2*LANE_ADDRESS_W-1:0] bin_address_reg;
  reg [`MCF_PAIR_W-1:0] bin_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bin_valid_reg <= 1'b0;
    end else begin
      bin_valid_reg <= fetch_valid_reg;
    end
  end

  always @(posedge clk) begin
    bin_first_reg <= fetch_first_reg;
    bin_last_reg  <= fetch_last_reg;
    if (swap) begin
      bin_use_reg <= {low_use, high_use};
      bin_address_reg <= {
        lane_address(low_index[SHIFT_INDEX_W-1:0], doubled_reg),
        lane_address(high_index[SHIFT_INDEX_W-1:0], doubled_reg)
      };
      bin_data_reg <= {read_data[`MCF_BIN_W-1:0], read_data[`MCF_PAIR_W-1:`MCF_BIN_W]};
    end else begin
      bin_use_reg <= {high_use, low_use};
      bin_address_reg <= {
        lane_address(high_index[SHIFT_INDEX_W-1:0], doubled_reg),
        lane_address(low_index[SHIFT_INDEX_W-1:0], doubled_reg)
      };
      bin_data_reg <= read_data;
    end
  end

  // Lanes
  wire [1:0] lane_last;
  wire readout_valid;
  wire [LANE_ADDRESS_W-1:0] readout_address;
  wire [2*CORRELATION_W-1:0] readout_data;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      mcf_search_lane #(
          .ADDRESS_W    (LANE_ADDRESS_W),
          .DEPTH        (LANE_DEPTH),
          .CORRELATION_W(CORRELATION_W)
      ) u_lane (
          .clk            (clk),
          .rst_n          (rst_n),
          .in_valid       (bin_valid_reg),
          .in_use         (bin_use_reg[lane]),
          .in_first       (bin_first_reg),
          .in_last        (bin_last_reg),
          .in_address     (bin_address_reg[lane*LANE_ADDRESS_W+:LANE_ADDRESS_W]),
          .in_bin         (bin_data_reg[lane*`MCF_BIN_W+:`MCF_BIN_W]),
          .out_last       (lane_last[lane]),
          .readout_valid  (readout_valid),
          .readout_address(readout_address),
          .readout_data   (readout_data[lane*CORRELATION_W+:CORRELATION_W])
      );
    end
  endgenerate

  // Both lanes see the end marker in the same cycle, as its last write
  assign accumulated = accumulating && (&lane_last);

  wire [CORRELATION_W-1:0] lower_lane_sum = readout_data[CORRELATION_W-1:0];
  wire [CORRELATION_W-1:0] upper_lane_sum = readout_data[2*CORRELATION_W-1:CORRELATION_W];

  // Maximum pass
  // Both lanes are read at one address per cycle, c + 1 addresses in all.
  // At Q = 2 the indices do not come in order, so ties compare the index.
  reg [LANE_ADDRESS_W:0] maximum_address_reg;
  reg pass_valid_reg;
  reg [LANE_ADDRESS_W-1:0] pass_address_reg;
  reg pair_valid_reg;
  reg [CORRELATION_W-1:0] pair_value_reg;
  reg [INDEX_W-1:0] pair_index_reg;
  reg [CORRELATION_W:0] pair_sum_reg;
  reg best_found_reg;
  reg [CORRELATION_W-1:0] best_value_reg;
  reg [INDEX_W-1:0] best_index_reg;
  reg [TOTAL_W-1:0] total_reg;

  wire [LANE_ADDRESS_W:0] maximum_addresses = {1'b0, center_reg} + 8'd1;
  wire maximum_issue = state_reg == STATE_MAXIMUM && maximum_address_reg < maximum_addresses;

  assign maximum_done = state_reg == STATE_MAXIMUM && !maximum_issue && !pass_valid_reg &&
      !pair_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_valid_reg <= 1'b0;
    end else begin
      pass_valid_reg <= maximum_issue;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start_accept) begin
      maximum_address_reg <= {(LANE_ADDRESS_W + 1) {1'b0}};
    end else if (maximum_issue) begin
      maximum_address_reg <= maximum_address_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    pass_address_reg <= maximum_address_reg[LANE_ADDRESS_W-1:0];
  end

  wire [INDEX_W-1:0] lower_index = lane_index(pass_address_reg, 1'b0, doubled_reg);
  wire [INDEX_W-1:0] upper_index = lane_index(pass_address_reg, 1'b1, doubled_reg);
  wire lower_in = lower_index != {INDEX_W{1'b0}} && lower_index < {1'b0, last_index_reg};
  wire upper_in = upper_index < {1'b0, last_index_reg};
  wire pick_upper = upper_in && (!lower_in || upper_lane_sum > lower_lane_sum);

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg <= pass_valid_reg && (lower_in || upper_in);
    end
  end

  always @(posedge clk) begin
    pair_value_reg <= pick_upper ? upper_lane_sum : lower_lane_sum;
    pair_index_reg <= pick_upper ? upper_index : lower_index;
    pair_sum_reg   <= (lower_in ? {1'b0, lower_lane_sum} : {(CORRELATION_W + 1) {1'b0}}) +
        (upper_in ? {1'b0, upper_lane_sum} : {(CORRELATION_W + 1) {1'b0}});
  end

  wire pair_better = !best_found_reg || pair_value_reg > best_value_reg ||
      (pair_value_reg == best_value_reg && pair_index_reg < best_index_reg);

  always @(posedge clk) begin
    if (start_accept) begin
      best_found_reg <= 1'b0;
      best_value_reg <= {CORRELATION_W{1'b0}};
      best_index_reg <= {{(INDEX_W - 1) {1'b0}}, 1'b1};
      total_reg      <= {TOTAL_W{1'b0}};
    end else if (pair_valid_reg) begin
      total_reg <= total_reg + {{(TOTAL_W - CORRELATION_W - 1) {1'b0}}, pair_sum_reg};
      if (pair_better) begin
        best_found_reg <= 1'b1;
        best_value_reg <= pair_value_reg;
        best_index_reg <= pair_index_reg;
      end
    end
  end

  // Neighbors
  // The sums of the shifts next to the peak are read back one at a time.
  reg [1:0] neighbor_step_reg;
  reg [CORRELATION_W-1:0] lower_reg;
  reg [CORRELATION_W-1:0] upper_reg;

  wire [SHIFT_INDEX_W-1:0] below_index = best_index_reg[SHIFT_INDEX_W-1:0] - 1'b1;
  wire [SHIFT_INDEX_W-1:0] above_index = best_index_reg[SHIFT_INDEX_W-1:0] + 1'b1;
  wire probe_below = neighbor_step_reg == 2'd0;
  wire [SHIFT_INDEX_W-1:0] probe_index = probe_below ? below_index : above_index;
  wire below_lane = doubled_reg ? below_index[1] : below_index[0];
  wire above_lane = doubled_reg ? above_index[1] : above_index[0];

  assign neighbors_done = state_reg == STATE_NEIGHBORS && neighbor_step_reg == 2'd2;

  always @(posedge clk) begin
    if (!rst_n || state_reg != STATE_NEIGHBORS) begin
      neighbor_step_reg <= 2'd0;
    end else begin
      neighbor_step_reg <= neighbor_step_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (start_accept) begin
      lower_reg <= {CORRELATION_W{1'b0}};
      upper_reg <= {CORRELATION_W{1'b0}};
    end else if (state_reg == STATE_NEIGHBORS) begin
      if (neighbor_step_reg == 2'd1) begin
        lower_reg <= below_lane ? upper_lane_sum : lower_lane_sum;
      end
      if (neighbor_step_reg == 2'd2) begin
        upper_reg <= above_lane ? upper_lane_sum : lower_lane_sum;
      end
    end
  end

  wire [LANE_ADDRESS_W-1:0] probe_address = lane_address(probe_index, doubled_reg);

  assign readout_valid = maximum_issue || (state_reg == STATE_NEIGHBORS && neighbor_step_reg != 2'd2);
  assign readout_address = maximum_issue ? maximum_address_reg[LANE_ADDRESS_W-1:0] : probe_address;

  // Decision
  // Each product takes the threshold in two bytes, summed in the next stage,
  // and the comparisons get a stage of their own. The operands hold still
  // while deciding, so these stages run free and the outcome is taken after
  // four cycles.
  reg [TOTAL_W+7:0] detect_low_reg;
  reg [TOTAL_W+7:0] detect_high_reg;
  reg [CORRELATION_W+7:0] split_low_reg;
  reg [CORRELATION_W+7:0] split_high_reg;
  reg [SCALED_PEAK_W-1:0] scaled_peak_reg;
  reg [CORRELATION_W+1:0] three_quarter_reg;
  reg [DETECT_W-1:0] detect_product_reg;
  reg [SPLIT_W-1:0] split_product_reg;
  reg [DETECT_W-1:0] peak_term_reg;

  always @(posedge clk) begin
    detect_low_reg    <= total_reg * detect_reg[7:0];
    detect_high_reg   <= total_reg * detect_reg[15:8];
    split_low_reg     <= best_value_reg * split_reg[7:0];
    split_high_reg    <= best_value_reg * split_reg[15:8];
    scaled_peak_reg   <= best_value_reg * window_shifts_reg;
    three_quarter_reg <= {1'b0, best_value_reg, 1'b0} + {2'b00, best_value_reg};
  end

  always @(posedge clk) begin
    detect_product_reg <= {8'd0, detect_low_reg} + {detect_high_reg, 8'd0};
    split_product_reg <= {8'd0, split_low_reg} + {split_high_reg, 8'd0};
    peak_term_reg <= {{(DETECT_W - SCALED_PEAK_W - 8) {1'b0}}, scaled_peak_reg, 8'd0};
  end

  // Rule flags
  reg empty_reg;
  reg weak_reg;
  reg split_found_reg;
  reg lower_strong_reg;
  reg upper_strong_reg;

  always @(posedge clk) begin
    empty_reg <= pilots_reg == {PILOT_W{1'b0}} || best_value_reg == {CORRELATION_W{1'b0}};
    weak_reg <= peak_term_reg < detect_product_reg;
    split_found_reg <= {lower_reg, 16'd0} > split_product_reg ||
        {upper_reg, 16'd0} > split_product_reg;
    lower_strong_reg <= {lower_reg, 2'b00} > three_quarter_reg;
    upper_strong_reg <= {upper_reg, 2'b00} > three_quarter_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || state_reg != STATE_DECIDE) begin
      decide_step_reg <= 2'd0;
    end else begin
      decide_step_reg <= decide_step_reg + 1'b1;
    end
  end

  reg done_valid_reg;
  reg [`MCF_SEARCH_W-1:0] done_outcome_reg;
  reg [`MCF_SHIFT_W-1:0] done_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= state_reg == STATE_DECIDE && decide_step_reg == 2'd3;
    end
  end

  // The split test at Q = 1 comes before DETECT, because a tone half a
  // spacing off spreads over two shifts and only passes DETECT at Q = 2.
  always @(posedge clk) begin
    if (empty_reg) begin
      done_outcome_reg <= `MCF_SEARCH_NO_PILOT;
    end else if (!doubled_reg && split_found_reg) begin
      done_outcome_reg <= `MCF_SEARCH_SPLIT;
    end else if (weak_reg) begin
      done_outcome_reg <= `MCF_SEARCH_NO_PILOT;
    end else if (doubled_reg && lower_strong_reg && upper_strong_reg) begin
      done_outcome_reg <= `MCF_SEARCH_AMBIGUOUS;
    end else begin
      done_outcome_reg <= `MCF_SEARCH_FOUND;
    end
    done_shift_reg <= best_index_reg[`MCF_SHIFT_W-1:0] - center_reg;
  end

  assign start_ready  = state_reg == STATE_IDLE;
  assign done_valid   = done_valid_reg;
  assign done_buffer  = buffer_reg;
  assign done_outcome = done_outcome_reg;
  assign done_shift   = done_shift_reg;
  assign busy         = state_reg != STATE_IDLE;
  assign busy_buffer  = buffer_reg;

endmodule
