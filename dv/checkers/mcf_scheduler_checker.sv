// Assertions of the scheduler: ownership, job accounting, bounds and feed
`include "mcf_defs.vh"

module mcf_scheduler_checker #(
    parameter NUM_CHANNELS   = 16,
    parameter NUM_RETENTION  = 4,
    parameter LEVELS         = 5,
    parameter MIN_HALF_WORDS = 128,
    parameter REORDER_WORDS  = 4096
) (
    input logic clk,
    input logic rst_n,

    input logic                       symbol_valid,
    input logic [              150:0] symbol_descriptor,
    input logic [   NUM_CHANNELS-1:0] queue_full,
    input logic [ NUM_CHANNELS*8-1:0] credit_count,
    input logic                       s_axis_credit_tvalid,
    input logic [                3:0] s_axis_credit_tdest,
    input logic                       s_axis_credit_tready,
    input logic [                7:0] s_axis_credit_tdata,
    input logic                       credit_load_valid,
    input logic [                3:0] credit_load_channel,
    input logic [                7:0] credit_load_value,
    input logic                       credit_add_valid,
    input logic [                3:0] credit_add_channel,
    input logic [                8:0] credit_add_value,
    input logic                       result_valid,
    input logic                       result_last,
    input logic [              128:0] result_job,
    input logic                       memory_read_valid,
    input logic                       retention_read_valid,
    input logic [                1:0] retention_read_buffer,
    input logic                       feed_valid,
    input logic                       feed_first,
    input logic                       feed_last,
    input logic [               10:0] feed_index,
    input logic [              128:0] feed_job,
    input logic [  NUM_RETENTION-1:0] retention_owned,
    input logic [NUM_RETENTION*4-1:0] retention_owner,
    input logic                       release_valid,
    input logic                       perf_busy,
    input logic                       perf_ready,
    input logic                       credit_overflow_valid,

    // Internal state
    input logic                                       commit_record,
    input logic [                                3:0] commit_channel,
    input logic                                       commit_analysis,
    input logic [                                1:0] commit_buffer,
    input logic [                               12:0] reorder_free,
    input logic [                               10:0] commit_half,
    input logic [     NUM_CHANNELS+NUM_RETENTION-1:0] leaf_valid,
    input logic [(NUM_CHANNELS+NUM_RETENTION)*24-1:0] leaf_key,
    input logic                                       next_valid,
    input logic [                                3:0] settle,
    input logic                                       feeder_active,
    input logic [                                9:0] feeder_step,
    input logic [                                9:0] feeder_last_step,
    input logic [                              128:0] feeder_job,
    input logic [     `MCF_INPUT_MEMORY_LATENCY:1] feeder_line_valid,
    input logic [     `MCF_INPUT_MEMORY_LATENCY:1] feeder_line_first,
    input logic [     `MCF_INPUT_MEMORY_LATENCY:1] feeder_line_last,
    input logic [                   NUM_CHANNELS-1:0] head_valid,
    input logic [               NUM_CHANNELS*152-1:0] head_data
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

  localparam CANDIDATES = NUM_CHANNELS + NUM_RETENTION;
  localparam LOOKAHEAD = 4;

  localparam LATENCY = `MCF_INPUT_MEMORY_LATENCY;

  // FFT idle while a candidate is eligible, in cycles
  localparam IDLE_BOUND = LEVELS + 8;

  // The same when aborts withdraw analysis candidates, each costing one more tree pass
  localparam ABORT_IDLE_BOUND = IDLE_BOUND + NUM_RETENTION * (LEVELS + 1);

  // Wait of a candidate that holds the strictly earliest deadline
  localparam BLOCKING_BOUND = 1024 + LOOKAHEAD + IDLE_BOUND;

  // Feed job fields
  wire        job_analysis = feed_job[0];
  wire        job_copy = feed_job[2];
  wire [ 1:0] job_buffer = feed_job[4:3];
  wire [ 3:0] job_channel = feed_job[8:5];
  wire [ 1:0] job_size = feed_job[12:11];
  wire [15:0] job_symbol = feed_job[48:33];
  wire [10:0] job_half = 11'(MIN_HALF_WORDS) << job_size;

  // Exclusive ownership
  for (genvar first = 0; first < NUM_RETENTION; first++) begin : g_owner_pair
    for (genvar second = first + 1; second < NUM_RETENTION; second++) begin : g_second
      one_buffer_per_channel :
      assert property (@(posedge clk) disable iff (off)
          !(retention_owned[first] && retention_owned[second] &&
            (retention_owner[first*4+:4] == retention_owner[second*4+:4])))
      else $error("channel owns two retention buffers");
    end
    assert property (@(posedge clk) disable iff (off) retention_owned[first] && $past(
        retention_owned[first]
    ) |-> $stable(
        retention_owner[first*4+:4]
    ))
    else $error("buffer owner changed while owned");
  end

  // Retention use only by the owner
  retention_read_by_owner :
  assert property (@(posedge clk) disable iff (off)
      retention_read_valid |->
      retention_owned[retention_read_buffer] &&
      (retention_owner[retention_read_buffer*4+:4] == feeder_job[8:5]))
  else $error("retention buffer read by a non-owner");

  copy_by_owner :
  assert property (@(posedge clk) disable iff (off)
      feed_first && !job_analysis && job_copy |->
      retention_owned[job_buffer] && (retention_owner[job_buffer*4+:4] == job_channel))
  else $error("retention copy by a non-owner");

  // Credit count moves only with a transfer, a host write or a start
  logic [NUM_CHANNELS-1:0] credit_quiet;
  logic [7:0] credit_expected[NUM_CHANNELS];
  logic credit_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_quiet <= '0;
      credit_error <= 1'b0;
    end else begin
      credit_error <= 1'b0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (credit_quiet[channel] && (credit_count[channel*8+:8] != credit_expected[channel])) begin
          credit_error <= 1'b1;
        end
        credit_quiet[channel] <= !((s_axis_credit_tvalid && (s_axis_credit_tdest == channel)) ||
                                   (credit_load_valid && (credit_load_channel == channel)) ||
                                   (credit_add_valid && (credit_add_channel == channel)));
        credit_expected[channel] <= credit_count[channel*8+:8] -
            8'(commit_record && (commit_channel == channel));
      end
    end
  end

  assert property (@(posedge clk) disable iff (off) !credit_error)
  else $error("credit count moved without a transfer, a host write or a start");

  // Credit count against the reference count of the formal harness
  logic [7:0] credit_model[NUM_CHANNELS];

  function automatic logic [7:0] limited(input logic signed [11:0] total);
    if (total < 0) limited = 8'd0;
    else if (total > 255) limited = 8'd255;
    else limited = total[7:0];
  endfunction

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      logic signed [11:0] total;
      total = 12'(signed'({1'b0, credit_model[channel]}));
      if (credit_load_valid && (credit_load_channel == channel)) begin
        total = 12'(signed'({1'b0, credit_load_value}));
      end else begin
        if (credit_add_valid && (credit_add_channel == channel)) begin
          total = total + 12'(signed'(credit_add_value));
        end
        if (commit_record && (commit_channel == channel)) begin
          total = total - 12'sd1;
        end
      end
      if (s_axis_credit_tvalid && s_axis_credit_tready && (s_axis_credit_tdest == channel)) begin
        total = total + 12'(signed'({1'b0, s_axis_credit_tdata}));
      end
      credit_model[channel] <= rst_n ? limited(total) : 8'd0;
    end
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_credit
    credit_matches_reference :
    assert property (@(posedge clk) disable iff (off)
        credit_count[channel*8+:8] == credit_model[channel])
    else $error("credit count of channel %0d differs from the reference count", channel);
  end

  // A copy or analysis job's buffer stays with the job's channel until its last result
  logic [1:0] flight_jobs   [NUM_RETENTION];
  logic [3:0] flight_channel[NUM_RETENTION];

  for (genvar buffer = 0; buffer < NUM_RETENTION; buffer++) begin : g_flight
    wire fed = feed_valid && feed_first && (job_analysis || job_copy) && (job_buffer == buffer);
    wire ended = result_valid && result_last && (result_job[0] || result_job[2]) &&
        (result_job[4:3] == buffer);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flight_jobs[buffer] <= '0;
      end else begin
        flight_jobs[buffer] <= flight_jobs[buffer] + 2'(fed) - 2'(ended);
      end
      if (fed) begin
        flight_channel[buffer] <= job_channel;
      end
    end

    buffer_kept_while_in_flight :
    assert property (@(posedge clk) disable iff (off)
        flight_jobs[buffer] != '0 |->
        retention_owned[buffer] && (retention_owner[buffer*4+:4] == flight_channel[buffer]))
    else $error("retention buffer %0d left its owner with a job in flight", buffer);
  end

  analysis_by_owner :
  assert property (@(posedge clk) disable iff (off)
      feed_first && job_analysis |->
      retention_owned[job_buffer] && (retention_owner[job_buffer*4+:4] == job_channel))
  else $error("analysis pass by a non-owner");

  // Credits and reorder space
  dispatch_with_credit :
  assert property (@(posedge clk) disable iff (off)
      commit_record |-> credit_count[commit_channel*8+:8] != 8'd0)
  else $error("dispatch without a credit");

  dispatch_with_reorder_room :
  assert property (@(posedge clk) disable iff (off)
      commit_record |-> reorder_free >= {2'd0, commit_half})
  else $error("reorder reservation beyond 4096 words");

  reorder_count_bounded :
  assert property (@(posedge clk) disable iff (off) reorder_free <= 13'(REORDER_WORDS))
  else $error("reorder space count above 4096");

  assert property (@(posedge clk) disable iff (off)
      symbol_valid |-> !queue_full[symbol_descriptor[3:0]])
  else $error("descriptor posted to a full queue");

  // Every posted record dispatched once, in per-channel order
  logic [15:0] posted_symbol[NUM_CHANNELS][16];
  logic [4:0] posted_count[NUM_CHANNELS];
  logic [3:0] posted_head[NUM_CHANNELS];
  logic [3:0] posted_tail[NUM_CHANNELS];
  logic order_error;
  logic lost_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        posted_count[channel] <= '0;
        posted_head[channel]  <= '0;
        posted_tail[channel]  <= '0;
      end
      order_error <= 1'b0;
      lost_error  <= 1'b0;
    end else begin
      order_error <= 1'b0;
      lost_error  <= 1'b0;
      if (symbol_valid) begin
        posted_symbol[symbol_descriptor[3:0]][posted_tail[symbol_descriptor[3:0]]] <=
            symbol_descriptor[44:29];
        posted_tail[symbol_descriptor[3:0]] <= posted_tail[symbol_descriptor[3:0]] + 1'b1;
      end
      if (feed_first && !job_analysis) begin
        posted_head[job_channel] <= posted_head[job_channel] + 1'b1;
        if (posted_count[job_channel] == 5'd0) begin
          lost_error <= 1'b1;
        end else if (posted_symbol[job_channel][posted_head[job_channel]] != job_symbol) begin
          order_error <= 1'b1;
        end
      end
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        posted_count[channel] <= posted_count[channel] +
            5'(symbol_valid && (symbol_descriptor[3:0] == channel)) -
            5'(feed_first && !job_analysis && (job_channel == channel));
      end
    end
  end

  record_never_lost :
  assert property (@(posedge clk) disable iff (off) !lost_error)
  else $error("record dispatched that was never posted");

  record_in_order :
  assert property (@(posedge clk) disable iff (off) !order_error)
  else $error("record dispatched out of per-channel order");

  // A record that arrived with credits keeps its own deadline
  logic [NUM_CHANNELS-1:0] key_owed;
  logic [23:0] key_expected[NUM_CHANNELS];
  logic key_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_owed  <= '0;
      key_error <= 1'b0;
    end else begin
      key_error <= 1'b0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (key_owed[channel] && (leaf_key[channel*24+:24] != key_expected[channel])) begin
          key_error <= 1'b1;
        end
        key_owed[channel] <= head_valid[channel] && !head_data[channel*152+151];
        key_expected[channel] <= head_data[channel*152+109+:24];
      end
    end
  end

  assert property (@(posedge clk) disable iff (off) !key_error)
  else $error("floor applied to a record outside the credit backlog");

  // Bounded wait: no idle FFT while a candidate is eligible
  logic [15:0] idle_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_count <= '0;
    end else if ((|leaf_valid) && !feed_valid && !next_valid) begin
      idle_count <= idle_count + 1'b1;
    end else begin
      idle_count <= '0;
    end
  end

  idle_bounded :
  assert property (@(posedge clk) disable iff (off) idle_count <= IDLE_BOUND)
  else $error("FFT idle while a job is eligible");

  idle_bounded_over_aborts :
  assert property (@(posedge clk) disable iff (off) idle_count <= ABORT_IDLE_BOUND)
  else $error("FFT idle past the bound that allows for aborts");

  settle_bounded :
  assert property (@(posedge clk) disable iff (off) settle <= 4'(LEVELS + 3))
  else $error("commit settle count out of range");

  // Bounded wait: the strictly earliest eligible candidate waits at most one job
  logic [CANDIDATES-1:0] earliest;
  logic [15:0] wait_count[CANDIDATES];

  always_comb begin
    for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
      earliest[candidate] = leaf_valid[candidate];
      for (int other = 0; other < CANDIDATES; other++) begin
        if ((other != candidate) && leaf_valid[other] && !($signed(
                leaf_key[other*24+:24] - leaf_key[candidate*24+:24]
            ) > 0)) begin
          earliest[candidate] = 1'b0;
        end
      end
    end
  end

  for (genvar candidate = 0; candidate < CANDIDATES; candidate++) begin : g_wait
    // The count restarts when the candidate's job starts. Its next record or pass can take
    // its place in that cycle with the earliest deadline still, and waits from there.
    wire started = candidate < NUM_CHANNELS ?
        commit_record && int'(commit_channel) == candidate :
        commit_analysis && int'(commit_buffer) == candidate - NUM_CHANNELS;

    always_ff @(posedge clk) begin
      if (!rst_n || !earliest[candidate] || started) begin
        wait_count[candidate] <= '0;
      end else begin
        wait_count[candidate] <= wait_count[candidate] + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (off) wait_count[candidate] <= BLOCKING_BOUND)
    else $error("earliest candidate waited past the blocking bound");
  end

  // Feed sanity
  logic        feeding;
  logic [10:0] feed_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feeding    <= 1'b0;
      feed_count <= '0;
    end else if (feed_valid) begin
      feeding    <= !feed_last;
      feed_count <= feed_last ? 11'd0 : feed_count + 1'b1;
    end
  end

  feed_markers_on_words :
  assert property (@(posedge clk) disable iff (off) (feed_first || feed_last) |-> feed_valid)
  else $error("feed marker without a word");

  feed_without_gaps :
  assert property (@(posedge clk) disable iff (off) feeding |-> feed_valid && !feed_first)
  else $error("feed gap or restart inside a job");

  feed_starts_with_first :
  assert property (@(posedge clk) disable iff (off) feed_valid && !feeding |-> feed_first)
  else $error("feed word outside a job");

  feed_length :
  assert property (@(posedge clk) disable iff (off)
      feed_valid |-> feed_last == (feed_count == job_half - 1'b1))
  else $error("job length is not N/2 words");

  assert property (@(posedge clk) disable iff (off)
      feed_valid |-> feed_index == (feed_count[0] ? {1'b0, feed_count[10:1]} + (job_half >> 1) :
                                                    {1'b0, feed_count[10:1]}))
  else
    $error(
        "feed index out of half order: %0d count %0d half %0d", feed_index, feed_count, job_half
    );

  // Twins of the feed proof's invariants: a ghost line copies the feeder's step,
  // last step and size, so stage k describes the word that entered the feed line
  // k cycles ago, and the feed is the last stage
  wire [10:0] feeder_half = 11'(MIN_HALF_WORDS) << feeder_job[12:11];

  logic [LATENCY:1]       ghost_active;
  logic [LATENCY:1][ 9:0] ghost_step;
  logic [LATENCY:1][ 9:0] ghost_last;
  logic [LATENCY:1][ 1:0] ghost_size;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ghost_active <= '0;
    end else begin
      ghost_active <= {ghost_active[LATENCY-1:1], feeder_active};
    end
    ghost_step <= {ghost_step[LATENCY-1:1], feeder_step};
    ghost_last <= {ghost_last[LATENCY-1:1], feeder_last_step};
    ghost_size <= {ghost_size[LATENCY-1:1], feeder_job[12:11]};
  end

  feeder_step_in_job :
  assert property (@(posedge clk) disable iff (off)
      feeder_active |->
      feeder_step <= feeder_last_step && feeder_last_step == 10'(feeder_half - 1'b1))
  else $error("feeder step past the job's last step");

  for (genvar stage = 1; stage <= LATENCY; stage++) begin : g_line
    feed_line_follows_feeder :
    assert property (@(posedge clk) disable iff (off)
        feeder_line_valid[stage] == ghost_active[stage] &&
        feeder_line_first[stage] == (ghost_active[stage] && ghost_step[stage] == '0) &&
        feeder_line_last[stage] == (ghost_active[stage] && ghost_step[stage] == ghost_last[stage]))
    else $error("feed line stage %0d out of step with the feeder", stage);
  end

  feed_count_of_line :
  assert property (@(posedge clk) disable iff (off)
      feed_valid |-> feed_count == 11'(ghost_step[LATENCY]) && job_size == ghost_size[LATENCY])
  else $error("feed count or job out of step with the feed line");

  feeder_ahead_of_feed :
  assert property (@(posedge clk) disable iff (off)
      feeder_active && feeder_step >= 10'(LATENCY) |->
      feed_valid && !feed_last && feed_count == 11'(feeder_step - 10'(LATENCY)) &&
      job_size == feeder_job[12:11])
  else $error("feed out of step with the feeder");

  feeder_ends_on_last :
  assert property (@(posedge clk) disable iff (off)
      feed_valid && !(ghost_active[LATENCY-1] && ghost_step[LATENCY-1] != '0) |-> feed_last)
  else $error("feed word after the feeder stopped");

  feed_count_consistent :
  assert property (@(posedge clk) disable iff (off)
      feeding == (feed_count != '0) && (feed_valid || feed_count == '0) &&
      (!feed_valid || feed_first == (feed_count == '0)))
  else $error("feed count out of step with the feed markers");

  assert property (@(posedge clk) disable iff (off) feeding |-> $stable(feed_job))
  else $error("feed job changed inside a job");

  assert property (@(posedge clk) disable iff (off) !(memory_read_valid && retention_read_valid))
  else $error("both feed sources read at once");

  assert property (@(posedge clk) disable iff (off) perf_busy |-> perf_ready)
  else $error("busy without ready");

  assert property (@(posedge clk) disable iff (off) release_valid |-> $past(feed_valid))
  else $error("ring release away from a feed");

  // Cover points sample registered flags, because a local net of a bound checker
  // is sampled after the clock edge's updates in this simulator

  // Credits at zero with a record waiting, host load and overflow
  logic credit_zero_hit;

  always_ff @(posedge clk) begin
    credit_zero_hit <= 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (head_valid[channel] && credit_count[channel*8+:8] == 8'd0) begin
        credit_zero_hit <= 1'b1;
      end
    end
  end

  cover_credit_zero :
  cover property (@(posedge clk) disable iff (off) credit_zero_hit);
  cover_credit_load :
  cover property (@(posedge clk) disable iff (off) credit_load_valid);
  cover_credit_overflow :
  cover property (@(posedge clk) disable iff (off) credit_overflow_valid);

  // Consecutive job sizes, and records right after and before an odd pass of 2,048 points
  logic        previous_valid;
  logic [ 1:0] previous_size;
  logic        previous_odd;
  logic        previous_last_cycle;
  logic [15:0] size_pair_hit;
  logic        small_after_odd_hit;
  logic        odd_after_small_hit;

  always_ff @(posedge clk) begin
    size_pair_hit       <= '0;
    small_after_odd_hit <= 1'b0;
    odd_after_small_hit <= 1'b0;
    if (!rst_n) begin
      previous_valid      <= 1'b0;
      previous_last_cycle <= 1'b0;
    end else begin
      previous_last_cycle <= feed_valid && feed_last;
      if (feed_valid && feed_first) begin
        previous_valid <= 1'b1;
        previous_size  <= job_size;
        previous_odd   <= job_analysis && feed_job[1];
        if (previous_valid) begin
          size_pair_hit[{previous_size, job_size}] <= 1'b1;
          small_after_odd_hit <= previous_last_cycle && previous_odd && previous_size == 2'd3 &&
              !job_analysis && job_size == 2'd0;
          odd_after_small_hit <= previous_last_cycle && !previous_odd && previous_size == 2'd0 &&
              job_analysis && feed_job[1] && job_size == 2'd3;
        end
      end
    end
  end

  cover_sizes_256_then_256 :
  cover property (@(posedge clk) disable iff (off) size_pair_hit[0]);
  cover_sizes_256_then_512 :
  cover property (@(posedge clk) disable iff (off) size_pair_hit[1]);
  cover_sizes_256_then_1024 :
  cover property (@(posedge clk) disable iff (off) size_pair_hit[2]);
  cover_sizes_256_then_2048 :
  cover property (@(posedge clk) disable iff (off) size_pair_hit[3]);
  cover_sizes_512_then_256 :
  cover property (@(posedge clk) disable iff (off) size_pair_hit[4]);
  cover_sizes_512_then_512 :
  cover property (@(posedge clk) disable iff (off) size_pair_hit[5]);
  cover_sizes_512_then_1024 :
  cover property (@(posedge clk) disable iff (off) size_pair_hit[6]);
  cover_sizes_512_then_2048 :
  cover property (@(posedge clk) disable iff (off) size_pair_hit[7]);
  cover_sizes_1024_then_256 :
  cover property (@(posedge clk) disable iff (off) size_pair_hit[8]);
  cover_sizes_1024_then_512 :
  cover property (@(posedge clk) disable iff (off) size_pair_hit[9]);
  cover_sizes_1024_then_1024 :
  cover property (@(posedge clk) disable iff (off) size_pair_hit[10]);
  cover_sizes_1024_then_2048 :
  cover property (@(posedge clk) disable iff (off) size_pair_hit[11]);
  cover_sizes_2048_then_256 :
  cover property (@(posedge clk) disable iff (off) size_pair_hit[12]);
  cover_sizes_2048_then_512 :
  cover property (@(posedge clk) disable iff (off) size_pair_hit[13]);
  cover_sizes_2048_then_1024 :
  cover property (@(posedge clk) disable iff (off) size_pair_hit[14]);
  cover_sizes_2048_then_2048 :
  cover property (@(posedge clk) disable iff (off) size_pair_hit[15]);

  cover_256_after_odd_2048 :
  cover property (@(posedge clk) disable iff (off) small_after_odd_hit);
  cover_odd_2048_after_256 :
  cover property (@(posedge clk) disable iff (off) odd_after_small_hit);

endmodule

bind mcf_scheduler mcf_scheduler_checker #(
    .NUM_CHANNELS  (NUM_CHANNELS),
    .NUM_RETENTION (NUM_RETENTION),
    .LEVELS        (LEVELS),
    .MIN_HALF_WORDS(MIN_HALF_WORDS),
    .REORDER_WORDS (REORDER_WORDS)
) u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .symbol_valid         (symbol_valid),
    .symbol_descriptor    (symbol_descriptor),
    .queue_full           (queue_full),
    .credit_count         (credit_count),
    .memory_read_valid    (memory_read_valid),
    .retention_read_valid (retention_read_valid),
    .retention_read_buffer(retention_read_buffer),
    .feed_valid           (feed_valid),
    .feed_first           (feed_first),
    .feed_last            (feed_last),
    .feed_index           (feed_index),
    .feed_job             (feed_job),
    .retention_owned      (retention_owned),
    .retention_owner      (retention_owner),
    .release_valid        (release_valid),
    .perf_busy            (perf_busy),
    .perf_ready           (perf_ready),
    .credit_overflow_valid(credit_overflow_valid),
    .commit_record        (commit_record),
    .commit_channel       (commit_channel),
    .commit_analysis      (commit_analysis),
    .commit_buffer        (winner_buffer),
    .reorder_free         (reorder_free_reg),
    .commit_half          (commit_half),
    .leaf_valid           (leaf_valid_reg),
    .leaf_key             (leaf_key_reg),
    .next_valid           (next_valid_reg),
    .settle               (settle_reg),
    .feeder_active        (u_feeder.active_reg),
    .feeder_step          (u_feeder.step_reg),
    .feeder_last_step     (u_feeder.last_step_reg),
    .feeder_job           (u_feeder.job_reg),
    .feeder_line_valid    (u_feeder.line_valid_reg),
    .feeder_line_first    (u_feeder.line_first_reg),
    .feeder_line_last     (u_feeder.line_last_reg),
    .s_axis_credit_tvalid (s_axis_credit_tvalid),
    .s_axis_credit_tdest  (s_axis_credit_tdest),
    .s_axis_credit_tready (s_axis_credit_tready),
    .s_axis_credit_tdata  (s_axis_credit_tdata),
    .credit_load_valid    (credit_load_valid),
    .credit_load_channel  (credit_load_channel),
    .credit_load_value    (credit_load_value),
    .credit_add_valid     (credit_add_valid),
    .credit_add_channel   (credit_add_channel),
    .credit_add_value     (credit_add_value),
    .result_valid         (result_valid),
    .result_last          (result_last),
    .result_job           (result_job),
    .head_valid           (head_valid),
    .head_data            (head_data)
);
