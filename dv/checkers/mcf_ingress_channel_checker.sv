`include "mcf_defs.vh"

// Ring slot, framing and commit invariants of one ingress channel
// Only the enable bit of the committed configuration is checked.
/* verilator lint_off UNUSEDSIGNAL */
module mcf_ingress_channel_checker (
    input wire clk,
    input wire rst_n,

    input wire                  beat_valid,
    input wire                  queue_full,
    input wire                  commit_valid,
    input wire [`MCF_CFG_W-1:0] commit_config,
    input wire                  commit_new_ring,
    input wire                  commit_immediate,
    input wire                  release_valid,
    input wire                  release_slot,
    input wire [           3:0] release_granules,
    input wire                  splice_grant,
    input wire                  splice_grant_slot,
    input wire                  post_valid,
    input wire                  write_valid,

    input wire       enable_reg,
    input wire       pending_reg,
    input wire       active_slot_reg,
    input wire [1:0] frame_state_reg,
    input wire [3:0] frame_taken_reg,
    input wire [6:0] write_offset_reg,
    input wire [1:0] slot_state_reg      [0:1],
    input wire [8:0] slot_granules_reg   [0:1],
    input wire [9:0] slot_held_reg       [0:1],
    input wire [4:0] slot_outstanding_reg[0:1]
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

  localparam [1:0] FRAME_IDLE = 2'd0;
  localparam [1:0] FRAME_USEFUL = 2'd2;
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_ACTIVE = 2'd2;
  localparam [1:0] SLOT_DRAINING = 2'd3;

  wire [9:0] active_held = slot_held_reg[active_slot_reg] + {6'd0, frame_taken_reg};

  // Ring occupancy stays below G
  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      assert property (@(posedge clk) disable iff (off)
          slot_state_reg[slot] != SLOT_FREE |-> slot_held_reg[slot] <= {1'b0, slot_granules_reg[slot]});
      assert property (@(posedge clk) disable iff (off)
          slot_state_reg[slot] == SLOT_FREE |-> slot_held_reg[slot] == 0 && slot_outstanding_reg[slot] == 0);
      assert property (@(posedge clk) disable iff (off) slot_outstanding_reg[slot] <= 5'd17);
    end
  endgenerate
  assert property (@(posedge clk) disable iff (off)
      enable_reg |-> active_held <= {1'b0, slot_granules_reg[active_slot_reg]});

  // Exactly the enabled channel has an active slot
  assert property (@(posedge clk) disable iff (off)
      enable_reg |-> slot_state_reg[active_slot_reg] == SLOT_ACTIVE);
  assert property (@(posedge clk) disable iff (off)
      slot_state_reg[0] == SLOT_ACTIVE || slot_state_reg[1] == SLOT_ACTIVE |-> enable_reg);
  assert property (@(posedge clk) disable iff (off)
      !enable_reg |-> frame_state_reg == FRAME_IDLE && !pending_reg);

  // Symbols start on a granule boundary and take nothing outside the useful part
  assert property (@(posedge clk) disable iff (off)
      frame_state_reg != FRAME_USEFUL |-> write_offset_reg == 7'd0 && frame_taken_reg == 4'd0);

  // Releases only for records still held
  assert property (@(posedge clk) disable iff (off)
      release_valid |-> slot_outstanding_reg[release_slot] != 0 &&
      slot_held_reg[release_slot] >= {6'd0, release_granules});

  // Commit rules that the register block guarantees
  assert property (@(posedge clk) disable iff (off)
      commit_valid && commit_new_ring |-> slot_state_reg[!active_slot_reg] == SLOT_FREE);
  assert property (@(posedge clk) disable iff (off)
      commit_valid && !commit_immediate |-> enable_reg && !pending_reg && commit_config[`MCF_CFG_ENABLE]);
  assert property (@(posedge clk) disable iff (off)
      commit_valid && commit_immediate && commit_config[`MCF_CFG_ENABLE] |-> !enable_reg && commit_new_ring);

  // Ring return and posting
  assert property (@(posedge clk) disable iff (off)
      splice_grant |-> slot_state_reg[splice_grant_slot] == SLOT_DRAINING);
  assert property (@(posedge clk) disable iff (off) post_valid |-> write_valid && !queue_full);
  assert property (@(posedge clk) disable iff (off) write_valid |-> beat_valid && enable_reg);

endmodule

bind mcf_ingress_channel mcf_ingress_channel_checker u_channel_checker (.*);
