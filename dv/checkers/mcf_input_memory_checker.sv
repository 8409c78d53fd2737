// Assertions of the input memory: read data after the fixed latency, in port order
`include "mcf_defs.vh"

module mcf_input_memory_checker #(
    parameter INPUT_WORDS = 40960,
    parameter ADDRESS_W   = 16,

    // Cleared only by the scheduler's unit testbench, whose feeder follows unwritten
    // granule chain entries and can read past the memory
    parameter CHECK_READ_RANGE = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                 write_enable,
    input logic [ADDRESS_W-1:0] write_address,
    input logic [         63:0] write_data,
    input logic                 read_enable,
    input logic [ADDRESS_W-1:0] read_address,
    input logic [         63:0] read_data
);

  localparam LATENCY = `MCF_INPUT_MEMORY_LATENCY;

  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire off = !rst_n || !reset_seen;

  // Reference memory, written at the port. A reset drops writes in flight, so
  // it forgets every word and only words written since are checked.
  logic [63:0] shadow[int unsigned];
  logic [LATENCY:1] line_valid;
  logic [LATENCY:1] line_known;
  logic [LATENCY:1][63:0] line_expected;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.delete();
      line_valid = '0;
      line_known = '0;
    end else begin
      line_valid    = {line_valid[LATENCY-1:1], read_enable};
      line_known    = {line_known[LATENCY-1:1], read_enable && shadow.exists(read_address)};
      line_expected = {line_expected[LATENCY-1:1],
                       shadow.exists(read_address) ? shadow[read_address] : 64'd0};
      if (write_enable) begin
        shadow[write_address] = write_data;
      end
    end
  end

  // A read returns the last word written in an earlier cycle, LATENCY cycles later
  read_data_in_port_order :
  assert property (@(posedge clk) disable iff (off)
      line_valid[LATENCY] && line_known[LATENCY] |-> read_data == line_expected[LATENCY])
  else $error("input memory read returned %h, expected %h", read_data, line_expected[LATENCY]);

  if (CHECK_READ_RANGE) begin : g_read_range
    read_address_in_range :
    assert property (@(posedge clk) disable iff (off) read_enable |-> read_address < INPUT_WORDS)
    else $error("input memory read beyond its words");
  end

  write_address_in_range :
  assert property (@(posedge clk) disable iff (off) write_enable |-> write_address < INPUT_WORDS)
  else $error("input memory write beyond its words");

  // The two closest orders of a read and a write of one word
  logic read_after_write_hit;
  logic write_after_read_hit;
  logic [ADDRESS_W-1:0] last_write_address;
  logic [ADDRESS_W-1:0] last_read_address;
  logic last_write;
  logic last_read;

  always_ff @(posedge clk) begin
    last_write <= rst_n && write_enable;
    last_read <= rst_n && read_enable;
    last_write_address <= write_address;
    last_read_address <= read_address;
    read_after_write_hit <= rst_n && read_enable && last_write && (read_address == last_write_address);
    write_after_read_hit <= rst_n && write_enable && last_read && (write_address == last_read_address);
  end

  cover_read_after_write :
  cover property (@(posedge clk) disable iff (off) read_after_write_hit);
  cover_write_after_read :
  cover property (@(posedge clk) disable iff (off) write_after_read_hit);

endmodule

bind mcf_input_memory mcf_input_memory_checker #(
    .INPUT_WORDS(INPUT_WORDS),
    .ADDRESS_W  (ADDRESS_W)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_enable (write_enable),
    .write_address(write_address),
    .write_data   (write_data),
    .read_enable  (read_enable),
    .read_address (read_address),
    .read_data    (read_data)
);
