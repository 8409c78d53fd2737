`include "mcf_defs.vh"

// AXI4-Lite slave front end with one outstanding write and one outstanding read.
// Address and data are held in registers until the register file takes them, so
// AW and W can arrive in any order. Every ready and valid output is gated with
// rst_n, so no transfer completes in a cycle where the block is being reset.
module mcf_axil_slave #(
    parameter ADDRESS_W = 16
) (
    input wire clk,
    input wire rst_n,

    input  wire                 s_axil_awvalid,
    output wire                 s_axil_awready,
    input  wire [ADDRESS_W-1:0] s_axil_awaddr,
    input  wire                 s_axil_wvalid,
    output wire                 s_axil_wready,
    input  wire [         31:0] s_axil_wdata,
    input  wire [          3:0] s_axil_wstrb,
    output wire                 s_axil_bvalid,
    input  wire                 s_axil_bready,
    output wire [          1:0] s_axil_bresp,
    input  wire                 s_axil_arvalid,
    output wire                 s_axil_arready,
    input  wire [ADDRESS_W-1:0] s_axil_araddr,
    output wire                 s_axil_rvalid,
    input  wire                 s_axil_rready,
    output wire [         31:0] s_axil_rdata,
    output wire [          1:0] s_axil_rresp,

    output wire                 write_valid,
    input  wire                 write_ready,
    output wire [ADDRESS_W-1:0] write_address,
    output wire [         31:0] write_data,
    output wire [          3:0] write_strobe,
    input  wire                 write_error,

    output wire                 read_valid,
    input  wire                 read_ready,
    output wire [ADDRESS_W-1:0] read_address,
    input  wire                 read_response_valid,
    input  wire [         31:0] read_response_data,
    input  wire                 read_response_error
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  reg                  aw_full_reg;
  reg  [ADDRESS_W-1:0] aw_address_reg;
  reg                  awready_reg;
  reg                  w_full_reg;
  reg  [         31:0] w_data_reg;
  reg  [          3:0] w_strobe_reg;
  reg                  wready_reg;
  reg                  b_full_reg;
  reg  [          1:0] b_response_reg;

  reg                  ar_full_reg;
  reg  [ADDRESS_W-1:0] ar_address_reg;
  reg                  arready_reg;
  reg                  read_busy_reg;
  reg                  r_full_reg;
  reg  [         31:0] r_data_reg;
  reg  [          1:0] r_response_reg;

  wire                 aw_fire = s_axil_awvalid && s_axil_awready;
  wire                 w_fire = s_axil_wvalid && s_axil_wready;
  wire                 b_fire = s_axil_bvalid && s_axil_bready;
  wire                 ar_fire = s_axil_arvalid && s_axil_arready;
  wire                 r_fire = s_axil_rvalid && s_axil_rready;

  wire                 write_fire = write_valid && write_ready;
  wire                 read_fire = read_valid && read_ready;

  wire                 aw_full_next = (aw_full_reg && !write_fire) || aw_fire;
  wire                 w_full_next = (w_full_reg && !write_fire) || w_fire;
  wire                 ar_full_next = (ar_full_reg && !read_fire) || ar_fire;

  assign s_axil_awready = awready_reg && rst_n;
  assign s_axil_wready  = wready_reg && rst_n;
  assign s_axil_bvalid  = b_full_reg && rst_n;
  assign s_axil_bresp   = b_response_reg;
  assign s_axil_arready = arready_reg && rst_n;
  assign s_axil_rvalid  = r_full_reg && rst_n;
  assign s_axil_rdata   = r_data_reg;
  assign s_axil_rresp   = r_response_reg;

  assign write_valid    = aw_full_reg && w_full_reg && !b_full_reg;
  assign write_address  = aw_address_reg;
  assign write_data     = w_data_reg;
  assign write_strobe   = w_strobe_reg;

  assign read_valid     = ar_full_reg && !read_busy_reg;
  assign read_address   = ar_address_reg;

  // Write address and data
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      awready_reg <= 1'b1;
      w_full_reg  <= 1'b0;
      wready_reg  <= 1'b1;
    end else begin
      aw_full_reg <= aw_full_next;
      awready_reg <= !aw_full_next;
      w_full_reg  <= w_full_next;
      wready_reg  <= !w_full_next;
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      aw_address_reg <= s_axil_awaddr;
    end
    if (w_fire) begin
      w_data_reg   <= s_axil_wdata;
      w_strobe_reg <= s_axil_wstrb;
    end
  end

  // Write response
  always @(posedge clk) begin
    if (!rst_n) begin
      b_full_reg     <= 1'b0;
      b_response_reg <= RESP_OKAY;
    end else if (write_fire) begin
      b_full_reg     <= 1'b1;
      b_response_reg <= write_error ? RESP_SLVERR : RESP_OKAY;
    end else if (b_fire) begin
      b_full_reg <= 1'b0;
    end
  end

  // Read address
  always @(posedge clk) begin
    if (!rst_n) begin
      ar_full_reg <= 1'b0;
      arready_reg <= 1'b1;
    end else begin
      ar_full_reg <= ar_full_next;
      arready_reg <= !ar_full_next;
    end
  end

  always @(posedge clk) begin
    if (ar_fire) begin
      ar_address_reg <= s_axil_araddr;
    end
  end

  // Read response
  always @(posedge clk) begin
    if (!rst_n) begin
      read_busy_reg  <= 1'b0;
      r_full_reg     <= 1'b0;
      r_data_reg     <= 32'd0;
      r_response_reg <= RESP_OKAY;
    end else begin
      if (read_fire) begin
        read_busy_reg <= 1'b1;
      end else if (r_fire) begin
        read_busy_reg <= 1'b0;
      end

      if (read_response_valid) begin
        r_full_reg     <= 1'b1;
        r_data_reg     <= read_response_error ? 32'd0 : read_response_data;
        r_response_reg <= read_response_error ? RESP_SLVERR : RESP_OKAY;
      end else if (r_fire) begin
        r_full_reg <= 1'b0;
      end
    end
  end

endmodule
