// Simulation model of the ASAP7 platform's fakeregfile_64x64 macro
//
// One write port on wclk with a per-bit mask and one registered read port on
// rclk, all enables active high. The macro's views leave two cases open, so
// the model returns unknown data for both: a read of the word written on the
// same edge, and the read data after an edge without a read.
module fakeregfile_64x64 (
    input wire rclk,
    input wire wclk,

    input wire        wen_in,
    input wire [ 5:0] waddr_in,
    input wire [63:0] wdata_in,
    input wire [63:0] wmask_in,

    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out
);

  reg [63:0] storage[0:63];

  // Masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (wdata_in & wmask_in) | (storage[waddr_in] & ~wmask_in);
    end
  end

  // Read, unknown on a collision with a write on the same edge
  always @(posedge rclk) begin
    if (!ren_in) begin
      rdata_out <= {64{1'bx}};
    end else if (wen_in && (waddr_in == raddr_in)) begin
      rdata_out <= {64{1'bx}};
    end else begin
      rdata_out <= storage[raddr_in];
    end
  end

endmodule
