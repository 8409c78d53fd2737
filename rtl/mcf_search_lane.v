`include "mcf_defs.vh"

// One accumulation lane of the coarse search. Every bin's magnitude is scaled
// by its exponent tag and added to the correlation sum of its shift, which
// sits in a small RAM. The read-modify-write spans three cycles, so a sum
// that is still on its way into the RAM is forwarded to a later hit on the
// same shift. The first pilot writes its magnitudes without reading, which
// clears the sums of the previous search.
module mcf_search_lane #(
    parameter ADDRESS_W     = 7,
    parameter DEPTH         = 1 << ADDRESS_W,
    parameter CORRELATION_W = 39
) (
    input wire clk,
    input wire rst_n,

    input wire                  in_valid,
    input wire                  in_use,
    input wire                  in_first,
    input wire                  in_last,
    input wire [ ADDRESS_W-1:0] in_address,
    input wire [`MCF_BIN_W-1:0] in_bin,

    output wire out_last,

    input  wire                     readout_valid,
    input  wire [    ADDRESS_W-1:0] readout_address,
    output wire [CORRELATION_W-1:0] readout_data
);

  localparam EXPONENT_W = `MCF_TAG_W;
  localparam MAGNITUDE_W = `MCF_FFT_W + 1;
  localparam SCALED_W = MAGNITUDE_W + (1 << EXPONENT_W) - 1;
  localparam SLOT_TAG_W = 3 + ADDRESS_W + EXPONENT_W;

  // Magnitude
  // Every slot goes through, used or not, so that the end marker keeps its
  // place behind the last bin.
  wire                   slot_valid;
  wire [MAGNITUDE_W-1:0] slot_magnitude;
  wire [ SLOT_TAG_W-1:0] slot_tag;

  mcf_magnitude #(
      .WIDTH(`MCF_FFT_W),
      .TAG_W(SLOT_TAG_W)
  ) u_magnitude (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_i         (in_bin[`MCF_BIN_I]),
      .in_q         (in_bin[`MCF_BIN_Q]),
      .in_tag       ({in_use, in_first, in_last, in_address, in_bin[`MCF_BIN_TAG]}),
      .out_valid    (slot_valid),
      .out_magnitude(slot_magnitude),
      .out_tag      (slot_tag)
  );

  wire slot_use = slot_valid && slot_tag[SLOT_TAG_W-1];
  wire slot_first = slot_tag[SLOT_TAG_W-2];
  wire slot_last = slot_valid && slot_tag[SLOT_TAG_W-3];
  wire [ADDRESS_W-1:0] slot_address = slot_tag[EXPONENT_W+:ADDRESS_W];
  wire [EXPONENT_W-1:0] slot_exponent = slot_tag[EXPONENT_W-1:0];

  // Sum RAM
  wire [CORRELATION_W-1:0] stored_sum;
  reg sum_valid_reg;
  reg [ADDRESS_W-1:0] sum_address_reg;
  reg [CORRELATION_W-1:0] sum_reg;

  mcf_ram_1r1w #(
      .WIDTH(CORRELATION_W),
      .DEPTH(DEPTH)
  ) u_sums (
      .clk          (clk),
      .write_enable (sum_valid_reg),
      .write_address(sum_address_reg),
      .write_data   (sum_reg),
      .read_enable  (slot_use || readout_valid),
      .read_address (readout_valid ? readout_address : slot_address),
      .read_data    (stored_sum)
  );

  assign readout_data = stored_sum;

  // Scale and forward select
  // The item one ahead is in the sum stage next cycle and is written then,
  // and the one two ahead was written while this item read, so its RAM word
  // is stale in both cases.
  reg scale_valid_reg;
  reg scale_last_reg;
  reg scale_first_reg;
  reg [ADDRESS_W-1:0] scale_address_reg;
  reg [SCALED_W-1:0] scale_value_reg;
  reg scale_near_reg;
  reg scale_far_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scale_valid_reg <= 1'b0;
      scale_last_reg  <= 1'b0;
    end else begin
      scale_valid_reg <= slot_use;
      scale_last_reg  <= slot_last;
    end
  end

  always @(posedge clk) begin
    scale_first_reg <= slot_first;
    scale_address_reg <= slot_address;
    scale_value_reg <= {{(SCALED_W - MAGNITUDE_W) {1'b0}}, slot_magnitude} << slot_exponent;
    scale_near_reg <= scale_valid_reg && scale_address_reg == slot_address;
    scale_far_reg <= sum_valid_reg && sum_address_reg == slot_address;
  end

  // Add
  reg sum_last_reg;
  reg [CORRELATION_W-1:0] written_reg;
  reg [CORRELATION_W-1:0] base;

  always @(*) begin
    if (scale_first_reg) begin
      base = {CORRELATION_W{1'b0}};
    end else if (scale_near_reg) begin
      base = sum_reg;
    end else if (scale_far_reg) begin
      base = written_reg;
    end else begin
      base = stored_sum;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_reg <= 1'b0;
      sum_last_reg  <= 1'b0;
    end else begin
      sum_valid_reg <= scale_valid_reg;
      sum_last_reg  <= scale_last_reg;
    end
  end

  always @(posedge clk) begin
    sum_address_reg <= scale_address_reg;
    sum_reg <= base + {{(CORRELATION_W - SCALED_W) {1'b0}}, scale_value_reg};
    written_reg <= sum_reg;
  end

  assign out_last = sum_last_reg;

endmodule
