`include "mcf_defs.vh"

// Assertions of the window combiner, bound to every mcf_window_combiner
module mcf_window_combiner_checker (
    input logic clk,
    input logic rst_n,

    input logic                        frame_valid,
    input logic                        frame_ready,
    input logic                        frame_first,
    input logic                        frame_last,
    input logic [`MCF_BIN_INDEX_W-1:0] frame_index,
    input logic [     `MCF_PAIR_W-1:0] frame_data,
    input logic [      `MCF_JOB_W-1:0] frame_job,

    input logic                       m_axis_tvalid,
    input logic                       m_axis_tready,
    input logic [`MCF_OUT_DATA_W-1:0] m_axis_tdata,
    input logic [ `MCF_CHANNEL_W-1:0] m_axis_tdest,
    input logic [`MCF_OUT_USER_W-1:0] m_axis_tuser,
    input logic                       m_axis_tlast,

    input logic                      record_sent_valid,
    input logic [`MCF_CHANNEL_W-1:0] record_sent_channel,

    input logic       body_step,
    input logic [1:0] tail_state_reg,
    input logic       info_push,
    input logic       info_push_ready,
    input logic       info_valid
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

  wire frame_fire = frame_valid && frame_ready;
  wire beat_fire = m_axis_tvalid && m_axis_tready;

  // Record sizes in frame order, beats of the record at the output
  int half_sizes[$];
  int beat_count;
  logic in_record;
  logic [`MCF_CHANNEL_W-1:0] record_dest;
  logic [`MCF_OUT_USER_W-1:0] record_user;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_sizes.delete();
      beat_count <= 0;
      in_record  <= 1'b0;
    end else if (reset_seen) begin
      if (frame_fire && frame_first) begin
        half_sizes.push_back(128 << frame_job[`MCF_JOB_SIZE]);
      end
      if (beat_fire) begin
        record_dest <= m_axis_tdest;
        record_user <= m_axis_tuser;
        assert (half_sizes.size() > 0)
        else $error("output beat without a record");
        if (half_sizes.size() > 0) begin
          assert (m_axis_tlast == (beat_count == half_sizes[0] - 1))
          else $error("tlast on beat %0d of a record of %0d beats", beat_count, half_sizes[0]);
        end
        if (m_axis_tlast) begin
          beat_count <= 0;
          in_record  <= 1'b0;
          if (half_sizes.size() > 0) begin
            void'(half_sizes.pop_front());
          end
        end else begin
          beat_count <= beat_count + 1;
          in_record  <= 1'b1;
        end
      end
    end
  end

  // Output stream
  output_held_until_accepted :
  assert property (@(posedge clk) disable iff (off)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tdest
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));
  output_fields_constant :
  assert property (@(posedge clk) disable iff (off)
      m_axis_tvalid && in_record |-> m_axis_tdest == record_dest && m_axis_tuser == record_user);
  output_has_record_fields :
  assert property (@(posedge clk) disable iff (off) m_axis_tvalid |-> info_valid);
  record_sent_after_last :
  assert property (@(posedge clk) disable iff (off)
      beat_fire && m_axis_tlast |=> record_sent_valid && record_sent_channel == $past(
      m_axis_tdest
  ));
  record_sent_only_after_last :
  assert property (@(posedge clk) disable iff (off) record_sent_valid |-> $past(
      beat_fire && m_axis_tlast
  ));
  output_idle_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !m_axis_tvalid && !frame_ready);

  // Frame stream as seen by the combiner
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
  ));
  frame_first_is_word_zero :
  assert property (@(posedge clk) disable iff (off)
      frame_valid |-> frame_first == (frame_index == '0));

  // Window schedule
  tail_steps_never_meet_body :
  assert property (@(posedge clk) disable iff (off) !(body_step && tail_state_reg != 2'd0));
  record_fields_no_overflow :
  assert property (@(posedge clk) disable iff (off) info_push |-> info_push_ready);

endmodule

bind mcf_window_combiner mcf_window_combiner_checker u_checker (.*);
