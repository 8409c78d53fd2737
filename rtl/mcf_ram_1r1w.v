// Simple dual-port RAM, one write and one registered read port
//
// A read of the address being written in the same cycle returns the old
// word. Arrays up to 4,096 bits are flops. Larger ones are tiled from the
// platform's 1R1W register file macros, chosen by depth, with rows selected by
// the upper address bits and columns side by side. The macros leave a read of
// the word being written undefined, and their read data after a cycle without
// a read, so a write is held one cycle in a pending register and reaches the
// macro on the next edge. A read of the pending address takes the pending
// word instead, and a cycle without a read repeats the last read data.
module mcf_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 1024,
    parameter ADDRESS_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input wire clk,

    input wire                 write_enable,
    input wire [ADDRESS_W-1:0] write_address,
    input wire [    WIDTH-1:0] write_data,

    input  wire                 read_enable,
    input  wire [ADDRESS_W-1:0] read_address,
    output wire [    WIDTH-1:0] read_data
);

  localparam FLOP_BITS = 4096;

  // Macro shape by depth
  localparam MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam MACRO_ADDRESS_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS <= 2) ? 1 : $clog2(ROWS);
  localparam TILE_W = COLUMNS * MACRO_WIDTH;
  localparam WIDE_ADDRESS_W = (ADDRESS_W > MACRO_ADDRESS_W) ? ADDRESS_W : MACRO_ADDRESS_W;

  generate
    if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] storage  [0:DEPTH-1];
      reg [WIDTH-1:0] data_reg;

      always @(posedge clk) begin
        if (write_enable) begin
          storage[write_address] <= write_data;
        end
      end

      always @(posedge clk) begin
        if (read_enable) begin
          data_reg <= storage[read_address];
        end
      end

      assign read_data = data_reg;
    end else begin : g_macros
      // Pending write, one cycle behind the port. It follows write_enable
      // every cycle, so it needs no reset.
      reg                 pending_valid_reg;
      reg [ADDRESS_W-1:0] pending_address_reg;
      reg [    WIDTH-1:0] pending_data_reg;

      always @(posedge clk) begin
        pending_valid_reg   <= write_enable;
        pending_address_reg <= write_address;
        pending_data_reg    <= write_data;
      end

      // Address split, addresses narrower than the macro's padded with zeros
      wire [ WIDE_ADDRESS_W-1:0] write_wide;
      wire [ WIDE_ADDRESS_W-1:0] read_wide;
      wire [MACRO_ADDRESS_W-1:0] write_word = write_wide[MACRO_ADDRESS_W-1:0];
      wire [MACRO_ADDRESS_W-1:0] read_word = read_wide[MACRO_ADDRESS_W-1:0];
      wire [          ROW_W-1:0] write_row;
      wire [          ROW_W-1:0] read_row;

      assign write_wide[ADDRESS_W-1:0] = pending_address_reg;
      assign read_wide[ADDRESS_W-1:0]  = read_address;

      if (WIDE_ADDRESS_W > ADDRESS_W) begin : g_address_pad
        assign write_wide[WIDE_ADDRESS_W-1:ADDRESS_W] = {(WIDE_ADDRESS_W - ADDRESS_W) {1'b0}};
        assign read_wide[WIDE_ADDRESS_W-1:ADDRESS_W]  = {(WIDE_ADDRESS_W - ADDRESS_W) {1'b0}};
      end

      if (ROWS == 1) begin : g_one_row
        assign write_row = 1'b0;
        assign read_row  = 1'b0;
      end else begin : g_row_bits
        assign write_row = write_wide[WIDE_ADDRESS_W-1:MACRO_ADDRESS_W];
        assign read_row  = read_wide[WIDE_ADDRESS_W-1:MACRO_ADDRESS_W];
      end

      // Read side: row of the read, and the word that replaces the macro's
      // data after a pending-address hit or a cycle without a read
      reg             hold_select_reg;
      reg [WIDTH-1:0] hold_data_reg;
      reg [ROW_W-1:0] read_row_reg;

      always @(posedge clk) begin
        if (read_enable) begin
          hold_select_reg <= pending_valid_reg && (pending_address_reg == read_address);
          hold_data_reg   <= pending_data_reg;
          read_row_reg    <= read_row;
        end else begin
          hold_select_reg <= 1'b1;
          hold_data_reg   <= read_data;
        end
      end

      // Tile inputs, unused top columns written as zero
      wire [TILE_W-1:0] tile_write_data;
      wire [TILE_W-1:0] tile_write_mask = {TILE_W{1'b1}};

      assign tile_write_data[WIDTH-1:0] = pending_data_reg;

      if (TILE_W > WIDTH) begin : g_data_pad
        assign tile_write_data[TILE_W-1:WIDTH] = {(TILE_W - WIDTH) {1'b0}};
      end

      wire [TILE_W-1:0] row_data[0:ROWS-1];

      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_write = pending_valid_reg && (write_row == row);
        wire row_read = read_enable && (read_row == row);

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          localparam LOW = column * MACRO_WIDTH;

          if (MACRO_DEPTH == 32) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .wen_in   (row_write),
                .waddr_in (write_word),
                .wdata_in (tile_write_data[LOW+:MACRO_WIDTH]),
                .wmask_in (tile_write_mask[LOW+:MACRO_WIDTH]),
                .ren_in   (row_read),
                .raddr_in (read_word),
                .rdata_out(row_data[row][LOW+:MACRO_WIDTH])
            );
          end else if (MACRO_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .wen_in   (row_write),
                .waddr_in (write_word),
                .wdata_in (tile_write_data[LOW+:MACRO_WIDTH]),
                .wmask_in (tile_write_mask[LOW+:MACRO_WIDTH]),
                .ren_in   (row_read),
                .raddr_in (read_word),
                .rdata_out(row_data[row][LOW+:MACRO_WIDTH])
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .wen_in   (row_write),
                .waddr_in (write_word),
                .wdata_in (tile_write_data[LOW+:MACRO_WIDTH]),
                .wmask_in (tile_write_mask[LOW+:MACRO_WIDTH]),
                .ren_in   (row_read),
                .raddr_in (read_word),
                .rdata_out(row_data[row][LOW+:MACRO_WIDTH])
            );
          end
        end
      end

      // Read data: the row read last, or the held word
      /* verilator lint_off UNUSEDSIGNAL */
      // The top columns past WIDTH carry no data.
      wire [TILE_W-1:0] macro_data = row_data[read_row_reg];
      /* verilator lint_on UNUSEDSIGNAL */

      assign read_data = hold_select_reg ? hold_data_reg : macro_data[WIDTH-1:0];
    end
  endgenerate

endmodule
