`include "mcf_defs.vh"

// Assertions of the acquisition controller: aborts, buffer hand-over and reads
module mcf_acquisition_checker #(
    parameter NUM_CHANNELS  = 16,
    parameter NUM_RETENTION = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                           analysis_done_valid,
    input logic [`MCF_RETENTION_ID_W-1:0] analysis_done_buffer,
    input logic                           analysis_done_pass,
    input logic                           odd_request_valid,
    input logic [`MCF_RETENTION_ID_W-1:0] odd_request_buffer,
    input logic                           buffer_release_valid,
    input logic [`MCF_RETENTION_ID_W-1:0] buffer_release_buffer,
    input logic [      NUM_RETENTION-1:0] estimator_busy,
    input logic [      NUM_RETENTION-1:0] retention_aborted,
    input logic [      NUM_RETENTION-1:0] disabling,

    input logic                           search_read_valid,
    input logic [`MCF_RETENTION_ID_W-1:0] search_read_buffer,
    input logic                           estimate_read_valid,
    input logic [`MCF_RETENTION_ID_W-1:0] estimate_read_buffer,

    input logic                      est_valid,
    input logic                      est_source,
    input logic [`MCF_EST_TAG_W-1:0] est_tag,

    input logic                           acquired_valid,
    input logic                           result_write_valid,
    input logic [`MCF_RESULT_INDEX_W-1:0] result_write_index,
    input logic                           acq_success_valid,
    input logic                           acq_no_pilot_valid,
    input logic                           acq_split_valid,
    input logic                           no_pilot_now,
    input logic                           split_now,

    // Internal state
    input logic [                    2:0] state_reg         [NUM_RETENTION],
    input logic [      NUM_RETENTION-1:0] doubled_reg,
    input logic [      NUM_RETENTION-1:0] aborted_reg,
    input logic [`MCF_RETENTION_ID_W-1:0] finish_buffer_reg,
    input logic                           search_done_valid,
    input logic [`MCF_RETENTION_ID_W-1:0] search_done_buffer,
    input logic [      `MCF_SEARCH_W-1:0] search_done_outcome,
    input logic                           search_busy,
    input logic [`MCF_RETENTION_ID_W-1:0] search_busy_buffer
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

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_SEARCHING = 3'd2;
  localparam logic [2:0] STATE_ODD_WAIT = 3'd4;
  localparam logic [2:0] STATE_ESTIMATING = 3'd7;

  wire estimate_arrives = est_valid && est_source == 1'b0;
  wire [`MCF_RETENTION_ID_W-1:0] estimate_buffer = est_tag[`MCF_RETENTION_ID_W-1:0];

  // Passes complete only where the controller waits for them
  assert_even_pass_new :
  assert property (@(posedge clk) disable iff (off)
      analysis_done_valid && analysis_done_pass == `MCF_PASS_EVEN |->
      int'(analysis_done_buffer) < NUM_RETENTION && state_reg[analysis_done_buffer] == STATE_IDLE);

  assert_odd_pass_awaited :
  assert property (@(posedge clk) disable iff (off)
      analysis_done_valid && analysis_done_pass == `MCF_PASS_ODD |->
      state_reg[analysis_done_buffer] == STATE_ODD_WAIT);

  // Searches end on the buffer searched, split at Q = 1 and ambiguous at Q = 2 only
  assert_search_done_buffer :
  assert property (@(posedge clk) disable iff (off)
      search_done_valid |-> state_reg[search_done_buffer] == STATE_SEARCHING);

  assert_search_split_q1 :
  assert property (@(posedge clk) disable iff (off)
      search_done_valid && search_done_outcome == `MCF_SEARCH_SPLIT |->
      !doubled_reg[search_done_buffer]);

  assert_search_ambiguous_q2 :
  assert property (@(posedge clk) disable iff (off)
      search_done_valid && search_done_outcome == `MCF_SEARCH_AMBIGUOUS |->
      doubled_reg[search_done_buffer]);

  // Every read is covered by estimator_busy, and search and gather keep apart
  assert_search_read_busy :
  assert property (@(posedge clk) disable iff (off)
      search_read_valid |-> estimator_busy[search_read_buffer]);

  assert_estimate_read_busy :
  assert property (@(posedge clk) disable iff (off)
      estimate_read_valid |-> estimator_busy[estimate_read_buffer]);

  assert_reads_apart :
  assert property (@(posedge clk) disable iff (off)
      !(search_read_valid && estimate_read_valid && search_read_buffer == estimate_read_buffer));

  assert_gather_after_search :
  assert property (@(posedge clk) disable iff (off)
      estimate_read_valid |-> !(search_busy && search_busy_buffer == estimate_read_buffer));

  // A buffer is handed back only when nothing reads it and its attempt stands
  assert_release_unread :
  assert property (@(posedge clk) disable iff (off)
      buffer_release_valid |->
      !(search_read_valid && search_read_buffer == buffer_release_buffer) &&
      !(estimate_read_valid && estimate_read_buffer == buffer_release_buffer) &&
      !(search_busy && search_busy_buffer == buffer_release_buffer) &&
      !retention_aborted[buffer_release_buffer] && !aborted_reg[buffer_release_buffer]);

  assert_odd_request_live :
  assert property (@(posedge clk) disable iff (off)
      odd_request_valid |->
      !retention_aborted[odd_request_buffer] && !aborted_reg[odd_request_buffer] &&
      !doubled_reg[odd_request_buffer] &&
      !(search_busy && search_busy_buffer == odd_request_buffer));

  // No write-back for an aborted attempt, also when the abort comes in that cycle
  assert_no_aborted_write_back :
  assert property (@(posedge clk) disable iff (off)
      acquired_valid |->
      !retention_aborted[finish_buffer_reg] && !aborted_reg[finish_buffer_reg] &&
      !disabling[finish_buffer_reg] &&
      state_reg[finish_buffer_reg] == STATE_ESTIMATING);

  // A write-back writes RESULT 1 and then RESULT 0 with the success count
  assert_write_back_sequence :
  assert property (@(posedge clk) disable iff (off)
      acquired_valid |-> result_write_valid && result_write_index == 3'd1 ##1
      acq_success_valid && result_write_valid && result_write_index == 3'd0);

  assert_success_after_write_back :
  assert property (@(posedge clk) disable iff (off)
      acq_success_valid |-> $past(acquired_valid));

  assert_one_outcome :
  assert property (@(posedge clk) disable iff (off)
      $onehot0({acquired_valid, no_pilot_now, split_now}));

  // Failures count in the cycle after the attempt ends
  assert_failure_count_lag :
  assert property (@(posedge clk) disable iff (off)
      $past(rst_n) |->
      acq_no_pilot_valid == $past(no_pilot_now) && acq_split_valid == $past(split_now));

  // One estimate per attempt, for a buffer that waits for it
  logic [NUM_RETENTION-1:0] estimate_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      estimate_seen <= '0;
    end else begin
      for (int buffer = 0; buffer < NUM_RETENTION; buffer++) begin
        if (state_reg[buffer] != STATE_ESTIMATING) begin
          estimate_seen[buffer] <= 1'b0;
        end
      end
      if (estimate_arrives) begin
        estimate_seen[estimate_buffer] <= 1'b1;
      end
    end
  end

  assert_estimate_expected :
  assert property (@(posedge clk) disable iff (off)
      estimate_arrives |-> int'(estimate_buffer) < NUM_RETENTION &&
      state_reg[estimate_buffer] == STATE_ESTIMATING && !estimate_seen[estimate_buffer]);

endmodule

bind mcf_acquisition mcf_acquisition_checker #(
    .NUM_CHANNELS (NUM_CHANNELS),
    .NUM_RETENTION(NUM_RETENTION)
) u_checker (.*);
