`include "mcf_defs.vh"

// Input memory: INPUT_WORDS words of two samples in groups of 2,048 words, each
// group one RAM wrapper of 16 register file macros. Reads and writes pass the
// same three register stages (input, branch, group), so no register drives
// more than five copies or the macros of one group, and the read data comes
// back through a registered pick per branch and a final OR stage. A read and
// a write therefore reach the macros in the order they had at the ports.
module mcf_input_memory #(
    parameter INPUT_WORDS = 40960,
    parameter ADDRESS_W   = (INPUT_WORDS <= 2) ? 1 : $clog2(INPUT_WORDS)
) (
    input wire clk,
    input wire rst_n,

    input wire                      write_enable,
    input wire [     ADDRESS_W-1:0] write_address,
    input wire [`MCF_IN_WORD_W-1:0] write_data,

    input  wire                      read_enable,
    input  wire [     ADDRESS_W-1:0] read_address,
    output wire [`MCF_IN_WORD_W-1:0] read_data
);

  localparam WIDTH = `MCF_IN_WORD_W;
  localparam GROUP_LIMIT = 2048;
  localparam GROUP_WORDS = (INPUT_WORDS < GROUP_LIMIT) ? INPUT_WORDS : GROUP_LIMIT;
  localparam GROUPS = (INPUT_WORDS + GROUP_WORDS - 1) / GROUP_WORDS;
  localparam BRANCH_SHIFT = 2;
  localparam GROUPS_PER_BRANCH = 1 << BRANCH_SHIFT;
  localparam BRANCHES = (GROUPS + GROUPS_PER_BRANCH - 1) / GROUPS_PER_BRANCH;
  localparam WORD_W = (GROUP_WORDS <= 2) ? 1 : $clog2(GROUP_WORDS);
  localparam GROUP_W = (GROUPS <= 2) ? 1 : $clog2(GROUPS);
  localparam WIDE_W = WORD_W + GROUP_W;

  // Address split, padded so that a single group still has a group field
  wire [WIDE_W-1:0] write_wide;
  wire [WIDE_W-1:0] read_wide;

  assign write_wide[ADDRESS_W-1:0] = write_address;
  assign read_wide[ADDRESS_W-1:0]  = read_address;

  generate
    if (WIDE_W > ADDRESS_W) begin : g_address_pad
      assign write_wide[WIDE_W-1:ADDRESS_W] = {(WIDE_W - ADDRESS_W) {1'b0}};
      assign read_wide[WIDE_W-1:ADDRESS_W]  = {(WIDE_W - ADDRESS_W) {1'b0}};
    end
  endgenerate

  // Input stage
  reg               in_write_valid_reg;
  reg [GROUP_W-1:0] in_write_group_reg;
  reg [ WORD_W-1:0] in_write_word_reg;
  reg [  WIDTH-1:0] in_write_data_reg;
  reg               in_read_valid_reg;
  reg [GROUP_W-1:0] in_read_group_reg;
  reg [ WORD_W-1:0] in_read_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_write_valid_reg <= 1'b0;
      in_read_valid_reg  <= 1'b0;
    end else begin
      in_write_valid_reg <= write_enable;
      in_read_valid_reg  <= read_enable;
    end
  end

  always @(posedge clk) begin
    in_write_group_reg <= write_wide[WIDE_W-1:WORD_W];
    in_write_word_reg  <= write_wide[WORD_W-1:0];
    in_write_data_reg  <= write_data;
    in_read_group_reg  <= read_wide[WIDE_W-1:WORD_W];
    in_read_word_reg   <= read_wide[WORD_W-1:0];
  end

  wire [WIDTH-1:0] group_data [  0:GROUPS-1];
  wire [WIDTH-1:0] branch_data[0:BRANCHES-1];

  genvar branch;
  genvar leaf;
  generate
    for (branch = 0; branch < BRANCHES; branch = branch + 1) begin : g_branch
      localparam FIRST = branch * GROUPS_PER_BRANCH;
      localparam LEAVES = (GROUPS - FIRST < GROUPS_PER_BRANCH) ? GROUPS - FIRST : GROUPS_PER_BRANCH;

      // Branch stage, one copy of the inputs per four groups
      reg write_valid_reg;
      reg [GROUP_W-1:0] write_group_reg;
      reg [WORD_W-1:0] write_word_reg;
      reg [WIDTH-1:0] write_data_reg;
      reg read_valid_reg;
      reg [GROUP_W-1:0] read_group_reg;
      reg [WORD_W-1:0] read_word_reg;

      wire write_here = in_write_valid_reg && ((in_write_group_reg >> BRANCH_SHIFT) == branch);
      wire read_here = in_read_valid_reg && ((in_read_group_reg >> BRANCH_SHIFT) == branch);

      always @(posedge clk) begin
        if (!rst_n) begin
          write_valid_reg <= 1'b0;
          read_valid_reg  <= 1'b0;
        end else begin
          write_valid_reg <= write_here;
          read_valid_reg  <= read_here;
        end
      end

      // Copies load only for their own branch. Copies with the same input
      // would otherwise be merged by synthesis into one register again.
      always @(posedge clk) begin
        if (write_here) begin
          write_group_reg <= in_write_group_reg;
          write_word_reg  <= in_write_word_reg;
          write_data_reg  <= in_write_data_reg;
        end
        if (read_here) begin
          read_group_reg <= in_read_group_reg;
          read_word_reg  <= in_read_word_reg;
        end
      end

      wire [LEAVES-1:0] data_pick;

      for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_group
        localparam GROUP = FIRST + leaf;
        localparam DEPTH = (INPUT_WORDS - GROUP * GROUP_WORDS < GROUP_WORDS) ?
            INPUT_WORDS - GROUP * GROUP_WORDS : GROUP_WORDS;
        localparam DEPTH_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH);

        // Group stage, the only registers that drive the group's macros
        reg                group_write_enable_reg;
        reg  [DEPTH_W-1:0] group_write_address_reg;
        reg  [  WIDTH-1:0] group_write_data_reg;
        reg                group_read_enable_reg;
        reg  [DEPTH_W-1:0] group_read_address_reg;
        reg                group_pick_reg;

        wire               write_hit = write_valid_reg && (write_group_reg == GROUP);
        wire               read_hit = read_valid_reg && (read_group_reg == GROUP);

        always @(posedge clk) begin
          if (!rst_n) begin
            group_write_enable_reg <= 1'b0;
            group_read_enable_reg  <= 1'b0;
            group_pick_reg         <= 1'b0;
          end else begin
            group_write_enable_reg <= write_hit;
            group_read_enable_reg  <= read_hit;
            group_pick_reg         <= group_read_enable_reg;
          end
        end

        always @(posedge clk) begin
          if (write_hit) begin
            group_write_address_reg <= write_word_reg[DEPTH_W-1:0];
            group_write_data_reg    <= write_data_reg;
          end
          if (read_hit) begin
            group_read_address_reg <= read_word_reg[DEPTH_W-1:0];
          end
        end

        mcf_ram_1r1w #(
            .WIDTH(WIDTH),
            .DEPTH(DEPTH)
        ) u_ram (
            .clk          (clk),
            .write_enable (group_write_enable_reg),
            .write_address(group_write_address_reg),
            .write_data   (group_write_data_reg),
            .read_enable  (group_read_enable_reg),
            .read_address (group_read_address_reg),
            .read_data    (group_data[GROUP])
        );

        assign data_pick[leaf] = group_pick_reg;
      end

      // Pick of the branch, zero when the read went to another branch
      reg     [WIDTH-1:0] pick;
      reg     [WIDTH-1:0] data_reg;
      integer             pick_index;

      always @(*) begin
        pick = {WIDTH{1'b0}};
        for (pick_index = 0; pick_index < LEAVES; pick_index = pick_index + 1) begin
          pick = pick | (group_data[FIRST+pick_index] & {WIDTH{data_pick[pick_index]}});
        end
      end

      always @(posedge clk) begin
        data_reg <= pick;
      end

      assign branch_data[branch] = data_reg;
    end
  endgenerate

  // Output stage
  reg [WIDTH-1:0] merged;
  reg [WIDTH-1:0] out_data_reg;
  integer merge_index;

  always @(*) begin
    merged = {WIDTH{1'b0}};
    for (merge_index = 0; merge_index < BRANCHES; merge_index = merge_index + 1) begin
      merged = merged | branch_data[merge_index];
    end
  end

  always @(posedge clk) begin
    out_data_reg <= merged;
  end

  assign read_data = out_data_reg;

endmodule
