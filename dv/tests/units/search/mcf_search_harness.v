`include "mcf_defs.vh"

// Coarse search with retention buffers and a pilot table that the testbench loads
module mcf_search_harness #(
    parameter NUM_RETENTION = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire                          start_valid,
    output wire                          start_ready,
    input  wire [`MCF_RETENTION_ID_W-1:0] start_buffer,
    input  wire [     `MCF_CHANNEL_W-1:0] start_channel,
    input  wire [                    1:0] start_size,
    input  wire                          start_doubled,
    input  wire [     `MCF_ACQ_CFG_W-1:0] start_config,

    input wire                             load_valid,
    input wire [  `MCF_RETENTION_ID_W-1:0] load_buffer,
    input wire [`MCF_RETENTION_ADDR_W-1:0] load_address,
    input wire [          `MCF_PAIR_W-1:0] load_data,

    input wire                        table_load_valid,
    input wire [  `MCF_CHANNEL_W-1:0] table_load_channel,
    input wire [`MCF_ACQ_INDEX_W-1:0] table_load_index,
    input wire [ `MCF_POSITION_W-1:0] table_load_data,
    input wire                        table_ready,

    output wire                             table_read_valid,
    output wire                             read_valid,
    output wire [  `MCF_RETENTION_ID_W-1:0] read_buffer,
    output wire [`MCF_RETENTION_ADDR_W-1:0] read_address,

    output wire                                  done_valid,
    output wire        [`MCF_RETENTION_ID_W-1:0] done_buffer,
    output wire        [      `MCF_SEARCH_W-1:0] done_outcome,
    output wire signed [       `MCF_SHIFT_W-1:0] done_shift,
    output wire                                  busy,
    output wire        [`MCF_RETENTION_ID_W-1:0] busy_buffer
);

  localparam TABLE_ADDRESS_W = `MCF_CHANNEL_W + `MCF_ACQ_INDEX_W;

  wire [  `MCF_CHANNEL_W-1:0] table_read_channel;
  wire [`MCF_ACQ_INDEX_W-1:0] table_read_index;
  wire [ `MCF_POSITION_W-1:0] table_read_data;
  wire [     `MCF_PAIR_W-1:0] read_data;

  mcf_coarse_search #(
      .NUM_RETENTION(NUM_RETENTION)
  ) u_search (
      .clk               (clk),
      .rst_n             (rst_n),
      .start_valid       (start_valid),
      .start_ready       (start_ready),
      .start_buffer      (start_buffer),
      .start_channel     (start_channel),
      .start_size        (start_size),
      .start_doubled     (start_doubled),
      .start_config      (start_config),
      .table_read_valid  (table_read_valid),
      .table_read_ready  (table_ready),
      .table_read_channel(table_read_channel),
      .table_read_index  (table_read_index),
      .table_read_data   (table_read_data),
      .read_valid        (read_valid),
      .read_buffer       (read_buffer),
      .read_address      (read_address),
      .read_data         (read_data),
      .done_valid        (done_valid),
      .done_buffer       (done_buffer),
      .done_outcome      (done_outcome),
      .done_shift        (done_shift),
      .busy              (busy),
      .busy_buffer       (busy_buffer)
  );

  // Pilot table
  mcf_ram_1r1w #(
      .WIDTH(`MCF_POSITION_W),
      .DEPTH(1 << TABLE_ADDRESS_W)
  ) u_table (
      .clk          (clk),
      .write_enable (table_load_valid),
      .write_address({table_load_channel, table_load_index}),
      .write_data   (table_load_data),
      .read_enable  (table_read_valid && table_ready),
      .read_address ({table_read_channel, table_read_index}),
      .read_data    (table_read_data)
  );

  // Retention buffers
  wire [NUM_RETENTION*`MCF_PAIR_W-1:0] buffer_data;
  reg  [      `MCF_RETENTION_ID_W-1:0] data_buffer_reg;

  always @(posedge clk) begin
    data_buffer_reg <= read_buffer;
  end

  genvar buffer;
  generate
    for (buffer = 0; buffer < NUM_RETENTION; buffer = buffer + 1) begin : g_buffer
      mcf_ram_1r1w #(
          .WIDTH(`MCF_PAIR_W),
          .DEPTH(1 << `MCF_RETENTION_ADDR_W)
      ) u_ram (
          .clk          (clk),
          .write_enable (load_valid && load_buffer == buffer),
          .write_address(load_address),
          .write_data   (load_data),
          .read_enable  (read_valid && read_buffer == buffer),
          .read_address (read_address),
          .read_data    (buffer_data[buffer*`MCF_PAIR_W+:`MCF_PAIR_W])
      );
    end
  endgenerate

  assign read_data = buffer_data[data_buffer_reg*`MCF_PAIR_W+:`MCF_PAIR_W];

endmodule
