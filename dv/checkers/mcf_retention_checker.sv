`include "mcf_defs.vh"

// Assertions on retention buffer writes, ownership and read ports
module mcf_retention_checker #(
    parameter NUM_CHANNELS  = 16,
    parameter NUM_RETENTION = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                         rotated_valid,
    input wire [`MCF_WORD_INDEX_W-1:0] rotated_index,
    input wire [      `MCF_FEED_W-1:0] rotated_data,
    input wire [       `MCF_JOB_W-1:0] rotated_job,

    input wire                        result_valid,
    input wire [`MCF_BIN_INDEX_W-1:0] result_index,
    input wire [     `MCF_PAIR_W-1:0] result_data,
    input wire [      `MCF_JOB_W-1:0] result_job,

    input wire                             read_valid,
    input wire [  `MCF_RETENTION_ID_W-1:0] read_buffer,
    input wire [`MCF_RETENTION_ADDR_W-1:0] read_address,
    input wire [          `MCF_PAIR_W-1:0] read_data,

    input wire                             search_read_valid,
    input wire [  `MCF_RETENTION_ID_W-1:0] search_read_buffer,
    input wire [`MCF_RETENTION_ADDR_W-1:0] search_read_address,
    input wire [          `MCF_PAIR_W-1:0] search_read_data,

    input wire                             estimate_read_valid,
    input wire [  `MCF_RETENTION_ID_W-1:0] estimate_read_buffer,
    input wire [`MCF_RETENTION_ADDR_W-1:0] estimate_read_address,
    input wire [          `MCF_PAIR_W-1:0] estimate_read_data,

    input wire [               NUM_RETENTION-1:0] retention_owned,
    input wire [NUM_RETENTION*`MCF_CHANNEL_W-1:0] retention_owner
);

  // Assertions start with the first reset, because the simulator may see a
  // clock edge before it with every flop at a random value
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire off = !rst_n || !reset_seen;

  localparam CW = `MCF_CHANNEL_W;

  wire copy_request = rotated_valid && rotated_job[`MCF_JOB_KIND] == `MCF_KIND_RECORD &&
      rotated_job[`MCF_JOB_COPY];
  wire result_request = result_valid && result_job[`MCF_JOB_KIND] == `MCF_KIND_ANALYSIS;
  wire [`MCF_RETENTION_ID_W-1:0] copy_buffer = rotated_job[`MCF_JOB_BUFFER];
  wire [`MCF_RETENTION_ID_W-1:0] result_buffer = result_job[`MCF_JOB_BUFFER];
  wire [CW-1:0] copy_owner = retention_owner[copy_buffer*CW+:CW];
  wire [CW-1:0] result_owner = retention_owner[result_buffer*CW+:CW];
  wire [`MCF_WORD_INDEX_W:0] copy_words = 12'd128 << rotated_job[`MCF_JOB_SIZE];
  wire [`MCF_WORD_INDEX_W:0] result_words = 12'd128 << result_job[`MCF_JOB_SIZE];

  // Ownership of every write
  assert_copy_owned :
  assert property (@(posedge clk) disable iff (off)
      copy_request |-> int'(copy_buffer) < NUM_RETENTION && retention_owned[copy_buffer] &&
      copy_owner == rotated_job[`MCF_JOB_CHANNEL]);

  assert_result_owned :
  assert property (@(posedge clk) disable iff (off)
      result_request |-> int'(result_buffer) < NUM_RETENTION && retention_owned[result_buffer] &&
      result_owner == result_job[`MCF_JOB_CHANNEL]);

  assert_single_write :
  assert property (@(posedge clk) disable iff (off)
      !(copy_request && result_request && copy_buffer == result_buffer));

  // Write addresses stay inside the job's region
  assert_copy_address :
  assert property (@(posedge clk) disable iff (off)
      copy_request |-> {1'b0, rotated_index} < copy_words);

  assert_result_address :
  assert property (@(posedge clk) disable iff (off)
      result_request |-> {2'b00, result_index} < result_words);

  // Reads
  assert_read_buffer :
  assert property (@(posedge clk) disable iff (off)
      (read_valid |-> int'(read_buffer) < NUM_RETENTION) and
      (search_read_valid |-> int'(search_read_buffer) < NUM_RETENTION) and
      (estimate_read_valid |-> int'(estimate_read_buffer) < NUM_RETENTION));

  // The feeder, the search and the gather never read one buffer in the same cycle
  assert_read_exclusive :
  assert property (@(posedge clk) disable iff (off)
      !(read_valid && search_read_valid && read_buffer == search_read_buffer));

  assert_estimate_exclusive :
  assert property (@(posedge clk) disable iff (off)
      !(estimate_read_valid && read_valid && estimate_read_buffer == read_buffer) &&
      !(estimate_read_valid && search_read_valid && estimate_read_buffer == search_read_buffer));

  // Owners are real channels and a channel owns at most one buffer
  genvar first_buffer;
  genvar second_buffer;
  generate
    for (
        first_buffer = 0; first_buffer < NUM_RETENTION; first_buffer = first_buffer + 1
    ) begin : g_owner
      assert_owner_channel :
      assert property (@(posedge clk) disable iff (off)
          retention_owned[first_buffer] |-> int'(retention_owner[first_buffer*CW+:CW]) < NUM_CHANNELS);

      for (
          second_buffer = first_buffer + 1;
          second_buffer < NUM_RETENTION;
          second_buffer = second_buffer + 1
      ) begin : g_pair
        assert_owner_unique :
        assert property (@(posedge clk) disable iff (off)
            !(retention_owned[first_buffer] && retention_owned[second_buffer] &&
              retention_owner[first_buffer*CW+:CW] == retention_owner[second_buffer*CW+:CW]));
      end
    end
  endgenerate

endmodule

bind mcf_retention mcf_retention_checker #(
    .NUM_CHANNELS (NUM_CHANNELS),
    .NUM_RETENTION(NUM_RETENTION)
) u_checker (.*);
