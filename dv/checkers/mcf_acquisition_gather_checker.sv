`include "mcf_defs.vh"

// Assertions of the gather: triple handshake and framing, reads, reservations, side sequence
module mcf_acquisition_gather_checker (
    input logic clk,
    input logic rst_n,

    input logic                             start_valid,
    input logic                             start_ready,
    input logic [  `MCF_RETENTION_ID_W-1:0] start_buffer,
    input logic [       `MCF_ACQ_INDEX_W:0] start_pilots,
    input logic                             done_valid,
    input logic [  `MCF_RETENTION_ID_W-1:0] done_buffer,
    input logic                             table_read_valid,
    input logic                             table_read_ready,
    input logic [     `MCF_ACQ_INDEX_W-1:0] table_read_index,
    input logic                             read_valid,
    input logic [  `MCF_RETENTION_ID_W-1:0] read_buffer,
    input logic [`MCF_RETENTION_ADDR_W-1:0] read_address,

    input logic                      acq_valid,
    input logic                      acq_ready,
    input logic                      acq_first,
    input logic                      acq_last,
    input logic [  2*`MCF_EST_W-1:0] acq_lower,
    input logic [  2*`MCF_EST_W-1:0] acq_peak,
    input logic [  2*`MCF_EST_W-1:0] acq_upper,
    input logic [`MCF_EST_EXP_W-1:0] acq_exponent,
    input logic [               2:0] acq_order,
    input logic                      acq_doubled,
    input logic [`MCF_EST_TAG_W-1:0] acq_tag,

    // Internal state
    input logic                           active_reg,
    input logic [`MCF_RETENTION_ID_W-1:0] buffer_reg,
    input logic [                    1:0] size_reg,
    input logic                           doubled_reg,
    input logic [     `MCF_ACQ_INDEX_W:0] pilots_reg,
    input logic [                    3:0] reserved_reg,
    input logic [                    2:0] position_count,
    input logic                           fetched_valid_reg,
    input logic                           pending_valid_reg,
    input logic                           word_valid_reg,
    input logic                           walk_load,
    input logic                           walk_lead_reg,
    input logic                           walk_end,
    input logic                           complete_valid_reg,
    input logic                           side_valid_reg,
    input logic [                    1:0] side_reg,
    input logic                           taps_out_valid,
    input logic [                    1:0] taps_out_side,
    input logic                           triple_push
);

  localparam int OUTPUT_DEPTH = 8;
  localparam int POSITION_DEPTH = 4;
  localparam logic [1:0] SIDE_LOWER = 2'd0;
  localparam logic [1:0] SIDE_PEAK = 2'd1;
  localparam logic [1:0] SIDE_UPPER = 2'd2;

  // Assertions start with the first reset, because the simulator may see a
  // clock edge before it with every flop at a random value
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire off = !rst_n || !reset_seen;

  // A buffer word is taken only in the cycle after its read was issued
  assert_word_follows_read :
  assert property (@(posedge clk) disable iff (off) word_valid_reg == $past(pending_valid_reg));

  assert_pending_follows_read :
  assert property (@(posedge clk) disable iff (off) pending_valid_reg == $past(read_valid));

  // Starts only into an idle gather, and one done per start, for its buffer
  assert_start_idle :
  assert property (@(posedge clk) disable iff (off) start_valid |-> start_ready);

  assert_start_pilots :
  assert property (@(posedge clk) disable iff (off)
      start_valid |-> start_pilots != '0 && start_pilots <= 32);

  assert_done_once :
  assert property (@(posedge clk) disable iff (off)
      done_valid |-> !active_reg && done_buffer == buffer_reg);

  // Table reads stay within the attempt's pilots
  assert_table_index :
  assert property (@(posedge clk) disable iff (off)
      table_read_valid |-> active_reg && {1'b0, table_read_index} < pilots_reg);

  // Reads stay in the spectrum of the buffer: the upper half at Q = 1
  wire [11:0] words = 12'd256 << size_reg;

  assert_read_range :
  assert property (@(posedge clk) disable iff (off)
      read_valid |-> read_buffer == buffer_reg && {1'b0, read_address} < words &&
      (doubled_reg || {1'b0, read_address} >= (words >> 1)));

  // Reservations cover the output queue and the position queue
  assert_output_reserved :
  assert property (@(posedge clk) disable iff (off) reserved_reg <= OUTPUT_DEPTH);

  assert_position_room :
  assert property (@(posedge clk) disable iff (off)
      int'(position_count) + int'(fetched_valid_reg) <= POSITION_DEPTH);

  // A held window is replaced only after its upper side has been taken
  assert_side_range :
  assert property (@(posedge clk) disable iff (off) side_valid_reg |-> side_reg <= SIDE_UPPER);

  assert_window_held :
  assert property (@(posedge clk) disable iff (off)
      complete_valid_reg |-> !side_valid_reg || side_reg == SIDE_UPPER);

  // Side sequence and taps output one and two cycles back
  logic side_valid_last;
  logic [1:0] side_last;
  logic peak_out_last;
  logic lower_out_last;
  logic lower_out_before;

  always_ff @(posedge clk) begin
    side_valid_last  <= side_valid_reg;
    side_last        <= side_reg;
    peak_out_last    <= taps_out_valid && taps_out_side == SIDE_PEAK;
    lower_out_last   <= taps_out_valid && taps_out_side == SIDE_LOWER;
    lower_out_before <= lower_out_last;
  end

  assert_sides_in_turn :
  assert property (@(posedge clk) disable iff (off)
      side_valid_reg && side_reg != SIDE_LOWER |-> side_valid_last && side_reg == side_last + 2'd1);

  // A pilot's last read is at least three cycles after the previous one's
  assert_walk_spacing :
  assert property (@(posedge clk) disable iff (off) walk_end |=> !walk_end ##1 !walk_end);

  // A triple leaves the taps as lower, peak and upper in consecutive cycles
  assert_triple_sides :
  assert property (@(posedge clk) disable iff (off)
      triple_push |-> taps_out_side == SIDE_UPPER && peak_out_last && lower_out_before);

  // Triple handshake, payload held while stalled
  assert_triple_held :
  assert property (@(posedge clk) disable iff (off)
      acq_valid && !acq_ready |=> acq_valid && $stable(
      {acq_first, acq_last, acq_lower, acq_peak, acq_upper, acq_exponent, acq_order, acq_doubled, acq_tag}
  ));

  // Exponents stay in the range the alignment gives
  assert_exponent_range :
  assert property (@(posedge clk) disable iff (off) acq_valid |-> $signed(
      acq_exponent
  ) >= -20 && $signed(
      acq_exponent
  ) <= 12);

  // Requests are framed by first and last and hold P triples each
  int   pilots_queue [$];
  int   triple_count;
  logic in_request;

  always_ff @(posedge clk) begin
    if (off) begin
      pilots_queue.delete();
      triple_count <= 0;
      in_request   <= 1'b0;
    end else begin
      if (start_valid && start_ready) begin
        pilots_queue.push_back(int'(start_pilots));
      end
      if (acq_valid && acq_ready) begin
        assert (acq_first == !in_request)
        else $error("triple framing broken: first %0b in request %0b", acq_first, in_request);
        if (acq_last) begin
          assert (pilots_queue.size() != 0 && pilots_queue[0] == (acq_first ? 1 : triple_count + 1))
          else $error("request of %0d triples", acq_first ? 1 : triple_count + 1);
          if (pilots_queue.size() != 0) begin
            void'(pilots_queue.pop_front());
          end
          triple_count <= 0;
          in_request   <= 1'b0;
        end else begin
          triple_count <= acq_first ? 1 : triple_count + 1;
          in_request   <= 1'b1;
        end
      end
    end
  end

  // Phases of the work
  cover_fetch :
  cover property (@(posedge clk) disable iff (off) table_read_valid && table_read_ready);

  cover_lead :
  cover property (@(posedge clk) disable iff (off) walk_lead_reg);

  cover_lead_after_pilot :
  cover property (@(posedge clk) disable iff (off) walk_end && walk_load ##1 walk_lead_reg);

  cover_back_to_back :
  cover property (@(posedge clk) disable iff (off) walk_end && walk_load);

  cover_window_held :
  cover property (@(posedge clk) disable iff (off)
      complete_valid_reg && side_valid_reg && side_reg == SIDE_UPPER);

  cover_side_lower :
  cover property (@(posedge clk) disable iff (off) side_valid_reg && side_reg == SIDE_LOWER);

  cover_side_peak :
  cover property (@(posedge clk) disable iff (off) side_valid_reg && side_reg == SIDE_PEAK);

  cover_side_upper :
  cover property (@(posedge clk) disable iff (off) side_valid_reg && side_reg == SIDE_UPPER);

  cover_triple :
  cover property (@(posedge clk) disable iff (off) triple_push);

  cover_stall :
  cover property (@(posedge clk) disable iff (off) acq_valid && !acq_ready);

  cover_output_full :
  cover property (@(posedge clk) disable iff (off) reserved_reg == OUTPUT_DEPTH);

  cover_done :
  cover property (@(posedge clk) disable iff (off) done_valid);

endmodule

bind mcf_acquisition_gather mcf_acquisition_gather_checker u_checker (.*);
