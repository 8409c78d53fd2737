// Bound assertions on the pilot table copy and host access
module mcf_pilot_tables_checker (
    input logic clk,
    input logic rst_n,
    input logic tables_ready,
    input logic queue_push,
    input logic queue_ready,
    input logic copy_active_reg,
    input logic host_write_valid,
    input logic host_write_ready,
    input logic host_read_valid,
    input logic host_read_ready,
    input logic scan_valid,
    input logic scan_busy
);

  logic [6:0] copy_cycles;
  always_ff @(posedge clk) begin
    if (!rst_n || !copy_active_reg) copy_cycles <= 7'd0;
    else copy_cycles <= copy_cycles + 7'd1;
  end

  // A copy reads its 48 entries in 48 consecutive cycles
  assert property (@(posedge clk) disable iff (!rst_n) copy_cycles <= 7'd48);

  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_ready);

  // Host writes never meet a check scan, a copy or the clearing
  assert property (@(posedge clk) disable iff (!rst_n)
      host_write_valid && host_write_ready |-> tables_ready && !scan_busy && !copy_active_reg);

  // The check always owns the primary read port when it asks
  assert property (@(posedge clk) disable iff (!rst_n)
      host_read_valid && host_read_ready |-> !scan_valid);
  assert property (@(posedge clk) disable iff (!rst_n) scan_valid |-> tables_ready);

endmodule

bind mcf_pilot_tables mcf_pilot_tables_checker u_tables_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .tables_ready    (tables_ready),
    .queue_push      (queue_push),
    .queue_ready     (queue_ready),
    .copy_active_reg (copy_active_reg),
    .host_write_valid(host_write_valid),
    .host_write_ready(host_write_ready),
    .host_read_valid (host_read_valid),
    .host_read_ready (host_read_ready),
    .scan_valid      (scan_valid),
    .scan_busy       (scan_busy)
);
