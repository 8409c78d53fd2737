`include "mcf_defs.vh"

module mcf_top #(
    parameter NUM_CHANNELS  = 16,
    parameter INPUT_WORDS   = 40960,
    parameter NUM_RETENTION = 4
) (
    input wire clk,
    input wire rst_n,

    // Sample input
    input  wire                      s_axis_tvalid,
    output wire                      s_axis_tready,
    input  wire [`MCF_IN_WORD_W-1:0] s_axis_tdata,
    input  wire [`MCF_CHANNEL_W-1:0] s_axis_tdest,
    input  wire [`MCF_IN_USER_W-1:0] s_axis_tuser,

    // Credit return
    input  wire                      s_axis_credit_tvalid,
    output wire                      s_axis_credit_tready,
    input  wire [ `MCF_CREDIT_W-1:0] s_axis_credit_tdata,
    input  wire [`MCF_CHANNEL_W-1:0] s_axis_credit_tdest,

    // Bin output
    output wire                       m_axis_tvalid,
    input  wire                       m_axis_tready,
    output wire [`MCF_OUT_DATA_W-1:0] m_axis_tdata,
    output wire [ `MCF_CHANNEL_W-1:0] m_axis_tdest,
    output wire [`MCF_OUT_USER_W-1:0] m_axis_tuser,
    output wire                       m_axis_tlast,

    // Host access
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [15:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [15:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    output wire irq
);

  localparam CW = `MCF_CHANNEL_W;
  localparam INPUT_ADDR_W = `MCF_INPUT_ADDR_W;
  localparam MEMORY_ADDRESS_W = (INPUT_WORDS <= 2) ? 1 : $clog2(INPUT_WORDS);

  // Time base
  wire [                   `MCF_TIME_W-1:0] time_now;

  // Commit and apply
  wire                                      commit_valid;
  wire [                            CW-1:0] commit_channel;
  wire [                    `MCF_CFG_W-1:0] commit_config;
  wire [                `MCF_GRANULE_W-1:0] commit_granules;
  wire                                      commit_new_ring;
  wire                                      commit_immediate;
  wire                                      commit_ready;
  wire [          `MCF_GRANULE_COUNT_W-1:0] free_granules;
  wire [                  NUM_CHANNELS-1:0] slot_draining;
  wire                                      apply_valid;
  wire [                            CW-1:0] apply_channel;
  wire [                  NUM_CHANNELS-1:0] channel_enable;
  wire [                  NUM_CHANNELS-1:0] channel_mode;
  wire [     NUM_CHANNELS*`MCF_STATE_W-1:0] channel_state;
  wire [                  NUM_CHANNELS-1:0] channel_acquiring;
  wire                                      disable_accepted;
  wire [                  NUM_CHANNELS-1:0] channel_disabling;

  // Input memory
  // A reduced input memory leaves the upper address bits unused
  wire                                      memory_write_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  INPUT_ADDR_W-1:0] memory_write_address;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                `MCF_IN_WORD_W-1:0] memory_write_data;
  wire                                      memory_read_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                  INPUT_ADDR_W-1:0] memory_read_address;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                `MCF_IN_WORD_W-1:0] memory_read_data;

  // Granule chain copy and ring release
  wire                                      chain_write_valid;
  wire [                `MCF_GRANULE_W-1:0] chain_write_granule;
  wire [                `MCF_GRANULE_W-1:0] chain_write_next;
  wire                                      release_valid;
  wire [                            CW-1:0] release_channel;
  wire                                      release_slot;
  wire [                               3:0] release_granules;

  // Symbol descriptors
  wire                                      symbol_valid;
  wire [                   `MCF_DESC_W-1:0] symbol_descriptor;
  wire [                  NUM_CHANNELS-1:0] queue_full;

  // Credits
  wire                                      credit_load_valid;
  wire [                            CW-1:0] credit_load_channel;
  wire [                 `MCF_CREDIT_W-1:0] credit_load_value;
  wire [    NUM_CHANNELS*`MCF_CREDIT_W-1:0] credit_count;
  wire [                              15:0] reserve_timeout;

  // Feed, derotated and result streams
  wire                                      feed_valid;
  wire                                      feed_first;
  wire                                      feed_last;
  wire [             `MCF_WORD_INDEX_W-1:0] feed_index;
  wire [                   `MCF_FEED_W-1:0] feed_data;
  wire [                    `MCF_JOB_W-1:0] feed_job;
  wire                                      rotated_valid;
  wire                                      rotated_first;
  wire                                      rotated_last;
  wire [             `MCF_WORD_INDEX_W-1:0] rotated_index;
  wire [                   `MCF_FEED_W-1:0] rotated_data;
  wire [                    `MCF_JOB_W-1:0] rotated_job;
  wire                                      result_valid;
  // Job boundaries travel with result_last and result_job, so no unit needs result_first
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                      result_first;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                      result_last;
  wire [              `MCF_BIN_INDEX_W-1:0] result_index;
  wire [                   `MCF_PAIR_W-1:0] result_data;
  wire [                    `MCF_JOB_W-1:0] result_job;
  wire                                      reorder_release_valid;

  // Frames to the combiner
  wire                                      frame_valid;
  wire                                      frame_ready;
  wire                                      frame_first;
  wire                                      frame_last;
  wire [              `MCF_BIN_INDEX_W-1:0] frame_index;
  wire [                   `MCF_PAIR_W-1:0] frame_data;
  wire [                 2*`MCF_PAIR_W-1:0] frame_wrap;
  wire [                               5:0] frame_peak_msb;
  wire [                    `MCF_JOB_W-1:0] frame_job;

  // Retention buffers
  wire                                      retention_read_valid;
  wire [           `MCF_RETENTION_ID_W-1:0] retention_read_buffer;
  wire [         `MCF_RETENTION_ADDR_W-1:0] retention_read_address;
  wire [                   `MCF_PAIR_W-1:0] retention_read_data;
  wire                                      search_read_valid;
  wire [           `MCF_RETENTION_ID_W-1:0] search_read_buffer;
  wire [         `MCF_RETENTION_ADDR_W-1:0] search_read_address;
  wire [                   `MCF_PAIR_W-1:0] search_read_data;
  wire                                      estimate_read_valid;
  wire [           `MCF_RETENTION_ID_W-1:0] estimate_read_buffer;
  wire [         `MCF_RETENTION_ADDR_W-1:0] estimate_read_address;
  wire [                   `MCF_PAIR_W-1:0] estimate_read_data;
  wire [                 NUM_RETENTION-1:0] retention_owned;
  wire [              NUM_RETENTION*CW-1:0] retention_owner;
  wire [                 NUM_RETENTION-1:0] retention_aborted;

  // Acquisition handshakes
  wire                                      analysis_done_valid;
  wire [           `MCF_RETENTION_ID_W-1:0] analysis_done_buffer;
  wire                                      analysis_done_pass;
  wire [                            CW-1:0] analysis_done_channel;
  wire                                      odd_request_valid;
  wire [           `MCF_RETENTION_ID_W-1:0] odd_request_buffer;
  wire                                      buffer_release_valid;
  wire [           `MCF_RETENTION_ID_W-1:0] buffer_release_buffer;
  wire [                 NUM_RETENTION-1:0] estimator_busy;

  // NCO writes
  wire                                      frequency_write_valid;
  wire [                            CW-1:0] frequency_write_channel;
  wire [              `MCF_FREQUENCY_W-1:0] frequency_write_value;
  wire                                      estimate_write_valid;
  wire [                            CW-1:0] estimate_write_channel;
  wire [              `MCF_FREQUENCY_W-1:0] estimate_write_value;
  wire                                      estimate_write_raise;
  wire                                      epoch_raise_valid;
  wire [                            CW-1:0] epoch_raise_channel;
  wire [ NUM_CHANNELS*`MCF_FREQUENCY_W-1:0] channel_frequency;
  wire [     NUM_CHANNELS*`MCF_EPOCH_W-1:0] channel_epoch;
  wire [NUM_CHANNELS*`MCF_GENERATION_W-1:0] channel_generation;

  // Tracking records in flight and their stale marks
  wire                                      tracking_post_valid;
  wire [                            CW-1:0] tracking_post_channel;
  wire                                      tracking_start_valid;
  wire [                            CW-1:0] tracking_start_channel;
  wire                                      pass_valid;
  wire [                            CW-1:0] pass_channel;
  wire                                      pass_captured;
  wire                                      decision_valid;
  wire [                            CW-1:0] decision_channel;
  wire [                  NUM_CHANNELS-1:0] oldest_stale_generation;
  wire [                  NUM_CHANNELS-1:0] oldest_stale_epoch;

  // Pilot tables and settings for acquisition and tracking
  wire                                      table_read_valid;
  wire                                      table_read_ready;
  wire [                            CW-1:0] table_read_channel;
  wire [            `MCF_TABLE_INDEX_W-1:0] table_read_index;
  wire [               `MCF_POSITION_W-1:0] table_read_data;
  wire                                      tracking_table_read_valid;
  wire [                            CW-1:0] tracking_table_read_channel;
  wire [              `MCF_TRK_INDEX_W-1:0] tracking_table_read_index;
  wire [               `MCF_POSITION_W-1:0] tracking_table_read_data;
  wire [   NUM_CHANNELS*`MCF_ACQ_CFG_W-1:0] acquisition_config;
  wire [   NUM_CHANNELS*`MCF_TRK_CFG_W-1:0] tracking_config;
  wire                                      result_write_valid;
  wire [                            CW-1:0] result_write_channel;
  wire [           `MCF_RESULT_INDEX_W-1:0] result_write_index;
  wire [                              31:0] result_write_value;
  wire                                      error_write_valid;
  wire [                            CW-1:0] error_write_channel;
  wire [                              31:0] error_write_value;

  // Credit additions
  wire                                      credit_add_valid;
  wire [                            CW-1:0] credit_add_channel;
  wire [             `MCF_CREDIT_ADD_W-1:0] credit_add_value;

  // Fine estimator, acquisition and tracking sides
  wire                                      acq_valid;
  wire                                      acq_ready;
  wire                                      acq_first;
  wire                                      acq_last;
  wire [                  2*`MCF_EST_W-1:0] acq_lower;
  wire [                  2*`MCF_EST_W-1:0] acq_peak;
  wire [                  2*`MCF_EST_W-1:0] acq_upper;
  wire [                `MCF_EST_EXP_W-1:0] acq_exponent;
  wire [                               2:0] acq_order;
  wire                                      acq_doubled;
  wire [                `MCF_EST_TAG_W-1:0] acq_tag;
  wire                                      trk_valid;
  wire                                      trk_ready;
  wire                                      trk_first;
  wire                                      trk_last;
  wire [                  2*`MCF_EST_W-1:0] trk_lower;
  wire [                  2*`MCF_EST_W-1:0] trk_peak;
  wire [                  2*`MCF_EST_W-1:0] trk_upper;
  wire [                `MCF_EST_EXP_W-1:0] trk_exponent;
  wire [                               2:0] trk_order;
  wire [                `MCF_EST_TAG_W-1:0] trk_tag;
  wire                                      est_valid;
  wire                                      est_source;
  wire [                `MCF_EST_TAG_W-1:0] est_tag;
  wire [                  `MCF_DELTA_W-1:0] est_delta;
  wire                                      est_empty;
  wire                                      est_neighbor_above;
  wire [                   `MCF_PEAK_W-1:0] est_peak_max;
  // The estimator's busy flags serve its bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                               1:0] est_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Acquisition write-back and the record stream for tracking
  wire                                      acquired_valid;
  wire [                            CW-1:0] acquired_channel;
  wire [              `MCF_FREQUENCY_W-1:0] acquired_frequency;
  wire [                    `MCF_JOB_W-1:0] record_job;

  // Events and performance
  wire [           `MCF_INGRESS_EVENTS-1:0] ingress_event_valid;
  wire [        `MCF_INGRESS_EVENTS*CW-1:0] ingress_event_channel;
  wire                                      credit_overflow_valid;
  wire [                            CW-1:0] credit_overflow_channel;
  wire                                      acq_skipped_valid;
  wire [                            CW-1:0] acq_skipped_channel;
  wire                                      acq_aborted_valid;
  wire [                            CW-1:0] acq_aborted_channel;
  wire                                      acq_success_valid;
  wire [                            CW-1:0] acq_success_channel;
  wire                                      acq_no_pilot_valid;
  wire [                            CW-1:0] acq_no_pilot_channel;
  wire                                      acq_split_valid;
  wire [                            CW-1:0] acq_split_channel;
  wire                                      stale_epoch_valid;
  wire [                            CW-1:0] stale_epoch_channel;
  wire                                      stale_generation_valid;
  wire [                            CW-1:0] stale_generation_channel;
  wire                                      lock_loss_valid;
  wire [                            CW-1:0] lock_loss_channel;
  wire                                      record_sent_valid;
  wire [                            CW-1:0] record_sent_channel;
  wire [                 `MCF_COUNTERS-1:0] event_valid;
  wire [              `MCF_COUNTERS*CW-1:0] event_channel;
  wire                                      perf_busy;
  wire                                      perf_ready;

  // Counter events by counter id
  assign event_valid[`MCF_INGRESS_EVENTS-1:0] = ingress_event_valid;
  assign event_channel[`MCF_INGRESS_EVENTS*CW-1:0] = ingress_event_channel;
  assign event_valid[`MCF_COUNT_RECORD_SENT] = record_sent_valid;
  assign event_channel[`MCF_COUNT_RECORD_SENT*CW+:CW] = record_sent_channel;
  assign event_valid[`MCF_COUNT_CREDIT_OVERFLOW] = credit_overflow_valid;
  assign event_channel[`MCF_COUNT_CREDIT_OVERFLOW*CW+:CW] = credit_overflow_channel;
  assign event_valid[`MCF_COUNT_ACQ_SKIPPED] = acq_skipped_valid;
  assign event_channel[`MCF_COUNT_ACQ_SKIPPED*CW+:CW] = acq_skipped_channel;
  assign event_valid[`MCF_COUNT_ACQ_SUCCESS] = acq_success_valid;
  assign event_channel[`MCF_COUNT_ACQ_SUCCESS*CW+:CW] = acq_success_channel;
  assign event_valid[`MCF_COUNT_ACQ_NO_PILOT] = acq_no_pilot_valid;
  assign event_channel[`MCF_COUNT_ACQ_NO_PILOT*CW+:CW] = acq_no_pilot_channel;
  assign event_valid[`MCF_COUNT_ACQ_SPLIT] = acq_split_valid;
  assign event_channel[`MCF_COUNT_ACQ_SPLIT*CW+:CW] = acq_split_channel;
  assign event_valid[`MCF_COUNT_ACQ_ABORTED] = acq_aborted_valid;
  assign event_channel[`MCF_COUNT_ACQ_ABORTED*CW+:CW] = acq_aborted_channel;
  assign event_valid[`MCF_COUNT_STALE_EPOCH] = stale_epoch_valid;
  assign event_channel[`MCF_COUNT_STALE_EPOCH*CW+:CW] = stale_epoch_channel;
  assign event_valid[`MCF_COUNT_STALE_GENERATION] = stale_generation_valid;
  assign event_channel[`MCF_COUNT_STALE_GENERATION*CW+:CW] = stale_generation_channel;
  assign event_valid[`MCF_COUNT_LOCK_LOSS] = lock_loss_valid;
  assign event_channel[`MCF_COUNT_LOCK_LOSS*CW+:CW] = lock_loss_channel;

  // Acceptance of a disabling commit, for the aborts that precede its apply
  assign disable_accepted = commit_valid && !commit_config[`MCF_CFG_ENABLE];

  mcf_ingress #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .INPUT_WORDS (INPUT_WORDS)
  ) u_ingress (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axis_tvalid        (s_axis_tvalid),
      .s_axis_tready        (s_axis_tready),
      .s_axis_tdata         (s_axis_tdata),
      .s_axis_tdest         (s_axis_tdest),
      .s_axis_tuser         (s_axis_tuser),
      .time_now             (time_now),
      .commit_valid         (commit_valid),
      .commit_channel       (commit_channel),
      .commit_config        (commit_config),
      .commit_granules      (commit_granules),
      .commit_new_ring      (commit_new_ring),
      .commit_immediate     (commit_immediate),
      .commit_ready         (commit_ready),
      .free_granules        (free_granules),
      .slot_draining        (slot_draining),
      .apply_valid          (apply_valid),
      .apply_channel        (apply_channel),
      .channel_enable       (channel_enable),
      .channel_mode         (channel_mode),
      .channel_generation   (channel_generation),
      .memory_write_valid   (memory_write_valid),
      .memory_write_address (memory_write_address),
      .memory_write_data    (memory_write_data),
      .chain_write_valid    (chain_write_valid),
      .chain_write_granule  (chain_write_granule),
      .chain_write_next     (chain_write_next),
      .symbol_valid         (symbol_valid),
      .symbol_descriptor    (symbol_descriptor),
      .queue_full           (queue_full),
      .tracking_post_valid  (tracking_post_valid),
      .tracking_post_channel(tracking_post_channel),
      .release_valid        (release_valid),
      .release_channel      (release_channel),
      .release_slot         (release_slot),
      .release_granules     (release_granules),
      .event_valid          (ingress_event_valid),
      .event_channel        (ingress_event_channel)
  );

  mcf_input_memory #(
      .INPUT_WORDS(INPUT_WORDS)
  ) u_input_memory (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (memory_write_valid),
      .write_address(memory_write_address[MEMORY_ADDRESS_W-1:0]),
      .write_data   (memory_write_data),
      .read_enable  (memory_read_valid),
      .read_address (memory_read_address[MEMORY_ADDRESS_W-1:0]),
      .read_data    (memory_read_data)
  );

  mcf_scheduler #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .INPUT_WORDS  (INPUT_WORDS),
      .NUM_RETENTION(NUM_RETENTION)
  ) u_scheduler (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .time_now               (time_now),
      .symbol_valid           (symbol_valid),
      .symbol_descriptor      (symbol_descriptor),
      .queue_full             (queue_full),
      .s_axis_credit_tvalid   (s_axis_credit_tvalid),
      .s_axis_credit_tready   (s_axis_credit_tready),
      .s_axis_credit_tdata    (s_axis_credit_tdata),
      .s_axis_credit_tdest    (s_axis_credit_tdest),
      .credit_load_valid      (credit_load_valid),
      .credit_load_channel    (credit_load_channel),
      .credit_load_value      (credit_load_value),
      .credit_add_valid       (credit_add_valid),
      .credit_add_channel     (credit_add_channel),
      .credit_add_value       (credit_add_value),
      .credit_count           (credit_count),
      .apply_valid            (apply_valid),
      .apply_channel          (apply_channel),
      .channel_enable         (channel_enable),
      .channel_acquiring      (channel_acquiring),
      .reserve_timeout        (reserve_timeout),
      .memory_read_valid      (memory_read_valid),
      .memory_read_address    (memory_read_address),
      .memory_read_data       (memory_read_data),
      .chain_write_valid      (chain_write_valid),
      .chain_write_granule    (chain_write_granule),
      .chain_write_next       (chain_write_next),
      .release_valid          (release_valid),
      .release_channel        (release_channel),
      .release_slot           (release_slot),
      .release_granules       (release_granules),
      .retention_read_valid   (retention_read_valid),
      .retention_read_buffer  (retention_read_buffer),
      .retention_read_address (retention_read_address),
      .retention_read_data    (retention_read_data),
      .feed_valid             (feed_valid),
      .feed_first             (feed_first),
      .feed_last              (feed_last),
      .feed_index             (feed_index),
      .feed_data              (feed_data),
      .feed_job               (feed_job),
      .reorder_release_valid  (reorder_release_valid),
      .result_valid           (result_valid),
      .result_last            (result_last),
      .result_job             (result_job),
      .analysis_done_valid    (analysis_done_valid),
      .analysis_done_buffer   (analysis_done_buffer),
      .analysis_done_pass     (analysis_done_pass),
      .analysis_done_channel  (analysis_done_channel),
      .odd_request_valid      (odd_request_valid),
      .odd_request_buffer     (odd_request_buffer),
      .buffer_release_valid   (buffer_release_valid),
      .buffer_release_buffer  (buffer_release_buffer),
      .estimator_busy         (estimator_busy),
      .retention_owned        (retention_owned),
      .retention_owner        (retention_owner),
      .retention_aborted      (retention_aborted),
      .credit_overflow_valid  (credit_overflow_valid),
      .credit_overflow_channel(credit_overflow_channel),
      .acq_skipped_valid      (acq_skipped_valid),
      .acq_skipped_channel    (acq_skipped_channel),
      .acq_aborted_valid      (acq_aborted_valid),
      .acq_aborted_channel    (acq_aborted_channel),
      .perf_busy              (perf_busy),
      .perf_ready             (perf_ready)
  );

  mcf_derotator #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .NUM_RETENTION(NUM_RETENTION)
  ) u_derotator (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .feed_valid             (feed_valid),
      .feed_first             (feed_first),
      .feed_last              (feed_last),
      .feed_index             (feed_index),
      .feed_data              (feed_data),
      .feed_job               (feed_job),
      .rotated_valid          (rotated_valid),
      .rotated_first          (rotated_first),
      .rotated_last           (rotated_last),
      .rotated_index          (rotated_index),
      .rotated_data           (rotated_data),
      .rotated_job            (rotated_job),
      .frequency_write_valid  (frequency_write_valid),
      .frequency_write_channel(frequency_write_channel),
      .frequency_write_value  (frequency_write_value),
      .estimate_write_valid   (estimate_write_valid),
      .estimate_write_channel (estimate_write_channel),
      .estimate_write_value   (estimate_write_value),
      .estimate_write_raise   (estimate_write_raise),
      .epoch_raise_valid      (epoch_raise_valid),
      .epoch_raise_channel    (epoch_raise_channel),
      .channel_frequency      (channel_frequency),
      .channel_epoch          (channel_epoch),
      .tracking_start_valid   (tracking_start_valid),
      .tracking_start_channel (tracking_start_channel)
  );

  mcf_fft u_fft (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rotated_valid        (rotated_valid),
      .rotated_first        (rotated_first),
      .rotated_last         (rotated_last),
      .rotated_index        (rotated_index),
      .rotated_data         (rotated_data),
      .rotated_job          (rotated_job),
      .result_valid         (result_valid),
      .result_first         (result_first),
      .result_last          (result_last),
      .result_index         (result_index),
      .result_data          (result_data),
      .result_job           (result_job),
      .reorder_release_valid(reorder_release_valid),
      .frame_valid          (frame_valid),
      .frame_ready          (frame_ready),
      .frame_first          (frame_first),
      .frame_last           (frame_last),
      .frame_index          (frame_index),
      .frame_data           (frame_data),
      .frame_wrap           (frame_wrap),
      .frame_peak_msb       (frame_peak_msb),
      .frame_job            (frame_job)
  );

  mcf_retention #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .NUM_RETENTION(NUM_RETENTION)
  ) u_retention (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rotated_valid        (rotated_valid),
      .rotated_index        (rotated_index),
      .rotated_data         (rotated_data),
      .rotated_job          (rotated_job),
      .result_valid         (result_valid),
      .result_index         (result_index),
      .result_data          (result_data),
      .result_job           (result_job),
      .read_valid           (retention_read_valid),
      .read_buffer          (retention_read_buffer),
      .read_address         (retention_read_address),
      .read_data            (retention_read_data),
      .search_read_valid    (search_read_valid),
      .search_read_buffer   (search_read_buffer),
      .search_read_address  (search_read_address),
      .search_read_data     (search_read_data),
      .estimate_read_valid  (estimate_read_valid),
      .estimate_read_buffer (estimate_read_buffer),
      .estimate_read_address(estimate_read_address),
      .estimate_read_data   (estimate_read_data),
      .retention_owned      (retention_owned),
      .retention_owner      (retention_owner)
  );

  mcf_window_combiner u_window_combiner (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame_valid        (frame_valid),
      .frame_ready        (frame_ready),
      .frame_first        (frame_first),
      .frame_last         (frame_last),
      .frame_index        (frame_index),
      .frame_data         (frame_data),
      .frame_wrap         (frame_wrap),
      .frame_peak_msb     (frame_peak_msb),
      .frame_job          (frame_job),
      .m_axis_tvalid      (m_axis_tvalid),
      .m_axis_tready      (m_axis_tready),
      .m_axis_tdata       (m_axis_tdata),
      .m_axis_tdest       (m_axis_tdest),
      .m_axis_tuser       (m_axis_tuser),
      .m_axis_tlast       (m_axis_tlast),
      .record_sent_valid  (record_sent_valid),
      .record_sent_channel(record_sent_channel),
      .record_job         (record_job)
  );

  mcf_registers #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .INPUT_WORDS  (INPUT_WORDS),
      .NUM_RETENTION(NUM_RETENTION)
  ) u_registers (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .s_axil_awvalid             (s_axil_awvalid),
      .s_axil_awready             (s_axil_awready),
      .s_axil_awaddr              (s_axil_awaddr),
      .s_axil_awprot              (s_axil_awprot),
      .s_axil_wvalid              (s_axil_wvalid),
      .s_axil_wready              (s_axil_wready),
      .s_axil_wdata               (s_axil_wdata),
      .s_axil_wstrb               (s_axil_wstrb),
      .s_axil_bvalid              (s_axil_bvalid),
      .s_axil_bready              (s_axil_bready),
      .s_axil_bresp               (s_axil_bresp),
      .s_axil_arvalid             (s_axil_arvalid),
      .s_axil_arready             (s_axil_arready),
      .s_axil_araddr              (s_axil_araddr),
      .s_axil_arprot              (s_axil_arprot),
      .s_axil_rvalid              (s_axil_rvalid),
      .s_axil_rready              (s_axil_rready),
      .s_axil_rdata               (s_axil_rdata),
      .s_axil_rresp               (s_axil_rresp),
      .irq                        (irq),
      .commit_valid               (commit_valid),
      .commit_channel             (commit_channel),
      .commit_config              (commit_config),
      .commit_granules            (commit_granules),
      .commit_new_ring            (commit_new_ring),
      .commit_immediate           (commit_immediate),
      .commit_ready               (commit_ready),
      .free_granules              (free_granules),
      .slot_draining              (slot_draining),
      .apply_valid                (apply_valid),
      .apply_channel              (apply_channel),
      .channel_enable             (channel_enable),
      .channel_state              (channel_state),
      .frequency_write_valid      (frequency_write_valid),
      .frequency_write_channel    (frequency_write_channel),
      .frequency_write_value      (frequency_write_value),
      .epoch_raise_valid          (epoch_raise_valid),
      .epoch_raise_channel        (epoch_raise_channel),
      .channel_frequency          (channel_frequency),
      .credit_load_valid          (credit_load_valid),
      .credit_load_channel        (credit_load_channel),
      .credit_load_value          (credit_load_value),
      .credit_add_valid           (credit_add_valid),
      .credit_add_channel         (credit_add_channel),
      .credit_add_value           (credit_add_value),
      .credit_count               (credit_count),
      .reserve_timeout            (reserve_timeout),
      .table_read_valid           (table_read_valid),
      .table_read_ready           (table_read_ready),
      .table_read_channel         (table_read_channel),
      .table_read_index           (table_read_index),
      .table_read_data            (table_read_data),
      .tracking_table_read_valid  (tracking_table_read_valid),
      .tracking_table_read_channel(tracking_table_read_channel),
      .tracking_table_read_index  (tracking_table_read_index),
      .tracking_table_read_data   (tracking_table_read_data),
      .acquisition_config         (acquisition_config),
      .tracking_config            (tracking_config),
      .result_write_valid         (result_write_valid),
      .result_write_channel       (result_write_channel),
      .result_write_index         (result_write_index),
      .result_write_value         (result_write_value),
      .error_write_valid          (error_write_valid),
      .error_write_channel        (error_write_channel),
      .error_write_value          (error_write_value),
      .event_valid                (event_valid),
      .event_channel              (event_channel),
      .perf_busy                  (perf_busy),
      .perf_ready                 (perf_ready)
  );

  mcf_acquisition #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .NUM_RETENTION(NUM_RETENTION)
  ) u_acquisition (
      .clk                  (clk),
      .rst_n                (rst_n),
      .result_valid         (result_valid),
      .result_last          (result_last),
      .result_job           (result_job),
      .analysis_done_valid  (analysis_done_valid),
      .analysis_done_buffer (analysis_done_buffer),
      .analysis_done_pass   (analysis_done_pass),
      .analysis_done_channel(analysis_done_channel),
      .odd_request_valid    (odd_request_valid),
      .odd_request_buffer   (odd_request_buffer),
      .buffer_release_valid (buffer_release_valid),
      .buffer_release_buffer(buffer_release_buffer),
      .estimator_busy       (estimator_busy),
      .retention_aborted    (retention_aborted),
      .channel_disabling    (channel_disabling),
      .search_read_valid    (search_read_valid),
      .search_read_buffer   (search_read_buffer),
      .search_read_address  (search_read_address),
      .search_read_data     (search_read_data),
      .estimate_read_valid  (estimate_read_valid),
      .estimate_read_buffer (estimate_read_buffer),
      .estimate_read_address(estimate_read_address),
      .estimate_read_data   (estimate_read_data),
      .table_read_valid     (table_read_valid),
      .table_read_ready     (table_read_ready),
      .table_read_channel   (table_read_channel),
      .table_read_index     (table_read_index),
      .table_read_data      (table_read_data),
      .acquisition_config   (acquisition_config),
      .acq_valid            (acq_valid),
      .acq_ready            (acq_ready),
      .acq_first            (acq_first),
      .acq_last             (acq_last),
      .acq_lower            (acq_lower),
      .acq_peak             (acq_peak),
      .acq_upper            (acq_upper),
      .acq_exponent         (acq_exponent),
      .acq_order            (acq_order),
      .acq_doubled          (acq_doubled),
      .acq_tag              (acq_tag),
      .est_valid            (est_valid),
      .est_source           (est_source),
      .est_tag              (est_tag),
      .est_delta            (est_delta),
      .est_empty            (est_empty),
      .acquired_valid       (acquired_valid),
      .acquired_channel     (acquired_channel),
      .acquired_frequency   (acquired_frequency),
      .result_write_valid   (result_write_valid),
      .result_write_channel (result_write_channel),
      .result_write_index   (result_write_index),
      .result_write_value   (result_write_value),
      .acq_success_valid    (acq_success_valid),
      .acq_success_channel  (acq_success_channel),
      .acq_no_pilot_valid   (acq_no_pilot_valid),
      .acq_no_pilot_channel (acq_no_pilot_channel),
      .acq_split_valid      (acq_split_valid),
      .acq_split_channel    (acq_split_channel)
  );

  mcf_track_capture #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_track_capture (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .record_valid               (m_axis_tvalid && m_axis_tready),
      .record_data                (m_axis_tdata),
      .record_last                (m_axis_tlast),
      .record_job                 (record_job),
      .channel_mode               (channel_mode),
      .tracking_table_read_valid  (tracking_table_read_valid),
      .tracking_table_read_channel(tracking_table_read_channel),
      .tracking_table_read_index  (tracking_table_read_index),
      .tracking_table_read_data   (tracking_table_read_data),
      .tracking_config            (tracking_config),
      .trk_valid                  (trk_valid),
      .trk_ready                  (trk_ready),
      .trk_first                  (trk_first),
      .trk_last                   (trk_last),
      .trk_lower                  (trk_lower),
      .trk_peak                   (trk_peak),
      .trk_upper                  (trk_upper),
      .trk_exponent               (trk_exponent),
      .trk_order                  (trk_order),
      .trk_tag                    (trk_tag),
      .pass_valid                 (pass_valid),
      .pass_channel               (pass_channel),
      .pass_captured              (pass_captured)
  );

  mcf_fine_estimator u_estimator (
      .clk               (clk),
      .rst_n             (rst_n),
      .acq_valid         (acq_valid),
      .acq_ready         (acq_ready),
      .acq_first         (acq_first),
      .acq_last          (acq_last),
      .acq_lower         (acq_lower),
      .acq_peak          (acq_peak),
      .acq_upper         (acq_upper),
      .acq_exponent      (acq_exponent),
      .acq_order         (acq_order),
      .acq_doubled       (acq_doubled),
      .acq_tag           (acq_tag),
      .trk_valid         (trk_valid),
      .trk_ready         (trk_ready),
      .trk_first         (trk_first),
      .trk_last          (trk_last),
      .trk_lower         (trk_lower),
      .trk_peak          (trk_peak),
      .trk_upper         (trk_upper),
      .trk_exponent      (trk_exponent),
      .trk_order         (trk_order),
      .trk_tag           (trk_tag),
      .est_valid         (est_valid),
      .est_source        (est_source),
      .est_tag           (est_tag),
      .est_delta         (est_delta),
      .est_empty         (est_empty),
      .est_neighbor_above(est_neighbor_above),
      .est_peak_max      (est_peak_max),
      .busy              (est_busy)
  );

  mcf_track_loop #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_track_loop (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apply_valid             (apply_valid),
      .apply_channel           (apply_channel),
      .channel_enable          (channel_enable),
      .channel_mode            (channel_mode),
      .tracking_config         (tracking_config),
      .channel_generation      (channel_generation),
      .channel_epoch           (channel_epoch),
      .disable_valid           (disable_accepted),
      .disable_channel         (commit_channel),
      .channel_disabling       (channel_disabling),
      .oldest_stale_generation (oldest_stale_generation),
      .oldest_stale_epoch      (oldest_stale_epoch),
      .decision_valid          (decision_valid),
      .decision_channel        (decision_channel),
      .acquired_valid          (acquired_valid),
      .acquired_channel        (acquired_channel),
      .acquired_frequency      (acquired_frequency),
      .est_valid               (est_valid),
      .est_source              (est_source),
      .est_tag                 (est_tag),
      .est_delta               (est_delta),
      .est_empty               (est_empty),
      .est_neighbor_above      (est_neighbor_above),
      .est_peak_max            (est_peak_max),
      .estimate_write_valid    (estimate_write_valid),
      .estimate_write_channel  (estimate_write_channel),
      .estimate_write_value    (estimate_write_value),
      .estimate_write_raise    (estimate_write_raise),
      .channel_acquiring       (channel_acquiring),
      .channel_state           (channel_state),
      .error_write_valid       (error_write_valid),
      .error_write_channel     (error_write_channel),
      .error_write_value       (error_write_value),
      .stale_epoch_valid       (stale_epoch_valid),
      .stale_epoch_channel     (stale_epoch_channel),
      .stale_generation_valid  (stale_generation_valid),
      .stale_generation_channel(stale_generation_channel),
      .lock_loss_valid         (lock_loss_valid),
      .lock_loss_channel       (lock_loss_channel)
  );

  mcf_track_stale #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_track_stale (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .post_valid             (tracking_post_valid),
      .post_channel           (tracking_post_channel),
      .apply_valid            (apply_valid),
      .apply_channel          (apply_channel),
      .start_valid            (tracking_start_valid),
      .start_channel          (tracking_start_channel),
      .epoch_raise_valid      (epoch_raise_valid),
      .epoch_raise_channel    (epoch_raise_channel),
      .estimate_write_valid   (estimate_write_valid),
      .estimate_write_channel (estimate_write_channel),
      .estimate_write_raise   (estimate_write_raise),
      .pass_valid             (pass_valid),
      .pass_channel           (pass_channel),
      .pass_captured          (pass_captured),
      .decision_valid         (decision_valid),
      .decision_channel       (decision_channel),
      .oldest_stale_generation(oldest_stale_generation),
      .oldest_stale_epoch     (oldest_stale_epoch)
  );

endmodule
