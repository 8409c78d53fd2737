`include "mcf_defs.vh"

// Circular reorder store between the FFT and the window combiner. Record
// words arrive in bit-reversed order and are written at their reserved place
// (reorder base + k), while the record's wrap words and peak are collected on
// the side. A completed record is read back in natural order, one word per
// cycle through a three-word prefetch buffer, and every word read is returned
// to the scheduler's space count.
module mcf_reorder (
    input wire clk,
    input wire rst_n,

    input wire                        result_valid,
    input wire                        result_first,
    input wire                        result_last,
    input wire [`MCF_BIN_INDEX_W-1:0] result_index,
    input wire [     `MCF_PAIR_W-1:0] result_data,
    input wire [      `MCF_JOB_W-1:0] result_job,

    output wire reorder_release_valid,

    output wire                        frame_valid,
    input  wire                        frame_ready,
    output wire                        frame_first,
    output wire                        frame_last,
    output wire [`MCF_BIN_INDEX_W-1:0] frame_index,
    output wire [     `MCF_PAIR_W-1:0] frame_data,
    output wire [   2*`MCF_PAIR_W-1:0] frame_wrap,
    output wire [                 5:0] frame_peak_msb,
    output wire [      `MCF_JOB_W-1:0] frame_job
);

  localparam ADDRESS_W = `MCF_REORDER_ADDR_W;
  localparam STORE_WORDS = 1 << ADDRESS_W;
  localparam INDEX_W = `MCF_BIN_INDEX_W;
  localparam PAIR_W = `MCF_PAIR_W;
  localparam BIN_W = `MCF_BIN_W;
  localparam SAMPLE_W = `MCF_FFT_W;
  localparam TAG_W = `MCF_TAG_W;
  localparam JOB_W = `MCF_JOB_W;
  localparam WRAP_W = 2 * PAIR_W;
  localparam PEAK_W = 6;
  localparam MSB_W = 5;
  localparam RECORD_SLOTS = STORE_WORDS / 128;
  localparam SLOT_POINTER_W = 5;
  localparam SLOT_COUNT_W = 6;
  localparam SIDE_W = JOB_W + WRAP_W;
  localparam BUFFER_DEPTH = 3;
  localparam BUFFER_COUNT_W = 2;
  localparam BUFFER_W = 1 + 1 + 1 + INDEX_W + PAIR_W;

  // Index of word N/2 - 1
  function [INDEX_W-1:0] final_index;
    input [1:0] size;
    begin
      final_index = ({{(INDEX_W - 8) {1'b0}}, 8'd128} << size) - 1'b1;
    end
  endfunction

  // Write side
  wire record_word = result_valid && (result_job[`MCF_JOB_KIND] == `MCF_KIND_RECORD);
  wire [1:0] write_size = result_job[`MCF_JOB_SIZE];
  wire [INDEX_W-1:0] write_final = final_index(write_size);
  wire write_is_high = (result_index == write_final);
  wire write_is_low = (result_index == write_final - 1'b1);
  wire [ADDRESS_W-1:0] store_write_address = result_job[`MCF_JOB_REORDER_BASE] + {{(ADDRESS_W - INDEX_W) {1'b0}}, result_index};
  wire store_write_enable = record_word;

  reg [PAIR_W-1:0] wrap_low_reg;
  reg [PAIR_W-1:0] wrap_high_reg;

  always @(posedge clk) begin
    if (record_word && write_is_low) begin
      wrap_low_reg <= result_data;
    end
    if (record_word && write_is_high) begin
      wrap_high_reg <= result_data;
    end
  end

  // Word N/2 - 1 comes last in bit-reversed order, so the side entry takes a
  // wrap word straight from the input when it is the one being written.
  wire [PAIR_W-1:0] side_wrap_low = write_is_low ? result_data : wrap_low_reg;
  wire [PAIR_W-1:0] side_wrap_high = write_is_high ? result_data : wrap_high_reg;
  wire side_write_enable = record_word && result_last;
  wire [SIDE_W-1:0] side_write_data = {result_job, side_wrap_high, side_wrap_low};

  // Peak of the record
  function [SAMPLE_W-1:0] magnitude;
    input [SAMPLE_W-1:0] value;
    begin
      magnitude = value[SAMPLE_W-1] ? (~value + 1'b1) : value;
    end
  endfunction

  function [PEAK_W-1:0] bin_peak;
    input [SAMPLE_W-1:0] bits;
    input [TAG_W-1:0] tag;
    integer bit_index;
    reg [MSB_W-1:0] msb;
    begin
      msb = {MSB_W{1'b0}};
      for (bit_index = 1; bit_index < SAMPLE_W; bit_index = bit_index + 1) begin
        if (bits[bit_index]) begin
          msb = bit_index[MSB_W-1:0];
        end
      end
      // A zero bin counts as 0 whatever its tag, the same as a bin of 1 at tag 0.
      bin_peak = (bits == {SAMPLE_W{1'b0}}) ? {PEAK_W{1'b0}} : {1'b0, msb} + {{(PEAK_W - TAG_W) {1'b0}}, tag};
    end
  endfunction

  function [PEAK_W-1:0] peak_max;
    input [PEAK_W-1:0] left;
    input [PEAK_W-1:0] right;
    begin
      peak_max = (left > right) ? left : right;
    end
  endfunction

  reg peak_valid_reg;
  reg peak_first_reg;
  reg peak_last_reg;
  reg [SAMPLE_W-1:0] peak_bits_reg[0:1];
  reg [TAG_W-1:0] peak_tag_reg[0:1];
  reg term_valid_reg;
  reg term_first_reg;
  reg term_last_reg;
  reg [PEAK_W-1:0] term_reg[0:1];
  reg [PEAK_W-1:0] record_peak_reg;

  integer bin;

  always @(posedge clk) begin
    for (bin = 0; bin < 2; bin = bin + 1) begin
      peak_bits_reg[bin] <= magnitude(
          result_data[bin*BIN_W+SAMPLE_W-1-:SAMPLE_W]
      ) | magnitude(
          result_data[bin*BIN_W+2*SAMPLE_W-1-:SAMPLE_W]
      );
      peak_tag_reg[bin] <= result_data[bin*BIN_W+BIN_W-1-:TAG_W];
      term_reg[bin] <= bin_peak(peak_bits_reg[bin], peak_tag_reg[bin]);
    end
  end

  wire [PEAK_W-1:0] word_peak = peak_max(term_reg[0], term_reg[1]);
  wire [PEAK_W-1:0] running_peak = peak_max(
      word_peak, term_first_reg ? {PEAK_W{1'b0}} : record_peak_reg
  );
  wire peak_push = term_valid_reg && term_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_valid_reg  <= 1'b0;
      peak_first_reg  <= 1'b0;
      peak_last_reg   <= 1'b0;
      term_valid_reg  <= 1'b0;
      term_first_reg  <= 1'b0;
      term_last_reg   <= 1'b0;
      record_peak_reg <= {PEAK_W{1'b0}};
    end else begin
      peak_valid_reg <= record_word;
      peak_first_reg <= result_first;
      peak_last_reg  <= result_last;
      term_valid_reg <= peak_valid_reg;
      term_first_reg <= peak_first_reg;
      term_last_reg  <= peak_last_reg;
      if (term_valid_reg) begin
        record_peak_reg <= running_peak;
      end
    end
  end

  // FIFO status outputs are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire peak_push_ready;
  wire [SLOT_COUNT_W-1:0] peak_count;
  wire buffer_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Completed records
  wire peak_pop_valid;
  wire peak_pop;
  wire [PEAK_W-1:0] peak_pop_data;

  mcf_fifo #(
      .WIDTH(PEAK_W),
      .DEPTH(RECORD_SLOTS)
  ) u_peak_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(peak_push),
      .push_ready(peak_push_ready),
      .push_data (running_peak),
      .pop_valid (peak_pop_valid),
      .pop_ready (peak_pop),
      .pop_data  (peak_pop_data),
      .count     (peak_count)
  );

  // The side entry is written at the last word and its peak follows two
  // cycles later, so a record is announced by the peak FIFO only once the side
  // RAM already returns its entry.
  reg [SLOT_POINTER_W-1:0] side_write_pointer_reg;
  reg [SLOT_POINTER_W-1:0] side_read_pointer_reg;
  wire [SLOT_POINTER_W-1:0] side_read_pointer_next = side_read_pointer_reg + {{(SLOT_POINTER_W - 1) {1'b0}}, peak_pop};
  wire [SIDE_W-1:0] side_read_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      side_write_pointer_reg <= {SLOT_POINTER_W{1'b0}};
      side_read_pointer_reg  <= {SLOT_POINTER_W{1'b0}};
    end else begin
      if (side_write_enable) begin
        side_write_pointer_reg <= side_write_pointer_reg + 1'b1;
      end
      side_read_pointer_reg <= side_read_pointer_next;
    end
  end

  mcf_ram_1r1w #(
      .WIDTH(SIDE_W),
      .DEPTH(RECORD_SLOTS)
  ) u_side_ram (
      .clk          (clk),
      .write_enable (side_write_enable),
      .write_address(side_write_pointer_reg),
      .write_data   (side_write_data),
      .read_enable  (1'b1),
      .read_address (side_read_pointer_next),
      .read_data    (side_read_data)
  );

  // Record slots of the read side
  wire [BUFFER_COUNT_W-1:0] buffer_count;
  wire buffer_valid;
  wire [BUFFER_W-1:0] buffer_pop_data;
  wire frame_fire = frame_valid && frame_ready;
  wire head_slot = buffer_pop_data[BUFFER_W-1];

  reg [JOB_W-1:0] slot_job_reg[0:1];
  reg [WRAP_W-1:0] slot_wrap_reg[0:1];
  reg [PEAK_W-1:0] slot_peak_reg[0:1];
  reg [1:0] slot_busy_reg;
  reg load_slot_reg;

  reg read_active_reg;
  reg read_slot_reg;
  reg [ADDRESS_W-1:0] read_address_reg;
  reg [INDEX_W-1:0] read_index_reg;
  reg [INDEX_W-1:0] read_final_reg;
  reg inflight_reg;
  reg inflight_slot_reg;
  reg inflight_first_reg;
  reg inflight_last_reg;
  reg [INDEX_W-1:0] inflight_index_reg;

  wire [JOB_W-1:0] side_job = side_read_data[SIDE_W-1-:JOB_W];
  wire [1:0] side_size = side_job[`MCF_JOB_SIZE];
  wire [INDEX_W-1:0] side_final = final_index(side_size);

  // Prefetch: a read is issued while the buffer and the word in flight leave
  // room, so the buffer never overflows and frame_ready needs no path to the RAM.
  wire read_issue = read_active_reg && ({1'b0, buffer_count} + {2'b00, inflight_reg} < BUFFER_DEPTH);
  wire read_issue_last = read_issue && (read_index_reg == read_final_reg);
  assign peak_pop = peak_pop_valid && !slot_busy_reg[load_slot_reg] && (!read_active_reg || read_issue_last);
  wire slot_done = frame_fire && frame_last;

  always @(posedge clk) begin
    if (peak_pop) begin
      slot_job_reg[load_slot_reg]  <= side_job;
      slot_wrap_reg[load_slot_reg] <= side_read_data[WRAP_W-1:0];
      slot_peak_reg[load_slot_reg] <= peak_pop_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_reg    <= 2'b00;
      load_slot_reg    <= 1'b0;
      read_active_reg  <= 1'b0;
      read_slot_reg    <= 1'b0;
      read_address_reg <= {ADDRESS_W{1'b0}};
      read_index_reg   <= {INDEX_W{1'b0}};
      read_final_reg   <= {INDEX_W{1'b0}};
      inflight_reg     <= 1'b0;
    end else begin
      if (peak_pop) begin
        slot_busy_reg[load_slot_reg] <= 1'b1;
        load_slot_reg                <= ~load_slot_reg;
        read_active_reg              <= 1'b1;
        read_slot_reg                <= load_slot_reg;
        read_address_reg             <= side_job[`MCF_JOB_REORDER_BASE];
        read_index_reg               <= {INDEX_W{1'b0}};
        read_final_reg               <= side_final;
      end else if (read_issue) begin
        read_active_reg  <= !read_issue_last;
        read_address_reg <= read_address_reg + 1'b1;
        read_index_reg   <= read_index_reg + 1'b1;
      end
      if (slot_done) begin
        slot_busy_reg[head_slot] <= 1'b0;
      end
      inflight_reg <= read_issue;
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      inflight_slot_reg  <= read_slot_reg;
      inflight_first_reg <= (read_index_reg == {INDEX_W{1'b0}});
      inflight_last_reg  <= read_issue_last;
      inflight_index_reg <= read_index_reg;
    end
  end

  // Store
  wire store_read_enable = read_issue;
  wire [ADDRESS_W-1:0] store_read_address = read_address_reg;
  wire [PAIR_W-1:0] store_read_data;

  mcf_ram_1r1w #(
      .WIDTH(PAIR_W),
      .DEPTH(STORE_WORDS)
  ) u_store (
      .clk          (clk),
      .write_enable (store_write_enable),
      .write_address(store_write_address),
      .write_data   (result_data),
      .read_enable  (store_read_enable),
      .read_address (store_read_address),
      .read_data    (store_read_data)
  );

  // Word freed as soon as it has left the store
  assign reorder_release_valid = rst_n && inflight_reg;

  // Prefetch buffer
  mcf_fifo #(
      .WIDTH(BUFFER_W),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(inflight_reg),
      .push_ready(buffer_push_ready),
      .push_data({
        inflight_slot_reg,
        inflight_first_reg,
        inflight_last_reg,
        inflight_index_reg,
        store_read_data
      }),
      .pop_valid(buffer_valid),
      .pop_ready(frame_ready),
      .pop_data(buffer_pop_data),
      .count(buffer_count)
  );

  assign frame_valid = rst_n && buffer_valid;
  assign frame_first = buffer_pop_data[BUFFER_W-2];
  assign frame_last = buffer_pop_data[BUFFER_W-3];
  assign frame_index = buffer_pop_data[PAIR_W+INDEX_W-1:PAIR_W];
  assign frame_data = buffer_pop_data[PAIR_W-1:0];
  assign frame_job = slot_job_reg[head_slot];
  assign frame_wrap = slot_wrap_reg[head_slot];
  assign frame_peak_msb = slot_peak_reg[head_slot];

endmodule
