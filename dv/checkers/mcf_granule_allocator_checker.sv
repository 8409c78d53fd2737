`include "mcf_defs.vh"

// Granule pool accounting
module mcf_granule_allocator_checker #(
    parameter GRANULES = 320
) (
    input wire clk,
    input wire rst_n,

    input wire                      reserve_valid,
    input wire [`MCF_GRANULE_W-1:0] reserve_granules,
    input wire                      splice_valid,
    input wire                      splice_ready,
    input wire                      pop,
    input wire                      splice_fire,
    input wire                      table_write,
    input wire [`MCF_GRANULE_W-1:0] table_write_granule,
    input wire [`MCF_GRANULE_W-1:0] table_write_next,
    input wire [`MCF_GRANULE_W-1:0] pop_granule,

    input wire                            building_reg,
    input wire [      `MCF_GRANULE_W-1:0] build_left_reg,
    input wire [`MCF_GRANULE_COUNT_W-1:0] list_count_reg,
    input wire [`MCF_GRANULE_COUNT_W-1:0] fresh_reg,
    input wire [`MCF_GRANULE_COUNT_W-1:0] free_count_reg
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

  wire [`MCF_GRANULE_COUNT_W:0] pool = list_count_reg + GRANULES - fresh_reg;
  wire [`MCF_GRANULE_COUNT_W:0] owed = free_count_reg + (building_reg ? {2'd0, build_left_reg} : 11'd0);

  // The pool always covers what is unreserved plus what a build still pops
  assert property (@(posedge clk) disable iff (off) owed <= pool);
  assert property (@(posedge clk) disable iff (off) fresh_reg <= GRANULES);
  assert property (@(posedge clk) disable iff (off) pop |-> pool != 0 && pop_granule < GRANULES);

  // One operation on the pool at a time
  assert property (@(posedge clk) disable iff (off) reserve_valid |-> !building_reg);
  assert property (@(posedge clk) disable iff (off) reserve_valid |-> {1'b0, reserve_granules} <= free_count_reg);
  assert property (@(posedge clk) disable iff (off) !(splice_fire && pop));
  assert property (@(posedge clk) disable iff (off) splice_valid && !building_reg && !reserve_valid |-> splice_ready);
  assert property (@(posedge clk) disable iff (off)
      table_write |-> table_write_granule < GRANULES && table_write_next < GRANULES);

endmodule

bind mcf_granule_allocator mcf_granule_allocator_checker #(
    .GRANULES(GRANULES)
) u_allocator_checker (.*);
