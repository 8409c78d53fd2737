/* Masherbrum-CFO register map */
#ifndef MCF_REGS_H
#define MCF_REGS_H

/* Global block */
#define MCF_ID                     0x0000u
#define MCF_PARAMS                 0x0004u
#define MCF_CONTROL                0x0008u
#define MCF_IRQ_ENABLE             0x000Cu
#define MCF_IRQ_STATUS             0x0010u
#define MCF_FREE_GRANULES          0x0014u
#define MCF_TOTAL_RATE             0x0018u
#define MCF_RESERVE_TIMEOUT        0x001Cu
#define MCF_PERF_READY             0x0020u
#define MCF_PERF_BUSY              0x0024u
#define MCF_VERSION                0x0028u

#define MCF_ID_VALUE               0x4D434601u

/* VERSION fields */
#define MCF_VERSION_MINOR_MASK     0x000000FFu
#define MCF_VERSION_MINOR_SHIFT    0
#define MCF_VERSION_MAJOR_MASK     0x0000FF00u
#define MCF_VERSION_MAJOR_SHIFT    8
#define MCF_VERSION_BLOCK_MASK     0xFFFF0000u
#define MCF_VERSION_BLOCK_SHIFT    16
#define MCF_VERSION_VALUE          0x4D430100u

/* PARAMS fields */
#define MCF_PARAMS_CHANNELS_MASK   0x000000FFu
#define MCF_PARAMS_CHANNELS_SHIFT  0
#define MCF_PARAMS_RETENTION_MASK  0x00000F00u
#define MCF_PARAMS_RETENTION_SHIFT 8
#define MCF_PARAMS_GRANULES_MASK   0x03FF0000u
#define MCF_PARAMS_GRANULES_SHIFT  16

/* CONTROL commands, self-clearing */
#define MCF_CONTROL_COUNTER_CLEAR  0x00000001u
#define MCF_CONTROL_PERF_CLEAR     0x00000002u

/* Global field masks */
#define MCF_IRQ_ENABLE_MASK        0x0000007Fu
#define MCF_FREE_GRANULES_MASK     0x000003FFu
#define MCF_TOTAL_RATE_MASK        0x0001FFFFu
/* RESERVE_TIMEOUT counts symbol periods of the channel holding the reservation */
#define MCF_RESERVE_TIMEOUT_MASK   0x0000FFFFu
#define MCF_RESERVE_TIMEOUT_RESET  4u

/* Channel blocks */
#define MCF_CH_BASE                0x1000u
#define MCF_CH_STRIDE              0x0100u
#define MCF_CH_ADDR(c, offset)     (MCF_CH_BASE + MCF_CH_STRIDE * (unsigned)(c) + (offset))

/* Shadow settings, used by hardware only after a commit */
#define MCF_CH_CONFIG              0x00u
#define MCF_CH_PREFIX              0x04u
#define MCF_CH_RATE                0x08u
#define MCF_CH_DEPTH               0x0Cu
#define MCF_CH_ACQ_CONFIG          0x10u
#define MCF_CH_ACQ_THRESHOLD       0x14u
#define MCF_CH_TRACK_CONFIG        0x18u
#define MCF_CH_TRACK_GAINS         0x1Cu
#define MCF_CH_TRACK_LIMITS        0x20u
#define MCF_CH_TRACK_FLOOR         0x24u

/* Other channel registers */
#define MCF_CH_COMMIT              0x28u
#define MCF_CH_STATUS              0x2Cu
#define MCF_CH_NCO_FREQUENCY       0x30u
#define MCF_CH_NCO_CURRENT         0x34u
#define MCF_CH_CREDIT              0x38u
#define MCF_CH_EVENT               0x3Cu
#define MCF_CH_ACTIVE_CONFIG       0x40u
#define MCF_CH_ACTIVE_PREFIX       0x44u
#define MCF_CH_ACTIVE_RATE         0x48u
#define MCF_CH_RING                0x4Cu
#define MCF_CH_CREDIT_ADD          0x50u
#define MCF_CH_RESULT0             0x60u
#define MCF_CH_RESULT(i)           (MCF_CH_RESULT0 + 4u * (unsigned)(i))
#define MCF_CH_RESULTS             8
#define MCF_CH_COUNTER0            0x80u
#define MCF_CH_COUNTER(k)          (MCF_CH_COUNTER0 + 4u * (unsigned)(k))

/* CONFIG and ACTIVE_CONFIG */
#define MCF_CONFIG_ENABLE          0x00000001u
#define MCF_CONFIG_MODE            0x00000002u
#define MCF_CONFIG_MODE_SHIFT      1
#define MCF_CONFIG_SIZE_MASK       0x0000000Cu
#define MCF_CONFIG_SIZE_SHIFT      2
#define MCF_CONFIG_ORDER_MASK      0x00000070u
#define MCF_CONFIG_ORDER_SHIFT     4
#define MCF_MODE_HOST              0
#define MCF_MODE_AUTO              1
#define MCF_SIZE_256               0
#define MCF_SIZE_512               1
#define MCF_SIZE_1024              2
#define MCF_SIZE_2048              3

/* PREFIX, RATE, DEPTH */
#define MCF_PREFIX_MASK            0x000003FFu
#define MCF_RATE_MASK              0x0000FFFFu
#define MCF_RATE_MIN               1024u
#define MCF_RATE_MAX               16384u
#define MCF_RATE_TOTAL_MAX         65536u
#define MCF_DEPTH_MASK             0x0000FFFFu
#define MCF_DEPTH_MIN              2u
#define MCF_DEPTH_MAX              128u

/* ACQ_CONFIG and ACQ_THRESHOLD */
#define MCF_ACQ_PILOTS_MASK        0x0000003Fu
#define MCF_ACQ_PILOTS_SHIFT       0
#define MCF_ACQ_RANGE_MASK         0x00001F00u
#define MCF_ACQ_RANGE_SHIFT        8
/* DETECT is a peak-to-mean ratio in unsigned 8.8, SPLIT a neighbor-to-peak ratio in 0.16 */
#define MCF_ACQ_DETECT_MASK        0x0000FFFFu
#define MCF_ACQ_DETECT_SHIFT       0
#define MCF_ACQ_DETECT_FRACTION    8
#define MCF_ACQ_SPLIT_MASK         0xFFFF0000u
#define MCF_ACQ_SPLIT_SHIFT        16
#define MCF_ACQ_SPLIT_FRACTION     16

/* TRACK_CONFIG, TRACK_GAINS, TRACK_LIMITS, TRACK_FLOOR */
#define MCF_TRACK_PILOTS_MASK      0x0000001Fu
#define MCF_TRACK_PILOTS_SHIFT     0
#define MCF_TRACK_LOCK_COUNT_MASK  0x00000F00u
#define MCF_TRACK_LOCK_COUNT_SHIFT 8
#define MCF_TRACK_LOSS_COUNT_MASK  0x0000F000u
#define MCF_TRACK_LOSS_COUNT_SHIFT 12
#define MCF_TRACK_KP_MASK          0x0000FFFFu
#define MCF_TRACK_KP_SHIFT         0
#define MCF_TRACK_KI_MASK          0xFFFF0000u
#define MCF_TRACK_KI_SHIFT         16
#define MCF_TRACK_SMALL_MASK       0x0000FFFFu
#define MCF_TRACK_SMALL_SHIFT      0
#define MCF_TRACK_LARGE_MASK       0xFFFF0000u
#define MCF_TRACK_LARGE_SHIFT      16
#define MCF_TRACK_FLOOR_MASK       0x0000FFFFu

/* COMMIT */
#define MCF_COMMIT_GO              0x00000001u

/* STATUS */
#define MCF_STATUS_PENDING         0x00000001u
#define MCF_STATUS_CHECKING        0x00000002u
#define MCF_STATUS_REASON_MASK     0x0000001Cu
#define MCF_STATUS_REASON_SHIFT    2
#define MCF_STATUS_DRAINING        0x00000020u
#define MCF_STATUS_STATE_MASK      0x000000C0u
#define MCF_STATUS_STATE_SHIFT     6
#define MCF_STATUS_ENABLED         0x00000100u

/* Commit reasons */
#define MCF_REASON_NONE            0
#define MCF_REASON_RANGE           1
#define MCF_REASON_RATE            2
#define MCF_REASON_MEMORY          3
#define MCF_REASON_PENDING         4
#define MCF_REASON_DRAINING        5
#define MCF_REASON_GAINS           6

/* Channel states */
#define MCF_STATE_HOST             0
#define MCF_STATE_ACQUIRE          1
#define MCF_STATE_TRACK            2
#define MCF_STATE_LOCKED           3

/* CREDIT, RING */
#define MCF_CREDIT_MASK            0x000000FFu
#define MCF_RING_MASK              0x000001FFu

/* CREDIT_ADD, write only: a signed amount added to the credit count, which
   stays within 0 to 255 */
#define MCF_CREDIT_ADD_MASK        0x000001FFu
#define MCF_CREDIT_ADD_VALUE(n)    ((unsigned)(n) & MCF_CREDIT_ADD_MASK)
#define MCF_CREDIT_ADD_MIN         (-256)
#define MCF_CREDIT_ADD_MAX         255

/* RESULT 0: F of the last write-back, the word added to the NCO frequency.
   RESULT 1: d* (signed Q-grid bins), Q, and delta (signed Q-grid bins with
   13 fraction bits). RESULT 2: eps of the last tracking estimate in spacings,
   signed with 28 fraction bits. RESULT 3 to 7 read 0. */
#define MCF_RESULT_FREQUENCY       0
#define MCF_RESULT_ACQUISITION     1
#define MCF_RESULT_ERROR           2
#define MCF_RESULT1_SHIFT_MASK     0x000000FFu
#define MCF_RESULT1_SHIFT_SHIFT    0
#define MCF_RESULT1_Q_MASK         0x0000FF00u
#define MCF_RESULT1_Q_SHIFT        8
#define MCF_RESULT1_DELTA_MASK     0xFFFF0000u
#define MCF_RESULT1_DELTA_SHIFT    16
#define MCF_RESULT1_DELTA_FRACTION 13
#define MCF_RESULT2_FRACTION       28

/* EVENT bits, write one to clear; also the IRQ_ENABLE bits */
#define MCF_EVENT_COMMIT_ACCEPTED  0x00000001u
#define MCF_EVENT_COMMIT_REJECTED  0x00000002u
#define MCF_EVENT_ACQ_DONE         0x00000004u
#define MCF_EVENT_ACQ_FAILED       0x00000008u
#define MCF_EVENT_LOCKED           0x00000010u
#define MCF_EVENT_LOCK_LOST        0x00000020u
#define MCF_EVENT_ERROR            0x00000040u
#define MCF_EVENT_ALL              0x0000007Fu

/* Event counter ids, COUNTER k reads MCF_CH_COUNTER(k) */
#define MCF_COUNTERS               18
#define MCF_COUNTER_MASK           0x0000FFFFu
#define MCF_COUNT_DROP_DISABLED    0
#define MCF_COUNT_DROP_IDLE        1
#define MCF_COUNT_DROP_POLICED     2
#define MCF_COUNT_DISCARD_POLICED  3
#define MCF_COUNT_DISCARD_SHORT    4
#define MCF_COUNT_DISCARD_RESERVED 5
#define MCF_COUNT_DISCARD_OVERRUN  6
#define MCF_COUNT_SYMBOL_ACCEPTED  7
#define MCF_COUNT_RECORD_SENT      8
#define MCF_COUNT_CREDIT_OVERFLOW  9
#define MCF_COUNT_ACQ_SKIPPED      10
#define MCF_COUNT_ACQ_SUCCESS      11
#define MCF_COUNT_ACQ_NO_PILOT     12
#define MCF_COUNT_ACQ_SPLIT        13
#define MCF_COUNT_ACQ_ABORTED      14
#define MCF_COUNT_STALE_EPOCH      15
#define MCF_COUNT_STALE_GENERATION 16
#define MCF_COUNT_LOCK_LOSS        17

/* Counters that set EVENT.ERROR: every id but 7, 8 and 11 */
#define MCF_ERROR_COUNTERS         0x0003F67Fu

/* Pilot tables */
#define MCF_PILOT_BASE             0x2000u
#define MCF_PILOT_STRIDE           0x0100u
#define MCF_PILOT_ACQ0             0x00u
#define MCF_PILOT_TRACK0           0x80u
#define MCF_PILOT_ACQ_ENTRIES      32
#define MCF_PILOT_TRACK_ENTRIES    16
#define MCF_PILOT_POSITION_MASK    0x00000FFFu
#define MCF_PILOT_ACQ_ADDR(c, i) \
    (MCF_PILOT_BASE + MCF_PILOT_STRIDE * (unsigned)(c) + MCF_PILOT_ACQ0 + 4u * (unsigned)(i))
#define MCF_PILOT_TRACK_ADDR(c, i) \
    (MCF_PILOT_BASE + MCF_PILOT_STRIDE * (unsigned)(c) + MCF_PILOT_TRACK0 + 4u * (unsigned)(i))

#endif /* MCF_REGS_H */
