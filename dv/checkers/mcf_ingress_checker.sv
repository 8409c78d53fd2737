`include "mcf_defs.vh"

// Port-level properties of the ingress
// The checker takes whole buses and looks only at some of their fields.
/* verilator lint_off UNUSEDSIGNAL */
module mcf_ingress_checker #(
    parameter NUM_CHANNELS = 16,
    parameter INPUT_WORDS  = 40960
) (
    input wire clk,
    input wire rst_n,

    input wire s_axis_tready,

    input wire                            commit_valid,
    input wire [      `MCF_CHANNEL_W-1:0] commit_channel,
    input wire [      `MCF_GRANULE_W-1:0] commit_granules,
    input wire                            commit_new_ring,
    input wire                            commit_ready,
    input wire                            commit_valid_reg,
    input wire [      `MCF_GRANULE_W-1:0] commit_granules_reg,
    input wire                            commit_new_ring_reg,
    input wire [`MCF_GRANULE_COUNT_W-1:0] free_granules,
    input wire                            apply_valid,
    input wire [      `MCF_CHANNEL_W-1:0] apply_channel,
    input wire [        NUM_CHANNELS-1:0] channel_apply,

    input wire                         memory_write_valid,
    input wire [`MCF_INPUT_ADDR_W-1:0] memory_write_address,

    input wire                      chain_write_valid,
    input wire [`MCF_GRANULE_W-1:0] chain_write_granule,
    input wire [`MCF_GRANULE_W-1:0] chain_write_next,

    input wire                   symbol_valid,
    input wire [`MCF_DESC_W-1:0] symbol_descriptor,

    input wire                      release_valid,
    input wire [`MCF_CHANNEL_W-1:0] release_channel,
    input wire [               3:0] release_granules,

    input wire [`MCF_INGRESS_EVENTS-1:0] event_valid,
    input wire [`MCF_INGRESS_EVENTS*`MCF_CHANNEL_W-1:0] event_channel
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

  localparam GRANULES = INPUT_WORDS / `MCF_GRANULE_WORDS;
  localparam [`MCF_CHANNEL_W:0] CHANNEL_LIMIT = NUM_CHANNELS;
  localparam [`MCF_GRANULE_COUNT_W-1:0] GRANULE_LIMIT = GRANULES[`MCF_GRANULE_COUNT_W-1:0];
  localparam [`MCF_INPUT_ADDR_W:0] WORD_LIMIT = INPUT_WORDS;

  wire [1:0] descriptor_size = symbol_descriptor[`MCF_DESC_SIZE];
  wire [9:0] descriptor_prefix = symbol_descriptor[`MCF_DESC_CP];
  wire [10:0] descriptor_quarter = 11'd64 << descriptor_size;
  wire [`MCF_INPUT_ADDR_W-1:0] descriptor_first = symbol_descriptor[`MCF_DESC_FIRST];
  wire [`MCF_INPUT_ADDR_W-1:0] descriptor_middle = symbol_descriptor[`MCF_DESC_MIDDLE];
  wire [`MCF_PERIOD_W-1:0] descriptor_period = symbol_descriptor[`MCF_DESC_PERIOD];
  wire [`MCF_PERIOD_W-1:0] descriptor_beats = {6'd0, descriptor_quarter, 1'b0} + {9'd0, descriptor_prefix[9:1]};

  // Stream handshake
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !s_axis_tready);
  assert property (@(posedge clk) disable iff (!reset_seen) rst_n |-> s_axis_tready);

  // Commit handshake and reservation
  assert property (@(posedge clk) disable iff (off) commit_valid |-> commit_ready);
  assert property (@(posedge clk) disable iff (off) commit_valid |=> !commit_ready);
  assert property (@(posedge clk) disable iff (off)
      commit_valid_reg && commit_new_ring_reg |=> !commit_ready);
  assert property (@(posedge clk) disable iff (off)
      commit_valid && commit_new_ring |-> commit_granules != 0 && {1'b0, commit_granules} <= free_granules);
  assert property (@(posedge clk) disable iff (off)
      commit_valid_reg && commit_new_ring_reg |=> free_granules == $past(
      free_granules
  ) - $past(
      commit_granules_reg
  ));
  assert property (@(posedge clk) disable iff (off) free_granules <= GRANULE_LIMIT);
  assert property (@(posedge clk) disable iff (off) commit_valid |-> {1'b0, commit_channel} < CHANNEL_LIMIT);

  // One apply at a time
  assert property (@(posedge clk) disable iff (off) $onehot0(channel_apply));
  assert property (@(posedge clk) disable iff (off) apply_valid |-> {1'b0, apply_channel} < CHANNEL_LIMIT);

  // Memory and chain writes stay in range
  assert property (@(posedge clk) disable iff (off)
      memory_write_valid |-> {1'b0, memory_write_address} < WORD_LIMIT);
  assert property (@(posedge clk) disable iff (off)
      chain_write_valid |-> {1'b0, chain_write_granule} < GRANULE_LIMIT && {1'b0, chain_write_next} < GRANULE_LIMIT);

  // Descriptors
  assert property (@(posedge clk) disable iff (off)
      symbol_valid |-> {1'b0, symbol_descriptor[`MCF_DESC_CHANNEL]} < CHANNEL_LIMIT);
  assert property (@(posedge clk) disable iff (off)
      symbol_valid |-> symbol_descriptor[`MCF_DESC_TYPE] != `MCF_TYPE_RESERVED);
  assert property (@(posedge clk) disable iff (off)
      symbol_valid |-> {1'b0, descriptor_first} < WORD_LIMIT && {1'b0, descriptor_middle} < WORD_LIMIT);
  assert property (@(posedge clk) disable iff (off)
      symbol_valid |-> descriptor_first[6:0] == 7'd0 && descriptor_middle[6:0] == descriptor_quarter[6:0]);
  assert property (@(posedge clk) disable iff (off)
      symbol_valid |-> descriptor_prefix[0] == 1'b0 && {1'b0, descriptor_prefix} <= descriptor_quarter);
  assert property (@(posedge clk) disable iff (off)
      symbol_valid |-> descriptor_period >= descriptor_beats - 1);
  assert property (@(posedge clk) disable iff (off)
      event_valid[`MCF_COUNT_SYMBOL_ACCEPTED] == symbol_valid);
  assert property (@(posedge clk) disable iff (off)
      symbol_valid |-> event_channel[`MCF_COUNT_SYMBOL_ACCEPTED*`MCF_CHANNEL_W+:`MCF_CHANNEL_W] ==
      symbol_descriptor[`MCF_DESC_CHANNEL]);

  // Releases
  assert property (@(posedge clk) disable iff (off)
      release_valid |-> {1'b0, release_channel} < CHANNEL_LIMIT && release_granules != 0);

  // Every drop and discard reason
  cover_ingress_drop_disabled :
  cover property (@(posedge clk) disable iff (off) event_valid[`MCF_COUNT_DROP_DISABLED]);
  cover_ingress_drop_idle :
  cover property (@(posedge clk) disable iff (off) event_valid[`MCF_COUNT_DROP_IDLE]);
  cover_ingress_drop_policed :
  cover property (@(posedge clk) disable iff (off) event_valid[`MCF_COUNT_DROP_POLICED]);
  cover_ingress_discard_policed :
  cover property (@(posedge clk) disable iff (off) event_valid[`MCF_COUNT_DISCARD_POLICED]);
  cover_ingress_discard_short :
  cover property (@(posedge clk) disable iff (off) event_valid[`MCF_COUNT_DISCARD_SHORT]);
  cover_ingress_discard_reserved :
  cover property (@(posedge clk) disable iff (off) event_valid[`MCF_COUNT_DISCARD_RESERVED]);
  cover_ingress_discard_overrun :
  cover property (@(posedge clk) disable iff (off) event_valid[`MCF_COUNT_DISCARD_OVERRUN]);

endmodule

bind mcf_ingress mcf_ingress_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .INPUT_WORDS (INPUT_WORDS)
) u_ingress_checker (.*);
