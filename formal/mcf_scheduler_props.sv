// Formal harnesses of the scheduler, its retention ownership and its job queues
`include "mcf_defs.vh"

// Retention ownership against an environment that ends only jobs it started
module mcf_retention_owner_props #(
    parameter NUM_CHANNELS  = 3,
    parameter NUM_RETENTION = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [             23:0] time_now,
    input logic [             15:0] reserve_timeout,
    input logic                     symbol_valid,
    input logic [              3:0] symbol_channel,
    input logic [             17:0] symbol_period,
    input logic [ NUM_CHANNELS-1:0] pilot_waiting,
    input logic                     grant_request_valid,
    input logic [              3:0] grant_request_channel,
    input logic                     analysis_dispatch_valid,
    input logic [              1:0] analysis_dispatch_buffer,
    input logic                     copy_done_valid,
    input logic [              1:0] copy_done_buffer,
    input logic                     analysis_end_valid,
    input logic [              1:0] analysis_end_buffer,
    input logic                     odd_request_valid,
    input logic [              1:0] odd_request_buffer,
    input logic                     buffer_release_valid,
    input logic [              1:0] buffer_release_buffer,
    input logic [NUM_RETENTION-1:0] estimator_busy,
    input logic                     apply_valid,
    input logic [              3:0] apply_channel,
    input logic [ NUM_CHANNELS-1:0] channel_enable,
    input logic [ NUM_CHANNELS-1:0] channel_acquiring
);

  logic                        grant_valid;
  logic [                 1:0] grant_buffer;
  logic [   NUM_RETENTION-1:0] pending;
  logic [   NUM_RETENTION-1:0] pending_pass;
  logic [NUM_RETENTION*24-1:0] pending_deadline;
  logic [   NUM_RETENTION-1:0] owned;
  logic [ NUM_RETENTION*4-1:0] owner;
  logic [   NUM_RETENTION-1:0] aborted;
  logic                        analysis_done_valid;
  logic [                 1:0] analysis_done_buffer;
  logic                        analysis_done_pass;
  logic [                 3:0] analysis_done_channel;
  logic                        acq_skipped_valid;
  logic [                 3:0] acq_skipped_channel;
  logic                        acq_aborted_valid;
  logic [                 3:0] acq_aborted_channel;

  mcf_retention_owner #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .NUM_RETENTION(NUM_RETENTION)
  ) u_owner (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .time_now                (time_now),
      .reserve_timeout         (reserve_timeout),
      .symbol_valid            (symbol_valid),
      .symbol_channel          (symbol_channel),
      .symbol_period           (symbol_period),
      .pilot_waiting           (pilot_waiting),
      .grant_request_valid     (grant_request_valid),
      .grant_request_channel   (grant_request_channel),
      .grant_valid             (grant_valid),
      .grant_buffer            (grant_buffer),
      .analysis_dispatch_valid (analysis_dispatch_valid),
      .analysis_dispatch_buffer(analysis_dispatch_buffer),
      .copy_done_valid         (copy_done_valid),
      .copy_done_buffer        (copy_done_buffer),
      .analysis_end_valid      (analysis_end_valid),
      .analysis_end_buffer     (analysis_end_buffer),
      .odd_request_valid       (odd_request_valid),
      .odd_request_buffer      (odd_request_buffer),
      .buffer_release_valid    (buffer_release_valid),
      .buffer_release_buffer   (buffer_release_buffer),
      .estimator_busy          (estimator_busy),
      .apply_valid             (apply_valid),
      .apply_channel           (apply_channel),
      .channel_enable          (channel_enable),
      .channel_acquiring       (channel_acquiring),
      .pending                 (pending),
      .pending_pass            (pending_pass),
      .pending_deadline        (pending_deadline),
      .retention_owned         (owned),
      .retention_owner         (owner),
      .retention_aborted       (aborted),
      .analysis_done_valid     (analysis_done_valid),
      .analysis_done_buffer    (analysis_done_buffer),
      .analysis_done_pass      (analysis_done_pass),
      .analysis_done_channel   (analysis_done_channel),
      .acq_skipped_valid       (acq_skipped_valid),
      .acq_skipped_channel     (acq_skipped_channel),
      .acq_aborted_valid       (acq_aborted_valid),
      .acq_aborted_channel     (acq_aborted_channel)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // Environment: ids in range, and only started jobs end
  logic [NUM_RETENTION-1:0] copy_flight;
  logic [NUM_RETENTION-1:0] analysis_flight;
  logic [              3:0] job_channel     [NUM_RETENTION];

  always @(*) begin
    if (!started) assume (!rst_n);
    assume (grant_request_channel < NUM_CHANNELS);
    assume (apply_channel < NUM_CHANNELS);
    assume (symbol_channel < NUM_CHANNELS);
    assume (analysis_dispatch_buffer < NUM_RETENTION);
    assume (copy_done_buffer < NUM_RETENTION);
    assume (analysis_end_buffer < NUM_RETENTION);
    assume (odd_request_buffer < NUM_RETENTION);
    assume (buffer_release_buffer < NUM_RETENTION);
    if (analysis_dispatch_valid) assume (pending[analysis_dispatch_buffer]);
    if (copy_done_valid) assume (copy_flight[copy_done_buffer]);
    if (analysis_end_valid) assume (analysis_flight[analysis_end_buffer]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_flight     <= '0;
      analysis_flight <= '0;
    end else begin
      for (int buffer = 0; buffer < NUM_RETENTION; buffer++) begin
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

  // Ownership properties
  always @(*) begin
    if (started && rst_n) begin
      for (int first = 0; first < NUM_RETENTION; first++) begin
        for (int second = first + 1; second < NUM_RETENTION; second++) begin
          assert (!(owned[first] && owned[second] && (owner[first*4+:4] == owner[second*4+:4])));
        end
        assert (!owned[first] || (owner[first*4+:4] < NUM_CHANNELS));
        assert (!copy_flight[first] || (owned[first] && (owner[first*4+:4] == job_channel[first])));
        assert (!analysis_flight[first] ||
                (owned[first] && (owner[first*4+:4] == job_channel[first])));
        assert (!pending[first] || (owned[first] && (owner[first*4+:4] == job_channel[first])));
        assert (!(copy_flight[first] && analysis_flight[first]));
        assert (!(pending[first] && (copy_flight[first] || analysis_flight[first])));

        // Bookkeeping matches the buffer states, which makes the proof inductive
        assert (copy_flight[first] == (u_owner.state_reg[first] == 3'd2));
        assert (analysis_flight[first] == (u_owner.state_reg[first] == 3'd4));
        assert (u_owner.state_reg[first] <= 3'd5);
        assert (!owned[first] || (job_channel[first] == owner[first*4+:4]));
        assert ((u_owner.state_reg[first] != 3'd1) || (owner[first*4+:4] < NUM_CHANNELS));

        // An aborted attempt keeps its buffer until it is drained
        assert (!aborted[first] || owned[first]);
      end
      if (grant_valid) begin
        assert (grant_buffer < NUM_RETENTION);
        assert (!owned[grant_buffer]);
      end
    end
  end

  // A buffer is freed only by its release or once the estimator let go of it
  logic [NUM_RETENTION-1:0] owned_before;
  logic [NUM_RETENTION-1:0] busy_before;
  logic [NUM_RETENTION-1:0] released_before;
  logic rst_before;

  always @(posedge clk) begin
    owned_before <= owned;
    busy_before  <= estimator_busy;
    rst_before   <= rst_n;
    for (int buffer = 0; buffer < NUM_RETENTION; buffer++) begin
      released_before[buffer] <= buffer_release_valid && (buffer_release_buffer == buffer);
    end
  end

  always @(*) begin
    if (started && rst_n && rst_before) begin
      for (int buffer = 0; buffer < NUM_RETENTION; buffer++) begin
        if (owned_before[buffer] && !owned[buffer]) begin
          assert (released_before[buffer] || !busy_before[buffer]);
        end
      end
    end
  end

  // A reservation ends in the cycle after its holder can't use it or ran out of periods
  logic [NUM_RETENTION-1:0] unusable_before;
  logic [              3:0] holder_before   [NUM_RETENTION];

  always @(posedge clk) begin
    for (int buffer = 0; buffer < NUM_RETENTION; buffer++) begin
      unusable_before[buffer] <= (u_owner.state_reg[buffer] == 3'd1) &&
          (pilot_waiting[owner[buffer*4+:4]] || !channel_enable[owner[buffer*4+:4]] ||
           !channel_acquiring[owner[buffer*4+:4]] ||
           (apply_valid && (apply_channel == owner[buffer*4+:4])) ||
           (u_owner.age_reg[buffer] >= reserve_timeout));
      holder_before[buffer] <= owner[buffer*4+:4];
    end
  end

  always @(*) begin
    if (started && rst_n && rst_before) begin
      for (int buffer = 0; buffer < NUM_RETENTION; buffer++) begin
        if (unusable_before[buffer]) begin
          assert (!((u_owner.state_reg[buffer] == 3'd1) &&
                    (owner[buffer*4+:4] == holder_before[buffer])));
        end
      end
    end
  end

endmodule

// Job queues against numbered descriptors, pushed only when there is room
module mcf_job_queue_props #(
    parameter NUM_CHANNELS = 3,
    parameter WIDTH        = 8
) (
    input logic clk,
    input logic rst_n,

    input logic             push_valid,
    input logic [      3:0] push_channel,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_valid,
    input logic [      3:0] pop_channel
);

  logic [      NUM_CHANNELS-1:0] head_valid;
  logic [NUM_CHANNELS*WIDTH-1:0] head_data;
  logic [      NUM_CHANNELS-1:0] queue_occupied;
  logic [      NUM_CHANNELS-1:0] queue_full;

  mcf_job_queue #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .WIDTH       (WIDTH)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (push_valid),
      .push_channel  (push_channel),
      .push_data     (push_data),
      .pop_valid     (pop_valid),
      .pop_channel   (pop_channel),
      .head_valid    (head_valid),
      .head_data     (head_data),
      .queue_occupied(queue_occupied),
      .queue_full    (queue_full)
  );

  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // Descriptors carry their per-channel number, the scheduler pops only valid heads
  logic [WIDTH-1:0] posted[NUM_CHANNELS];
  logic [WIDTH-1:0] taken [NUM_CHANNELS];

  always @(*) begin
    if (!started) assume (!rst_n);
    assume (push_channel < NUM_CHANNELS);
    assume (pop_channel < NUM_CHANNELS);
    if (push_valid) begin
      assume (!queue_full[push_channel]);
      assume (push_data == posted[push_channel]);
    end
    if (pop_valid) assume (head_valid[pop_channel]);
  end

  always @(posedge clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (!rst_n) begin
        posted[channel] <= '0;
        taken[channel]  <= '0;
      end else begin
        if (push_valid && (push_channel == channel)) posted[channel] <= posted[channel] + 1'b1;
        if (pop_valid && (pop_channel == channel)) taken[channel] <= taken[channel] + 1'b1;
      end
    end
  end

  // No descriptor lost, duplicated or reordered
  always @(*) begin
    if (started && rst_n) begin
      if (pop_valid) assert (head_data[pop_channel*WIDTH+:WIDTH] == taken[pop_channel]);
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        assert (WIDTH'(u_queue.count_reg[channel]) == WIDTH'(posted[channel] - taken[channel]));
        assert (u_queue.count_reg[channel] <= 5'd16);
        assert (queue_full[channel] == (u_queue.count_reg[channel] == 5'd16));
        assert (queue_occupied[channel] == (posted[channel] != taken[channel]));
        assert (!head_valid[channel] || (u_queue.count_reg[channel] != 5'd0));
        assert (!head_valid[channel] || (head_data[channel*WIDTH+:WIDTH] == taken[channel]));

        // A missing head is always being refilled, so it returns in the next cycle
        if (!head_valid[channel] && (u_queue.count_reg[channel] != 5'd0)) begin
          assert (u_queue.refill_valid_reg && (u_queue.refill_channel_reg == channel));
        end
        if (u_queue.refill_valid_reg && (u_queue.refill_channel_reg == channel)) begin
          assert (!head_valid[channel] && (u_queue.count_reg[channel] != 5'd0));
          assert (u_queue.ram_read_data == taken[channel]);
        end

        // Every queued entry sits in the RAM in order
        assert (u_queue.write_pointer_reg[channel] ==
                4'(u_queue.read_pointer_reg[channel] + u_queue.count_reg[channel]));
        for (int entry = 0; entry < 16; entry++) begin
          if (entry < u_queue.count_reg[channel]) begin
            assert (u_queue.u_entries.g_flops.storage[channel*16+4'(u_queue.read_pointer_reg[channel]+entry)]
                    == WIDTH'(taken[channel] + entry));
          end
        end
      end
    end
  end

endmodule

// Whole scheduler at three channels, two buffers and jobs of 8 to 64 words
module mcf_scheduler_props #(
    parameter NUM_CHANNELS   = 3,
    parameter NUM_RETENTION  = 2,
    parameter INPUT_WORDS    = 1024,
    parameter MIN_HALF_WORDS = 8,
    parameter REORDER_WORDS  = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                     symbol_valid,
    input logic [  `MCF_DESC_W-1:0] symbol_descriptor,
    input logic                     s_axis_credit_tvalid,
    input logic [              7:0] s_axis_credit_tdata,
    input logic [              3:0] s_axis_credit_tdest,
    input logic                     credit_load_valid,
    input logic [              3:0] credit_load_channel,
    input logic [              7:0] credit_load_value,
    input logic                     credit_add_valid,
    input logic [              3:0] credit_add_channel,
    input logic [              8:0] credit_add_value,
    input logic                     apply_valid,
    input logic [              3:0] apply_channel,
    input logic [ NUM_CHANNELS-1:0] channel_enable,
    input logic [ NUM_CHANNELS-1:0] channel_acquiring,
    input logic [             15:0] reserve_timeout,
    input logic [             63:0] memory_read_data,
    input logic                     chain_write_valid,
    input logic [              8:0] chain_write_granule,
    input logic [              8:0] chain_write_next,
    input logic [             79:0] retention_read_data,
    input logic                     reorder_release_valid,
    input logic                     result_request,
    input logic [              1:0] result_buffer,
    input logic                     odd_request_valid,
    input logic [              1:0] odd_request_buffer,
    input logic                     buffer_release_valid,
    input logic [              1:0] buffer_release_buffer,
    input logic [NUM_RETENTION-1:0] estimator_busy
);

  localparam CANDIDATES = NUM_CHANNELS + NUM_RETENTION;
  localparam LEVELS = $clog2(CANDIDATES);
  localparam IDLE_BOUND = LEVELS + 8;

  logic [               23:0] time_now;
  logic [   NUM_CHANNELS-1:0] queue_full;
  logic                       s_axis_credit_tready;
  logic [ NUM_CHANNELS*8-1:0] credit_count;
  logic                       memory_read_valid;
  logic [               15:0] memory_read_address;
  logic                       release_valid;
  logic [                3:0] release_channel;
  logic                       release_slot;
  logic [                3:0] release_granules;
  logic                       retention_read_valid;
  logic [                1:0] retention_read_buffer;
  logic [               10:0] retention_read_address;
  logic                       feed_valid;
  logic                       feed_first;
  logic                       feed_last;
  logic [               10:0] feed_index;
  logic [               71:0] feed_data;
  logic [              128:0] feed_job;
  logic                       result_valid;
  logic                       result_last;
  logic [              128:0] result_job;
  logic                       analysis_done_valid;
  logic [                1:0] analysis_done_buffer;
  logic                       analysis_done_pass;
  logic [                3:0] analysis_done_channel;
  logic [  NUM_RETENTION-1:0] retention_owned;
  logic [NUM_RETENTION*4-1:0] retention_owner;
  logic [  NUM_RETENTION-1:0] retention_aborted;
  logic                       credit_overflow_valid;
  logic [                3:0] credit_overflow_channel;
  logic                       acq_skipped_valid;
  logic [                3:0] acq_skipped_channel;
  logic                       acq_aborted_valid;
  logic [                3:0] acq_aborted_channel;
  logic                       perf_busy;
  logic                       perf_ready;

  mcf_scheduler #(
      .NUM_CHANNELS  (NUM_CHANNELS),
      .INPUT_WORDS   (INPUT_WORDS),
      .NUM_RETENTION (NUM_RETENTION),
      .MIN_HALF_WORDS(MIN_HALF_WORDS),
      .REORDER_WORDS (REORDER_WORDS)
  ) u_scheduler (
      .*
  );

  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // Job fields
  wire [3:0] feed_channel = feed_job[`MCF_JOB_CHANNEL];
  wire feed_analysis = feed_job[`MCF_JOB_KIND];
  wire feed_copy = feed_job[`MCF_JOB_COPY];
  wire [1:0] feed_buffer = feed_job[`MCF_JOB_BUFFER];
  wire [10:0] feed_half = 11'(MIN_HALF_WORDS) << feed_job[`MCF_JOB_SIZE];

  // Environment bookkeeping
  logic [15:0] posted[NUM_CHANNELS];
  logic [15:0] taken[NUM_CHANNELS];
  logic [12:0] outstanding;
  logic [NUM_RETENTION-1:0] flight;
  logic [NUM_RETENTION-1:0] flight_done;
  logic [128:0] flight_job[NUM_RETENTION];

  wire [3:0] symbol_channel = symbol_descriptor[`MCF_DESC_CHANNEL];

  always @(*) begin
    if (!started) assume (!rst_n);
    assume (symbol_channel < NUM_CHANNELS);
    assume (s_axis_credit_tdest < NUM_CHANNELS);
    assume (credit_load_channel < NUM_CHANNELS);
    assume (credit_add_channel < NUM_CHANNELS);
    assume (apply_channel < NUM_CHANNELS);
    assume (result_buffer < NUM_RETENTION);
    assume (odd_request_buffer < NUM_RETENTION);
    assume (buffer_release_buffer < NUM_RETENTION);
    if (symbol_valid) begin
      assume (!queue_full[symbol_channel]);
      assume (symbol_descriptor[`MCF_DESC_SYMBOL] == posted[symbol_channel]);
    end
    if (reorder_release_valid) assume (outstanding != 13'd0);
  end

  // The FFT ends a copy or analysis job only after its last feed word
  assign result_valid = result_request && flight[result_buffer] && flight_done[result_buffer];
  assign result_last  = result_valid;
  assign result_job   = flight_job[result_buffer];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        posted[channel] <= '0;
        taken[channel]  <= '0;
      end
      outstanding <= '0;
      flight      <= '0;
      flight_done <= '0;
    end else begin
      if (symbol_valid) posted[symbol_channel] <= posted[symbol_channel] + 1'b1;
      if (feed_first && !feed_analysis) taken[feed_channel] <= taken[feed_channel] + 1'b1;
      outstanding <= outstanding +
          (u_scheduler.commit_record ? {2'd0, u_scheduler.commit_half} : 13'd0) -
          {12'd0, reorder_release_valid};
      for (int buffer = 0; buffer < NUM_RETENTION; buffer++) begin
        if (feed_first && (feed_analysis || feed_copy) && (feed_buffer == buffer)) begin
          flight[buffer]      <= 1'b1;
          flight_done[buffer] <= 1'b0;
          flight_job[buffer]  <= feed_job;
        end else if (result_valid && (result_buffer == buffer)) begin
          flight[buffer] <= 1'b0;
        end else if (feed_last && flight[buffer] && (feed_job == flight_job[buffer])) begin
          flight_done[buffer] <= 1'b1;
        end
      end
    end
  end

  // Reference credit count
  logic [7:0] credit_model[NUM_CHANNELS];

  function automatic logic [7:0] limited(input logic signed [11:0] total);
    if (total < 0) limited = 8'd0;
    else if (total > 255) limited = 8'd255;
    else limited = total[7:0];
  endfunction

  always @(posedge clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      logic signed [11:0] total;
      total = 12'(signed'({1'b0, credit_model[channel]}));
      if (credit_load_valid && (credit_load_channel == channel)) begin
        total = 12'(signed'({1'b0, credit_load_value}));
      end else begin
        if (credit_add_valid && (credit_add_channel == channel)) begin
          total = total + 12'(signed'(credit_add_value));
        end
        if (u_scheduler.commit_record && (u_scheduler.commit_channel == channel)) begin
          total = total - 12'sd1;
        end
      end
      if (s_axis_credit_tvalid && (s_axis_credit_tdest == channel)) begin
        total = total + 12'(signed'({1'b0, s_axis_credit_tdata}));
      end
      credit_model[channel] <= rst_n ? limited(total) : 8'd0;
    end
  end

  // Bounded wait: the FFT idles at most IDLE_BOUND cycles while a job is eligible. A host
  // load of zero or a negative add can take away the winner at its commit, so the bound is
  // counted from the last such write.
  logic [7:0] idle_count;
  wire withdraw = (credit_load_valid && (credit_load_value == 8'd0)) ||
      (credit_add_valid && credit_add_value[8]);

  always @(posedge clk) begin
    if (!rst_n || withdraw) begin
      idle_count <= '0;
    end else if ((|u_scheduler.leaf_valid_reg) && !feed_valid && !u_scheduler.next_valid_reg) begin
      idle_count <= idle_count + 1'b1;
    end else begin
      idle_count <= '0;
    end
  end

  // Feed length
  logic        feeding;
  logic [10:0] feed_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      feeding    <= 1'b0;
      feed_count <= '0;
    end else if (feed_valid) begin
      feeding    <= !feed_last;
      feed_count <= feed_last ? 11'd0 : feed_count + 1'b1;
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      // Exclusive ownership and use of buffers by their owner only
      for (int first = 0; first < NUM_RETENTION; first++) begin
        for (int second = first + 1; second < NUM_RETENTION; second++) begin
          assert (!(retention_owned[first] && retention_owned[second] &&
                    (retention_owner[first*4+:4] == retention_owner[second*4+:4])));
        end
        if (flight[first]) begin
          assert (retention_owned[first] &&
                  (retention_owner[first*4+:4] == flight_job[first][`MCF_JOB_CHANNEL]));
        end
      end
      if (retention_read_valid) begin
        assert (retention_owned[retention_read_buffer] &&
                (retention_owner[retention_read_buffer*4+:4] ==
                 u_scheduler.u_feeder.job_reg[`MCF_JOB_CHANNEL]));
      end
      if (feed_first && (feed_analysis || feed_copy)) begin
        assert (retention_owned[feed_buffer] &&
                (retention_owner[feed_buffer*4+:4] == feed_channel));
      end

      // Every posted record dispatched once, in order
      if (feed_first && !feed_analysis) begin
        assert (feed_channel < NUM_CHANNELS);
        assert (posted[feed_channel] != taken[feed_channel]);
        assert (feed_job[`MCF_JOB_SYMBOL] == taken[feed_channel]);
      end

      // Bounded wait
      assert (idle_count <= IDLE_BOUND);

      // Credits and reorder space
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        assert (credit_count[channel*8+:8] == credit_model[channel]);
      end
      if (u_scheduler.commit_record) begin
        assert (credit_count[u_scheduler.commit_channel*8+:8] != 8'd0);
        assert (u_scheduler.reorder_free_reg >= {2'd0, u_scheduler.commit_half});
      end
      assert (u_scheduler.reorder_free_reg <= REORDER_WORDS);

      // Feed handshake
      if (feed_first || feed_last) assert (feed_valid);
      if (feeding) assert (feed_valid && !feed_first);
      if (feed_valid && !feeding) assert (feed_first);
      if (feed_valid) assert (feed_last == (feed_count == feed_half - 1'b1));
    end
  end

endmodule

// Bounded wait and feed of the whole scheduler, one property group per task
module mcf_scheduler_wait_props #(
    parameter NUM_CHANNELS   = 3,
    parameter NUM_RETENTION  = 2,
    parameter INPUT_WORDS    = 1024,
    parameter MIN_HALF_WORDS = 8,
    parameter REORDER_WORDS  = 64,

    // Property groups
    parameter CHECK_FEED      = 0,
    parameter CHECK_WAIT      = 0,
    parameter CHECK_BASE_WAIT = 0
) (
    input logic clk,
    input logic rst_n,

    input logic                     symbol_valid,
    input logic [  `MCF_DESC_W-1:0] symbol_descriptor,
    input logic                     s_axis_credit_tvalid,
    input logic [              7:0] s_axis_credit_tdata,
    input logic [              3:0] s_axis_credit_tdest,
    input logic                     credit_load_valid,
    input logic [              3:0] credit_load_channel,
    input logic [              7:0] credit_load_value,
    input logic                     credit_add_valid,
    input logic [              3:0] credit_add_channel,
    input logic [              8:0] credit_add_value,
    input logic                     apply_valid,
    input logic [              3:0] apply_channel,
    input logic [ NUM_CHANNELS-1:0] channel_enable,
    input logic [ NUM_CHANNELS-1:0] channel_acquiring,
    input logic [             15:0] reserve_timeout,
    input logic [             63:0] memory_read_data,
    input logic                     chain_write_valid,
    input logic [              8:0] chain_write_granule,
    input logic [              8:0] chain_write_next,
    input logic [             79:0] retention_read_data,
    input logic                     reorder_release_valid,
    input logic                     result_request,
    input logic [              1:0] result_buffer,
    input logic                     odd_request_valid,
    input logic [              1:0] odd_request_buffer,
    input logic                     buffer_release_valid,
    input logic [              1:0] buffer_release_buffer,
    input logic [NUM_RETENTION-1:0] estimator_busy
);

  localparam CANDIDATES = NUM_CHANNELS + NUM_RETENTION;
  localparam LEVELS = $clog2(CANDIDATES);
  localparam SETTLE = LEVELS + 3;
  localparam IDLE_BOUND = LEVELS + 8;
  localparam LATENCY = `MCF_INPUT_MEMORY_LATENCY;

  // Each analysis candidate that an abort withdraws can cost one more tree pass
  localparam ABORT_IDLE_BOUND = IDLE_BOUND + NUM_RETENTION * (LEVELS + 1);

  logic [               23:0] time_now;
  logic [   NUM_CHANNELS-1:0] queue_full;
  logic                       s_axis_credit_tready;
  logic [ NUM_CHANNELS*8-1:0] credit_count;
  logic                       memory_read_valid;
  logic [               15:0] memory_read_address;
  logic                       release_valid;
  logic [                3:0] release_channel;
  logic                       release_slot;
  logic [                3:0] release_granules;
  logic                       retention_read_valid;
  logic [                1:0] retention_read_buffer;
  logic [               10:0] retention_read_address;
  logic                       feed_valid;
  logic                       feed_first;
  logic                       feed_last;
  logic [               10:0] feed_index;
  logic [               71:0] feed_data;
  logic [              128:0] feed_job;
  logic                       result_valid;
  logic                       result_last;
  logic [              128:0] result_job;
  logic                       analysis_done_valid;
  logic [                1:0] analysis_done_buffer;
  logic                       analysis_done_pass;
  logic [                3:0] analysis_done_channel;
  logic [  NUM_RETENTION-1:0] retention_owned;
  logic [NUM_RETENTION*4-1:0] retention_owner;
  logic [  NUM_RETENTION-1:0] retention_aborted;
  logic                       credit_overflow_valid;
  logic [                3:0] credit_overflow_channel;
  logic                       acq_skipped_valid;
  logic [                3:0] acq_skipped_channel;
  logic                       acq_aborted_valid;
  logic [                3:0] acq_aborted_channel;
  logic                       perf_busy;
  logic                       perf_ready;

  mcf_scheduler #(
      .NUM_CHANNELS  (NUM_CHANNELS),
      .INPUT_WORDS   (INPUT_WORDS),
      .NUM_RETENTION (NUM_RETENTION),
      .MIN_HALF_WORDS(MIN_HALF_WORDS),
      .REORDER_WORDS (REORDER_WORDS)
  ) u_scheduler (
      .*
  );

  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  // Job fields
  wire feed_analysis = feed_job[`MCF_JOB_KIND];
  wire feed_copy = feed_job[`MCF_JOB_COPY];
  wire [1:0] feed_buffer = feed_job[`MCF_JOB_BUFFER];
  wire [1:0] feed_size = feed_job[`MCF_JOB_SIZE];
  wire [10:0] feed_half = 11'(MIN_HALF_WORDS) << feed_size;
  wire [4:0] feed_tag = feed_job[4:0];

  // Environment, as in the scheduler harness but without record numbers. Only the kind,
  // copy and buffer fields of a result job are read by the scheduler, so only they are kept.
  logic [12:0] outstanding;
  logic [NUM_RETENTION-1:0] flight;
  logic [NUM_RETENTION-1:0] flight_done;
  logic [4:0] flight_tag[NUM_RETENTION];

  wire [3:0] symbol_channel = symbol_descriptor[`MCF_DESC_CHANNEL];

  always @(*) begin
    if (!started) assume (!rst_n);
    assume (symbol_channel < NUM_CHANNELS);
    assume (s_axis_credit_tdest < NUM_CHANNELS);
    assume (credit_load_channel < NUM_CHANNELS);
    assume (credit_add_channel < NUM_CHANNELS);
    assume (apply_channel < NUM_CHANNELS);
    assume (result_buffer < NUM_RETENTION);
    assume (odd_request_buffer < NUM_RETENTION);
    assume (buffer_release_buffer < NUM_RETENTION);
    if (symbol_valid) assume (!queue_full[symbol_channel]);
    if (reorder_release_valid) assume (outstanding != 13'd0);
  end

  assign result_valid = result_request && flight[result_buffer] && flight_done[result_buffer];
  assign result_last  = result_valid;
  assign result_job   = {124'd0, flight_tag[result_buffer]};

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      flight      <= '0;
      flight_done <= '0;
    end else begin
      outstanding <= outstanding +
          (u_scheduler.commit_record ? {2'd0, u_scheduler.commit_half} : 13'd0) -
          {12'd0, reorder_release_valid};
      for (int buffer = 0; buffer < NUM_RETENTION; buffer++) begin
        if (feed_first && (feed_analysis || feed_copy) && (feed_buffer == buffer)) begin
          flight[buffer]      <= 1'b1;
          flight_done[buffer] <= 1'b0;
          flight_tag[buffer]  <= feed_tag;
        end else if (result_valid && (result_buffer == buffer)) begin
          flight[buffer] <= 1'b0;
        end else if (feed_last && flight[buffer] && (feed_tag == flight_tag[buffer])) begin
          flight_done[buffer] <= 1'b1;
        end
      end
    end
  end

  // Idle count, restarted by a host write that can take away the chosen record
  logic [7:0] idle_count;
  wire withdraw = (credit_load_valid && (credit_load_value == 8'd0)) ||
      (credit_add_valid && credit_add_value[8]);

  always @(posedge clk) begin
    if (!rst_n || withdraw) begin
      idle_count <= '0;
    end else if ((|u_scheduler.leaf_valid_reg) && !feed_valid && !u_scheduler.next_valid_reg) begin
      idle_count <= idle_count + 1'b1;
    end else begin
      idle_count <= '0;
    end
  end

  // Feed length
  logic        feeding;
  logic [10:0] feed_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      feeding    <= 1'b0;
      feed_count <= '0;
    end else if (feed_valid) begin
      feeding    <= !feed_last;
      feed_count <= feed_last ? 11'd0 : feed_count + 1'b1;
    end
  end

  // Bounded wait
  always @(*) begin
    if (started && rst_n) begin
      if (CHECK_BASE_WAIT) assert (idle_count <= IDLE_BOUND);
      if (CHECK_WAIT) assert (idle_count <= ABORT_IDLE_BOUND);
    end
  end

  // Feed handshake and length
  always @(*) begin
    if (started && rst_n && CHECK_FEED) begin
      if (feed_first || feed_last) assert (feed_valid);
      if (feeding) assert (feed_valid && !feed_first);
      if (feed_valid && !feeding) assert (feed_first);
      if (feed_valid) assert (feed_last == (feed_count == feed_half - 1'b1));
    end
  end

  // Invariants that make the two proofs inductive. The ghost stages copy the
  // feeder's step, last step and size into a line as long as its feed line,
  // so stage k describes the word that entered the feed line k cycles ago.
  wire        feeder_active = u_scheduler.u_feeder.active_reg;
  wire [ 9:0] feeder_step = u_scheduler.u_feeder.step_reg;
  wire [ 9:0] feeder_last_step = u_scheduler.u_feeder.last_step_reg;
  wire [ 1:0] feeder_size = u_scheduler.u_feeder.job_reg[`MCF_JOB_SIZE];
  wire [10:0] feeder_half = 11'(MIN_HALF_WORDS) << feeder_size;

  logic [LATENCY:1]       stage_active;
  logic [LATENCY:1][ 9:0] stage_step;
  logic [LATENCY:1][ 9:0] stage_last;
  logic [LATENCY:1][ 1:0] stage_size;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_active <= '0;
    end else begin
      stage_active <= {stage_active[LATENCY-1:1], feeder_active};
    end
    stage_step <= {stage_step[LATENCY-1:1], feeder_step};
    stage_last <= {stage_last[LATENCY-1:1], feeder_last_step};
    stage_size <= {stage_size[LATENCY-1:1], feeder_size};
  end

  // Stage 0 is the feeder itself
  wire [LATENCY:0]       ghost_active = {stage_active, feeder_active};
  wire [LATENCY:0][ 9:0] ghost_step = {stage_step, feeder_step};
  wire [LATENCY:0][ 9:0] ghost_last = {stage_last, feeder_last_step};
  wire [LATENCY:0][ 1:0] ghost_size = {stage_size, feeder_size};
  wire [LATENCY:1]       line_valid = u_scheduler.u_feeder.line_valid_reg;
  wire [LATENCY:1]       line_first = u_scheduler.u_feeder.line_first_reg;
  wire [LATENCY:1]       line_last = u_scheduler.u_feeder.line_last_reg;

  always @(*) begin
    if (started && rst_n && (CHECK_FEED || CHECK_WAIT)) begin
      assert (u_scheduler.settle_reg <= SETTLE);

      // Each stage holds a word of a job, and two neighbouring stages hold
      // neighbouring words of one job unless a job ends between them
      for (int stage = 0; stage <= LATENCY; stage++) begin
        if (ghost_active[stage]) begin
          assert (ghost_step[stage] <= ghost_last[stage]);
          assert (ghost_last[stage] == 10'((11'(MIN_HALF_WORDS) << ghost_size[stage]) - 1'b1));
        end
      end
      for (int stage = 1; stage <= LATENCY; stage++) begin
        if (ghost_active[stage] && (ghost_step[stage] != ghost_last[stage])) begin
          assert (ghost_active[stage-1] && (ghost_step[stage-1] == ghost_step[stage] + 1'b1));
          assert ((ghost_size[stage-1] == ghost_size[stage]) &&
                  (ghost_last[stage-1] == ghost_last[stage]));
        end
        if (ghost_active[stage-1] && (ghost_step[stage-1] != 10'd0)) begin
          assert (ghost_active[stage] && (ghost_step[stage] == ghost_step[stage-1] - 1'b1));
          assert ((ghost_size[stage] == ghost_size[stage-1]) &&
                  (ghost_last[stage] == ghost_last[stage-1]));
        end
        assert (line_valid[stage] == ghost_active[stage]);
        assert (line_first[stage] == (ghost_active[stage] && (ghost_step[stage] == 10'd0)));
        assert (line_last[stage] == (ghost_active[stage] &&
                                     (ghost_step[stage] == ghost_last[stage])));
      end

      // The feed is the last stage, and its count is that stage's step
      if (feed_valid) begin
        assert (feed_count == 11'(ghost_step[LATENCY]));
        assert (feed_size == ghost_size[LATENCY]);
      end
      assert (feeding == (feed_count != 11'd0));
      if (feed_valid) assert (feed_first == (feed_count == 11'd0));
      if (!feed_valid) assert (feed_count == 11'd0);

      // A queue holds a head whenever it holds an entry, or refills it in this cycle
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        assert (u_scheduler.u_queue.count_reg[channel] <= 5'd16);
        if (u_scheduler.u_queue.head_valid_reg[channel]) begin
          assert (u_scheduler.u_queue.count_reg[channel] != 5'd0);
        end
        if (u_scheduler.u_queue.refill_valid_reg &&
            (u_scheduler.u_queue.refill_channel_reg == channel)) begin
          assert (!u_scheduler.u_queue.head_valid_reg[channel] &&
                  (u_scheduler.u_queue.count_reg[channel] != 5'd0));
        end
        if (!u_scheduler.u_queue.head_valid_reg[channel] &&
            (u_scheduler.u_queue.count_reg[channel] != 5'd0)) begin
          assert (u_scheduler.u_queue.refill_valid_reg &&
                  (u_scheduler.u_queue.refill_channel_reg == channel));
        end
      end
    end
  end

endmodule
