// Shared widths, fields and record layouts of Masherbrum-CFO
`ifndef MCF_DEFS_VH
`define MCF_DEFS_VH

// Global sizes
`define MCF_CHANNEL_W 4
`define MCF_MAX_CHANNELS 16
`define MCF_TIME_W 24
`define MCF_PERIOD_W 18
`define MCF_INPUT_ADDR_W 16
`define MCF_GRANULE_WORDS 128
`define MCF_GRANULE_W 9
`define MCF_GRANULE_COUNT_W 10
`define MCF_RETENTION_ADDR_W 11
`define MCF_RETENTION_ID_W 2
`define MCF_REORDER_ADDR_W 12
`define MCF_WORD_INDEX_W 11
`define MCF_BIN_INDEX_W 10
`define MCF_CREDIT_W 8
`define MCF_EPOCH_W 4
`define MCF_GENERATION_W 2
`define MCF_FREQUENCY_W 32
`define MCF_SYMBOL_W 16

// Ring hold bound H, latency slack and analysis slack, in cycles
`define MCF_HOLD_BOUND 36864
`define MCF_LATENCY_EXTRA 2458
`define MCF_ANALYSIS_SLACK 65536

// Sample and bin formats
`define MCF_IN_SAMPLE_W 16
`define MCF_IN_WORD_W 64
`define MCF_FFT_W 18
`define MCF_SAMPLE_W 36
`define MCF_FEED_W 72
`define MCF_TAG_W 4
`define MCF_BIN_W 40
`define MCF_PAIR_W 80
`define MCF_OUT_W 24
`define MCF_OUT_DATA_W 96
`define MCF_OUT_USER_W 26

// Bin fields
`define MCF_BIN_I 17:0
`define MCF_BIN_Q 35:18
`define MCF_BIN_TAG 39:36

// Input tuser
`define MCF_IN_USER_W 3
`define MCF_IN_USER_START 0
`define MCF_IN_USER_TYPE 2:1

// Symbol types
`define MCF_TYPE_DATA 2'd0
`define MCF_TYPE_ACQUISITION 2'd1
`define MCF_TYPE_TRACKING 2'd2
`define MCF_TYPE_RESERVED 2'd3

// Output tuser
`define MCF_OUT_USER_SYMBOL 15:0
`define MCF_OUT_USER_TYPE 17:16
`define MCF_OUT_USER_EXPONENT 25:18

// Size codes, N = 256 << code
`define MCF_SIZE_256 2'd0
`define MCF_SIZE_512 2'd1
`define MCF_SIZE_1024 2'd2
`define MCF_SIZE_2048 2'd3

// Channel configuration word
`define MCF_CFG_W 49
`define MCF_CFG_ENABLE 0
`define MCF_CFG_MODE 1
`define MCF_CFG_SIZE 3:2
`define MCF_CFG_ORDER 6:4
`define MCF_CFG_CP 16:7
`define MCF_CFG_RATE 32:17
`define MCF_CFG_DEPTH 48:33

// Channel modes
`define MCF_MODE_HOST 1'b0
`define MCF_MODE_AUTO 1'b1

// Symbol descriptor, ingress to scheduler
`define MCF_DESC_W 151
`define MCF_DESC_CHANNEL 3:0
`define MCF_DESC_TYPE 5:4
`define MCF_DESC_SIZE 7:6
`define MCF_DESC_ORDER 10:8
`define MCF_DESC_GENERATION 12:11
`define MCF_DESC_RESTART 13
`define MCF_DESC_SLOT 14
`define MCF_DESC_SHIFT 18:15
`define MCF_DESC_CP 28:19
`define MCF_DESC_SYMBOL 44:29
`define MCF_DESC_FIRST 60:45
`define MCF_DESC_MIDDLE 76:61
`define MCF_DESC_START_COUNT 108:77
`define MCF_DESC_DEADLINE 132:109
`define MCF_DESC_PERIOD 150:133

// Job descriptor, scheduler to derotator, FFT, reorder and retention
`define MCF_JOB_W 129
`define MCF_JOB_KIND 0
`define MCF_JOB_PASS 1
`define MCF_JOB_COPY 2
`define MCF_JOB_BUFFER 4:3
`define MCF_JOB_CHANNEL 8:5
`define MCF_JOB_TYPE 10:9
`define MCF_JOB_SIZE 12:11
`define MCF_JOB_ORDER 15:13
`define MCF_JOB_GENERATION 17:16
`define MCF_JOB_RESTART 18
`define MCF_JOB_SHIFT 22:19
`define MCF_JOB_CP 32:23
`define MCF_JOB_SYMBOL 48:33
`define MCF_JOB_START_COUNT 80:49
`define MCF_JOB_REORDER_BASE 92:81
`define MCF_JOB_EPOCH 96:93
`define MCF_JOB_FREQUENCY 128:97

// Job kinds and analysis passes
`define MCF_KIND_RECORD 1'b0
`define MCF_KIND_ANALYSIS 1'b1
`define MCF_PASS_EVEN 1'b0
`define MCF_PASS_ODD 1'b1

// Commit rejection reasons
`define MCF_REASON_W 3
`define MCF_REASON_NONE 3'd0
`define MCF_REASON_RANGE 3'd1
`define MCF_REASON_RATE 3'd2
`define MCF_REASON_MEMORY 3'd3
`define MCF_REASON_PENDING 3'd4
`define MCF_REASON_DRAINING 3'd5
`define MCF_REASON_GAINS 3'd6

// Per-channel event counters
`define MCF_COUNTERS 18
`define MCF_COUNT_DROP_DISABLED 0
`define MCF_COUNT_DROP_IDLE 1
`define MCF_COUNT_DROP_POLICED 2
`define MCF_COUNT_DISCARD_POLICED 3
`define MCF_COUNT_DISCARD_SHORT 4
`define MCF_COUNT_DISCARD_RESERVED 5
`define MCF_COUNT_DISCARD_OVERRUN 6
`define MCF_COUNT_SYMBOL_ACCEPTED 7
`define MCF_COUNT_RECORD_SENT 8
`define MCF_COUNT_CREDIT_OVERFLOW 9
`define MCF_COUNT_ACQ_SKIPPED 10
`define MCF_COUNT_ACQ_SUCCESS 11
`define MCF_COUNT_ACQ_NO_PILOT 12
`define MCF_COUNT_ACQ_SPLIT 13
`define MCF_COUNT_ACQ_ABORTED 14
`define MCF_COUNT_STALE_EPOCH 15
`define MCF_COUNT_STALE_GENERATION 16
`define MCF_COUNT_LOCK_LOSS 17
`define MCF_INGRESS_EVENTS 8

// Acquisition and tracking settings exported by the registers
`define MCF_POSITION_W 12
`define MCF_TABLE_INDEX_W 6
`define MCF_ACQ_CFG_W 43
`define MCF_ACQ_CFG_PILOTS 5:0
`define MCF_ACQ_CFG_RANGE 10:6
`define MCF_ACQ_CFG_DETECT 26:11
`define MCF_ACQ_CFG_SPLIT 42:27
`define MCF_TRK_CFG_W 93
`define MCF_TRK_CFG_PILOTS 4:0
`define MCF_TRK_CFG_KP 20:5
`define MCF_TRK_CFG_KI 36:21
`define MCF_TRK_CFG_LOCK_COUNT 40:37
`define MCF_TRK_CFG_LOSS_COUNT 44:41
`define MCF_TRK_CFG_SMALL 60:45
`define MCF_TRK_CFG_LARGE 76:61
`define MCF_TRK_CFG_FLOOR 92:77
`define MCF_RESULT_INDEX_W 3

// Channel states
`define MCF_STATE_W 2
`define MCF_STATE_HOST 2'd0
`define MCF_STATE_ACQUIRE 2'd1
`define MCF_STATE_TRACK 2'd2
`define MCF_STATE_LOCKED 2'd3

// Fine estimator inputs and outputs
`define MCF_EST_W 24
`define MCF_EST_EXP_W 8
`define MCF_EST_TAG_W 48
`define MCF_DELTA_W 20
`define MCF_PEAK_W 25

// Tracking estimate tag
`define MCF_TRK_TAG_CHANNEL 3:0
`define MCF_TRK_TAG_SIZE 5:4
`define MCF_TRK_TAG_GENERATION 7:6
`define MCF_TRK_TAG_EPOCH 11:8
`define MCF_TRK_TAG_FREQUENCY 43:12

// Coarse search outcomes
`define MCF_SEARCH_W 2
`define MCF_SEARCH_FOUND 2'd0
`define MCF_SEARCH_NO_PILOT 2'd1
`define MCF_SEARCH_SPLIT 2'd2
`define MCF_SEARCH_AMBIGUOUS 2'd3
`define MCF_SHIFT_W 7

// Pilot table indices and signed credit amounts
`define MCF_ACQ_INDEX_W 5
`define MCF_TRK_INDEX_W 4
`define MCF_CREDIT_ADD_W 9

// Input memory read latency, from the read at the port to its data, in cycles
`define MCF_INPUT_MEMORY_LATENCY 6

`endif
