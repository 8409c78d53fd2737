`include "mcf_defs.vh"

// Shadow and active pilot tables, 48 positions per channel (32 acquisition, then
// 16 tracking), packed four 12-bit entries to a 48-bit word, 12 words per
// channel. The shadow read port is shared by the commit check, the copy into
// the active table at apply, the read-modify-write of a host write and host
// reads, in that order. The active read port serves the tracking capture first
// and the acquisition when the capture is idle. After reset both tables are
// cleared, one word per cycle, before any access is taken.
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
    output wire                          table_read_ready,
    input  wire [    `MCF_CHANNEL_W-1:0] table_read_channel,
    input  wire [`MCF_TABLE_INDEX_W-1:0] table_read_index,
    output wire [   `MCF_POSITION_W-1:0] table_read_data,
    input  wire                          tracking_read_valid,
    input  wire [    `MCF_CHANNEL_W-1:0] tracking_read_channel,
    input  wire [  `MCF_TRK_INDEX_W-1:0] tracking_read_index,
    output wire [   `MCF_POSITION_W-1:0] tracking_read_data
);

  localparam CW = `MCF_CHANNEL_W;
  localparam IW = `MCF_TABLE_INDEX_W;
  localparam PW = `MCF_POSITION_W;
  localparam LANES = 4;
  localparam LANE_W = 2;
  localparam WORD_INDEX_W = IW - LANE_W;
  localparam WORDS = 12;
  localparam WORD_W = LANES * PW;
  localparam SUM_W = CW + WORD_INDEX_W;
  localparam DEPTH = NUM_CHANNELS * WORDS;
  localparam ADDRESS_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH);
  localparam COUNT_W = $clog2(NUM_CHANNELS + 1);
  localparam INDEX_W = (NUM_CHANNELS <= 2) ? 1 : $clog2(NUM_CHANNELS);
  localparam integer LAST_WORD_ADDRESS = DEPTH - 1;
  localparam [ADDRESS_W-1:0] LAST_ADDRESS = LAST_WORD_ADDRESS[ADDRESS_W-1:0];
  localparam [WORD_INDEX_W-1:0] LAST_WORD = WORDS - 1;
  localparam [IW-1:0] TRACK_BASE = 6'd32;

  // Word address = channel * 12 + index / 4. A table of fewer than 16 channels
  // leaves the top bits of the sum unused.
  /* verilator lint_off UNUSEDSIGNAL */
  function [ADDRESS_W-1:0] word_address;
    input [CW-1:0] word_channel;
    input [WORD_INDEX_W-1:0] word;
    reg [SUM_W-1:0] sum;
    begin
      sum = ({{WORD_INDEX_W{1'b0}}, word_channel} << 3) + ({{WORD_INDEX_W{1'b0}}, word_channel} << 2)
          + {{CW{1'b0}}, word};
      word_address = sum[ADDRESS_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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
  reg  [WORD_INDEX_W-1:0] copy_word_reg;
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

  // Copy sequencer, one word per cycle in which the check leaves the port free.
  // The check goes first, because a check has a 64-cycle bound and a copy has
  // only to finish before the new table is read.
  wire                 copy_read = copy_active_reg && !scan_valid;
  wire [ADDRESS_W-1:0] copy_address = word_address(copy_channel_reg, copy_word_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_active_reg  <= 1'b0;
      copy_channel_reg <= {CW{1'b0}};
      copy_word_reg    <= {WORD_INDEX_W{1'b0}};
      copy_write_reg   <= 1'b0;
    end else begin
      copy_write_reg <= copy_read;
      if (queue_pop) begin
        copy_active_reg  <= 1'b1;
        copy_channel_reg <= queue_channel;
        copy_word_reg    <= {WORD_INDEX_W{1'b0}};
      end else if (copy_read) begin
        copy_word_reg <= copy_word_reg + 1'b1;
        if (copy_word_reg == LAST_WORD) begin
          copy_active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (copy_read) begin
      copy_write_address_reg <= copy_address;
    end
  end

  // Host writes wait while a check holds the table or an apply is queued or
  // copied, so the check sees one consistent table and the copy takes the table
  // as it was checked
  wire write_allowed = tables_ready && !scan_busy && !apply_valid && !copy_active_reg
      && !queue_valid;

  // Every host write that touches the entry first reads its word, because the
  // other three entries of the word must be written back unchanged. The word
  // cannot change meanwhile, since only the host writes the shadow table and it
  // has one write outstanding.
  wire entry_write = |host_write_strobe;
  reg merge_read_reg;
  reg merge_ready_reg;
  reg [WORD_W-1:0] merge_data_reg;

  wire merge_read = host_write_valid && entry_write && !merge_read_reg && !merge_ready_reg
      && write_allowed;

  assign host_write_ready = write_allowed && (!entry_write || merge_ready_reg);
  assign host_read_ready  = tables_ready && !scan_valid && !copy_read && !merge_read;

  wire host_write_fire = host_write_valid && host_write_ready;
  wire host_read_fire = host_read_valid && host_read_ready;

  wire [WORD_W-1:0] shadow_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      merge_read_reg  <= 1'b0;
      merge_ready_reg <= 1'b0;
    end else begin
      merge_read_reg <= merge_read;
      if (host_write_fire || !host_write_valid) begin
        merge_ready_reg <= 1'b0;
      end else if (merge_read_reg) begin
        merge_ready_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (merge_read_reg) begin
      merge_data_reg <= shadow_word;
    end
  end

  // Written bytes into the entry, entry into its word
  wire [LANE_W-1:0] write_lane = host_write_index[LANE_W-1:0];
  wire [PW-1:0] old_entry = merge_data_reg[write_lane*PW+:PW];
  wire [PW-1:0] merged_entry = {
    host_write_strobe[1] ? host_write_data[PW-1:8] : old_entry[PW-1:8],
    host_write_strobe[0] ? host_write_data[7:0] : old_entry[7:0]
  };

  reg [WORD_W-1:0] merged_word;
  integer lane;
  always @(*) begin
    merged_word = merge_data_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (write_lane == lane[LANE_W-1:0]) begin
        merged_word[lane*PW+:PW] = merged_entry;
      end
    end
  end

  // Shadow table
  wire shadow_write = clear_reg || (host_write_fire && entry_write);
  wire [ADDRESS_W-1:0] host_write_address = word_address(
      host_write_channel, host_write_index[IW-1:LANE_W]
  );
  wire [ADDRESS_W-1:0] shadow_write_address = clear_reg ? clear_address_reg : host_write_address;
  wire [WORD_W-1:0] shadow_write_data = clear_reg ? {WORD_W{1'b0}} : merged_word;
  wire shadow_read = scan_valid || copy_read || merge_read || host_read_fire;

  reg [ADDRESS_W-1:0] shadow_read_address;
  reg [LANE_W-1:0] shadow_read_lane;
  always @(*) begin
    if (scan_valid) begin
      shadow_read_address = word_address(scan_channel, scan_index[IW-1:LANE_W]);
      shadow_read_lane    = scan_index[LANE_W-1:0];
    end else if (copy_read) begin
      shadow_read_address = copy_address;
      shadow_read_lane    = {LANE_W{1'b0}};
    end else if (merge_read) begin
      shadow_read_address = host_write_address;
      shadow_read_lane    = write_lane;
    end else begin
      shadow_read_address = word_address(host_read_channel, host_read_index[IW-1:LANE_W]);
      shadow_read_lane    = host_read_index[LANE_W-1:0];
    end
  end

  mcf_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH)
  ) u_shadow (
      .clk          (clk),
      .write_enable (shadow_write),
      .write_address(shadow_write_address),
      .write_data   (shadow_write_data),
      .read_enable  (shadow_read),
      .read_address (shadow_read_address),
      .read_data    (shadow_word)
  );

  // The lane follows the read, so the entry holds with the word after a cycle
  // without a read, as the readers expect of the RAM
  reg [LANE_W-1:0] shadow_lane_reg;
  always @(posedge clk) begin
    if (shadow_read) begin
      shadow_lane_reg <= shadow_read_lane;
    end
  end

  assign shadow_read_data = shadow_word[shadow_lane_reg*PW+:PW];

  // Active table
  wire [IW-1:0] tracking_index = TRACK_BASE | {{(IW - `MCF_TRK_INDEX_W) {1'b0}}, tracking_read_index};
  wire [ADDRESS_W-1:0] active_read_address = tracking_read_valid ? word_address(
      tracking_read_channel, tracking_index[IW-1:LANE_W]
  ) : word_address(
      table_read_channel, table_read_index[IW-1:LANE_W]
  );
  wire [LANE_W-1:0] active_read_lane = tracking_read_valid ? tracking_index[LANE_W-1:0]
      : table_read_index[LANE_W-1:0];
  wire active_read = table_read_valid || tracking_read_valid;
  wire [WORD_W-1:0] active_word;

  reg [LANE_W-1:0] active_lane_reg;
  always @(posedge clk) begin
    if (active_read) begin
      active_lane_reg <= active_read_lane;
    end
  end

  wire [PW-1:0] active_read_data = active_word[active_lane_reg*PW+:PW];

  assign table_read_ready   = !tracking_read_valid;
  assign table_read_data    = active_read_data;
  assign tracking_read_data = active_read_data;

  wire active_write = clear_reg || copy_write_reg;
  wire [ADDRESS_W-1:0] active_write_address = clear_reg ? clear_address_reg : copy_write_address_reg;
  wire [WORD_W-1:0] active_write_data = clear_reg ? {WORD_W{1'b0}} : shadow_word;

  mcf_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH)
  ) u_active (
      .clk          (clk),
      .write_enable (active_write),
      .write_address(active_write_address),
      .write_data   (active_write_data),
      .read_enable  (active_read),
      .read_address (active_read_address),
      .read_data    (active_word)
  );

endmodule
