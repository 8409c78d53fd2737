`include "mcf_defs.vh"

// Assertions of the reorder store, bound to every mcf_reorder
module mcf_reorder_checker (
    input logic clk,
    input logic rst_n,

    input logic                        result_valid,
    input logic                        result_last,
    input logic [      `MCF_JOB_W-1:0] result_job,
    input logic                        reorder_release_valid,
    input logic                        frame_valid,
    input logic                        frame_ready,
    input logic                        frame_first,
    input logic                        frame_last,
    input logic [`MCF_BIN_INDEX_W-1:0] frame_index,
    input logic [     `MCF_PAIR_W-1:0] frame_data,
    input logic [   2*`MCF_PAIR_W-1:0] frame_wrap,
    input logic [                 5:0] frame_peak_msb,
    input logic [      `MCF_JOB_W-1:0] frame_job,

    input logic                           store_write_enable,
    input logic [`MCF_REORDER_ADDR_W-1:0] store_write_address,
    input logic                           store_read_enable,
    input logic [`MCF_REORDER_ADDR_W-1:0] store_read_address,
    input logic                           side_write_enable,
    input logic                           peak_push,
    input logic                           peak_push_ready,
    input logic                           peak_pop,
    input logic                           inflight_reg,
    input logic                           buffer_push_ready,
    input logic [                    1:0] buffer_count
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

  localparam int StoreWords = 1 << `MCF_REORDER_ADDR_W;
  localparam int RecordSlots = 32;

  wire frame_fire = frame_valid && frame_ready;

  function automatic logic [`MCF_BIN_INDEX_W-1:0] final_index(input logic [1:0] size);
    return `MCF_BIN_INDEX_W'((128 << size) - 1);
  endfunction

  // Occupancy of the store, records in completion order, running totals
  logic [StoreWords-1:0] occupied;
  logic [`MCF_JOB_W-1:0] completed[$];
  int side_entries;
  longint released_total;
  longint read_total;
  logic in_record;
  logic [`MCF_BIN_INDEX_W-1:0] next_index;
  logic [`MCF_JOB_W-1:0] record_job;
  logic [2*`MCF_PAIR_W-1:0] record_wrap;
  logic [5:0] record_peak;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
      completed.delete();
      side_entries <= 0;
      released_total <= 0;
      read_total <= 0;
      in_record <= 1'b0;
      next_index <= '0;
    end else if (reset_seen) begin
      if (store_write_enable) begin
        occupied[store_write_address] <= 1'b1;
      end
      if (store_read_enable) begin
        occupied[store_read_address] <= 1'b0;
      end
      if (side_write_enable) begin
        completed.push_back(result_job);
      end
      side_entries <= side_entries + int'(side_write_enable) - int'(peak_pop);
      released_total <= released_total + longint'(reorder_release_valid);
      read_total <= read_total + longint'(frame_fire);
      if (frame_fire) begin
        next_index <= frame_last ? '0 : frame_index + 1'b1;
        in_record  <= !frame_last;
        if (frame_first) begin
          record_job  <= frame_job;
          record_wrap <= frame_wrap;
          record_peak <= frame_peak_msb;
          assert (completed.size() > 0 && frame_job == completed[0])
          else $error("record read out of completion order");
          if (completed.size() > 0) begin
            void'(completed.pop_front());
          end
        end
      end
    end
  end

  // Store words
  write_lands_on_free_word :
  assert property (@(posedge clk) disable iff (off)
      store_write_enable |-> !occupied[store_write_address]);
  read_takes_written_word :
  assert property (@(posedge clk) disable iff (off)
      store_read_enable |-> occupied[store_read_address]);
  release_matches_words_read :
  assert property (@(posedge clk) disable iff (off)
      released_total == read_total + longint'(buffer_count));
  // The read enable sampled at a reset edge comes from the state before the
  // reset, so the first cycle after a reset of one edge is not compared
  release_is_one_read :
  assert property (@(posedge clk) disable iff (off) !$past(
      off
  ) |-> reorder_release_valid == $past(
      store_read_enable
  ));

  // Side FIFOs and prefetch buffer
  side_entries_bounded :
  assert property (@(posedge clk) disable iff (off)
      side_entries >= 0 && side_entries <= RecordSlots);
  peak_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (off) peak_push |-> peak_push_ready);
  buffer_no_overflow :
  assert property (@(posedge clk) disable iff (off) inflight_reg |-> buffer_push_ready);
  side_entry_on_record_last :
  assert property (@(posedge clk) disable iff (off)
      side_write_enable |-> result_valid && result_last
      && (result_job[`MCF_JOB_KIND] == `MCF_KIND_RECORD));

  // Frame handshake
  frame_held_until_accepted :
  assert property (@(posedge clk) disable iff (off)
      frame_valid && !frame_ready |=> frame_valid && $stable(
      frame_data
  ) && $stable(
      frame_index
  ) && $stable(
      frame_first
  ) && $stable(
      frame_last
  ) && $stable(
      frame_job
  ) && $stable(
      frame_wrap
  ) && $stable(
      frame_peak_msb
  ));
  frame_no_bubble_in_record :
  assert property (@(posedge clk) disable iff (off) in_record |-> frame_valid);
  frame_index_in_sequence :
  assert property (@(posedge clk) disable iff (off)
      frame_valid |-> frame_index == next_index && frame_first == (frame_index == '0)
      && frame_last == (frame_index == final_index(
      frame_job[`MCF_JOB_SIZE]
  )));
  frame_fields_constant :
  assert property (@(posedge clk) disable iff (off)
      frame_valid && !frame_first |-> frame_job == record_job && frame_wrap == record_wrap
      && frame_peak_msb == record_peak);
  frame_idle_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !frame_valid && !reorder_release_valid);

endmodule

bind mcf_reorder mcf_reorder_checker u_checker (.*);
