// Simple dual-port RAM, one write and one registered read port
//
// A read of the address being written in the same cycle returns the old
// word. The layout flow maps this wrapper to a macro or to flops.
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
    output reg  [    WIDTH-1:0] read_data
);

  reg [WIDTH-1:0] storage[0:DEPTH-1];

  always @(posedge clk) begin
    if (write_enable) begin
      storage[write_address] <= write_data;
    end
  end

  always @(posedge clk) begin
    if (read_enable) begin
      read_data <= storage[read_address];
    end
  end

endmodule
