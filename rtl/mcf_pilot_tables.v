`include "mcf_defs.vh"

// Shadow and active pilot tables, 48 positions per channel (32 acquisition, then
// 16 tracking). The shadow table is kept twice: the primary copy serves host reads
// and the commit check, and the mirror feeds the copy into the active table at
// apply, so neither port is shared with the copy. Both shadow copies are split
// into byte lanes so a partial host write needs no read-modify-write. After reset
// every table is cleared, one entry per cycle, before any access is taken.
module mcf_pilot_tables #(
    parameter NUM_CHANNELS = 16
) (
    input wire clk,
    input wire rst_n,

    output wire tables_ready,

    // Host write to the shadow table
    input  wire                          host_write_valid,
    output wire                          host_write_ready,
    input  wire [    `MCF_CHANNEL_W-1:0] host_write_channel,
    input  wire [`MCF_TABLE_INDEX_W-1:0] host_write_index,
    input  wire [   `MCF_POSITION_W-1:0] host_write_data,
    input  wire [                   1:0] host_write_strobe,

    // Host and commit check reads of the shadow table, latency 1
    input  wire                          host_read_valid,
    output wire                          host_read_ready,
    input  wire [    `MCF_CHANNEL_W-1:0] host_read_channel,
    input  wire [`MCF_TABLE_INDEX_W-1:0] host_read_index,
    input  wire                          scan_valid,
    input  wire [    `MCF_CHANNEL_W-1:0] scan_channel,
    input  wire [`MCF_TABLE_INDEX_W-1:0] scan_index,
    input  wire                          scan_busy,
    output wire [   `MCF_POSITION_W-1:0] shadow_read_data,

    // Apply copies the shadow table into the active one
    input wire                      apply_valid,
    input wire [`MCF_CHANNEL_W-1:0] apply_channel,

    // Active table, latency 1
    input  wire                          table_read_valid,
    input  wire [    `MCF_CHANNEL_W-1:0] table_read_channel,
    input  wire [`MCF_TABLE_INDEX_W-1:0] table_read_index,
    output wire [   `MCF_POSITION_W-1:0] table_read_data
);

  localparam CW = `MCF_CHANNEL_W;
  localparam IW = `MCF_TABLE_INDEX_W;
  localparam PW = `MCF_POSITION_W;
  localparam ENTRIES = 48;
  localparam DEPTH = NUM_CHANNELS * ENTRIES;
  localparam ADDRESS_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH);
  localparam COUNT_W = $clog2(NUM_CHANNELS + 1);
  localparam INDEX_W = (NUM_CHANNELS <= 2) ? 1 : $clog2(NUM_CHANNELS);
  localparam integer LAST_ENTRY = DEPTH - 1;
  localparam [ADDRESS_W-1:0] LAST_ADDRESS = LAST_ENTRY[ADDRESS_W-1:0];
  localparam [IW-1:0] LAST_INDEX = ENTRIES - 1;
  localparam HIGH_W = PW - 8;

  // Entry address = channel * 48 + index
  function [ADDRESS_W-1:0] entry_address;
    input [CW-1:0] entry_channel;
    input [IW-1:0] index;
    begin
      entry_address = ({{(ADDRESS_W - CW) {1'b0}}, entry_channel} << 5)
          + ({{(ADDRESS_W - CW) {1'b0}}, entry_channel} << 4) + {{(ADDRESS_W - IW) {1'b0}}, index};
    end
  endfunction

  // Clearing after reset
  reg                 clear_reg;
  reg [ADDRESS_W-1:0] clear_address_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg         <= 1'b1;
      clear_address_reg <= {ADDRESS_W{1'b0}};
    end else if (clear_reg) begin
      clear_address_reg <= clear_address_reg + 1'b1;
      if (clear_address_reg == LAST_ADDRESS) begin
        clear_reg <= 1'b0;
      end
    end
  end

  assign tables_ready = !clear_reg;

  // Copy queue, at most one entry per channel
  reg  [NUM_CHANNELS-1:0] queued_reg;
  reg                     copy_active_reg;
  reg  [          CW-1:0] copy_channel_reg;
  reg  [          IW-1:0] copy_index_reg;
  reg                     copy_write_reg;
  reg  [   ADDRESS_W-1:0] copy_write_address_reg;

  wire                    queue_push = apply_valid && !queued_reg[apply_channel[INDEX_W-1:0]];
  wire                    queue_valid;
  wire [          CW-1:0] queue_channel;
  wire                    queue_pop = queue_valid && !copy_active_reg && tables_ready;

  // Queue status is only observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    queue_ready;
  wire [     COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mcf_fifo #(
      .WIDTH(CW),
      .DEPTH(NUM_CHANNELS)
  ) u_copy_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push),
      .push_ready(queue_ready),
      .push_data (apply_channel),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_channel),
      .count     (queue_count)
  );

  integer channel;
  always @(posedge clk) begin
    if (!rst_n) begin
      queued_reg <= {NUM_CHANNELS{1'b0}};
    end else begin
      for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin
        if (queue_push && (apply_channel == channel[CW-1:0])) begin
          queued_reg[channel] <= 1'b1;
        end else if (queue_pop && (queue_channel == channel[CW-1:0])) begin
          queued_reg[channel] <= 1'b0;
        end
      end
    end
  end

  // Copy sequencer, one entry per cycle
  wire [ADDRESS_W-1:0] copy_address = entry_address(copy_channel_reg, copy_index_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_active_reg  <= 1'b0;
      copy_channel_reg <= {CW{1'b0}};
      copy_index_reg   <= {IW{1'b0}};
      copy_write_reg   <= 1'b0;
    end else begin
      copy_write_reg <= copy_active_reg;
      if (queue_pop) begin
        copy_active_reg  <= 1'b1;
        copy_channel_reg <= queue_channel;
        copy_index_reg   <= {IW{1'b0}};
      end else if (copy_active_reg) begin
        copy_index_reg <= copy_index_reg + 1'b1;
        if (copy_index_reg == LAST_INDEX) begin
          copy_active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    copy_write_address_reg <= copy_address;
  end

  // Host writes wait while a check holds the table or an apply is queued or
  // copied, so the check sees one consistent table and the copy takes the table
  // as it was checked
  assign host_write_ready = tables_ready && !scan_busy && !apply_valid && !copy_active_reg
      && !queue_valid;
  assign host_read_ready = tables_ready && !scan_valid;

  wire host_write_fire = host_write_valid && host_write_ready;
  wire host_read_fire = host_read_valid && host_read_ready;

  // Shadow write port, shared by both copies
  wire [ADDRESS_W-1:0] shadow_write_address = clear_reg ? clear_address_reg : entry_address(
      host_write_channel, host_write_index
  );
  wire shadow_write_low = clear_reg || (host_write_fire && host_write_strobe[0]);
  wire shadow_write_high = clear_reg || (host_write_fire && host_write_strobe[1]);
  wire [7:0] shadow_data_low = clear_reg ? 8'd0 : host_write_data[7:0];
  wire [HIGH_W-1:0] shadow_data_high = clear_reg ? {HIGH_W{1'b0}} : host_write_data[PW-1:8];

  // Primary read port, the check has priority
  wire primary_read = scan_valid || host_read_fire;
  wire [ADDRESS_W-1:0] primary_read_address = scan_valid ? entry_address(
      scan_channel, scan_index
  ) : entry_address(
      host_read_channel, host_read_index
  );

  wire [7:0] primary_low;
  wire [HIGH_W-1:0] primary_high;
  wire [7:0] mirror_low;
  wire [HIGH_W-1:0] mirror_high;

  mcf_ram_1r1w #(
      .WIDTH(8),
      .DEPTH(DEPTH)
  ) u_primary_low (
      .clk          (clk),
      .write_enable (shadow_write_low),
      .write_address(shadow_write_address),
      .write_data   (shadow_data_low),
      .read_enable  (primary_read),
      .read_address (primary_read_address),
      .read_data    (primary_low)
  );

  mcf_ram_1r1w #(
      .WIDTH(HIGH_W),
      .DEPTH(DEPTH)
  ) u_primary_high (
      .clk          (clk),
      .write_enable (shadow_write_high),
      .write_address(shadow_write_address),
      .write_data   (shadow_data_high),
      .read_enable  (primary_read),
      .read_address (primary_read_address),
      .read_data    (primary_high)
  );

  mcf_ram_1r1w #(
      .WIDTH(8),
      .DEPTH(DEPTH)
  ) u_mirror_low (
      .clk          (clk),
      .write_enable (shadow_write_low),
      .write_address(shadow_write_address),
      .write_data   (shadow_data_low),
      .read_enable  (copy_active_reg),
      .read_address (copy_address),
      .read_data    (mirror_low)
  );

  mcf_ram_1r1w #(
      .WIDTH(HIGH_W),
      .DEPTH(DEPTH)
  ) u_mirror_high (
      .clk          (clk),
      .write_enable (shadow_write_high),
      .write_address(shadow_write_address),
      .write_data   (shadow_data_high),
      .read_enable  (copy_active_reg),
      .read_address (copy_address),
      .read_data    (mirror_high)
  );

  assign shadow_read_data = {primary_high, primary_low};

  // Active table
  wire active_write = clear_reg || copy_write_reg;
  wire [ADDRESS_W-1:0] active_write_address = clear_reg ? clear_address_reg : copy_write_address_reg;
  wire [PW-1:0] active_write_data = clear_reg ? {PW{1'b0}} : {mirror_high, mirror_low};

  mcf_ram_1r1w #(
      .WIDTH(PW),
      .DEPTH(DEPTH)
  ) u_active (
      .clk          (clk),
      .write_enable (active_write),
      .write_address(active_write_address),
      .write_data   (active_write_data),
      .read_enable  (table_read_valid),
      .read_address (entry_address(table_read_channel, table_read_index)),
      .read_data    (table_read_data)
  );

endmodule
