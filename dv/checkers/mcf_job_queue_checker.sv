// Assertions of the per-channel descriptor queues
module mcf_job_queue_checker #(
    parameter NUM_CHANNELS = 16,
    parameter WIDTH        = 151
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          push_valid,
    input logic [                   3:0] push_channel,
    input logic [             WIDTH-1:0] push_data,
    input logic                          pop_valid,
    input logic [                   3:0] pop_channel,
    input logic [      NUM_CHANNELS-1:0] head_valid,
    input logic [NUM_CHANNELS*WIDTH-1:0] head_data,
    input logic [      NUM_CHANNELS-1:0] queue_occupied,
    input logic [      NUM_CHANNELS-1:0] queue_full,
    input logic                          refill_valid,
    input logic [                   3:0] refill_channel,
    input logic [                   4:0] count         [NUM_CHANNELS],
    input logic [                   3:0] read_pointer  [NUM_CHANNELS],
    input logic [                   3:0] write_pointer [NUM_CHANNELS]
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

  assert property (@(posedge clk) disable iff (off) push_valid |-> !queue_full[push_channel])
  else $error("push into a full queue");

  pop_valid_head :
  assert property (@(posedge clk) disable iff (off) pop_valid |-> head_valid[pop_channel])
  else $error("pop of an empty head");

  // A popped head with entries behind it returns in the next cycle
  refill_arrives :
  assert property (@(posedge clk) disable iff (off) refill_valid |=> head_valid[$past(
      refill_channel
  )])
  else $error("head refill lost");

  assert property (@(posedge clk) disable iff (off) refill_valid |-> !head_valid[refill_channel])
  else $error("refill over a valid head");

  assert property (@(posedge clk) disable iff (off)
      ((head_valid | queue_full) & ~queue_occupied) == '0)
  else $error("head or full flag on an empty queue");

  // Twins of the queue proof: a reference queue of every channel, so a pop takes
  // exactly the oldest descriptor pushed and never taken
  logic [WIDTH-1:0] model_entry[NUM_CHANNELS] [16];
  logic [      3:0] model_head [NUM_CHANNELS];
  logic [      4:0] model_count[NUM_CHANNELS];

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (!rst_n) begin
        model_head[channel]  <= '0;
        model_count[channel] <= '0;
      end else begin
        if (push_valid && (push_channel == channel)) begin
          model_entry[channel][4'(model_head[channel]+model_count[channel])] <= push_data;
        end
        if (pop_valid && (pop_channel == channel)) begin
          model_head[channel] <= model_head[channel] + 1'b1;
        end
        model_count[channel] <= model_count[channel] +
            5'(push_valid && (push_channel == channel)) - 5'(pop_valid && (pop_channel == channel));
      end
    end
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_model
    head_is_oldest :
    assert property (@(posedge clk) disable iff (off)
        head_valid[channel] |->
        model_count[channel] != '0 &&
        head_data[channel*WIDTH+:WIDTH] == model_entry[channel][model_head[channel]])
    else $error("head of queue %0d is not its oldest descriptor", channel);

    count_matches_reference :
    assert property (@(posedge clk) disable iff (off)
        count[channel] == model_count[channel] && model_count[channel] <= 5'd16 &&
        queue_full[channel] == (model_count[channel] == 5'd16) &&
        queue_occupied[channel] == (model_count[channel] != '0))
    else $error("count or flags of queue %0d differ from the reference queue", channel);

    missing_head_refilled :
    assert property (@(posedge clk) disable iff (off)
        !head_valid[channel] && model_count[channel] != '0 |->
        refill_valid && (refill_channel == channel))
    else $error("queue %0d has entries but no head and no refill", channel);

    pointers_match_count :
    assert property (@(posedge clk) disable iff (off)
        write_pointer[channel] == 4'(read_pointer[channel] + count[channel]))
    else $error("pointers of queue %0d out of step with its count", channel);
  end

endmodule

bind mcf_job_queue mcf_job_queue_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .WIDTH       (WIDTH)
) u_checker (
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
    .queue_full    (queue_full),
    .refill_valid  (refill_valid_reg),
    .refill_channel(refill_channel_reg),
    .count         (count_reg),
    .read_pointer  (read_pointer_reg),
    .write_pointer (write_pointer_reg)
);
