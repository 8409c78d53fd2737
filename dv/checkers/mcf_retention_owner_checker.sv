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
    input logic [NUM_RETENTION-1:0] pass,
    input logic [             15:0] age           [NUM_RETENTION],
    input logic [             15:0] reserve_timeout,
    input logic                     copy_done_valid,
    input logic [              1:0] copy_done_buffer,
    input logic                     analysis_end_valid,
    input logic [              1:0] analysis_end_buffer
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

  grant_of_free_buffer :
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
    aborted_while_owned :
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

    reservation_dropped_when_unusable :
    assert property (@(posedge clk) disable iff (off)
        reserved && (pilot_waiting[holder] || !channel_enable[holder] ||
        !channel_acquiring[holder] || (apply_valid && (apply_channel == holder))) |=>
        !(reserved && (holder == $past(
        holder
    ))))
    else $error("buffer still reserved for a channel that can't use it");

    freed_by_release_or_idle :
    assert property (@(posedge clk) disable iff (off)
        retention_owned[buffer] ##1 !retention_owned[buffer] |->
        $past(
        buffer_release_valid && (buffer_release_buffer == buffer)
    ) || !$past(
        estimator_busy[buffer]
    ))
    else $error("buffer freed while the estimator reads it");
  end

  // Twins of the ownership proof: jobs in flight belong to the owner, and the
  // bookkeeping of the proof matches the buffer states
  logic [NUM_RETENTION-1:0] copy_flight;
  logic [NUM_RETENTION-1:0] analysis_flight;
  logic [              3:0] job_channel    [NUM_RETENTION];

  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < NUM_RETENTION; buffer++) begin
      if (!rst_n) begin
        copy_flight[buffer]     <= 1'b0;
        analysis_flight[buffer] <= 1'b0;
      end else begin
        if (grant_valid && (grant_buffer == buffer)) begin
          copy_flight[buffer] <= 1'b1;
          job_channel[buffer] <= grant_request_channel;
        end else if (copy_done_valid && (copy_done_buffer == buffer)) begin
          copy_flight[buffer] <= 1'b0;
        end
        if (analysis_dispatch_valid && (analysis_dispatch_buffer == buffer)) begin
          analysis_flight[buffer] <= 1'b1;
        end else if (analysis_end_valid && (analysis_end_buffer == buffer)) begin
          analysis_flight[buffer] <= 1'b0;
        end
      end
    end
  end

  for (genvar buffer = 0; buffer < NUM_RETENTION; buffer++) begin : g_twin
    wire [3:0] buffer_owner = retention_owner[buffer*4+:4];

    owner_in_range :
    assert property (@(posedge clk) disable iff (off)
        retention_owned[buffer] |-> int'(buffer_owner) < NUM_CHANNELS)
    else $error("buffer owned by a channel out of range");

    jobs_of_owner :
    assert property (@(posedge clk) disable iff (off)
        copy_flight[buffer] || analysis_flight[buffer] || pending[buffer] |->
        retention_owned[buffer] && (buffer_owner == job_channel[buffer]))
    else $error("job of buffer %0d without its owner", buffer);

    one_job_per_buffer :
    assert property (@(posedge clk) disable iff (off)
        !(copy_flight[buffer] && analysis_flight[buffer]) &&
        !(pending[buffer] && (copy_flight[buffer] || analysis_flight[buffer])))
    else $error("two jobs of buffer %0d at once", buffer);

    state_matches_jobs :
    assert property (@(posedge clk) disable iff (off)
        copy_flight[buffer] == (state[buffer] == STATE_COPY) &&
        analysis_flight[buffer] == (state[buffer] == STATE_RUNNING) && state[buffer] <= STATE_HOLD)
    else $error("buffer %0d state differs from its jobs", buffer);

    reserved_owner_in_range :
    assert property (@(posedge clk) disable iff (off)
        state[buffer] == STATE_RESERVED |-> int'(owner[buffer]) < NUM_CHANNELS)
    else $error("buffer reserved for a channel out of range");

    // A reservation also ends once its holder has waited reserve_timeout periods
    logic [3:0] holder_before;

    always_ff @(posedge clk) begin
      holder_before <= owner[buffer];
    end

    reservation_timeout :
    assert property (@(posedge clk) disable iff (off)
        state[buffer] == STATE_RESERVED && age[buffer] >= reserve_timeout |=>
        !(state[buffer] == STATE_RESERVED && owner[buffer] == holder_before))
    else $error("reservation of buffer %0d outlived its timeout", buffer);
  end

  // Buffer states seen on any buffer. Cover points sample registered flags, because a
  // local net of a bound checker is sampled after the clock edge's updates in this simulator.
  logic [5:0] state_seen;
  logic       odd_pending_seen;
  logic       odd_running_seen;
  logic       aborted_hold_seen;
  logic       reserved_grant;
  logic       all_held;
  logic       skip_all_held;
  logic       reserve_dropped;

  always_ff @(posedge clk) begin
    state_seen        <= '0;
    odd_pending_seen  <= 1'b0;
    odd_running_seen  <= 1'b0;
    aborted_hold_seen <= 1'b0;
    reserve_dropped   <= 1'b0;
    for (int buffer = 0; buffer < NUM_RETENTION; buffer++) begin
      if (state[buffer] <= STATE_HOLD) begin
        state_seen[state[buffer]] <= 1'b1;
      end
      if (state[buffer] == STATE_PENDING && pass[buffer]) begin
        odd_pending_seen <= 1'b1;
      end
      if (state[buffer] == STATE_RUNNING && pass[buffer]) begin
        odd_running_seen <= 1'b1;
      end
      if (state[buffer] == STATE_HOLD && retention_aborted[buffer] && estimator_busy[buffer]) begin
        aborted_hold_seen <= 1'b1;
      end
    end
    reserved_grant <= grant_valid && state[grant_buffer] == STATE_RESERVED;
    all_held       <= &retention_owned;
    skip_all_held  <= acq_skipped_valid && (&retention_owned);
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
  cover property (@(posedge clk) disable iff (off) all_held);
  cover_skip_all_held :
  cover property (@(posedge clk) disable iff (off) skip_all_held);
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
    .pass                    (pass_reg),
    .age                     (age_reg),
    .reserve_timeout         (reserve_timeout),
    .copy_done_valid         (copy_done_valid),
    .copy_done_buffer        (copy_done_buffer),
    .analysis_end_valid      (analysis_end_valid),
    .analysis_end_buffer     (analysis_end_buffer)
);
