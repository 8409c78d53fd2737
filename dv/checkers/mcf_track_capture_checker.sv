`include "mcf_defs.vh"

// Assertions of the tracking capture, bound to every mcf_track_capture
module mcf_track_capture_checker (
    input logic clk,
    input logic rst_n,

    input logic                  record_valid,
    input logic                  record_last,
    input logic [`MCF_JOB_W-1:0] record_job,

    input logic                      trk_valid,
    input logic                      trk_ready,
    input logic                      trk_first,
    input logic                      trk_last,
    input logic [  2*`MCF_EST_W-1:0] trk_lower,
    input logic [  2*`MCF_EST_W-1:0] trk_peak,
    input logic [  2*`MCF_EST_W-1:0] trk_upper,
    input logic [`MCF_EST_EXP_W-1:0] trk_exponent,
    input logic [               2:0] trk_order,
    input logic [`MCF_EST_TAG_W-1:0] trk_tag,

    input logic       capture_start,
    input logic       capture_overflow,
    input logic [4:0] channel_pilots,
    input logic       write_slot_reg,
    input logic       fetch_active_reg,
    input logic       return_valid_reg,
    input logic [3:0] return_index_reg,
    input logic       return_slot_reg,
    input logic       scan_valid,
    input logic       scan_slot,
    input logic [4:0] scan_count,
    input logic [4:0] pointer_reg,
    input logic       head_match,
    input logic       next_match,
    input logic       issued_reg,
    input logic       out_push_ready,
    input logic [1:0] slot_zero_reg,
    input logic [1:0] slot_top_reg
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

  wire trk_fire = trk_valid && trk_ready;

  // No record is lost for want of a slot, and the output queue never overflows
  capture_has_slot :
  assert property (@(posedge clk) disable iff (off) !capture_overflow)
  else $error("tracking record dropped, both slots busy");

  output_queue_has_room :
  assert property (@(posedge clk) disable iff (off) issued_reg |-> out_push_ready)
  else $error("triple pushed into a full output queue");

  capture_pilots_in_range :
  assert property (@(posedge clk) disable iff (off) capture_start |-> channel_pilots <= 5'd16);

  fetch_done_before_next_record :
  assert property (@(posedge clk) disable iff (off) capture_start |-> !fetch_active_reg);

  // The record's job stays put over the record
  logic in_record;
  logic [`MCF_JOB_W-1:0] record_job_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_record <= 1'b0;
    end else if (record_valid) begin
      in_record <= !record_last;
      if (!in_record) begin
        record_job_held <= record_job;
      end
    end
  end

  record_job_constant :
  assert property (@(posedge clk) disable iff (off)
      record_valid && in_record |-> record_job == record_job_held);

  // Every position the scan compares has been read
  int fetched[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetched[0] <= 0;
      fetched[1] <= 0;
    end else begin
      if (capture_start) begin
        fetched[write_slot_reg] <= 0;
      end
      if (return_valid_reg) begin
        fetched[return_slot_reg] <= int'(return_index_reg) + 1;
      end
    end
  end

  scan_head_position_known :
  assert property (@(posedge clk) disable iff (off)
      scan_valid && pointer_reg < scan_count |-> int'(pointer_reg) < fetched[scan_slot])
  else $error("scan compared pilot %0d before its position was read", pointer_reg);

  scan_next_position_known :
  assert property (@(posedge clk) disable iff (off)
      scan_valid && head_match && pointer_reg + 5'd1 < scan_count |->
      int'(pointer_reg) + 1 < fetched[scan_slot])
  else $error("scan compared pilot %0d before its position was read", pointer_reg + 1);

  // Requests toward the estimator: first, last and P triples, in record order
  int pilot_counts [$];
  int triples_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pilot_counts.delete();
      triples_sent <= 0;
    end else if (reset_seen) begin
      if (capture_start) begin
        pilot_counts.push_back(int'(channel_pilots));
      end
      if (trk_fire) begin
        assert (pilot_counts.size() > 0)
        else $error("triple without a captured record");
        if (pilot_counts.size() > 0) begin
          assert (trk_first == (triples_sent == 0))
          else $error("first flag on triple %0d", triples_sent);
          assert (trk_last == (triples_sent + 1 == pilot_counts[0]))
          else $error("last flag on triple %0d of %0d", triples_sent, pilot_counts[0]);
        end
        if (trk_last) begin
          triples_sent <= 0;
          if (pilot_counts.size() > 0) begin
            void'(pilot_counts.pop_front());
          end
        end else begin
          triples_sent <= triples_sent + 1;
        end
      end
    end
  end

  triple_held_until_taken :
  assert property (@(posedge clk) disable iff (off)
      trk_valid && !trk_ready |=> trk_valid && $stable(
      trk_first
  ) && $stable(
      trk_last
  ) && $stable(
      trk_lower
  ) && $stable(
      trk_peak
  ) && $stable(
      trk_upper
  ) && $stable(
      trk_order
  ) && $stable(
      trk_tag
  ));

  triple_exponent_zero :
  assert property (@(posedge clk) disable iff (off) trk_valid |-> trk_exponent == '0);

  triple_idle_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> !trk_valid);

  cover_two_pilots_one_beat :
  cover property (@(posedge clk) disable iff (off) next_match);

  cover_pilot_at_zero :
  cover property (@(posedge clk) disable iff (off) slot_zero_reg != '0);

  cover_pilot_at_top :
  cover property (@(posedge clk) disable iff (off) slot_top_reg != '0);

endmodule

bind mcf_track_capture mcf_track_capture_checker u_checker (.*);
