`include "mcf_defs.vh"

// Pipelined earliest-deadline comparison tree.
// Candidates are padded to a power of two and reduced pairwise, one
// registered level per cycle, so the winner trails its inputs by LEVELS
// cycles. Deadlines compare wrap-safe by the sign of their difference, and
// a tie goes to the lower candidate index.
module mcf_edf_tree #(
    parameter NUM_CANDIDATES = 20,
    parameter KEY_W          = `MCF_TIME_W,
    parameter LEVELS         = (NUM_CANDIDATES <= 2) ? 1 : $clog2(NUM_CANDIDATES),
    parameter INDEX_W        = LEVELS
) (
    input wire clk,
    input wire rst_n,

    input wire [      NUM_CANDIDATES-1:0] candidate_valid,
    input wire [NUM_CANDIDATES*KEY_W-1:0] candidate_key,

    output wire               winner_valid,
    output wire [INDEX_W-1:0] winner_index,
    output wire [  KEY_W-1:0] winner_key
);

  localparam LEAVES = 1 << LEVELS;
  localparam NODES = 2 * LEAVES;

  // Heap numbering: node 1 is the root, leaves sit at LEAVES..NODES-1
  wire [            NODES-1:1] node_valid;
  wire [  (NODES-1)*KEY_W-1:0] node_key;
  wire [(NODES-1)*INDEX_W-1:0] node_index;

  genvar node;
  generate
    for (node = LEAVES; node < NODES; node = node + 1) begin : g_leaf
      if (node - LEAVES < NUM_CANDIDATES) begin : g_used
        assign node_valid[node] = candidate_valid[node-LEAVES];
        assign node_key[(node-1)*KEY_W+:KEY_W] = candidate_key[(node-LEAVES)*KEY_W+:KEY_W];
      end else begin : g_pad
        assign node_valid[node] = 1'b0;
        assign node_key[(node-1)*KEY_W+:KEY_W] = {KEY_W{1'b0}};
      end
      localparam integer LEAF_NUMBER = node - LEAVES;
      localparam [INDEX_W-1:0] LEAF_INDEX = LEAF_NUMBER[INDEX_W-1:0];
      assign node_index[(node-1)*INDEX_W+:INDEX_W] = LEAF_INDEX;
    end

    for (node = 1; node < LEAVES; node = node + 1) begin : g_node
      wire               left_valid = node_valid[2*node];
      wire               right_valid = node_valid[2*node+1];
      wire [  KEY_W-1:0] left_key = node_key[(2*node-1)*KEY_W+:KEY_W];
      wire [  KEY_W-1:0] right_key = node_key[2*node*KEY_W+:KEY_W];
      wire [  KEY_W-1:0] difference = right_key - left_key;
      wire               take_right = right_valid && (!left_valid || difference[KEY_W-1]);

      reg                valid_reg;
      reg  [  KEY_W-1:0] key_reg;
      reg  [INDEX_W-1:0] index_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= left_valid || right_valid;
        end
      end

      always @(posedge clk) begin
        if (take_right) begin
          key_reg   <= right_key;
          index_reg <= node_index[2*node*INDEX_W+:INDEX_W];
        end else begin
          key_reg   <= left_key;
          index_reg <= node_index[(2*node-1)*INDEX_W+:INDEX_W];
        end
      end

      assign node_valid[node] = valid_reg;
      assign node_key[(node-1)*KEY_W+:KEY_W] = key_reg;
      assign node_index[(node-1)*INDEX_W+:INDEX_W] = index_reg;
    end
  endgenerate

  assign winner_valid = node_valid[1];
  assign winner_index = node_index[0+:INDEX_W];
  assign winner_key   = node_key[0+:KEY_W];

endmodule
