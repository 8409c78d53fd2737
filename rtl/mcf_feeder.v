`include "mcf_defs.vh"

// FFT feeder: streams one job at one word per cycle.
// Even steps read the first half of the symbol and odd steps the second
// half, so the first radix-2 stage sees x[n] and x[n+N/2] together. Record
// words come from the channel's ring, following a copy of the granule chain,
// and analysis words come from a retention buffer. A new job can be loaded
// in the cycle of the last step, so back-to-back jobs leave no gap. Each word
// leaves through a line as long as the input memory's read latency, and
// retention words wait in it for the memory's slower reads.
module mcf_feeder #(
    parameter INPUT_WORDS    = 40960,
    parameter MIN_HALF_WORDS = 128,
    parameter LOOKAHEAD      = 4
) (
    input wire clk,
    input wire rst_n,

    // Next job
    input  wire                         load_valid,
    output wire                         load_ready,
    input  wire [       `MCF_JOB_W-1:0] load_job,
    input  wire [`MCF_INPUT_ADDR_W-1:0] load_first,
    input  wire [`MCF_INPUT_ADDR_W-1:0] load_middle,
    input  wire                         load_slot,
    output wire                         near_end,

    // Granule chain copy, a reduced pool leaves the upper granule bits unused
    input wire                      chain_write_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`MCF_GRANULE_W-1:0] chain_write_granule,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`MCF_GRANULE_W-1:0] chain_write_next,

    // Input memory and retention reads
    output wire                             memory_read_valid,
    output wire [    `MCF_INPUT_ADDR_W-1:0] memory_read_address,
    input  wire [       `MCF_IN_WORD_W-1:0] memory_read_data,
    output wire                             retention_read_valid,
    output wire [  `MCF_RETENTION_ID_W-1:0] retention_read_buffer,
    output wire [`MCF_RETENTION_ADDR_W-1:0] retention_read_address,
    // Retention words above the two samples are unused here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `MCF_PAIR_W-1:0] retention_read_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Feed to the derotator
    output wire                         feed_valid,
    output wire                         feed_first,
    output wire                         feed_last,
    output wire [`MCF_WORD_INDEX_W-1:0] feed_index,
    output wire [      `MCF_FEED_W-1:0] feed_data,
    output wire [       `MCF_JOB_W-1:0] feed_job,

    // Ring granules read out
    output wire                      release_valid,
    output wire [`MCF_CHANNEL_W-1:0] release_channel,
    output wire                      release_slot,
    output wire [               3:0] release_granules
);

  localparam ADDRESS_W = `MCF_INPUT_ADDR_W;
  localparam GRANULE_W = `MCF_GRANULE_W;
  localparam OFFSET_W = 7;
  localparam STEP_W = 10;
  localparam GRANULES = INPUT_WORDS / `MCF_GRANULE_WORDS;
  localparam CHAIN_ADDRESS_W = (GRANULES <= 2) ? 1 : $clog2(GRANULES);
  localparam LATENCY = `MCF_INPUT_MEMORY_LATENCY;
  localparam FEED_W = `MCF_FEED_W;
  localparam INDEX_W = `MCF_WORD_INDEX_W;

  reg active_reg;
  reg [STEP_W-1:0] step_reg;
  reg [STEP_W-1:0] last_step_reg;
  reg [STEP_W-1:0] quarter_reg;
  reg [`MCF_JOB_W-1:0] job_reg;
  reg slot_reg;
  reg [ADDRESS_W-1:0] first_pointer_reg;
  reg [ADDRESS_W-1:0] second_pointer_reg;
  reg first_cross_reg;
  reg second_cross_reg;
  reg [3:0] granules_reg;

  reg [LATENCY:1] line_valid_reg;
  reg [LATENCY:1] line_first_reg;
  reg [LATENCY:1] line_last_reg;
  reg [LATENCY:1] line_analysis_reg;
  reg [INDEX_W-1:0] line_index_reg[1:LATENCY];
  reg [FEED_W-1:0] line_retention_reg[2:LATENCY];
  reg [`MCF_JOB_W-1:0] feed_job_reg;
  reg release_valid_reg;
  reg [`MCF_CHANNEL_W-1:0] release_channel_reg;
  reg release_slot_reg;
  reg [3:0] release_granules_reg;

  wire [GRANULE_W-1:0] chain_read_data;

  wire analysis_kind = job_reg[`MCF_JOB_KIND];
  wire last_step = (step_reg == last_step_reg);
  wire second_half = step_reg[0];
  wire [STEP_W-1:0] pair_step = {1'b0, step_reg[STEP_W-1:1]};
  wire [STEP_W-1:0] word_index = second_half ? pair_step + quarter_reg : pair_step;
  wire [ADDRESS_W-1:0] read_pointer = second_half ? second_pointer_reg : first_pointer_reg;
  wire at_granule_end = &read_pointer[OFFSET_W-1:0];
  wire load_fire = load_valid && load_ready;

  // Each half needs the next granule only while it has words left
  wire stream_continues = (step_reg < last_step_reg - 1'b1);
  wire chain_read = active_reg && !analysis_kind && at_granule_end && stream_continues;

  // Load decode
  wire [1:0] load_size = load_job[`MCF_JOB_SIZE];
  wire [STEP_W:0] load_half_words = MIN_HALF_WORDS[STEP_W:0] << load_size;
  // Granules passed by the record, only the whole-granule count is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] load_span = {4'd0, load_first[OFFSET_W-1:0]} + load_half_words;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [STEP_W-1:0] load_last_step = load_half_words[STEP_W-1:0] - 1'b1;

  assign load_ready = !active_reg || last_step;
  assign near_end   = !active_reg || (step_reg >= last_step_reg - (LOOKAHEAD[STEP_W-1:0] - 1'b1));

  mcf_ram_1r1w #(
      .WIDTH(GRANULE_W),
      .DEPTH(GRANULES)
  ) u_chain (
      .clk          (clk),
      .write_enable (chain_write_valid),
      .write_address(chain_write_granule[CHAIN_ADDRESS_W-1:0]),
      .write_data   (chain_write_next),
      .read_enable  (chain_read),
      .read_address (read_pointer[OFFSET_W+:CHAIN_ADDRESS_W]),
      .read_data    (chain_read_data)
  );

  // Step and pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg       <= 1'b0;
      step_reg         <= {STEP_W{1'b0}};
      first_cross_reg  <= 1'b0;
      second_cross_reg <= 1'b0;
    end else begin
      if (load_fire) begin
        active_reg <= 1'b1;
        step_reg   <= {STEP_W{1'b0}};
      end else if (active_reg) begin
        if (last_step) begin
          active_reg <= 1'b0;
        end
        step_reg <= step_reg + 1'b1;
      end
      first_cross_reg  <= chain_read && !second_half;
      second_cross_reg <= chain_read && second_half;
    end
  end

  always @(posedge clk) begin
    if (load_fire) begin
      job_reg            <= load_job;
      slot_reg           <= load_slot;
      last_step_reg      <= load_last_step;
      quarter_reg        <= load_half_words[STEP_W:1];
      first_pointer_reg  <= load_first;
      second_pointer_reg <= load_middle;
      granules_reg       <= load_span[10:7];
    end else begin
      if (first_cross_reg) begin
        first_pointer_reg <= {chain_read_data, {OFFSET_W{1'b0}}};
      end else if (active_reg && !second_half && !at_granule_end) begin
        first_pointer_reg <= first_pointer_reg + 1'b1;
      end
      if (second_cross_reg) begin
        second_pointer_reg <= {chain_read_data, {OFFSET_W{1'b0}}};
      end else if (active_reg && second_half && !at_granule_end) begin
        second_pointer_reg <= second_pointer_reg + 1'b1;
      end
    end
  end

  // Read issue
  assign memory_read_valid      = active_reg && !analysis_kind;
  assign memory_read_address    = read_pointer;
  assign retention_read_valid   = active_reg && analysis_kind;
  assign retention_read_buffer  = job_reg[`MCF_JOB_BUFFER];
  assign retention_read_address = {1'b0, word_index};

  // Feed line, as long as the input memory's read latency
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_valid_reg    <= {LATENCY{1'b0}};
      line_first_reg    <= {LATENCY{1'b0}};
      line_last_reg     <= {LATENCY{1'b0}};
      release_valid_reg <= 1'b0;
    end else begin
      line_valid_reg <= {line_valid_reg[LATENCY-1:1], active_reg};
      line_first_reg <= {line_first_reg[LATENCY-1:1], active_reg && (step_reg == {STEP_W{1'b0}})};
      line_last_reg <= {line_last_reg[LATENCY-1:1], active_reg && last_step};
      release_valid_reg <= active_reg && last_step && !analysis_kind;
    end
  end

  always @(posedge clk) begin
    line_analysis_reg     <= {line_analysis_reg[LATENCY-1:1], analysis_kind};
    line_index_reg[1]     <= {1'b0, word_index};
    line_retention_reg[2] <= retention_read_data[FEED_W-1:0];
    for (stage = 2; stage <= LATENCY; stage = stage + 1) begin
      line_index_reg[stage] <= line_index_reg[stage-1];
    end
    for (stage = 3; stage <= LATENCY; stage = stage + 1) begin
      line_retention_reg[stage] <= line_retention_reg[stage-1];
    end
  end

  // The job is taken as its first word enters the last stage. job_reg still
  // holds it then, because no job is shorter than the line.
  always @(posedge clk) begin
    if (line_first_reg[LATENCY-1]) begin
      feed_job_reg <= job_reg;
    end
  end

  // Granules read out, released as the last read is issued. The memory's
  // write and read paths are equally deep, so a later write to a released
  // granule reaches the macros after this job's last read.
  always @(posedge clk) begin
    if (active_reg && last_step) begin
      release_channel_reg  <= job_reg[`MCF_JOB_CHANNEL];
      release_slot_reg     <= slot_reg;
      release_granules_reg <= granules_reg;
    end
  end

  // Feed outputs
  assign feed_valid = line_valid_reg[LATENCY];
  assign feed_first = line_first_reg[LATENCY];
  assign feed_last = line_last_reg[LATENCY];
  assign feed_index = line_index_reg[LATENCY];
  assign feed_job = feed_job_reg;

  // Retention words hold the two samples in their low bits
  assign feed_data = line_analysis_reg[LATENCY] ? line_retention_reg[LATENCY] :
      {{(FEED_W - `MCF_IN_WORD_W) {1'b0}}, memory_read_data};

  assign release_valid = release_valid_reg;
  assign release_channel = release_channel_reg;
  assign release_slot = release_slot_reg;
  assign release_granules = release_granules_reg;

endmodule
