// Search lane read-modify-write hazards and readout exclusion
module mcf_search_lane_checker #(
    parameter ADDRESS_W = 7,
    parameter DEPTH = 1 << ADDRESS_W
) (
    input logic clk,
    input logic rst_n,

    input logic                 slot_use,
    input logic [ADDRESS_W-1:0] slot_address,
    input logic                 readout_valid,
    input logic [ADDRESS_W-1:0] readout_address,
    input logic                 scale_valid_reg,
    input logic                 scale_first_reg,
    input logic                 scale_near_reg,
    input logic                 scale_far_reg,
    input logic [ADDRESS_W-1:0] scale_address_reg,
    input logic                 sum_valid_reg,
    input logic [ADDRESS_W-1:0] sum_address_reg
);

  // Assertions start with the first reset, because the simulator may see a
  // clock edge before it with every flop at a random value
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire                  off = !rst_n || !reset_seen;

  logic                 written_valid_reg;
  logic [ADDRESS_W-1:0] written_address_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_valid_reg <= 1'b0;
    end else begin
      written_valid_reg <= sum_valid_reg;
    end
  end

  always_ff @(posedge clk) begin
    written_address_reg <= sum_address_reg;
  end

  wire near_hit = sum_valid_reg && sum_address_reg == scale_address_reg;
  wire far_hit = written_valid_reg && written_address_reg == scale_address_reg;

  // The RAM word is stale for both hits, so each must be forwarded
  near_hit_forwarded :
  assert property (@(posedge clk) disable iff (off)
      scale_valid_reg && !scale_first_reg && near_hit |-> scale_near_reg);

  far_hit_forwarded :
  assert property (@(posedge clk) disable iff (off)
      scale_valid_reg && !scale_first_reg && far_hit && !near_hit |-> scale_far_reg);

  no_false_forward :
  assert property (@(posedge clk) disable iff (off)
      scale_valid_reg && !scale_first_reg |-> (!scale_near_reg || near_hit) &&
      (!scale_far_reg || far_hit));

  // A first-pilot sum starts from zero and has no earlier hit
  first_has_no_hit :
  assert property (@(posedge clk) disable iff (off)
      scale_valid_reg && scale_first_reg |-> !near_hit && !far_hit);

  readout_exclusive :
  assert property (@(posedge clk) disable iff (off) !(readout_valid && slot_use));

  // The sum RAM may be shallower than its address space
  addresses_in_depth :
  assert property (@(posedge clk) disable iff (off)
      (!slot_use || int'(slot_address) < DEPTH) &&
      (!readout_valid || int'(readout_address) < DEPTH) &&
      (!sum_valid_reg || int'(sum_address_reg) < DEPTH));

endmodule

bind mcf_search_lane mcf_search_lane_checker #(
    .ADDRESS_W(ADDRESS_W),
    .DEPTH(DEPTH)
) u_checker (.*);
