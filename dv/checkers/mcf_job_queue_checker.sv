// Assertions of the per-channel descriptor queues
module mcf_job_queue_checker #(
    parameter NUM_CHANNELS = 16,
    parameter WIDTH        = 151
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    push_valid,
    input logic [             3:0] push_channel,
    input logic                    pop_valid,
    input logic [             3:0] pop_channel,
    input logic [NUM_CHANNELS-1:0] head_valid,
    input logic [NUM_CHANNELS-1:0] queue_occupied,
    input logic [NUM_CHANNELS-1:0] queue_full,
    input logic                    refill_valid,
    input logic [             3:0] refill_channel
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

  assert property (@(posedge clk) disable iff (off) pop_valid |-> head_valid[pop_channel])
  else $error("pop of an empty head");

  // A popped head with entries behind it returns in the next cycle
  assert property (@(posedge clk) disable iff (off) refill_valid |=> head_valid[$past(
      refill_channel
  )])
  else $error("head refill lost");

  assert property (@(posedge clk) disable iff (off) refill_valid |-> !head_valid[refill_channel])
  else $error("refill over a valid head");

  assert property (@(posedge clk) disable iff (off)
      ((head_valid | queue_full) & ~queue_occupied) == '0)
  else $error("head or full flag on an empty queue");

endmodule

bind mcf_job_queue mcf_job_queue_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .WIDTH       (WIDTH)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .push_valid    (push_valid),
    .push_channel  (push_channel),
    .pop_valid     (pop_valid),
    .pop_channel   (pop_channel),
    .head_valid    (head_valid),
    .queue_occupied(queue_occupied),
    .queue_full    (queue_full),
    .refill_valid  (refill_valid_reg),
    .refill_channel(refill_channel_reg)
);
