`include "mcf_defs.vh"

// Bound assertions on the commit check sequence
module mcf_commit_check_checker #(
    parameter NUM_CHANNELS = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [             2:0] state_reg,
    input logic                    queue_push,
    input logic                    queue_ready,
    input logic                    tables_ready,
    input logic                    scan_valid,
    input logic                    commit_valid,
    input logic                    commit_ready,
    input logic                    verdict_valid,
    input logic                    verdict_accepted,
    input logic [             2:0] verdict_reason,
    input logic [             3:0] verdict_channel,
    input logic [NUM_CHANNELS-1:0] checking,
    input logic [  `MCF_CFG_W-1:0] config_reg,
    input logic [`MCF_TRK_CFG_W-1:0] tracking_reg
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
  localparam logic [2:0] STATE_OFFER = 3'd4;
  localparam logic [2:0] STATE_HANDOVER = 3'd5;

  // Length of the current check, from LOAD to the verdict or offer
  logic [7:0] check_cycles;
  logic [6:0] scan_reads;
  always_ff @(posedge clk) begin
    if (!rst_n || state_reg == STATE_IDLE || state_reg == STATE_OFFER) begin
      check_cycles <= 8'd0;
      scan_reads   <= 7'd0;
    end else begin
      if (tables_ready) check_cycles <= check_cycles + 8'd1;
      if (scan_valid) scan_reads <= scan_reads + 7'd1;
    end
  end

  assert property (@(posedge clk) disable iff (off) check_cycles <= 8'd64);
  assert property (@(posedge clk) disable iff (off) scan_reads <= 7'd48);

  // Queue holds at most one entry per channel
  assert property (@(posedge clk) disable iff (off) queue_push |-> queue_ready);

  // Commit only from the offer state and only when the ingress is ready
  assert property (@(posedge clk) disable iff (off)
      commit_valid |-> commit_ready && state_reg == STATE_OFFER);
  assert property (@(posedge clk) disable iff (off) commit_valid |=> state_reg == STATE_HANDOVER);
  assert property (@(posedge clk) disable iff (off)
      state_reg == STATE_HANDOVER |=> verdict_valid && verdict_accepted);

  // Every verdict closes a check of a channel that was checking
  assert property (@(posedge clk) disable iff (off) verdict_valid |-> checking[verdict_channel]);
  assert property (@(posedge clk) disable iff (off)
      verdict_valid && !verdict_accepted |-> verdict_reason != 3'd0);
  assert property (@(posedge clk) disable iff (off)
      verdict_valid && verdict_accepted |-> verdict_reason == 3'd0);
  assert property (@(posedge clk) disable iff (off) verdict_valid |=> !checking[$past(
      verdict_channel
  )]);

  // Gains of an automatic channel inside the stable region, KI > 0 and 2 KP + KI < 2
  wire [15:0] proportional_gain = tracking_reg[`MCF_TRK_CFG_KP];
  wire [15:0] integral_gain = tracking_reg[`MCF_TRK_CFG_KI];
  wire gains_stable = integral_gain != 16'd0 &&
      (2 * int'(proportional_gain) + int'(integral_gain)) < 131072;
  wire automatic_enable = config_reg[`MCF_CFG_ENABLE] && config_reg[`MCF_CFG_MODE];

  accepted_gains_stable :
  assert property (@(posedge clk) disable iff (off)
      commit_valid && automatic_enable |-> gains_stable);

  gains_reason_for_unstable_gains :
  assert property (@(posedge clk) disable iff (off)
      verdict_valid && verdict_reason == `MCF_REASON_GAINS |-> automatic_enable && !gains_stable);

  // Commit verdicts, every rejection reason
  cover_commit_accepted :
  cover property (@(posedge clk) disable iff (off) verdict_valid && verdict_accepted);
  cover_reject_range :
  cover property (@(posedge clk) disable iff (off)
      verdict_valid && !verdict_accepted && verdict_reason == `MCF_REASON_RANGE);
  cover_reject_rate :
  cover property (@(posedge clk) disable iff (off)
      verdict_valid && !verdict_accepted && verdict_reason == `MCF_REASON_RATE);
  cover_reject_memory :
  cover property (@(posedge clk) disable iff (off)
      verdict_valid && !verdict_accepted && verdict_reason == `MCF_REASON_MEMORY);
  cover_reject_pending :
  cover property (@(posedge clk) disable iff (off)
      verdict_valid && !verdict_accepted && verdict_reason == `MCF_REASON_PENDING);
  cover_reject_gains :
  cover property (@(posedge clk) disable iff (off)
      verdict_valid && !verdict_accepted && verdict_reason == `MCF_REASON_GAINS);
  cover_reject_draining :
  cover property (@(posedge clk) disable iff (off)
      verdict_valid && !verdict_accepted && verdict_reason == `MCF_REASON_DRAINING);

endmodule

bind mcf_commit_check mcf_commit_check_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_commit_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .state_reg       (state_reg),
    .queue_push      (queue_push),
    .queue_ready     (queue_ready),
    .tables_ready    (tables_ready),
    .scan_valid      (scan_valid),
    .commit_valid    (commit_valid),
    .commit_ready    (commit_ready),
    .verdict_valid   (verdict_valid),
    .verdict_accepted(verdict_accepted),
    .verdict_reason  (verdict_reason),
    .verdict_channel (verdict_channel),
    .checking        (checking),
    .config_reg      (config_reg),
    .tracking_reg    (tracking_reg)
);
