`include "mcf_defs.vh"

// Retention buffers for acquisition pilots, each 2,048 words of two samples or bins.
//
// A granted pilot record copies its derotated samples into its buffer at the
// word's index, and an analysis job writes its bins back, the even pass above
// N/2 and the odd pass over the samples from word 0. A write lands only on a
// buffer that its job's channel owns. Each buffer has one read port, which the
// feeder takes first, then the search, then the estimate gather. A read that
// loses on one buffer in the same cycle returns the winner's word, which the
// scheduler and the acquisition controller never let happen.
// NUM_CHANNELS is used by the bound checker only
/* verilator lint_off UNUSEDPARAM */
module mcf_retention #(
    parameter NUM_CHANNELS  = 16,
    /* verilator lint_on UNUSEDPARAM */
    parameter NUM_RETENTION = 4
) (
    input wire clk,
    input wire rst_n,

    // Derotated words, copied for granted pilots
    input wire                         rotated_valid,
    input wire [`MCF_WORD_INDEX_W-1:0] rotated_index,
    input wire [      `MCF_FEED_W-1:0] rotated_data,
    // Only kind, copy, buffer and channel of a job matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [       `MCF_JOB_W-1:0] rotated_job,
    /* verilator lint_on UNUSEDSIGNAL */

    // Bin pairs of analysis jobs
    input wire                        result_valid,
    input wire [`MCF_BIN_INDEX_W-1:0] result_index,
    input wire [     `MCF_PAIR_W-1:0] result_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [      `MCF_JOB_W-1:0] result_job,
    /* verilator lint_on UNUSEDSIGNAL */

    // Feeder read port
    input  wire                             read_valid,
    input  wire [  `MCF_RETENTION_ID_W-1:0] read_buffer,
    input  wire [`MCF_RETENTION_ADDR_W-1:0] read_address,
    output wire [          `MCF_PAIR_W-1:0] read_data,

    // Search read port
    input  wire                             search_read_valid,
    input  wire [  `MCF_RETENTION_ID_W-1:0] search_read_buffer,
    input  wire [`MCF_RETENTION_ADDR_W-1:0] search_read_address,
    output wire [          `MCF_PAIR_W-1:0] search_read_data,

    // Estimate gather read port
    input  wire                             estimate_read_valid,
    input  wire [  `MCF_RETENTION_ID_W-1:0] estimate_read_buffer,
    input  wire [`MCF_RETENTION_ADDR_W-1:0] estimate_read_address,
    output wire [          `MCF_PAIR_W-1:0] estimate_read_data,

    // Ownership from the scheduler
    input wire [               NUM_RETENTION-1:0] retention_owned,
    input wire [NUM_RETENTION*`MCF_CHANNEL_W-1:0] retention_owner
);

  localparam CW = `MCF_CHANNEL_W;
  localparam BW = `MCF_RETENTION_ID_W;
  localparam AW = `MCF_RETENTION_ADDR_W;
  localparam PW = `MCF_PAIR_W;
  localparam DEPTH = 2048;
  localparam [AW-1:0] HALF_BASE = 11'd128;

  // Write requests
  wire copy_request = rotated_valid && rotated_job[`MCF_JOB_KIND] == `MCF_KIND_RECORD &&
      rotated_job[`MCF_JOB_COPY];
  wire [BW-1:0] copy_buffer = rotated_job[`MCF_JOB_BUFFER];
  wire [CW-1:0] copy_channel = rotated_job[`MCF_JOB_CHANNEL];
  wire [PW-1:0] copy_data = {{(PW - `MCF_FEED_W) {1'b0}}, rotated_data};

  wire result_request = result_valid && result_job[`MCF_JOB_KIND] == `MCF_KIND_ANALYSIS;
  wire [BW-1:0] result_buffer = result_job[`MCF_JOB_BUFFER];
  wire [CW-1:0] result_channel = result_job[`MCF_JOB_CHANNEL];
  wire [AW-1:0] half_offset = result_job[`MCF_JOB_PASS] == `MCF_PASS_EVEN ?
      HALF_BASE << result_job[`MCF_JOB_SIZE] : {AW{1'b0}};
  wire [AW-1:0] result_address = half_offset + {1'b0, result_index};

  wire [PW-1:0] buffer_read_data[0:NUM_RETENTION-1];

  genvar buffer;
  generate
    for (buffer = 0; buffer < NUM_RETENTION; buffer = buffer + 1) begin : g_buffer
      wire [CW-1:0] owner = retention_owner[buffer*CW+:CW];
      wire copy_hit = copy_request && copy_buffer == buffer && retention_owned[buffer] &&
          owner == copy_channel;
      wire result_hit = result_request && result_buffer == buffer && retention_owned[buffer] &&
          owner == result_channel;
      wire feeder_hit = read_valid && read_buffer == buffer;
      wire search_hit = search_read_valid && search_read_buffer == buffer;
      wire estimate_hit = estimate_read_valid && estimate_read_buffer == buffer;
      wire [AW-1:0] other_address = search_hit ? search_read_address : estimate_read_address;

      // Analysis writes win a same-cycle meeting with a copy, which never
      // happens while ownership holds
      mcf_ram_1r1w #(
          .WIDTH(PW),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk          (clk),
          .write_enable (copy_hit || result_hit),
          .write_address(result_hit ? result_address : rotated_index),
          .write_data   (result_hit ? result_data : copy_data),
          .read_enable  (feeder_hit || search_hit || estimate_hit),
          .read_address (feeder_hit ? read_address : other_address),
          .read_data    (buffer_read_data[buffer])
      );
    end
  endgenerate

  // Read data select
  reg [BW-1:0] read_buffer_reg;
  reg [BW-1:0] search_buffer_reg;
  reg [BW-1:0] estimate_buffer_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_buffer_reg     <= {BW{1'b0}};
      search_buffer_reg   <= {BW{1'b0}};
      estimate_buffer_reg <= {BW{1'b0}};
    end else begin
      if (read_valid) begin
        read_buffer_reg <= read_buffer;
      end
      if (search_read_valid) begin
        search_buffer_reg <= search_read_buffer;
      end
      if (estimate_read_valid) begin
        estimate_buffer_reg <= estimate_read_buffer;
      end
    end
  end

  reg [PW-1:0] read_select;
  reg [PW-1:0] search_select;
  reg [PW-1:0] estimate_select;
  integer select_index;

  always @(*) begin
    read_select     = {PW{1'b0}};
    search_select   = {PW{1'b0}};
    estimate_select = {PW{1'b0}};
    for (select_index = 0; select_index < NUM_RETENTION; select_index = select_index + 1) begin
      if (read_buffer_reg == select_index[BW-1:0]) begin
        read_select = buffer_read_data[select_index];
      end
      if (search_buffer_reg == select_index[BW-1:0]) begin
        search_select = buffer_read_data[select_index];
      end
      if (estimate_buffer_reg == select_index[BW-1:0]) begin
        estimate_select = buffer_read_data[select_index];
      end
    end
  end

  assign read_data = read_select;
  assign search_read_data = search_select;
  assign estimate_read_data = estimate_select;

endmodule
