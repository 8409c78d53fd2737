`include "mcf_defs.vh"

// Bound assertions on the EVENT timing of one channel block
module mcf_channel_registers_checker (
    input logic clk,
    input logic rst_n,

    input logic                                    commit_fire,
    input logic                                    verdict_valid,
    input logic                                    verdict_accepted,
    input logic                                    checking,
    input logic [                 `MCF_STATE_W-1:0] channel_state,
    input logic [               `MCF_COUNTERS-1:0] event_hit,
    input logic [            `MCF_COUNTERS*16-1:0] counters,
    input logic                                    counter_clear,
    input logic [                              6:0] event_reg,
    input logic [                              6:0] event_set,
    input logic [                              6:0] event_clear,
    input logic [                              6:0] irq_enable,
    input logic                                    irq_status
);

  localparam int ACCEPTED = 0;
  localparam int REJECTED = 1;
  localparam int ACQ_DONE = 2;
  localparam int ACQ_FAILED = 3;
  localparam int LOCKED = 4;
  localparam int LOCK_LOST = 5;
  localparam int ERROR = 6;

  // Counters behind each counted EVENT bit
  localparam logic [`MCF_COUNTERS-1:0] DONE_COUNTERS = 18'h00800;
  localparam logic [`MCF_COUNTERS-1:0] FAILED_COUNTERS = 18'h03000;
  localparam logic [`MCF_COUNTERS-1:0] LOST_COUNTERS = 18'h20000;
  localparam logic [`MCF_COUNTERS-1:0] ERROR_COUNTERS = 18'h3F67F;

  // Assertions start with the first reset, because the simulator may see a
  // clock edge before it with every flop at a random value
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire off = !rst_n || !reset_seen;

  // Commit bits are set in the cycle CHECKING falls, three cycles after an acceptance
  commit_event_with_checking_fall :
  assert property (@(posedge clk) disable iff (off)
      $past(rst_n) && $past(checking) && !checking |->
      event_reg[ACCEPTED] || event_reg[REJECTED]);

  commit_event_only_at_checking_fall :
  assert property (@(posedge clk) disable iff (off)
      $past(rst_n) && $past(event_set[ACCEPTED] || event_set[REJECTED]) |->
      $past(checking) && !checking);

  commit_accepted_three_after_acceptance :
  assert property (@(posedge clk) disable iff (off)
      commit_fire |-> ##3 event_reg[ACCEPTED] && !checking);

  commit_accepted_only_after_acceptance :
  assert property (@(posedge clk) disable iff (off)
      $past(rst_n, 3) && $past(event_set[ACCEPTED]) |-> $past(commit_fire, 3));

  commit_rejected_only_on_rejection :
  assert property (@(posedge clk) disable iff (off)
      event_set[REJECTED] |-> verdict_valid && !verdict_accepted);

  // Counted bits are set in the cycle their counter counts
  genvar id;
  generate
    for (id = 0; id < `MCF_COUNTERS; id = id + 1) begin : g_id
      if (DONE_COUNTERS[id]) begin : g_done
        set_with_count :
        assert property (@(posedge clk) disable iff (off)
            $past(rst_n) && $past(event_hit[id]) |-> event_reg[ACQ_DONE]);
      end
      if (FAILED_COUNTERS[id]) begin : g_failed
        set_with_count :
        assert property (@(posedge clk) disable iff (off)
            $past(rst_n) && $past(event_hit[id]) |-> event_reg[ACQ_FAILED]);
      end
      if (LOST_COUNTERS[id]) begin : g_lost
        set_with_count :
        assert property (@(posedge clk) disable iff (off)
            $past(rst_n) && $past(event_hit[id]) |-> event_reg[LOCK_LOST]);
      end
      if (ERROR_COUNTERS[id]) begin : g_error
        set_with_count :
        assert property (@(posedge clk) disable iff (off)
            $past(rst_n) && $past(event_hit[id]) |-> event_reg[ERROR]);

        // The same seen from the counter's value
        set_with_visible_count :
        assert property (@(posedge clk) disable iff (off)
            $past(rst_n) && !$past(counter_clear) &&
            counters[id*16+:16] != $past(counters[id*16+:16]) |-> event_reg[ERROR]);
      end
    end
  endgenerate

  set_done_only_with_count :
  assert property (@(posedge clk) disable iff (off)
      event_set[ACQ_DONE] == |(event_hit & DONE_COUNTERS));

  set_failed_only_with_count :
  assert property (@(posedge clk) disable iff (off)
      event_set[ACQ_FAILED] == |(event_hit & FAILED_COUNTERS));

  set_lost_only_with_count :
  assert property (@(posedge clk) disable iff (off)
      event_set[LOCK_LOST] == |(event_hit & LOST_COUNTERS));

  set_error_only_with_count :
  assert property (@(posedge clk) disable iff (off)
      event_set[ERROR] == |(event_hit & ERROR_COUNTERS));

  // LOCKED is set two cycles after STATUS.STATE first shows the locked state,
  // which is three cycles after the loop's decision
  locked_two_after_state :
  assert property (@(posedge clk) disable iff (off)
      $past(rst_n, 3) && $past(channel_state, 2) == `MCF_STATE_LOCKED &&
      $past(channel_state, 3) != `MCF_STATE_LOCKED |-> event_reg[LOCKED]);

  locked_only_after_state :
  assert property (@(posedge clk) disable iff (off)
      $past(rst_n, 3) && $past(event_set[LOCKED]) |->
      $past(channel_state, 2) == `MCF_STATE_LOCKED && $past(channel_state, 3) != `MCF_STATE_LOCKED);

  // A clear shows in the next cycle unless the bit is set again in the cycle of the clear
  clear_next_cycle :
  assert property (@(posedge clk) disable iff (off)
      $past(rst_n) |-> event_reg == (($past(event_reg) & ~$past(event_clear)) | $past(event_set)));

  // The channel's interrupt status follows the bits and enables in the same cycle
  status_from_bits :
  assert property (@(posedge clk) disable iff (off) irq_status == |(event_reg & irq_enable));

endmodule

bind mcf_channel_registers mcf_channel_registers_checker u_channel_registers_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .commit_fire     (commit_fire),
    .verdict_valid   (verdict_valid),
    .verdict_accepted(verdict_accepted),
    .checking        (checking),
    .channel_state   (channel_state),
    .event_hit       (event_hit),
    .counters        (counters),
    .counter_clear   (counter_clear),
    .event_reg       (event_reg),
    .event_set       (event_set),
    .event_clear     (event_clear),
    .irq_enable      (irq_enable),
    .irq_status      (irq_status)
);
