`include "mcf_defs.vh"

// Tracking capture. For tracking symbols of automatic channels it keeps the
// windowed bins at every active tracking pilot and its two neighbors as the
// records leave on m_axis. The beats pass a short delay line while the sorted
// positions are read, so one pointer walking the positions picks every triple
// as its beats go by. Triples wait in two record slots and leave toward the
// fine estimator as one request per record, in pilot order.
module mcf_track_capture #(
    parameter NUM_CHANNELS = 16
) (
    input wire clk,
    input wire rst_n,

    // Record beats as they leave
    input wire                       record_valid,
    input wire [`MCF_OUT_DATA_W-1:0] record_data,
    input wire                       record_last,
    // Kind, type and the fields of the estimate tag are used from the job
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [     `MCF_JOB_W-1:0] record_job,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire [NUM_CHANNELS-1:0] channel_mode,

    // Active tracking positions, latency 1
    output wire                        tracking_table_read_valid,
    output wire [  `MCF_CHANNEL_W-1:0] tracking_table_read_channel,
    output wire [`MCF_TRK_INDEX_W-1:0] tracking_table_read_index,
    input  wire [ `MCF_POSITION_W-1:0] tracking_table_read_data,

    input wire [NUM_CHANNELS*`MCF_TRK_CFG_W-1:0] tracking_config,

    // Triples to the fine estimator
    output wire                             trk_valid,
    input  wire                             trk_ready,
    output wire                             trk_first,
    output wire                             trk_last,
    output wire        [  2*`MCF_EST_W-1:0] trk_lower,
    output wire        [  2*`MCF_EST_W-1:0] trk_peak,
    output wire        [  2*`MCF_EST_W-1:0] trk_upper,
    output wire signed [`MCF_EST_EXP_W-1:0] trk_exponent,
    output wire        [               2:0] trk_order,
    output wire        [`MCF_EST_TAG_W-1:0] trk_tag,

    // Every tracking record as its first beat is seen, taken or not
    output wire                      pass_valid,
    output wire [`MCF_CHANNEL_W-1:0] pass_channel,
    output wire                      pass_captured
);

  localparam CW = `MCF_CHANNEL_W;
  localparam BIN_W = 2 * `MCF_EST_W;
  localparam BEAT_W = `MCF_OUT_DATA_W;
  localparam TRIPLE_W = 3 * BIN_W;
  localparam BEAT_INDEX_W = `MCF_BIN_INDEX_W;
  localparam POSITION_W = `MCF_POSITION_W;
  localparam PILOT_W = `MCF_TRK_INDEX_W;
  localparam PILOTS = 1 << PILOT_W;
  localparam COUNT_W = PILOT_W + 1;
  localparam SLOTS = 2;
  localparam SLOT_W = 1;
  localparam BANK_DEPTH = SLOTS * PILOTS / 2;
  localparam BANK_ADDRESS_W = SLOT_W + PILOT_W - 1;
  localparam OUT_DEPTH = 4;
  localparam OUT_W = 2 + SLOT_W + TRIPLE_W;

  // The scan sees a beat DELAY cycles after its handshake. Position i + 1 is
  // known 5 + i cycles after the record's first handshake, and the scan needs
  // it at beat floor(i/2) + 1 at the earliest, so 11 cycles cover 16 pilots.
  localparam DELAY = 11;

  // Triple sources
  localparam [1:0] SOURCE_BANK = 2'd0;
  localparam [1:0] SOURCE_ZERO = 2'd1;
  localparam [1:0] SOURCE_TOP = 2'd2;
  localparam [1:0] SOURCE_PAD = 2'd3;

  // Record framing at the handshake
  reg  expect_first_reg;
  wire start_fire = record_valid && expect_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      expect_first_reg <= 1'b1;
    end else if (record_valid) begin
      expect_first_reg <= record_last;
    end
  end

  // Entry register
  reg entry_valid_reg;
  reg entry_start_reg;
  reg entry_last_reg;
  reg [BEAT_W-1:0] entry_data_reg;
  reg job_record_reg;
  reg [1:0] job_type_reg;
  reg [CW-1:0] job_channel_reg;
  reg [1:0] job_size_reg;
  reg [2:0] job_order_reg;
  reg [`MCF_GENERATION_W-1:0] job_generation_reg;
  reg [`MCF_EPOCH_W-1:0] job_epoch_reg;
  reg [`MCF_FREQUENCY_W-1:0] job_frequency_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= 1'b0;
      entry_start_reg <= 1'b0;
    end else begin
      entry_valid_reg <= record_valid;
      entry_start_reg <= start_fire;
    end
  end

  always @(posedge clk) begin
    entry_last_reg <= record_last;
    entry_data_reg <= record_data;
    if (start_fire) begin
      job_record_reg     <= record_job[`MCF_JOB_KIND] == `MCF_KIND_RECORD;
      job_type_reg       <= record_job[`MCF_JOB_TYPE];
      job_channel_reg    <= record_job[`MCF_JOB_CHANNEL];
      job_size_reg       <= record_job[`MCF_JOB_SIZE];
      job_order_reg      <= record_job[`MCF_JOB_ORDER];
      job_generation_reg <= record_job[`MCF_JOB_GENERATION];
      job_epoch_reg      <= record_job[`MCF_JOB_EPOCH];
      job_frequency_reg  <= record_job[`MCF_JOB_FREQUENCY];
    end
  end

  // Settings of the record's channel
  // Only the pilot count of the tracking settings is used here
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`MCF_TRK_CFG_W-1:0] channel_config;
  /* verilator lint_on UNUSEDSIGNAL */
  reg channel_automatic;
  integer channel_index;

  always @(*) begin
    channel_config = {`MCF_TRK_CFG_W{1'b0}};
    channel_automatic = 1'b0;
    for (channel_index = 0; channel_index < NUM_CHANNELS; channel_index = channel_index + 1) begin
      if (job_channel_reg == channel_index[CW-1:0]) begin
        channel_config = tracking_config[channel_index*`MCF_TRK_CFG_W+:`MCF_TRK_CFG_W];
        channel_automatic = channel_mode[channel_index] == `MCF_MODE_AUTO;
      end
    end
  end

  wire [COUNT_W-1:0] channel_pilots = channel_config[`MCF_TRK_CFG_PILOTS];

  // Slot allocation at the record's first beat
  reg [SLOTS-1:0] slot_busy_reg;
  reg [SLOT_W-1:0] write_slot_reg;

  wire capture_wanted = entry_start_reg && job_record_reg && job_type_reg == `MCF_TYPE_TRACKING &&
      channel_automatic && channel_pilots != {COUNT_W{1'b0}};
  wire capture_start = capture_wanted && !slot_busy_reg[write_slot_reg];
  // A record without a free slot is dropped, which the bound checker flags
  /* verilator lint_off UNUSEDSIGNAL */
  wire capture_overflow = capture_wanted && slot_busy_reg[write_slot_reg];
  /* verilator lint_on UNUSEDSIGNAL */

  assign pass_valid = entry_start_reg && job_record_reg && job_type_reg == `MCF_TYPE_TRACKING;
  assign pass_channel = job_channel_reg;
  assign pass_captured = capture_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_slot_reg <= {SLOT_W{1'b0}};
    end else if (capture_start) begin
      write_slot_reg <= write_slot_reg + 1'b1;
    end
  end

  // Capture flag and slot of the record at the entry
  reg record_capture_reg;
  reg [SLOT_W-1:0] record_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_capture_reg <= 1'b0;
    end else if (entry_start_reg) begin
      record_capture_reg <= capture_start;
    end
  end

  always @(posedge clk) begin
    if (entry_start_reg) begin
      record_slot_reg <= write_slot_reg;
    end
  end

  wire entry_capture = entry_valid_reg && (entry_start_reg ? capture_start : record_capture_reg);
  wire [SLOT_W-1:0] entry_slot = entry_start_reg ? write_slot_reg : record_slot_reg;

  // Position reads, one per cycle from the cycle after the slot is taken
  reg fetch_active_reg;
  reg [PILOT_W-1:0] fetch_index_reg;
  reg [COUNT_W-1:0] fetch_count_reg;
  reg [CW-1:0] fetch_channel_reg;
  reg [SLOT_W-1:0] fetch_slot_reg;
  reg [1:0] fetch_size_reg;

  wire fetch_final = {1'b0, fetch_index_reg} == fetch_count_reg - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_active_reg <= 1'b0;
    end else if (capture_start) begin
      fetch_active_reg <= 1'b1;
    end else if (fetch_final) begin
      fetch_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (capture_start) begin
      fetch_index_reg   <= {PILOT_W{1'b0}};
      fetch_count_reg   <= channel_pilots;
      fetch_channel_reg <= job_channel_reg;
      fetch_slot_reg    <= write_slot_reg;
      fetch_size_reg    <= job_size_reg;
    end else if (fetch_active_reg) begin
      fetch_index_reg <= fetch_index_reg + 1'b1;
    end
  end

  assign tracking_table_read_valid   = fetch_active_reg;
  assign tracking_table_read_channel = fetch_channel_reg;
  assign tracking_table_read_index   = fetch_index_reg;

  // Returned positions
  reg return_valid_reg;
  reg return_final_reg;
  reg [PILOT_W-1:0] return_index_reg;
  reg [SLOT_W-1:0] return_slot_reg;
  reg [POSITION_W-1:0] return_top_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      return_valid_reg <= 1'b0;
    end else begin
      return_valid_reg <= fetch_active_reg;
    end
  end

  always @(posedge clk) begin
    return_final_reg <= fetch_final;
    return_index_reg <= fetch_index_reg;
    return_slot_reg  <= fetch_slot_reg;
    return_top_reg   <= ({{(POSITION_W - 9) {1'b0}}, 9'd256} << fetch_size_reg) - 1'b1;
  end

  // A position is kept as the beat that completes its triple, which holds
  // bin p + 1, and whether p is odd.
  wire [POSITION_W-1:0] return_beat = (tracking_table_read_data + 1'b1) >> 1;

  reg [POSITION_W-1:0] position_beat_reg[0:SLOTS*PILOTS-1];
  reg [SLOTS*PILOTS-1:0] position_odd_reg;

  always @(posedge clk) begin
    if (return_valid_reg) begin
      position_beat_reg[{return_slot_reg, return_index_reg}] <= return_beat;
      position_odd_reg[{return_slot_reg, return_index_reg}]  <= tracking_table_read_data[0];
    end
  end

  // Slot contents besides the triple banks
  reg [SLOTS-1:0] slot_complete_reg;
  reg [SLOTS-1:0] slot_zero_reg;
  reg [SLOTS-1:0] slot_top_reg;
  reg [COUNT_W-1:0] slot_count_reg[0:SLOTS-1];
  reg [COUNT_W-1:0] slot_filled_reg[0:SLOTS-1];
  reg [2:0] slot_order_reg[0:SLOTS-1];
  reg [`MCF_EST_TAG_W-1:0] slot_tag_reg[0:SLOTS-1];
  reg [BEAT_W-1:0] slot_first_beat_reg[0:SLOTS-1];
  reg [BEAT_W-1:0] slot_last_beat_reg[0:SLOTS-1];

  reg [`MCF_EST_TAG_W-1:0] capture_tag;

  always @(*) begin
    capture_tag = {`MCF_EST_TAG_W{1'b0}};
    capture_tag[`MCF_TRK_TAG_CHANNEL] = job_channel_reg;
    capture_tag[`MCF_TRK_TAG_SIZE] = job_size_reg;
    capture_tag[`MCF_TRK_TAG_GENERATION] = job_generation_reg;
    capture_tag[`MCF_TRK_TAG_EPOCH] = job_epoch_reg;
    capture_tag[`MCF_TRK_TAG_FREQUENCY] = job_frequency_reg;
  end

  always @(posedge clk) begin
    if (capture_start) begin
      slot_count_reg[write_slot_reg] <= channel_pilots;
      slot_order_reg[write_slot_reg] <= job_order_reg;
      slot_tag_reg[write_slot_reg]   <= capture_tag;
    end
  end

  // Delay line, captured beats only
  reg [DELAY:2] line_valid_reg;
  reg [DELAY:2] line_first_reg;
  reg [DELAY:2] line_last_reg;
  reg [SLOT_W-1:0] line_slot_reg[2:DELAY];
  reg [BEAT_W-1:0] line_data_reg[2:DELAY];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid_reg <= {(DELAY - 1) {1'b0}};
    end else begin
      line_valid_reg <= {line_valid_reg[DELAY-1:2], entry_capture};
    end
  end

  always @(posedge clk) begin
    line_first_reg   <= {line_first_reg[DELAY-1:2], entry_start_reg};
    line_last_reg    <= {line_last_reg[DELAY-1:2], entry_last_reg};
    line_slot_reg[2] <= entry_slot;
    line_data_reg[2] <= entry_data_reg;
    for (stage = 3; stage <= DELAY; stage = stage + 1) begin
      line_slot_reg[stage] <= line_slot_reg[stage-1];
      line_data_reg[stage] <= line_data_reg[stage-1];
    end
  end

  // Scan
  wire scan_valid = line_valid_reg[DELAY];
  wire scan_first = line_first_reg[DELAY];
  wire scan_last = line_last_reg[DELAY];
  wire [SLOT_W-1:0] scan_slot = line_slot_reg[DELAY];
  wire [BEAT_W-1:0] scan_data = line_data_reg[DELAY];

  reg [BEAT_INDEX_W-1:0] scan_beat_reg;
  reg [COUNT_W-1:0] pointer_reg;
  reg scan_active_reg;
  reg [SLOT_W-1:0] scan_slot_reg;
  reg [BEAT_W-1:0] previous_beat_reg;

  wire [PILOT_W-1:0] head_index = pointer_reg[PILOT_W-1:0];
  wire [PILOT_W-1:0] next_index = head_index + 1'b1;
  wire [COUNT_W-1:0] scan_count = slot_count_reg[scan_slot];
  wire [POSITION_W-1:0] head_beat = position_beat_reg[{scan_slot, head_index}];
  wire [POSITION_W-1:0] next_beat = position_beat_reg[{scan_slot, next_index}];
  wire head_odd = position_odd_reg[{scan_slot, head_index}];
  wire [POSITION_W-1:0] scan_beat = {{(POSITION_W - BEAT_INDEX_W) {1'b0}}, scan_beat_reg};

  // Two pilots share a beat only as 2k - 1 and 2k, and pilot 0 at bin 0 is
  // taken from the slot's first and last beats.
  wire head_match = scan_valid && pointer_reg < scan_count && head_beat == scan_beat;
  wire next_match = head_match && pointer_reg + 1'b1 < scan_count && next_beat == scan_beat;
  wire head_store = head_match && head_beat != {POSITION_W{1'b0}};
  wire [COUNT_W-1:0] pointer_next = pointer_reg + {{(COUNT_W - 1) {1'b0}}, head_match} +
      {{(COUNT_W - 1) {1'b0}}, next_match};

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_beat_reg   <= {BEAT_INDEX_W{1'b0}};
      pointer_reg     <= {COUNT_W{1'b0}};
      scan_active_reg <= 1'b0;
    end else if (scan_valid) begin
      scan_beat_reg   <= scan_last ? {BEAT_INDEX_W{1'b0}} : scan_beat_reg + 1'b1;
      pointer_reg     <= scan_last ? {COUNT_W{1'b0}} : pointer_next;
      scan_active_reg <= !scan_last;
    end
  end

  always @(posedge clk) begin
    if (scan_valid) begin
      scan_slot_reg     <= scan_slot;
      previous_beat_reg <= scan_data;
    end
  end

  // Triples completed by this beat, {upper, peak, lower}
  wire [BIN_W-1:0] current_even = scan_data[BIN_W-1:0];
  wire [BIN_W-1:0] current_odd = scan_data[2*BIN_W-1:BIN_W];
  wire [BIN_W-1:0] previous_even = previous_beat_reg[BIN_W-1:0];
  wire [BIN_W-1:0] previous_odd = previous_beat_reg[2*BIN_W-1:BIN_W];
  wire [TRIPLE_W-1:0] odd_triple = {current_even, previous_odd, previous_even};
  wire [TRIPLE_W-1:0] even_triple = {current_odd, current_even, previous_odd};
  wire [TRIPLE_W-1:0] head_triple = head_odd ? odd_triple : even_triple;

  // Banks by pilot index parity, so the two triples of one beat never meet
  wire [1:0] bank_write;
  wire [1:0] bank_read;
  wire [BANK_ADDRESS_W-1:0] bank_write_address[0:1];
  wire [TRIPLE_W-1:0] bank_write_data[0:1];

  assign bank_write[0] = head_index[0] ? next_match : head_store;
  assign bank_write[1] = head_index[0] ? head_store : next_match;
  assign bank_write_address[0] = {
    scan_slot, head_index[0] ? next_index[PILOT_W-1:1] : head_index[PILOT_W-1:1]
  };
  assign bank_write_address[1] = {scan_slot, head_index[PILOT_W-1:1]};
  assign bank_write_data[0] = head_index[0] ? even_triple : head_triple;
  assign bank_write_data[1] = head_index[0] ? head_triple : even_triple;

  // Slot state
  wire release_fire;
  wire [SLOT_W-1:0] release_slot;
  integer slot_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_reg     <= {SLOTS{1'b0}};
      slot_complete_reg <= {SLOTS{1'b0}};
      slot_zero_reg     <= {SLOTS{1'b0}};
      slot_top_reg      <= {SLOTS{1'b0}};
    end else begin
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
        if (capture_start && write_slot_reg == slot_index[SLOT_W-1:0]) begin
          slot_busy_reg[slot_index]     <= 1'b1;
          slot_complete_reg[slot_index] <= 1'b0;
          slot_zero_reg[slot_index]     <= 1'b0;
          slot_top_reg[slot_index]      <= 1'b0;
        end else begin
          if (release_fire && release_slot == slot_index[SLOT_W-1:0]) begin
            slot_busy_reg[slot_index] <= 1'b0;
          end
          if (scan_valid && scan_last && scan_slot == slot_index[SLOT_W-1:0]) begin
            slot_complete_reg[slot_index] <= 1'b1;
          end
          if (return_valid_reg && return_slot_reg == slot_index[SLOT_W-1:0]) begin
            if (return_index_reg == {PILOT_W{1'b0}} && tracking_table_read_data == {POSITION_W{1'b0}}) begin
              slot_zero_reg[slot_index] <= 1'b1;
            end
            if (return_final_reg && tracking_table_read_data == return_top_reg) begin
              slot_top_reg[slot_index] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (scan_valid && scan_first) begin
      slot_first_beat_reg[scan_slot] <= scan_data;
    end
    if (scan_valid && scan_last) begin
      slot_last_beat_reg[scan_slot] <= scan_data;
      slot_filled_reg[scan_slot] <= pointer_next;
    end
  end

  // Readout in pilot order. A slot's last triple waits for the end of its
  // record, so the slot is never released while its scan still runs.
  reg [SLOT_W-1:0] read_slot_reg;
  reg [PILOT_W-1:0] read_index_reg;
  reg issued_reg;
  reg [1:0] issued_source_reg;
  reg issued_bank_reg;
  reg issued_first_reg;
  reg issued_last_reg;
  reg [SLOT_W-1:0] issued_slot_reg;
  wire [$clog2(OUT_DEPTH+1)-1:0] out_count;

  wire [COUNT_W-1:0] read_index_wide = {1'b0, read_index_reg};
  wire read_final = read_index_wide == slot_count_reg[read_slot_reg] - 1'b1;
  wire read_zero = read_index_reg == {PILOT_W{1'b0}} && slot_zero_reg[read_slot_reg];
  wire read_top = read_final && slot_top_reg[read_slot_reg];
  wire read_scanned = scan_active_reg && scan_slot_reg == read_slot_reg &&
      read_index_wide < pointer_reg && !read_final && !read_zero;
  wire read_ready = slot_busy_reg[read_slot_reg] && (slot_complete_reg[read_slot_reg] || read_scanned);
  wire read_room = out_count + {{($clog2(OUT_DEPTH + 1) - 1) {1'b0}}, issued_reg} < OUT_DEPTH;
  wire read_issue = read_ready && read_room;
  wire read_pad = slot_complete_reg[read_slot_reg] && read_index_wide >= slot_filled_reg[read_slot_reg];
  wire [1:0] read_source = read_zero ? SOURCE_ZERO : read_top ? SOURCE_TOP :
      read_pad ? SOURCE_PAD : SOURCE_BANK;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_slot_reg  <= {SLOT_W{1'b0}};
      read_index_reg <= {PILOT_W{1'b0}};
      issued_reg     <= 1'b0;
    end else begin
      issued_reg <= read_issue;
      if (read_issue) begin
        if (read_final) begin
          read_slot_reg  <= read_slot_reg + 1'b1;
          read_index_reg <= {PILOT_W{1'b0}};
        end else begin
          read_index_reg <= read_index_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      issued_source_reg <= read_source;
      issued_bank_reg   <= read_index_reg[0];
      issued_first_reg  <= read_index_reg == {PILOT_W{1'b0}};
      issued_last_reg   <= read_final;
      issued_slot_reg   <= read_slot_reg;
    end
  end

  // Triple banks
  wire [TRIPLE_W-1:0] bank_read_data[0:1];

  assign bank_read = {read_issue && read_index_reg[0], read_issue && !read_index_reg[0]};

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      mcf_ram_1r1w #(
          .WIDTH(TRIPLE_W),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk          (clk),
          .write_enable (bank_write[bank]),
          .write_address(bank_write_address[bank]),
          .write_data   (bank_write_data[bank]),
          .read_enable  (bank_read[bank]),
          .read_address ({read_slot_reg, read_index_reg[PILOT_W-1:1]}),
          .read_data    (bank_read_data[bank])
      );
    end
  endgenerate

  // Triple assembly, with the wrap pilots taken from the first and last beats
  wire [BEAT_W-1:0] issued_first_beat = slot_first_beat_reg[issued_slot_reg];
  wire [BEAT_W-1:0] issued_last_beat = slot_last_beat_reg[issued_slot_reg];
  wire [TRIPLE_W-1:0] zero_triple = {
    issued_first_beat[2*BIN_W-1:BIN_W],
    issued_first_beat[BIN_W-1:0],
    issued_last_beat[2*BIN_W-1:BIN_W]
  };
  wire [TRIPLE_W-1:0] top_triple = {
    issued_first_beat[BIN_W-1:0], issued_last_beat[2*BIN_W-1:BIN_W], issued_last_beat[BIN_W-1:0]
  };
  reg [TRIPLE_W-1:0] issued_triple;

  always @(*) begin
    case (issued_source_reg)
      SOURCE_ZERO: issued_triple = zero_triple;
      SOURCE_TOP: issued_triple = top_triple;
      SOURCE_PAD: issued_triple = {TRIPLE_W{1'b0}};
      default: issued_triple = bank_read_data[issued_bank_reg];
    endcase
  end

  // Output queue
  // Kept for the bound checker's overflow assertion
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_W-1:0] out_data;

  mcf_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issued_reg),
      .push_ready(out_push_ready),
      .push_data ({issued_first_reg, issued_last_reg, issued_slot_reg, issued_triple}),
      .pop_valid (trk_valid),
      .pop_ready (trk_ready),
      .pop_data  (out_data),
      .count     (out_count)
  );

  wire [SLOT_W-1:0] out_slot = out_data[TRIPLE_W+:SLOT_W];

  assign trk_first = out_data[OUT_W-1];
  assign trk_last = out_data[OUT_W-2];
  assign trk_upper = out_data[2*BIN_W+:BIN_W];
  assign trk_peak = out_data[BIN_W+:BIN_W];
  assign trk_lower = out_data[0+:BIN_W];
  assign trk_exponent = {`MCF_EST_EXP_W{1'b0}};
  assign trk_order = slot_order_reg[out_slot];
  assign trk_tag = slot_tag_reg[out_slot];

  assign release_fire = trk_valid && trk_ready && trk_last;
  assign release_slot = out_slot;

endmodule
