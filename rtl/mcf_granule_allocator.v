`include "mcf_defs.vh"

// Granule pool of the input memory and the next-granule table that chains
// every ring. Free granules are a linked list plus a never-used region above a
// watermark, so the table needs no initialization after reset. A build pops and
// links one granule a cycle, a drained ring is spliced onto the list in one
// cycle, and every table write is repeated on chain_write for the feeder's copy.
module mcf_granule_allocator #(
    parameter GRANULES = 320
) (
    input wire clk,
    input wire rst_n,

    // Reservation at commit, the ring head is popped in the same cycle
    input  wire                      reserve_valid,
    input  wire [`MCF_GRANULE_W-1:0] reserve_granules,
    input  wire [`MCF_CHANNEL_W-1:0] reserve_channel,
    input  wire                      reserve_slot,
    output wire [`MCF_GRANULE_W-1:0] reserve_head,
    output wire                      busy,

    // Ring closed
    output wire                      build_done_valid,
    output wire [`MCF_CHANNEL_W-1:0] build_done_channel,
    output wire                      build_done_slot,
    output wire [`MCF_GRANULE_W-1:0] build_done_tail,

    // Ring return
    input  wire                      splice_valid,
    input  wire [`MCF_GRANULE_W-1:0] splice_head,
    input  wire [`MCF_GRANULE_W-1:0] splice_tail,
    input  wire [`MCF_GRANULE_W-1:0] splice_granules,
    output wire                      splice_ready,

    // Writer look-up, a reduced pool leaves the upper granule bits unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`MCF_GRANULE_W-1:0] lookup_granule,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`MCF_GRANULE_W-1:0] lookup_next,

    // Table copy for the feeder
    output reg                      chain_write_valid,
    output reg [`MCF_GRANULE_W-1:0] chain_write_granule,
    output reg [`MCF_GRANULE_W-1:0] chain_write_next,

    output wire [`MCF_GRANULE_COUNT_W-1:0] free_granules
);

  localparam GW = `MCF_GRANULE_W;
  localparam CW = `MCF_CHANNEL_W;
  localparam COUNT_W = `MCF_GRANULE_COUNT_W;
  localparam TABLE_INDEX_W = (GRANULES <= 2) ? 1 : $clog2(GRANULES);

  // The table is 2,880 bits at the default size, under the macro threshold, so
  // it stays in flops with combinational reads. That lets the writer follow a
  // link in the cycle it crosses a granule boundary, with no look-ahead.
  reg [GW-1:0] next_granule_reg[0:GRANULES-1];

  reg [GW-1:0] list_head_reg;
  reg [GW-1:0] list_tail_reg;
  reg [COUNT_W-1:0] list_count_reg;
  reg [COUNT_W-1:0] fresh_reg;
  reg [COUNT_W-1:0] free_count_reg;

  reg building_reg;
  reg [GW-1:0] build_left_reg;
  reg [GW-1:0] build_first_reg;
  reg [GW-1:0] build_previous_reg;
  reg [CW-1:0] build_channel_reg;
  reg build_slot_reg;

  // Pop from the list, else from the never-used region
  wire pop_from_list = (list_count_reg != {COUNT_W{1'b0}});
  wire [GW-1:0] pop_granule = pop_from_list ? list_head_reg : fresh_reg[GW-1:0];
  wire build_pop = building_reg && (build_left_reg != {GW{1'b0}});
  wire build_close = building_reg && (build_left_reg == {GW{1'b0}});
  wire pop = reserve_valid || build_pop;
  wire splice_fire = splice_valid && splice_ready;
  wire splice_link = splice_fire && pop_from_list;

  // Table write port
  wire table_write = build_pop || build_close || splice_link;
  wire [GW-1:0] table_write_granule = splice_link ? list_tail_reg : build_previous_reg;
  wire [     GW-1:0] table_write_next =
      splice_link ? splice_head : (build_close ? build_first_reg : pop_granule);

  assign reserve_head       = pop_granule;
  assign busy               = building_reg;
  assign build_done_valid   = build_close;
  assign build_done_channel = build_channel_reg;
  assign build_done_slot    = build_slot_reg;
  assign build_done_tail    = build_previous_reg;
  assign splice_ready       = !building_reg && !reserve_valid;
  assign lookup_next        = next_granule_reg[lookup_granule[TABLE_INDEX_W-1:0]];
  assign free_granules      = free_count_reg;

  always @(posedge clk) begin
    if (table_write) begin
      next_granule_reg[table_write_granule[TABLE_INDEX_W-1:0]] <= table_write_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      list_head_reg      <= {GW{1'b0}};
      list_tail_reg      <= {GW{1'b0}};
      list_count_reg     <= {COUNT_W{1'b0}};
      fresh_reg          <= {COUNT_W{1'b0}};
      free_count_reg     <= GRANULES[COUNT_W-1:0];
      building_reg       <= 1'b0;
      build_left_reg     <= {GW{1'b0}};
      build_first_reg    <= {GW{1'b0}};
      build_previous_reg <= {GW{1'b0}};
      build_channel_reg  <= {CW{1'b0}};
      build_slot_reg     <= 1'b0;
    end else begin
      // Pool
      if (pop) begin
        if (pop_from_list) begin
          list_head_reg  <= next_granule_reg[list_head_reg[TABLE_INDEX_W-1:0]];
          list_count_reg <= list_count_reg - 1'b1;
        end else begin
          fresh_reg <= fresh_reg + 1'b1;
        end
      end else if (splice_fire) begin
        if (!pop_from_list) begin
          list_head_reg <= splice_head;
        end
        list_tail_reg  <= splice_tail;
        list_count_reg <= list_count_reg + {1'b0, splice_granules};
      end

      // Reservation count
      if (reserve_valid) begin
        free_count_reg <= free_count_reg - {1'b0, reserve_granules};
      end else if (splice_fire) begin
        free_count_reg <= free_count_reg + {1'b0, splice_granules};
      end

      // Ring build
      if (reserve_valid) begin
        building_reg       <= 1'b1;
        build_left_reg     <= reserve_granules - 1'b1;
        build_first_reg    <= pop_granule;
        build_previous_reg <= pop_granule;
        build_channel_reg  <= reserve_channel;
        build_slot_reg     <= reserve_slot;
      end else if (build_pop) begin
        build_left_reg     <= build_left_reg - 1'b1;
        build_previous_reg <= pop_granule;
      end else if (build_close) begin
        building_reg <= 1'b0;
      end
    end
  end

  // Table copy
  always @(posedge clk) begin
    if (!rst_n) begin
      chain_write_valid <= 1'b0;
    end else begin
      chain_write_valid <= table_write;
    end
  end

  always @(posedge clk) begin
    chain_write_granule <= table_write_granule;
    chain_write_next    <= table_write_next;
  end

endmodule
