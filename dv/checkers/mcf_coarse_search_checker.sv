`include "mcf_defs.vh"

// Coarse search handshakes, read ranges, one result per search and result ranges
module mcf_coarse_search_checker #(
    parameter NUM_RETENTION = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                           start_valid,
    input logic                           start_ready,
    input logic [`MCF_RETENTION_ID_W-1:0] start_buffer,
    input logic [     `MCF_CHANNEL_W-1:0] start_channel,
    input logic [                    1:0] start_size,
    input logic                           start_doubled,
    input logic [     `MCF_ACQ_CFG_W-1:0] start_config,

    input logic                        table_read_valid,
    input logic                        table_read_ready,
    input logic [  `MCF_CHANNEL_W-1:0] table_read_channel,
    input logic [`MCF_ACQ_INDEX_W-1:0] table_read_index,

    input logic                             read_valid,
    input logic [  `MCF_RETENTION_ID_W-1:0] read_buffer,
    input logic [`MCF_RETENTION_ADDR_W-1:0] read_address,

    input logic                                  done_valid,
    input logic        [`MCF_RETENTION_ID_W-1:0] done_buffer,
    input logic        [      `MCF_SEARCH_W-1:0] done_outcome,
    input logic signed [       `MCF_SHIFT_W-1:0] done_shift,
    input logic                                  busy,
    input logic        [`MCF_RETENTION_ID_W-1:0] busy_buffer,

    input logic [1:0] lane_last,
    input logic       readout_valid,
    input logic       bin_valid_reg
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

  // The accepted request
  logic                           open_reg;
  logic [`MCF_RETENTION_ID_W-1:0] buffer_reg;
  logic [     `MCF_CHANNEL_W-1:0] channel_reg;
  logic [                   11:0] words_reg;
  logic                           doubled_reg;
  logic [                    5:0] pilots_reg;
  logic [                    6:0] span_reg;
  logic                           table_hold_reg;
  logic [                    5:0] requests_reg;

  wire start_accept = start_valid && start_ready;
  wire table_accept = table_read_valid && table_read_ready;
  wire [5:0] start_pilots = start_config[`MCF_ACQ_CFG_PILOTS];
  // Largest |d*|: D at Q = 1, 2D + 1 at Q = 2
  wire [6:0] start_span = start_doubled ? {start_config[`MCF_ACQ_CFG_RANGE], 1'b1} :
      7'(start_config[`MCF_ACQ_CFG_RANGE]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg       <= 1'b0;
      table_hold_reg <= 1'b0;
      requests_reg   <= '0;
    end else begin
      table_hold_reg <= table_read_valid && !table_read_ready;
      if (start_accept) begin
        open_reg     <= 1'b1;
        requests_reg <= '0;
      end else begin
        if (done_valid) begin
          open_reg <= 1'b0;
        end
        if (table_accept) begin
          requests_reg <= requests_reg + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_accept) begin
      buffer_reg  <= start_buffer;
      channel_reg <= start_channel;
      words_reg   <= 12'd256 << start_size;
      doubled_reg <= start_doubled;
      pilots_reg  <= start_pilots;
      span_reg    <= start_span;
    end
  end

  // Requests
  start_only_when_idle :
  assert property (@(posedge clk) disable iff (off) start_ready == !busy);

  start_after_result :
  assert property (@(posedge clk) disable iff (off) start_accept |-> !open_reg || done_valid);

  start_in_range :
  assert property (@(posedge clk) disable iff (off)
      start_accept |-> int'(start_buffer) < NUM_RETENTION && start_pilots <= 6'd32);

  // One result per accepted search, for its own buffer
  result_once :
  assert property (@(posedge clk) disable iff (off) done_valid |-> open_reg);

  result_buffer :
  assert property (@(posedge clk) disable iff (off) done_valid |-> done_buffer == buffer_reg);

  busy_while_open :
  assert property (@(posedge clk) disable iff (off)
      busy |-> open_reg && busy_buffer == buffer_reg);

  // Pilot table reads
  table_only_while_busy :
  assert property (@(posedge clk) disable iff (off)
      table_read_valid |-> busy && table_read_channel == channel_reg);

  table_in_order :
  assert property (@(posedge clk) disable iff (off)
      table_read_valid |-> 6'(table_read_index) == requests_reg && requests_reg < pilots_reg);

  table_request_held :
  assert property (@(posedge clk) disable iff (off)
      table_hold_reg |-> table_read_valid && $stable(table_read_index));

  // Buffer reads stay in the spectrum of the searched buffer
  read_only_while_busy :
  assert property (@(posedge clk) disable iff (off)
      read_valid |-> busy && read_buffer == buffer_reg);

  read_in_spectrum :
  assert property (@(posedge clk) disable iff (off)
      read_valid |-> 12'(read_address) < words_reg &&
      (doubled_reg || 12'(read_address) >= words_reg >> 1));

  // Results
  result_shift_in_range :
  assert property (@(posedge clk) disable iff (off)
      done_valid |-> done_shift >= -$signed(span_reg) && done_shift <= $signed(span_reg));

  result_outcome_matches_grid :
  assert property (@(posedge clk) disable iff (off)
      done_valid |-> doubled_reg ? done_outcome != `MCF_SEARCH_SPLIT :
      done_outcome != `MCF_SEARCH_AMBIGUOUS);

  result_without_pilots :
  assert property (@(posedge clk) disable iff (off)
      done_valid && pilots_reg == '0 |-> done_outcome == `MCF_SEARCH_NO_PILOT &&
      done_shift == -$signed(span_reg));

  // Lanes
  lanes_end_together :
  assert property (@(posedge clk) disable iff (off) lane_last[0] == lane_last[1]);

  readout_after_accumulation :
  assert property (@(posedge clk) disable iff (off) readout_valid |-> !bin_valid_reg && !read_valid);

  // Search outcomes at Q = 1 and Q = 2
  cover_search_found_q1 :
  cover property (@(posedge clk) disable iff (off)
      done_valid && !doubled_reg && done_outcome == `MCF_SEARCH_FOUND);
  cover_search_no_pilot_q1 :
  cover property (@(posedge clk) disable iff (off)
      done_valid && !doubled_reg && done_outcome == `MCF_SEARCH_NO_PILOT);
  cover_search_split_q1 :
  cover property (@(posedge clk) disable iff (off)
      done_valid && !doubled_reg && done_outcome == `MCF_SEARCH_SPLIT);
  cover_search_found_q2 :
  cover property (@(posedge clk) disable iff (off)
      done_valid && doubled_reg && done_outcome == `MCF_SEARCH_FOUND);
  cover_search_no_pilot_q2 :
  cover property (@(posedge clk) disable iff (off)
      done_valid && doubled_reg && done_outcome == `MCF_SEARCH_NO_PILOT);
  cover_search_split_q2 :
  cover property (@(posedge clk) disable iff (off)
      done_valid && doubled_reg && done_outcome == `MCF_SEARCH_AMBIGUOUS);

endmodule

bind mcf_coarse_search mcf_coarse_search_checker #(.NUM_RETENTION(NUM_RETENTION)) u_checker (.*);
