// Bound assertions on the host port and the commit handshake of mcf_registers
module mcf_registers_checker #(
    parameter NUM_CHANNELS = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_axil_awvalid,
    input logic                    s_axil_awready,
    input logic [            15:0] s_axil_awaddr,
    input logic                    s_axil_wvalid,
    input logic                    s_axil_wready,
    input logic [            31:0] s_axil_wdata,
    input logic [             3:0] s_axil_wstrb,
    input logic                    s_axil_bvalid,
    input logic                    s_axil_bready,
    input logic [             1:0] s_axil_bresp,
    input logic                    s_axil_arvalid,
    input logic                    s_axil_arready,
    input logic [            15:0] s_axil_araddr,
    input logic                    s_axil_rvalid,
    input logic                    s_axil_rready,
    input logic [            31:0] s_axil_rdata,
    input logic [             1:0] s_axil_rresp,
    input logic                    irq,
    input logic [NUM_CHANNELS-1:0] irq_status,
    input logic                    commit_valid,
    input logic                    commit_ready,
    input logic                    commit_immediate,
    input logic                    commit_new_ring,
    input logic                    commit_enable,
    input logic [            31:0] perf_ready_reg,
    input logic [            31:0] perf_busy_reg,
    input logic                    perf_clear,
    input logic                    result_write_valid,
    input logic [             2:0] result_write_index,
    input logic                    credit_add_valid,
    input logic                    table_read_ready,
    input logic                    tracking_table_read_valid
);

  // Assertions start with the first reset, because the simulator may see a
  // clock edge before it with every flop at a random value
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire off = !rst_n || !reset_seen;

  // Nothing is accepted or answered while in reset
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready
                   && !s_axil_bvalid && !s_axil_rvalid);

  // Requests from the host hold until taken
  assert property (@(posedge clk) disable iff (off)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  assert property (@(posedge clk) disable iff (off)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  assert property (@(posedge clk) disable iff (off)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Responses hold until taken
  assert property (@(posedge clk) disable iff (off)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  assert property (@(posedge clk) disable iff (off)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  assert property (@(posedge clk) disable iff (off)
      s_axil_rvalid && (s_axil_rresp != 2'b00) |-> s_axil_rdata == 32'd0);

  // Commit handshake
  assert property (@(posedge clk) disable iff (off) commit_valid |-> commit_ready);
  assert property (@(posedge clk) disable iff (off) commit_valid |=> !commit_valid);
  assert property (@(posedge clk) disable iff (off)
      commit_valid && !commit_enable |-> commit_immediate && !commit_new_ring);

  // The acquisition writes RESULT 0 and 1 only, RESULT 2 has its own port
  assert property (@(posedge clk) disable iff (off)
      result_write_valid |-> result_write_index < 3'd2);

  // One host write gives one CREDIT_ADD pulse
  assert property (@(posedge clk) disable iff (off) credit_add_valid |=> !credit_add_valid);

  // The acquisition table port yields to the tracking port and to nothing else
  assert property (@(posedge clk) disable iff (off)
      table_read_ready == !tracking_table_read_valid);

  // Interrupt follows the status one cycle later
  assert property (@(posedge clk) disable iff (off) $past(rst_n) |-> irq == $past(|irq_status));

  // Performance counters move by at most one, or clear
  assert property (@(posedge clk) disable iff (off) $past(
      rst_n
  ) && !$past(
      perf_clear
  ) |-> perf_ready_reg - $past(
      perf_ready_reg
  ) <= 32'd1);
  assert property (@(posedge clk) disable iff (off) $past(
      rst_n
  ) && !$past(
      perf_clear
  ) |-> perf_busy_reg - $past(
      perf_busy_reg
  ) <= 32'd1);
  assert property (@(posedge clk) disable iff (off) $past(
      rst_n
  ) && $past(
      perf_clear
  ) |-> perf_ready_reg == 32'd0 && perf_busy_reg == 32'd0);

endmodule

bind mcf_registers mcf_registers_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_registers_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axil_awvalid  (s_axil_awvalid),
    .s_axil_awready  (s_axil_awready),
    .s_axil_awaddr   (s_axil_awaddr),
    .s_axil_wvalid   (s_axil_wvalid),
    .s_axil_wready   (s_axil_wready),
    .s_axil_wdata    (s_axil_wdata),
    .s_axil_wstrb    (s_axil_wstrb),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .s_axil_bresp    (s_axil_bresp),
    .s_axil_arvalid  (s_axil_arvalid),
    .s_axil_arready  (s_axil_arready),
    .s_axil_araddr   (s_axil_araddr),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .s_axil_rdata    (s_axil_rdata),
    .s_axil_rresp    (s_axil_rresp),
    .irq             (irq),
    .irq_status      (irq_status),
    .commit_valid    (commit_valid),
    .commit_ready    (commit_ready),
    .commit_immediate(commit_immediate),
    .commit_new_ring (commit_new_ring),
    .commit_enable   (commit_config[0]),
    .perf_ready_reg  (perf_ready_reg),
    .perf_busy_reg   (perf_busy_reg),
    .perf_clear      (perf_clear),
    .result_write_valid(result_write_valid),
    .result_write_index(result_write_index),
    .credit_add_valid(credit_add_valid),
    .table_read_ready(table_read_ready),
    .tracking_table_read_valid(tracking_table_read_valid)
);
