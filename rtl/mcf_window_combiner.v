`include "mcf_defs.vh"

// Frequency-domain class-I window on the record stream. Each word is aligned
// to the record's output scale, and output word k is formed when word k+2
// arrives, with the wrap words standing in before word 0 and words 0 and 1
// after the last word. The last two outputs of a record overlap the first two
// words of the next one or run as flush steps, so a record takes N/2 cycles.
// The pipeline moves on one enable, which a skid register at the output drives
// from a flop.
module mcf_window_combiner (
    input wire clk,
    input wire rst_n,

    input  wire                        frame_valid,
    output wire                        frame_ready,
    input  wire                        frame_first,
    input  wire                        frame_last,
    input  wire [`MCF_BIN_INDEX_W-1:0] frame_index,
    input  wire [     `MCF_PAIR_W-1:0] frame_data,
    input  wire [   2*`MCF_PAIR_W-1:0] frame_wrap,
    input  wire [                 5:0] frame_peak_msb,
    input  wire [      `MCF_JOB_W-1:0] frame_job,

    output wire                       m_axis_tvalid,
    input  wire                       m_axis_tready,
    output wire [`MCF_OUT_DATA_W-1:0] m_axis_tdata,
    output wire [ `MCF_CHANNEL_W-1:0] m_axis_tdest,
    output wire [`MCF_OUT_USER_W-1:0] m_axis_tuser,
    output wire                       m_axis_tlast,

    output wire                      record_sent_valid,
    output wire [`MCF_CHANNEL_W-1:0] record_sent_channel,
    output wire [    `MCF_JOB_W-1:0] record_job
);

  localparam INDEX_W = `MCF_BIN_INDEX_W;
  localparam PAIR_W = `MCF_PAIR_W;
  localparam BIN_W = `MCF_BIN_W;
  localparam SAMPLE_W = `MCF_FFT_W;
  localparam TAG_W = `MCF_TAG_W;
  localparam PEAK_W = 6;
  localparam OUT_W = `MCF_OUT_W;
  localparam CHANNEL_W = `MCF_CHANNEL_W;
  localparam EXPONENT_W = 8;

  // Output LSB is 2^(peak - 20), and FRACTION_W more bits keep every tag exact
  localparam OUTPUT_HEADROOM = 20;
  localparam FRACTION_W = 12;
  localparam ALIGNED_W = OUTPUT_HEADROOM + FRACTION_W + 2;
  localparam WORD_W = 4 * ALIGNED_W;
  localparam WINDOW_WORDS = 5;
  localparam HISTORY_WORDS = 4;
  localparam TAP_STAGES = 6;

  localparam [1:0] TAIL_NONE = 2'd0;
  localparam [1:0] TAIL_FIRST = 2'd1;
  localparam [1:0] TAIL_SECOND = 2'd2;

  localparam INFO_W = EXPONENT_W + `MCF_JOB_W;
  localparam INFO_DEPTH = 4;

  // Aligned bin {Q, I}: the shift tag + 32 - peak is never negative because
  // the peak is at most 17 + 15.
  function [2*ALIGNED_W-1:0] align_bin;
    input [BIN_W-1:0] bin;
    input [PEAK_W-1:0] peak;
    reg [PEAK_W-1:0] shift;
    reg [ALIGNED_W-1:0] in_phase;
    reg [ALIGNED_W-1:0] quadrature;
    begin
      shift = {{(PEAK_W - TAG_W) {1'b0}}, bin[`MCF_BIN_TAG]} + (OUTPUT_HEADROOM + FRACTION_W) - peak;
      in_phase = {{(ALIGNED_W - SAMPLE_W) {bin[SAMPLE_W-1]}}, bin[`MCF_BIN_I]};
      quadrature = {{(ALIGNED_W - SAMPLE_W) {bin[2*SAMPLE_W-1]}}, bin[`MCF_BIN_Q]};
      align_bin = {quadrature << shift, in_phase << shift};
    end
  endfunction

  function [WORD_W-1:0] align_word;
    input [PAIR_W-1:0] pair;
    input [PEAK_W-1:0] peak;
    begin
      align_word = {align_bin(pair[PAIR_W-1:BIN_W], peak), align_bin(pair[BIN_W-1:0], peak)};
    end
  endfunction

  // Stall control
  reg  skid_valid_reg;
  wire advance = !skid_valid_reg;
  wire frame_fire = frame_valid && frame_ready;

  assign frame_ready = rst_n && advance;

  // Input register
  reg input_valid_reg;
  reg input_first_reg;
  reg input_last_reg;
  reg [INDEX_W-1:0] input_index_reg;
  reg [PAIR_W-1:0] input_data_reg;
  reg [2*PAIR_W-1:0] input_wrap_reg;
  reg [PEAK_W-1:0] input_peak_reg;
  reg [2:0] input_order_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      input_valid_reg <= 1'b0;
    end else if (advance) begin
      input_valid_reg <= frame_fire;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      input_first_reg <= frame_first;
      input_last_reg  <= frame_last;
      input_index_reg <= frame_index;
      input_data_reg  <= frame_data;
      if (frame_fire && frame_first) begin
        input_wrap_reg  <= frame_wrap;
        input_peak_reg  <= frame_peak_msb;
        input_order_reg <= frame_job[`MCF_JOB_ORDER];
      end
    end
  end

  // Alignment
  reg aligned_valid_reg;
  reg aligned_last_reg;
  reg [INDEX_W-1:0] aligned_index_reg;
  reg [WORD_W-1:0] aligned_word_reg;
  reg [WORD_W-1:0] wrap_low_reg;
  reg [WORD_W-1:0] wrap_high_reg;
  reg [2:0] aligned_order_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aligned_valid_reg <= 1'b0;
    end else if (advance) begin
      aligned_valid_reg <= input_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      aligned_last_reg  <= input_last_reg;
      aligned_index_reg <= input_index_reg;
      aligned_word_reg  <= align_word(input_data_reg, input_peak_reg);
      if (input_valid_reg && input_first_reg) begin
        wrap_low_reg <= align_word(input_wrap_reg[PAIR_W-1:0], input_peak_reg);
        wrap_high_reg <= align_word(input_wrap_reg[2*PAIR_W-1:PAIR_W], input_peak_reg);
        aligned_order_reg <= input_order_reg;
      end
    end
  end

  // History and window selection
  reg [WORD_W-1:0] history_reg[0:HISTORY_WORDS-1];
  reg [WORD_W-1:0] start_word_reg[0:1];
  reg [1:0] tail_state_reg;
  reg tail_shifted_reg;
  reg [2:0] tail_order_reg;

  wire body_step = aligned_valid_reg && (aligned_index_reg >= 2);
  wire tail_first = (tail_state_reg == TAIL_FIRST);
  wire tail_second = (tail_state_reg == TAIL_SECOND);

  reg [WORD_W-1:0] window[0:WINDOW_WORDS-1];

  always @(*) begin
    if (tail_first) begin
      window[0] = history_reg[0];
      window[1] = history_reg[1];
      window[2] = history_reg[2];
      window[3] = history_reg[3];
      window[4] = start_word_reg[0];
    end else if (tail_second) begin
      window[0] = tail_shifted_reg ? history_reg[0] : history_reg[1];
      window[1] = tail_shifted_reg ? history_reg[1] : history_reg[2];
      window[2] = tail_shifted_reg ? history_reg[2] : history_reg[3];
      window[3] = start_word_reg[0];
      window[4] = start_word_reg[1];
    end else begin
      window[0] = (aligned_index_reg == 2) ? wrap_low_reg : (aligned_index_reg == 3) ? wrap_high_reg : history_reg[0];
      window[1] = (aligned_index_reg == 2) ? wrap_high_reg : history_reg[1];
      window[2] = history_reg[2];
      window[3] = history_reg[3];
      window[4] = aligned_word_reg;
    end
  end

  reg window_valid_reg;
  reg window_last_reg;
  reg [2:0] window_order_reg;
  reg [WORD_W-1:0] window_reg[0:WINDOW_WORDS-1];

  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_state_reg   <= TAIL_NONE;
      window_valid_reg <= 1'b0;
    end else if (advance) begin
      window_valid_reg <= body_step || tail_first || tail_second;
      if (aligned_valid_reg && aligned_last_reg) begin
        tail_state_reg <= TAIL_FIRST;
      end else if (tail_first) begin
        tail_state_reg <= TAIL_SECOND;
      end else begin
        tail_state_reg <= TAIL_NONE;
      end
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      if (aligned_valid_reg) begin
        for (slot = 0; slot < HISTORY_WORDS - 1; slot = slot + 1) begin
          history_reg[slot] <= history_reg[slot+1];
        end
        history_reg[HISTORY_WORDS-1] <= aligned_word_reg;
      end
      // Words 0 and 1 are taken from the history once word 2 arrives, after
      // the previous record's tail steps have used the old pair.
      if (aligned_valid_reg && (aligned_index_reg == 2)) begin
        start_word_reg[0] <= history_reg[2];
        start_word_reg[1] <= history_reg[3];
      end
      if (aligned_valid_reg && aligned_last_reg) begin
        tail_order_reg <= aligned_order_reg;
      end
      if (tail_first) begin
        tail_shifted_reg <= aligned_valid_reg;
      end
      window_last_reg  <= tail_second;
      window_order_reg <= (tail_first || tail_second) ? tail_order_reg : aligned_order_reg;
      for (slot = 0; slot < WINDOW_WORDS; slot = slot + 1) begin
        window_reg[slot] <= window[slot];
      end
    end
  end

  // Taps: bins 2k-4..2k+5 in window order, four real components
  wire [2*WINDOW_WORDS*ALIGNED_W-1:0] in_phase_bins;
  wire [2*WINDOW_WORDS*ALIGNED_W-1:0] quadrature_bins;
  wire [OUT_W-1:0] even_in_phase;
  wire [OUT_W-1:0] even_quadrature;
  wire [OUT_W-1:0] odd_in_phase;
  wire [OUT_W-1:0] odd_quadrature;

  genvar word;
  generate
    for (word = 0; word < WINDOW_WORDS; word = word + 1) begin : g_bins
      assign in_phase_bins[2*word*ALIGNED_W+:ALIGNED_W] = window_reg[word][0+:ALIGNED_W];
      assign quadrature_bins[2*word*ALIGNED_W+:ALIGNED_W] = window_reg[word][ALIGNED_W+:ALIGNED_W];
      assign in_phase_bins[(2*word+1)*ALIGNED_W+:ALIGNED_W] = window_reg[word][2*ALIGNED_W+:ALIGNED_W];
      assign quadrature_bins[(2*word+1)*ALIGNED_W+:ALIGNED_W] = window_reg[word][3*ALIGNED_W+:ALIGNED_W];
    end
  endgenerate

  mcf_window_taps #(
      .ALIGNED_W (ALIGNED_W),
      .FRACTION_W(FRACTION_W)
  ) u_even_in_phase (
      .clk    (clk),
      .enable (advance),
      .order  (window_order_reg),
      .samples(in_phase_bins[0+:9*ALIGNED_W]),
      .result (even_in_phase)
  );

  mcf_window_taps #(
      .ALIGNED_W (ALIGNED_W),
      .FRACTION_W(FRACTION_W)
  ) u_even_quadrature (
      .clk    (clk),
      .enable (advance),
      .order  (window_order_reg),
      .samples(quadrature_bins[0+:9*ALIGNED_W]),
      .result (even_quadrature)
  );

  mcf_window_taps #(
      .ALIGNED_W (ALIGNED_W),
      .FRACTION_W(FRACTION_W)
  ) u_odd_in_phase (
      .clk    (clk),
      .enable (advance),
      .order  (window_order_reg),
      .samples(in_phase_bins[ALIGNED_W+:9*ALIGNED_W]),
      .result (odd_in_phase)
  );

  mcf_window_taps #(
      .ALIGNED_W (ALIGNED_W),
      .FRACTION_W(FRACTION_W)
  ) u_odd_quadrature (
      .clk    (clk),
      .enable (advance),
      .order  (window_order_reg),
      .samples(quadrature_bins[ALIGNED_W+:9*ALIGNED_W]),
      .result (odd_quadrature)
  );

  // Valid and last beside the taps
  reg [TAP_STAGES-1:0] tap_valid_reg;
  reg [TAP_STAGES-1:0] tap_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_valid_reg <= {TAP_STAGES{1'b0}};
    end else if (advance) begin
      tap_valid_reg <= {tap_valid_reg[TAP_STAGES-2:0], window_valid_reg};
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      tap_last_reg <= {tap_last_reg[TAP_STAGES-2:0], window_last_reg};
    end
  end

  wire result_valid = tap_valid_reg[TAP_STAGES-1];
  wire result_last = tap_last_reg[TAP_STAGES-1];
  wire [`MCF_OUT_DATA_W-1:0] result_data = {
    odd_quadrature, odd_in_phase, even_quadrature, even_in_phase
  };

  // Output register and skid
  reg out_valid_reg;
  reg out_last_reg;
  reg [`MCF_OUT_DATA_W-1:0] out_data_reg;
  reg skid_last_reg;
  reg [`MCF_OUT_DATA_W-1:0] skid_data_reg;
  wire out_open = !out_valid_reg || m_axis_tready;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (skid_valid_reg) begin
      if (out_open) begin
        out_valid_reg  <= 1'b1;
        skid_valid_reg <= 1'b0;
      end
    end else if (out_open) begin
      out_valid_reg <= result_valid;
    end else if (result_valid) begin
      skid_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (skid_valid_reg) begin
      if (out_open) begin
        out_data_reg <= skid_data_reg;
        out_last_reg <= skid_last_reg;
      end
    end else if (out_open) begin
      out_data_reg <= result_data;
      out_last_reg <= result_last;
    end else begin
      skid_data_reg <= result_data;
      skid_last_reg <= result_last;
    end
  end

  // Record fields, one entry per record from its first word to its tlast
  wire [EXPONENT_W-1:0] exponent = {{(EXPONENT_W - PEAK_W) {1'b0}}, frame_peak_msb} - OUTPUT_HEADROOM -
      {{(EXPONENT_W - 4) {1'b0}}, frame_job[`MCF_JOB_SHIFT]};
  wire [INFO_W-1:0] info_push_data = {exponent, frame_job};
  wire info_push = frame_fire && frame_first;
  wire [INFO_W-1:0] info_data;
  // Status outputs kept for the bound checker's assertions
  /* verilator lint_off UNUSEDSIGNAL */
  wire info_push_ready;
  wire info_valid;
  wire [$clog2(INFO_DEPTH+1)-1:0] info_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire last_fire = m_axis_tvalid && m_axis_tready && out_last_reg;

  mcf_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(INFO_DEPTH)
  ) u_info_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(info_push),
      .push_ready(info_push_ready),
      .push_data (info_push_data),
      .pop_valid (info_valid),
      .pop_ready (last_fire),
      .pop_data  (info_data),
      .count     (info_count)
  );

  assign m_axis_tvalid = rst_n && out_valid_reg;
  assign m_axis_tdata  = out_data_reg;
  assign m_axis_tlast  = out_last_reg;
  wire [`MCF_JOB_W-1:0] info_job = info_data[`MCF_JOB_W-1:0];

  assign m_axis_tdest = info_job[`MCF_JOB_CHANNEL];
  assign m_axis_tuser = {
    info_data[INFO_W-1:`MCF_JOB_W], info_job[`MCF_JOB_TYPE], info_job[`MCF_JOB_SYMBOL]
  };
  assign record_job = info_job;

  // Record sent, one cycle after its tlast handshake
  reg record_sent_valid_reg;
  reg [CHANNEL_W-1:0] record_sent_channel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_sent_valid_reg <= 1'b0;
    end else begin
      record_sent_valid_reg <= last_fire;
    end
  end

  always @(posedge clk) begin
    if (last_fire) begin
      record_sent_channel_reg <= info_job[`MCF_JOB_CHANNEL];
    end
  end

  assign record_sent_valid   = record_sent_valid_reg;
  assign record_sent_channel = record_sent_channel_reg;

endmodule
