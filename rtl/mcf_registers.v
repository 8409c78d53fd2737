`include "mcf_defs.vh"

// AXI4-Lite register file of the block. Host writes are decoded from the held
// address and take effect in one cycle; reads go through a two-level registered
// mux (per-channel word, then block-wide select) and answer three cycles after
// the address is taken. The per-channel registers, the commit check, the pilot
// tables and the event counters sit in their own modules.
module mcf_registers #(
    parameter NUM_CHANNELS  = 16,
    parameter INPUT_WORDS   = 40960,
    parameter NUM_RETENTION = 4
) (
    input wire clk,
    input wire rst_n,

    // Host access
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [15:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [15:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    output wire irq,

    // Commit and apply
    output wire                                 commit_valid,
    output wire [           `MCF_CHANNEL_W-1:0] commit_channel,
    output wire [               `MCF_CFG_W-1:0] commit_config,
    output wire [           `MCF_GRANULE_W-1:0] commit_granules,
    output wire                                 commit_new_ring,
    output wire                                 commit_immediate,
    input  wire                                 commit_ready,
    input  wire [     `MCF_GRANULE_COUNT_W-1:0] free_granules,
    input  wire [             NUM_CHANNELS-1:0] slot_draining,
    input  wire                                 apply_valid,
    input  wire [           `MCF_CHANNEL_W-1:0] apply_channel,
    input  wire [             NUM_CHANNELS-1:0] channel_enable,
    input  wire [NUM_CHANNELS*`MCF_STATE_W-1:0] channel_state,

    // NCO
    output reg                                      frequency_write_valid,
    output reg  [               `MCF_CHANNEL_W-1:0] frequency_write_channel,
    output reg  [             `MCF_FREQUENCY_W-1:0] frequency_write_value,
    output reg                                      epoch_raise_valid,
    output reg  [               `MCF_CHANNEL_W-1:0] epoch_raise_channel,
    input  wire [NUM_CHANNELS*`MCF_FREQUENCY_W-1:0] channel_frequency,

    // Credits and retention
    output reg                                   credit_load_valid,
    output reg  [            `MCF_CHANNEL_W-1:0] credit_load_channel,
    output reg  [             `MCF_CREDIT_W-1:0] credit_load_value,
    output reg                                   credit_add_valid,
    output reg  [            `MCF_CHANNEL_W-1:0] credit_add_channel,
    output reg  [         `MCF_CREDIT_ADD_W-1:0] credit_add_value,
    input  wire [NUM_CHANNELS*`MCF_CREDIT_W-1:0] credit_count,
    output wire [                          15:0] reserve_timeout,

    // Pilot tables and settings for acquisition and tracking
    input  wire                                   table_read_valid,
    output wire                                   table_read_ready,
    input  wire [             `MCF_CHANNEL_W-1:0] table_read_channel,
    input  wire [         `MCF_TABLE_INDEX_W-1:0] table_read_index,
    output wire [            `MCF_POSITION_W-1:0] table_read_data,
    input  wire                                   tracking_table_read_valid,
    input  wire [             `MCF_CHANNEL_W-1:0] tracking_table_read_channel,
    input  wire [           `MCF_TRK_INDEX_W-1:0] tracking_table_read_index,
    output wire [            `MCF_POSITION_W-1:0] tracking_table_read_data,
    output wire [NUM_CHANNELS*`MCF_ACQ_CFG_W-1:0] acquisition_config,
    output wire [NUM_CHANNELS*`MCF_TRK_CFG_W-1:0] tracking_config,
    input  wire                                   result_write_valid,
    // A reduced build leaves the upper channel bits unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             `MCF_CHANNEL_W-1:0] result_write_channel,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [        `MCF_RESULT_INDEX_W-1:0] result_write_index,
    input  wire [                           31:0] result_write_value,
    input  wire                                   error_write_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             `MCF_CHANNEL_W-1:0] error_write_channel,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                           31:0] error_write_value,

    // Events and performance
    input wire [               `MCF_COUNTERS-1:0] event_valid,
    input wire [`MCF_COUNTERS*`MCF_CHANNEL_W-1:0] event_channel,
    input wire                                    perf_busy,
    input wire                                    perf_ready
);

  localparam CW = `MCF_CHANNEL_W;
  localparam GW = `MCF_GRANULE_W;
  localparam INDEX_W = (NUM_CHANNELS <= 2) ? 1 : $clog2(NUM_CHANNELS);
  localparam ACQ_RESULT_ADDRESS_W = INDEX_W + 1;
  localparam [31:0] ID_VALUE = 32'h4D434601;
  localparam [15:0] VERSION_BLOCK = 16'h4D43;
  localparam [7:0] VERSION_MAJOR = 8'd1;
  localparam [7:0] VERSION_MINOR = 8'd0;
  localparam integer GRANULE_TOTAL = INPUT_WORDS / `MCF_GRANULE_WORDS;
  localparam [9:0] TOTAL_GRANULES = GRANULE_TOTAL[9:0];
  localparam [7:0] CHANNEL_COUNT = NUM_CHANNELS[7:0];
  localparam [3:0] RETENTION_COUNT = NUM_RETENTION[3:0];
  localparam [15:0] RESERVE_TIMEOUT_RESET = 16'd4;

  // Address blocks, address[15:12]
  localparam [3:0] BLOCK_GLOBAL = 4'd0;
  localparam [3:0] BLOCK_CHANNEL = 4'd1;
  localparam [3:0] BLOCK_TABLE = 4'd2;

  // Global words
  localparam [5:0] WORD_ID = 6'd0;
  localparam [5:0] WORD_PARAMS = 6'd1;
  localparam [5:0] WORD_CONTROL = 6'd2;
  localparam [5:0] WORD_IRQ_ENABLE = 6'd3;
  localparam [5:0] WORD_IRQ_STATUS = 6'd4;
  localparam [5:0] WORD_FREE_GRANULES = 6'd5;
  localparam [5:0] WORD_TOTAL_RATE = 6'd6;
  localparam [5:0] WORD_RESERVE_TIMEOUT = 6'd7;
  localparam [5:0] WORD_PERF_READY = 6'd8;
  localparam [5:0] WORD_PERF_BUSY = 6'd9;
  localparam [5:0] WORD_VERSION = 6'd10;

  // Channel words handled here
  localparam [5:0] WORD_COMMIT = 6'd10;
  localparam [5:0] WORD_NCO_FREQUENCY = 6'd12;
  localparam [5:0] WORD_CREDIT = 6'd14;
  localparam [5:0] WORD_CREDIT_ADD = 6'd20;
  localparam [5:0] WORD_RESULT = 6'd24;
  localparam [5:0] WORD_COUNTER = 6'd32;
  localparam [5:0] WORD_LAST_COUNTER = WORD_COUNTER + `MCF_COUNTERS - 1;

  // Tables
  localparam [5:0] WORD_LAST_TABLE = 6'd47;

  // Read sources of the second mux level
  localparam [2:0] SOURCE_ERROR = 3'd0;
  localparam [2:0] SOURCE_GLOBAL = 3'd1;
  localparam [2:0] SOURCE_CHANNEL = 3'd2;
  localparam [2:0] SOURCE_RESULT = 3'd3;
  localparam [2:0] SOURCE_TABLE = 3'd4;

  // The protection bits carry no meaning here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 2:0] unused_protection = s_axil_awprot | s_axil_arprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // AXI4-Lite front end. Address bits [1:0] are ignored because every access is
  // a whole word.
  wire        write_valid;
  wire        write_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] write_address;
  wire [15:0] read_address;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] write_data;
  wire [ 3:0] write_strobe;
  wire        write_error;
  wire        read_valid;
  wire        read_ready;
  reg         read_response_valid;
  reg  [31:0] read_response_data;
  reg         read_response_error;

  mcf_axil_slave #(
      .ADDRESS_W(16)
  ) u_axil_slave (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .write_valid        (write_valid),
      .write_ready        (write_ready),
      .write_address      (write_address),
      .write_data         (write_data),
      .write_strobe       (write_strobe),
      .write_error        (write_error),
      .read_valid         (read_valid),
      .read_ready         (read_ready),
      .read_address       (read_address),
      .read_response_valid(read_response_valid),
      .read_response_data (read_response_data),
      .read_response_error(read_response_error)
  );

  // Write decode
  wire [3:0] write_block = write_address[15:12];
  wire [CW-1:0] write_channel = write_address[11:8];
  wire [5:0] write_word = write_address[7:2];
  wire write_channel_valid = ({4'd0, write_address[11:8]} < CHANNEL_COUNT);

  wire write_global = (write_block == BLOCK_GLOBAL) && (write_address[11:8] == 4'd0)
      && (write_word <= WORD_VERSION);
  wire write_channel_block = (write_block == BLOCK_CHANNEL) && write_channel_valid
      && ((write_word <= WORD_CREDIT_ADD)
      || ((write_word >= WORD_RESULT) && (write_word <= WORD_LAST_COUNTER)));
  // A channel's shadow table is locked while its accepted commit waits for a
  // pilot start mark, because the apply copies the table as it is then and the
  // check has already run. An immediate commit never locks it. The lock ends in
  // the apply cycle itself, where the table write port holds the write until
  // the copy is done.
  wire [NUM_CHANNELS-1:0] awaiting_apply;
  wire [NUM_CHANNELS-1:0] table_locked;
  wire [NUM_CHANNELS-1:0] table_locked_match;
  genvar lock_channel;
  generate
    for (
        lock_channel = 0; lock_channel < NUM_CHANNELS; lock_channel = lock_channel + 1
    ) begin : g_table_lock
      assign table_locked_match[lock_channel] = table_locked[lock_channel]
          && !(apply_valid && ({4'd0, apply_channel} == lock_channel[7:0]))
          && ({4'd0, write_channel} == lock_channel[7:0]);
    end
  endgenerate

  wire write_table = (write_block == BLOCK_TABLE) && write_channel_valid
      && (write_word <= WORD_LAST_TABLE) && !(|table_locked_match);

  assign write_error = !(write_global || write_channel_block || write_table);

  wire table_write_ready;
  assign write_ready = !write_table || table_write_ready;

  wire write_fire = write_valid && write_ready;
  wire global_write = write_fire && write_global;
  wire channel_write = write_fire && write_channel_block;

  // Read decode
  wire [3:0] read_block = read_address[15:12];
  wire [CW-1:0] read_channel = read_address[11:8];
  wire [5:0] read_word = read_address[7:2];
  wire read_channel_valid = ({4'd0, read_address[11:8]} < CHANNEL_COUNT);

  wire read_global = (read_block == BLOCK_GLOBAL) && (read_address[11:8] == 4'd0)
      && (read_word <= WORD_VERSION);
  wire read_result = (read_block == BLOCK_CHANNEL) && read_channel_valid
      && (read_word >= WORD_RESULT) && (read_word < WORD_COUNTER);
  wire read_channel_block = (read_block == BLOCK_CHANNEL) && read_channel_valid
      && ((read_word <= WORD_CREDIT_ADD)
      || ((read_word >= WORD_COUNTER) && (read_word <= WORD_LAST_COUNTER)));
  wire read_table = (read_block == BLOCK_TABLE) && read_channel_valid
      && (read_word <= WORD_LAST_TABLE);

  wire host_table_read_ready;
  assign read_ready = !read_table || host_table_read_ready;
  wire read_fire = read_valid && read_ready;

  // Global registers
  reg [6:0] irq_enable_reg;
  reg [15:0] reserve_timeout_reg;
  reg [31:0] perf_ready_reg;
  reg [31:0] perf_busy_reg;
  reg perf_ready_input_reg;
  reg perf_busy_input_reg;
  reg irq_reg;

  wire [31:0] lane_mask = {
    {8{write_strobe[3]}}, {8{write_strobe[2]}}, {8{write_strobe[1]}}, {8{write_strobe[0]}}
  };
  wire control_write = global_write && (write_word == WORD_CONTROL) && write_strobe[0];
  wire counter_clear = control_write && write_data[0];
  wire perf_clear = control_write && write_data[1];
  wire [6:0] irq_enable_merged = (irq_enable_reg & ~lane_mask[6:0]) | (write_data[6:0] & lane_mask[6:0]);
  wire [15:0] reserve_timeout_merged = (reserve_timeout_reg & ~lane_mask[15:0])
      | (write_data[15:0] & lane_mask[15:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg      <= 7'd0;
      reserve_timeout_reg <= RESERVE_TIMEOUT_RESET;
    end else if (global_write) begin
      if (write_word == WORD_IRQ_ENABLE) begin
        irq_enable_reg <= irq_enable_merged;
      end
      if (write_word == WORD_RESERVE_TIMEOUT) begin
        reserve_timeout_reg <= reserve_timeout_merged;
      end
    end
  end

  assign reserve_timeout = reserve_timeout_reg;

  // Performance counters wrap, and a clear wins over a count
  always @(posedge clk) begin
    if (!rst_n) begin
      perf_ready_input_reg <= 1'b0;
      perf_busy_input_reg  <= 1'b0;
      perf_ready_reg       <= 32'd0;
      perf_busy_reg        <= 32'd0;
    end else begin
      perf_ready_input_reg <= perf_ready;
      perf_busy_input_reg  <= perf_busy;
      if (perf_clear) begin
        perf_ready_reg <= 32'd0;
        perf_busy_reg  <= 32'd0;
      end else begin
        perf_ready_reg <= perf_ready_reg + {31'd0, perf_ready_input_reg};
        perf_busy_reg  <= perf_busy_reg + {31'd0, perf_busy_input_reg};
      end
    end
  end

  // Counter events are registered once before they count
  reg [   `MCF_COUNTERS-1:0] event_valid_reg;
  reg [`MCF_COUNTERS*CW-1:0] event_channel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_valid_reg <= {`MCF_COUNTERS{1'b0}};
    end else begin
      event_valid_reg <= event_valid;
    end
  end

  always @(posedge clk) begin
    event_channel_reg <= event_channel;
  end

  // Commit check
  wire [NUM_CHANNELS*`MCF_CFG_W-1:0] shadow_config;
  wire [NUM_CHANNELS*`MCF_ACQ_CFG_W-1:0] shadow_acquisition;
  wire [NUM_CHANNELS*`MCF_TRK_CFG_W-1:0] shadow_tracking;
  wire [NUM_CHANNELS*`MCF_GRANULE_W-1:0] active_granules;
  wire [NUM_CHANNELS-1:0] active_enable;
  wire [NUM_CHANNELS*16-1:0] effective_rate;
  wire [NUM_CHANNELS-1:0] epoch_condition;
  wire [NUM_CHANNELS*`MCF_FREQUENCY_W-1:0] nco_frequency;
  wire [NUM_CHANNELS-1:0] irq_status;
  wire [NUM_CHANNELS-1:0] checking;
  wire [20:0] total_rate;

  wire tables_ready;
  wire scan_valid;
  wire [CW-1:0] scan_channel;
  wire [`MCF_TABLE_INDEX_W-1:0] scan_index;
  wire scan_busy;
  wire [`MCF_POSITION_W-1:0] shadow_read_data;

  wire [`MCF_ACQ_CFG_W-1:0] commit_acquisition;
  wire [`MCF_TRK_CFG_W-1:0] commit_tracking;
  wire verdict_valid;
  wire [CW-1:0] verdict_channel;
  wire verdict_accepted;
  wire [`MCF_REASON_W-1:0] verdict_reason;

  wire commit_request = channel_write && (write_word == WORD_COMMIT) && write_strobe[0]
      && write_data[0];

  mcf_commit_check #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_commit_check (
      .clk               (clk),
      .rst_n             (rst_n),
      .request_valid     (commit_request),
      .request_channel   (write_channel),
      .checking          (checking),
      .shadow_config     (shadow_config),
      .shadow_acquisition(shadow_acquisition),
      .shadow_tracking   (shadow_tracking),
      .awaiting_apply    (awaiting_apply),
      .active_enable     (active_enable),
      .active_granules   (active_granules),
      .effective_rate    (effective_rate),
      .total_rate        (total_rate),
      .free_granules     (free_granules),
      .slot_draining     (slot_draining),
      .tables_ready      (tables_ready),
      .scan_valid        (scan_valid),
      .scan_channel      (scan_channel),
      .scan_index        (scan_index),
      .scan_busy         (scan_busy),
      .scan_data         (shadow_read_data),
      .commit_valid      (commit_valid),
      .commit_channel    (commit_channel),
      .commit_config     (commit_config),
      .commit_granules   (commit_granules),
      .commit_new_ring   (commit_new_ring),
      .commit_immediate  (commit_immediate),
      .commit_ready      (commit_ready),
      .commit_acquisition(commit_acquisition),
      .commit_tracking   (commit_tracking),
      .verdict_valid     (verdict_valid),
      .verdict_channel   (verdict_channel),
      .verdict_accepted  (verdict_accepted),
      .verdict_reason    (verdict_reason)
  );

  // Channel blocks
  wire [NUM_CHANNELS*32-1:0] channel_read_data;

  genvar channel;
  generate
    for (channel = 0; channel < NUM_CHANNELS; channel = channel + 1) begin : g_channel
      localparam [CW-1:0] CHANNEL_ID = channel;

      mcf_channel_registers #(
          .CHANNEL(channel)
      ) u_channel (
          .clk               (clk),
          .rst_n             (rst_n),
          .write_enable      (channel_write && (write_channel == CHANNEL_ID)),
          .write_word        (write_word),
          .write_data        (write_data),
          .write_strobe      (write_strobe),
          .read_capture      (read_fire),
          .read_word         (read_word),
          .read_data         (channel_read_data[channel*32+:32]),
          .commit_fire       (commit_valid && (commit_channel == CHANNEL_ID)),
          .commit_config     (commit_config[32:0]),
          .commit_acquisition(commit_acquisition),
          .commit_tracking   (commit_tracking),
          .commit_granules   (commit_granules),
          .commit_immediate  (commit_immediate),
          .verdict_valid     (verdict_valid && (verdict_channel == CHANNEL_ID)),
          .verdict_accepted  (verdict_accepted),
          .verdict_reason    (verdict_reason),
          .checking          (checking[channel]),
          .apply             (apply_valid && (apply_channel == CHANNEL_ID)),
          .slot_draining     (slot_draining[channel]),
          .channel_enable    (channel_enable[channel]),
          .channel_state     (channel_state[channel*`MCF_STATE_W+:`MCF_STATE_W]),
          .channel_frequency (channel_frequency[channel*`MCF_FREQUENCY_W+:`MCF_FREQUENCY_W]),
          .credit_count      (credit_count[channel*`MCF_CREDIT_W+:`MCF_CREDIT_W]),
          .event_valid       (event_valid_reg),
          .event_channel     (event_channel_reg),
          .counter_clear     (counter_clear),
          .irq_enable        (irq_enable_reg),
          .irq_status        (irq_status[channel]),
          .shadow_config     (shadow_config[channel*`MCF_CFG_W+:`MCF_CFG_W]),
          .shadow_acquisition(shadow_acquisition[channel*`MCF_ACQ_CFG_W+:`MCF_ACQ_CFG_W]),
          .shadow_tracking   (shadow_tracking[channel*`MCF_TRK_CFG_W+:`MCF_TRK_CFG_W]),
          .active_enable     (active_enable[channel]),
          .active_granules   (active_granules[channel*GW+:GW]),
          .acquisition_config(acquisition_config[channel*`MCF_ACQ_CFG_W+:`MCF_ACQ_CFG_W]),
          .tracking_config   (tracking_config[channel*`MCF_TRK_CFG_W+:`MCF_TRK_CFG_W]),
          .awaiting_apply    (awaiting_apply[channel]),
          .table_locked      (table_locked[channel]),
          .effective_rate    (effective_rate[channel*16+:16]),
          .epoch_condition   (epoch_condition[channel]),
          .nco_frequency     (nco_frequency[channel*`MCF_FREQUENCY_W+:`MCF_FREQUENCY_W])
      );
    end
  endgenerate

  // Total committed rate, two adder levels per stage
  reg     [17:0] rate_quad      [0:3];
  reg     [17:0] rate_quad_reg  [0:3];
  reg     [20:0] total_rate_reg;

  integer        quad;
  integer        member;
  always @(*) begin
    for (quad = 0; quad < 4; quad = quad + 1) begin
      rate_quad[quad] = 18'd0;
      for (member = 0; member < 4; member = member + 1) begin
        if (quad * 4 + member < NUM_CHANNELS) begin
          rate_quad[quad] = rate_quad[quad] + {2'd0, effective_rate[(quad*4+member)*16+:16]};
        end
      end
    end
  end

  integer quad_index;

  always @(posedge clk) begin
    for (quad_index = 0; quad_index < 4; quad_index = quad_index + 1) begin
      rate_quad_reg[quad_index] <= rate_quad[quad_index];
    end
    total_rate_reg <= {3'd0, rate_quad_reg[0]} + {3'd0, rate_quad_reg[1]}
        + {3'd0, rate_quad_reg[2]} + {3'd0, rate_quad_reg[3]};
  end

  assign total_rate = total_rate_reg;

  // Side effects toward other units
  wire [31:0] nco_selected = nco_frequency[write_channel*`MCF_FREQUENCY_W+:`MCF_FREQUENCY_W];

  // A CREDIT_ADD lane that is not written counts as zero
  wire credit_add_write = channel_write && (write_word == WORD_CREDIT_ADD)
      && (write_strobe[0] || write_strobe[1]);
  wire [`MCF_CREDIT_ADD_W-1:0] credit_add_written = write_data[`MCF_CREDIT_ADD_W-1:0]
      & lane_mask[`MCF_CREDIT_ADD_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      frequency_write_valid <= 1'b0;
      credit_load_valid     <= 1'b0;
      credit_add_valid      <= 1'b0;
      epoch_raise_valid     <= 1'b0;
      irq_reg               <= 1'b0;
    end else begin
      frequency_write_valid <= channel_write && (write_word == WORD_NCO_FREQUENCY);
      credit_load_valid     <= channel_write && (write_word == WORD_CREDIT) && write_strobe[0];
      credit_add_valid      <= credit_add_write;
      epoch_raise_valid     <= apply_valid && epoch_condition[apply_channel[INDEX_W-1:0]];
      irq_reg               <= |irq_status;
    end
  end

  always @(posedge clk) begin
    frequency_write_channel <= write_channel;
    frequency_write_value   <= (nco_selected & ~lane_mask) | (write_data & lane_mask);
    credit_load_channel     <= write_channel;
    credit_load_value       <= write_data[`MCF_CREDIT_W-1:0];
    credit_add_channel      <= write_channel;
    credit_add_value        <= credit_add_written;
    epoch_raise_channel     <= apply_channel;
  end

  assign irq = irq_reg;

  // Pilot tables
  wire host_table_read = read_valid && read_table;

  mcf_pilot_tables #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_pilot_tables (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tables_ready         (tables_ready),
      .host_write_valid     (write_valid && write_table),
      .host_write_ready     (table_write_ready),
      .host_write_channel   (write_channel),
      .host_write_index     (write_word),
      .host_write_data      (write_data[`MCF_POSITION_W-1:0]),
      .host_write_strobe    (write_strobe[1:0]),
      .host_read_valid      (host_table_read),
      .host_read_ready      (host_table_read_ready),
      .host_read_channel    (read_channel),
      .host_read_index      (read_word),
      .scan_valid           (scan_valid),
      .scan_channel         (scan_channel),
      .scan_index           (scan_index),
      .scan_busy            (scan_busy),
      .shadow_read_data     (shadow_read_data),
      .apply_valid          (apply_valid),
      .apply_channel        (apply_channel),
      .table_read_valid     (table_read_valid),
      .table_read_ready     (table_read_ready),
      .table_read_channel   (table_read_channel),
      .table_read_index     (table_read_index),
      .table_read_data      (table_read_data),
      .tracking_read_valid  (tracking_table_read_valid),
      .tracking_read_channel(tracking_table_read_channel),
      .tracking_read_index  (tracking_table_read_index),
      .tracking_read_data   (tracking_table_read_data)
  );

  // Results. RESULT 0 and 1 come from the acquisition and RESULT 2 from the
  // tracking loop, each through its own RAM so both can write in one cycle.
  // A written flag per entry makes them read 0 after reset.
  wire acquisition_result_write = result_write_valid && (result_write_index[2:1] == 2'd0);
  wire [ACQ_RESULT_ADDRESS_W-1:0] acquisition_result_write_address = {
    result_write_channel[INDEX_W-1:0], result_write_index[0]
  };
  wire [ACQ_RESULT_ADDRESS_W-1:0] acquisition_result_read_address = {
    read_channel[INDEX_W-1:0], read_word[0]
  };
  wire result_capture = read_fire && read_result;

  reg [2*NUM_CHANNELS-1:0] acquisition_written_reg;
  reg [NUM_CHANNELS-1:0] error_written_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acquisition_written_reg <= {(2 * NUM_CHANNELS) {1'b0}};
      error_written_reg       <= {NUM_CHANNELS{1'b0}};
    end else begin
      if (acquisition_result_write) begin
        acquisition_written_reg[acquisition_result_write_address] <= 1'b1;
      end
      if (error_write_valid) begin
        error_written_reg[error_write_channel[INDEX_W-1:0]] <= 1'b1;
      end
    end
  end

  wire [31:0] acquisition_result_data;
  wire [31:0] error_result_data;

  mcf_ram_1r1w #(
      .WIDTH    (32),
      .DEPTH    (2 * NUM_CHANNELS),
      .ADDRESS_W(ACQ_RESULT_ADDRESS_W)
  ) u_acquisition_results (
      .clk          (clk),
      .write_enable (acquisition_result_write),
      .write_address(acquisition_result_write_address),
      .write_data   (result_write_value),
      .read_enable  (result_capture),
      .read_address (acquisition_result_read_address),
      .read_data    (acquisition_result_data)
  );

  mcf_ram_1r1w #(
      .WIDTH    (32),
      .DEPTH    (NUM_CHANNELS),
      .ADDRESS_W(INDEX_W)
  ) u_error_results (
      .clk          (clk),
      .write_enable (error_write_valid),
      .write_address(error_write_channel[INDEX_W-1:0]),
      .write_data   (error_write_value),
      .read_enable  (result_capture),
      .read_address (read_channel[INDEX_W-1:0]),
      .read_data    (error_result_data)
  );

  // Which result the read selects, and whether it was ever written
  reg [1:0] result_select;
  always @(*) begin
    result_select = 2'd0;
    case (read_word[2:0])
      3'd0: result_select = {1'b0, acquisition_written_reg[acquisition_result_read_address]};
      3'd1: result_select = {1'b0, acquisition_written_reg[acquisition_result_read_address]};
      3'd2: result_select = {error_written_reg[read_channel[INDEX_W-1:0]], 1'b0};
      default: result_select = 2'd0;
    endcase
  end

  // First read level: global word and the source of the second level
  reg [  31:0] global_read_reg;
  reg [   2:0] read_source_reg;
  reg [CW-1:0] read_channel_reg;
  reg [   1:0] result_select_reg;
  reg          read_stage_reg;

  reg [  31:0] global_select;
  always @(*) begin
    case (read_word)
      WORD_ID: global_select = ID_VALUE;
      WORD_PARAMS: global_select = {6'd0, TOTAL_GRANULES, 4'd0, RETENTION_COUNT, CHANNEL_COUNT};
      WORD_IRQ_ENABLE: global_select = {25'd0, irq_enable_reg};
      WORD_IRQ_STATUS: global_select = {{(32 - NUM_CHANNELS) {1'b0}}, irq_status};
      WORD_FREE_GRANULES: global_select = {22'd0, free_granules};
      WORD_TOTAL_RATE: global_select = {15'd0, total_rate_reg[16:0]};
      WORD_RESERVE_TIMEOUT: global_select = {16'd0, reserve_timeout_reg};
      WORD_PERF_READY: global_select = perf_ready_reg;
      WORD_PERF_BUSY: global_select = perf_busy_reg;
      WORD_VERSION: global_select = {VERSION_BLOCK, VERSION_MAJOR, VERSION_MINOR};
      default: global_select = 32'd0;
    endcase
  end

  reg [2:0] read_source;
  always @(*) begin
    if (read_global) begin
      read_source = SOURCE_GLOBAL;
    end else if (read_channel_block) begin
      read_source = SOURCE_CHANNEL;
    end else if (read_result) begin
      read_source = SOURCE_RESULT;
    end else if (read_table) begin
      read_source = SOURCE_TABLE;
    end else begin
      read_source = SOURCE_ERROR;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_stage_reg <= 1'b0;
    end else begin
      read_stage_reg <= read_fire;
    end
  end

  always @(posedge clk) begin
    if (read_fire) begin
      global_read_reg   <= global_select;
      read_source_reg   <= read_source;
      read_channel_reg  <= read_channel;
      result_select_reg <= result_select;
    end
  end

  // Second read level
  wire [31:0] channel_selected = channel_read_data[read_channel_reg*32+:32];

  always @(*) begin
    read_response_valid = read_stage_reg;
    read_response_error = (read_source_reg == SOURCE_ERROR);
    case (read_source_reg)
      SOURCE_GLOBAL:  read_response_data = global_read_reg;
      SOURCE_CHANNEL: read_response_data = channel_selected;
      SOURCE_RESULT: begin
        if (result_select_reg[0]) begin
          read_response_data = acquisition_result_data;
        end else if (result_select_reg[1]) begin
          read_response_data = error_result_data;
        end else begin
          read_response_data = 32'd0;
        end
      end
      SOURCE_TABLE:   read_response_data = {{(32 - `MCF_POSITION_W) {1'b0}}, shadow_read_data};
      default:        read_response_data = 32'd0;
    endcase
  end

endmodule
