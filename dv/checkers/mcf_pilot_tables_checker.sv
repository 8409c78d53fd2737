// Bound assertions on the pilot table copy and host access
module mcf_pilot_tables_checker (
    input logic clk,
    input logic rst_n,
    input logic tables_ready,
    input logic queue_push,
    input logic queue_ready,
    input logic copy_active_reg,
    input logic copy_read,
    input logic [3:0] copy_word_reg,
    input logic host_write_valid,
    input logic host_write_ready,
    input logic entry_write,
    input logic [1:0] write_lane,
    input logic [47:0] merge_data_reg,
    input logic shadow_write,
    input logic [47:0] shadow_write_data,
    input logic merge_read,
    input logic merge_read_reg,
    input logic merge_ready_reg,
    input logic host_read_valid,
    input logic host_read_ready,
    input logic scan_valid,
    input logic scan_busy,
    input logic apply_valid,
    input logic table_read_ready,
    input logic tracking_read_valid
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

  // A copy reads its 12 words in order, one per free cycle of the port
  assert property (@(posedge clk) disable iff (off) copy_active_reg |-> copy_word_reg <= 4'd11);
  assert property (@(posedge clk) disable iff (off) copy_read |-> copy_active_reg && !scan_valid);
  assert property (@(posedge clk) disable iff (off)
      copy_active_reg && !scan_valid |=> copy_word_reg == $past(copy_word_reg) + 4'd1 || !copy_active_reg);

  assert property (@(posedge clk) disable iff (off) queue_push |-> queue_ready);

  // Host writes never meet a check scan, a copy, an apply or the clearing
  assert property (@(posedge clk) disable iff (off)
      host_write_valid && host_write_ready |-> tables_ready && !scan_busy && !copy_active_reg
      && !apply_valid);

  // A host write is written only with the word it merges into, and leaves the
  // word's other three entries as they were read
  wire [47:0] kept_lanes = ~(48'hFFF << (12 * write_lane));

  assert property (@(posedge clk) disable iff (off)
      host_write_valid && host_write_ready && entry_write |-> merge_ready_reg && shadow_write);
  assert property (@(posedge clk) disable iff (off)
      host_write_valid && host_write_ready && entry_write
      |-> ((shadow_write_data ^ merge_data_reg) & kept_lanes) == 48'd0);
  assert property (@(posedge clk) disable iff (off)
      host_write_valid && host_write_ready && !entry_write |-> !shadow_write);
  assert property (@(posedge clk) disable iff (off) merge_read |=> merge_read_reg && !merge_read);
  assert property (@(posedge clk) disable iff (off)
      merge_read |-> !scan_valid && !copy_read);

  // The shadow read port serves one request at a time, the check first
  assert property (@(posedge clk) disable iff (off)
      host_read_valid && host_read_ready |-> !scan_valid && !copy_read && !merge_read);
  assert property (@(posedge clk) disable iff (off) scan_valid |-> tables_ready);

  // The tracking port is never blocked
  assert property (@(posedge clk) disable iff (off) tracking_read_valid |-> !table_read_ready);
  assert property (@(posedge clk) disable iff (off) !tracking_read_valid |-> table_read_ready);

endmodule

bind mcf_pilot_tables mcf_pilot_tables_checker u_tables_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .tables_ready       (tables_ready),
    .queue_push         (queue_push),
    .queue_ready        (queue_ready),
    .copy_active_reg    (copy_active_reg),
    .copy_read          (copy_read),
    .copy_word_reg      (copy_word_reg),
    .host_write_valid   (host_write_valid),
    .host_write_ready   (host_write_ready),
    .entry_write        (entry_write),
    .write_lane         (write_lane),
    .merge_data_reg     (merge_data_reg),
    .shadow_write       (shadow_write),
    .shadow_write_data  (shadow_write_data),
    .merge_read         (merge_read),
    .merge_read_reg     (merge_read_reg),
    .merge_ready_reg    (merge_ready_reg),
    .host_read_valid    (host_read_valid),
    .host_read_ready    (host_read_ready),
    .scan_valid         (scan_valid),
    .scan_busy          (scan_busy),
    .apply_valid        (apply_valid),
    .table_read_ready   (table_read_ready),
    .tracking_read_valid(tracking_read_valid)
);
