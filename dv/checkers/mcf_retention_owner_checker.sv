// Assertions of retention buffer ownership and the skip queue
module mcf_retention_owner_checker #(
    parameter NUM_CHANNELS  = 16,
    parameter NUM_RETENTION = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       grant_request_valid,
    input logic [                3:0] grant_request_channel,
    input logic                       grant_valid,
    input logic [                1:0] grant_buffer,
    input logic                       analysis_dispatch_valid,
    input logic [                1:0] analysis_dispatch_buffer,
    input logic [  NUM_RETENTION-1:0] pending,
    input logic [  NUM_RETENTION-1:0] retention_owned,
    input logic [NUM_RETENTION*4-1:0] retention_owner,
    input logic [  NUM_RETENTION-1:0] retention_aborted,
    input logic [  NUM_RETENTION-1:0] estimator_busy,
    input logic                       buffer_release_valid,
    input logic [                1:0] buffer_release_buffer,
    input logic                       acq_skipped_valid,
    input logic                       acq_aborted_valid,

    // Reservation state
    input logic                    apply_valid,
    input logic [             3:0] apply_channel,
    input logic [NUM_CHANNELS-1:0] channel_enable,
    input logic [NUM_CHANNELS-1:0] channel_acquiring,
    input logic [NUM_CHANNELS-1:0] pilot_waiting,
    input logic [             2:0] state         [NUM_RETENTION],
    input logic [             3:0] owner         [NUM_RETENTION],
    input logic [NUM_RETENTION-1:0] pass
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

  localparam logic [2:0] STATE_FREE = 3'd0;
  localparam logic [2:0] STATE_RESERVED = 3'd1;
  localparam logic [2:0] STATE_COPY = 3'd2;
  localparam logic [2:0] STATE_PENDING = 3'd3;
  localparam logic [2:0] STATE_RUNNING = 3'd4;
  localparam logic [2:0] STATE_HOLD = 3'd5;

  assert property (@(posedge clk) disable iff (off) grant_valid |-> grant_request_valid)
  else $error("grant without a request");

  assert property (@(posedge clk) disable iff (off) grant_valid |-> !retention_owned[grant_buffer])
  else $error("grant of an owned buffer");

  assert property (@(posedge clk) disable iff (off) grant_valid |=> retention_owned[$past(
      grant_buffer
  )] && (retention_owner[$past(
      grant_buffer
  )*4+:4] == $past(
      grant_request_channel
  )))
  else $error("granted buffer not owned by the requester");

  assert property (@(posedge clk) disable iff (off)
      analysis_dispatch_valid |-> pending[analysis_dispatch_buffer])
  else $error("analysis dispatch without a pending pass");

  assert property (@(posedge clk) disable iff (off) grant_valid |=> !acq_skipped_valid)
  else $error("grant and skip for one request");

  // A buffer leaves its owner only by a release or with the estimator idle
  for (genvar buffer = 0; buffer < NUM_RETENTION; buffer++) begin : g_buffer
    assert property (@(posedge clk) disable iff (off)
        retention_aborted[buffer] |-> retention_owned[buffer])
    else $error("aborted flag on a buffer that nobody owns");

    assert property (@(posedge clk) disable iff (off)
        retention_aborted[buffer] && $past(retention_owned[buffer]) |-> $past(
        retention_aborted[buffer]
    ) || (apply_valid && (apply_channel == retention_owner[buffer*4+:4])) ||
        !channel_enable[retention_owner[buffer*4+:4]])
    else $error("aborted flag without an abort");

    // A reservation never outlives a holder that can't take it
    wire [2:0] buffer_state = state[buffer];
    wire [3:0] holder = owner[buffer];
    wire reserved = (buffer_state == STATE_RESERVED);

    assert property (@(posedge clk) disable iff (off)
        reserved && (pilot_waiting[holder] || !channel_enable[holder] ||
        !channel_acquiring[holder] || (apply_valid && (apply_channel == holder))) |=>
        !(reserved && (holder == $past(
        holder
    ))))
    else $error("buffer still reserved for a channel that can't use it");

    assert property (@(posedge clk) disable iff (off)
        retention_owned[buffer] ##1 !retention_owned[buffer] |->
        $past(
        buffer_release_valid && (buffer_release_buffer == buffer)
    ) || !$past(
        estimator_busy[buffer]
    ))
    else $error("buffer freed while the estimator reads it");
  end

  // Buffer states seen on any buffer
  logic [5:0] state_seen;
  logic       odd_pending_seen;
  logic       odd_running_seen;
  logic       aborted_hold_seen;
  logic       reserved_grant;

  always_comb begin
    state_seen        = '0;
    odd_pending_seen  = 1'b0;
    odd_running_seen  = 1'b0;
    aborted_hold_seen = 1'b0;
    for (int buffer = 0; buffer < NUM_RETENTION; buffer++) begin
      if (state[buffer] <= STATE_HOLD) begin
        state_seen[state[buffer]] = 1'b1;
      end
      odd_pending_seen = odd_pending_seen || (state[buffer] == STATE_PENDING && pass[buffer]);
      odd_running_seen = odd_running_seen || (state[buffer] == STATE_RUNNING && pass[buffer]);
      aborted_hold_seen = aborted_hold_seen ||
          (state[buffer] == STATE_HOLD && retention_aborted[buffer] && estimator_busy[buffer]);
    end
    reserved_grant = grant_valid && state[grant_buffer] == STATE_RESERVED;
  end

  cover_buffer_free :
  cover property (@(posedge clk) disable iff (off) state_seen[STATE_FREE]);
  cover_buffer_reserved :
  cover property (@(posedge clk) disable iff (off) state_seen[STATE_RESERVED]);
  cover_buffer_copy :
  cover property (@(posedge clk) disable iff (off) state_seen[STATE_COPY]);
  cover_buffer_pending :
  cover property (@(posedge clk) disable iff (off) state_seen[STATE_PENDING]);
  cover_buffer_running :
  cover property (@(posedge clk) disable iff (off) state_seen[STATE_RUNNING]);
  cover_buffer_hold :
  cover property (@(posedge clk) disable iff (off) state_seen[STATE_HOLD]);
  cover_buffer_odd_pending :
  cover property (@(posedge clk) disable iff (off) odd_pending_seen);
  cover_buffer_odd_running :
  cover property (@(posedge clk) disable iff (off) odd_running_seen);
  cover_buffer_aborted_draining :
  cover property (@(posedge clk) disable iff (off) aborted_hold_seen);

  // Every buffer held, a skip while they are, and the reservation hand-over
  cover_all_buffers_held :
  cover property (@(posedge clk) disable iff (off) &retention_owned);
  cover_skip_all_held :
  cover property (@(posedge clk) disable iff (off) acq_skipped_valid && (&retention_owned));
  cover_reservation_handover :
  cover property (@(posedge clk) disable iff (off) reserved_grant);
  cover_reservation_dropped :
  cover property (@(posedge clk) disable iff (off)
      state_seen[STATE_RESERVED] && !reserved_grant ##1 !state_seen[STATE_RESERVED]);

endmodule

bind mcf_retention_owner mcf_retention_owner_checker #(
    .NUM_CHANNELS (NUM_CHANNELS),
    .NUM_RETENTION(NUM_RETENTION)
) u_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .grant_request_valid     (grant_request_valid),
    .grant_request_channel   (grant_request_channel),
    .grant_valid             (grant_valid),
    .grant_buffer            (grant_buffer),
    .analysis_dispatch_valid (analysis_dispatch_valid),
    .analysis_dispatch_buffer(analysis_dispatch_buffer),
    .pending                 (pending),
    .retention_owned         (retention_owned),
    .retention_owner         (retention_owner),
    .estimator_busy          (estimator_busy),
    .buffer_release_valid    (buffer_release_valid),
    .buffer_release_buffer   (buffer_release_buffer),
    .acq_skipped_valid       (acq_skipped_valid),
    .acq_aborted_valid       (acq_aborted_valid),
    .retention_aborted       (retention_aborted),
    .apply_valid             (apply_valid),
    .apply_channel           (apply_channel),
    .channel_enable          (channel_enable),
    .channel_acquiring       (channel_acquiring),
    .pilot_waiting           (pilot_waiting),
    .state                   (state_reg),
    .owner                   (owner_reg),
    .pass                    (pass_reg)
);
