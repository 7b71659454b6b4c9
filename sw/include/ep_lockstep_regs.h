#ifndef EP_LOCKSTEP_REGS_H
#define EP_LOCKSTEP_REGS_H

/* registers, byte offsets from the block base */
#define EP_LOCKSTEP_ID                       0x000u
#define EP_LOCKSTEP_VERSION                  0x004u
#define EP_LOCKSTEP_CONTROL                  0x008u
#define EP_LOCKSTEP_COMMAND                  0x00Cu
#define EP_LOCKSTEP_STATUS                   0x010u
#define EP_LOCKSTEP_CKPT_INTERVAL            0x014u
#define EP_LOCKSTEP_MAX_ROLLBACKS            0x018u
#define EP_LOCKSTEP_RESET_HOLD               0x01Cu
#define EP_LOCKSTEP_HALT_TIMEOUT             0x020u
#define EP_LOCKSTEP_SELFTEST                 0x024u
#define EP_LOCKSTEP_SELFTEST_STATUS          0x028u
#define EP_LOCKSTEP_IRQ_STATUS               0x02Cu
#define EP_LOCKSTEP_IRQ_MASK                 0x030u
#define EP_LOCKSTEP_LAST_MISMATCH            0x034u
#define EP_LOCKSTEP_COMMIT_SEQ               0x038u
#define EP_LOCKSTEP_LOG_WR_INDEX             0x03Cu
#define EP_LOCKSTEP_LOG_RD_INDEX             0x040u
#define EP_LOCKSTEP_LOG_OVERFLOW             0x044u
#define EP_LOCKSTEP_REGION_BASE              0x080u
#define EP_LOCKSTEP_COUNTER_BASE             0x0C0u
#define EP_LOCKSTEP_LOG_BASE                 0x100u
#define EP_LOCKSTEP_SLOT_BASE                0x200u
#define EP_LOCKSTEP_REGISTER_END             0x300u

/* device region i, counter k, word w of log entry e, word w of the committed slot */
#define EP_LOCKSTEP_DEV_BASE(i)              (EP_LOCKSTEP_REGION_BASE + 8u * (i))
#define EP_LOCKSTEP_DEV_MASK(i)              (EP_LOCKSTEP_REGION_BASE + 8u * (i) + 4u)
#define EP_LOCKSTEP_COUNTER(k)               (EP_LOCKSTEP_COUNTER_BASE + 4u * (k))
#define EP_LOCKSTEP_LOG_WORD(e, w)           (EP_LOCKSTEP_LOG_BASE + 16u * (e) + 4u * (w))
#define EP_LOCKSTEP_SLOT_WORD(w)             (EP_LOCKSTEP_SLOT_BASE + 4u * (w))

#define EP_LOCKSTEP_ID_VALUE                 0x45504C53u
#define EP_LOCKSTEP_VERSION_VALUE            0x00000100u

/* sizes */
#define EP_LOCKSTEP_REGIONS                  4u
#define EP_LOCKSTEP_COUNTERS                 13u
#define EP_LOCKSTEP_LOG_DEPTH                16u
#define EP_LOCKSTEP_LOG_ENTRY_WORDS          4u
#define EP_LOCKSTEP_SLOT_WINDOW_WORDS        64u
#define EP_LOCKSTEP_STATE_WORDS_MAX          48u

/* register fields */
#define EP_LOCKSTEP_VERSION_MINOR_SHIFT      0u
#define EP_LOCKSTEP_VERSION_MINOR_MASK       0xFFu
#define EP_LOCKSTEP_VERSION_MAJOR_SHIFT      8u
#define EP_LOCKSTEP_VERSION_MAJOR_MASK       0xFFu
#define EP_LOCKSTEP_CONTROL_ENABLE           (1u << 0)
#define EP_LOCKSTEP_COMMAND_CHECKPOINT       (1u << 0)
#define EP_LOCKSTEP_COMMAND_CLEAR_COUNTERS   (1u << 1)
#define EP_LOCKSTEP_STATUS_PHASE_SHIFT       0u
#define EP_LOCKSTEP_STATUS_PHASE_MASK        0xFu
#define EP_LOCKSTEP_STATUS_FATAL             (1u << 4)
#define EP_LOCKSTEP_STATUS_SLOT_COMMITTED    (1u << 5)
#define EP_LOCKSTEP_STATUS_PORTS_QUIET       (1u << 6)
#define EP_LOCKSTEP_STATUS_SELFTEST_BUSY     (1u << 7)
#define EP_LOCKSTEP_STATUS_ENTRIES_SHIFT     8u
#define EP_LOCKSTEP_STATUS_ENTRIES_MASK      0x3Fu
#define EP_LOCKSTEP_STATUS_CAUSE_SHIFT       16u
#define EP_LOCKSTEP_STATUS_CAUSE_MASK        0xFu
#define EP_LOCKSTEP_CKPT_INTERVAL_MASK       0xFFFFFFu
#define EP_LOCKSTEP_MAX_ROLLBACKS_MASK       0xFFu
#define EP_LOCKSTEP_RESET_HOLD_MASK          0xFFu
#define EP_LOCKSTEP_HALT_TIMEOUT_MASK        0xFFFFu
#define EP_LOCKSTEP_SELFTEST_BIT_SHIFT       0u
#define EP_LOCKSTEP_SELFTEST_BIT_MASK        0xFFu
#define EP_LOCKSTEP_SELFTEST_REAL            (1u << 8)
#define EP_LOCKSTEP_SELFTEST_GO              (1u << 31)
#define EP_LOCKSTEP_SELFTEST_DONE            (1u << 0)
#define EP_LOCKSTEP_SELFTEST_PASSED          (1u << 1)
#define EP_LOCKSTEP_SELFTEST_REPORTED        (1u << 2)
#define EP_LOCKSTEP_SELFTEST_GROUP_SHIFT     8u
#define EP_LOCKSTEP_SELFTEST_GROUP_MASK      0x3u
#define EP_LOCKSTEP_SELFTEST_SEEN_SHIFT      16u
#define EP_LOCKSTEP_SELFTEST_SEEN_MASK       0xFFu
#define EP_LOCKSTEP_MISMATCH_BIT_SHIFT       0u
#define EP_LOCKSTEP_MISMATCH_BIT_MASK        0xFFu
#define EP_LOCKSTEP_MISMATCH_GROUP_SHIFT     8u
#define EP_LOCKSTEP_MISMATCH_GROUP_MASK      0x3u
#define EP_LOCKSTEP_MISMATCH_VALID           (1u << 31)
#define EP_LOCKSTEP_LOG_INDEX_MASK           0x1Fu
#define EP_LOCKSTEP_LOG_OVERFLOW_MASK        0xFFFFu

/* interrupt causes, in IRQ_STATUS and IRQ_MASK */
#define EP_LOCKSTEP_IRQ_CHECKPOINT           (1u << 0)
#define EP_LOCKSTEP_IRQ_ROLLBACK             (1u << 1)
#define EP_LOCKSTEP_IRQ_FATAL                (1u << 2)
#define EP_LOCKSTEP_IRQ_DRAIN_ERROR          (1u << 3)
#define EP_LOCKSTEP_IRQ_SLOT_FIXED           (1u << 4)
#define EP_LOCKSTEP_IRQ_LOG                  (1u << 5)
#define EP_LOCKSTEP_IRQ_OVERFLOW             (1u << 6)
#define EP_LOCKSTEP_IRQ_SELFTEST             (1u << 7)

/* reset values and stored limits */
#define EP_LOCKSTEP_CKPT_INTERVAL_RESET      4096u
#define EP_LOCKSTEP_CKPT_INTERVAL_FLOOR      256u
#define EP_LOCKSTEP_MAX_ROLLBACKS_RESET      3u
#define EP_LOCKSTEP_RESET_HOLD_RESET         4u
#define EP_LOCKSTEP_RESET_HOLD_FLOOR         1u
#define EP_LOCKSTEP_HALT_TIMEOUT_RESET       1024u
#define EP_LOCKSTEP_HALT_TIMEOUT_FLOOR       16u

/* phases, STATUS bits 3:0 */
#define EP_LOCKSTEP_PHASE_DISABLED           0u
#define EP_LOCKSTEP_PHASE_RUN                1u
#define EP_LOCKSTEP_PHASE_CKPT_HALT          2u
#define EP_LOCKSTEP_PHASE_CKPT_READ          3u
#define EP_LOCKSTEP_PHASE_CKPT_COMPARE       4u
#define EP_LOCKSTEP_PHASE_CKPT_PARITY        5u
#define EP_LOCKSTEP_PHASE_CKPT_DRAIN         6u
#define EP_LOCKSTEP_PHASE_CKPT_COMMIT        7u
#define EP_LOCKSTEP_PHASE_RB_QUIESCE         8u
#define EP_LOCKSTEP_PHASE_RB_RESET           9u
#define EP_LOCKSTEP_PHASE_RB_HALT            10u
#define EP_LOCKSTEP_PHASE_RB_RESTORE         11u
#define EP_LOCKSTEP_PHASE_RB_RELEASE         12u
#define EP_LOCKSTEP_PHASE_STOPPING           13u
#define EP_LOCKSTEP_PHASE_FATAL              14u

/* rollback and fatal causes */
#define EP_LOCKSTEP_CAUSE_NONE               0u
#define EP_LOCKSTEP_CAUSE_MISMATCH           1u
#define EP_LOCKSTEP_CAUSE_ALERT_A            2u
#define EP_LOCKSTEP_CAUSE_ALERT_B            3u
#define EP_LOCKSTEP_CAUSE_HALT_TIMEOUT       4u
#define EP_LOCKSTEP_CAUSE_PARITY             5u
#define EP_LOCKSTEP_CAUSE_SELFTEST           6u
#define EP_LOCKSTEP_CAUSE_ROLLBACK_LIMIT     7u
#define EP_LOCKSTEP_CAUSE_SLOT_ERROR         8u

/* compared groups */
#define EP_LOCKSTEP_GROUP_FETCH              0u
#define EP_LOCKSTEP_GROUP_DATA               1u
#define EP_LOCKSTEP_GROUP_STATE              2u
#define EP_LOCKSTEP_GROUP_CONTROL            3u

/* counter indices, for EP_LOCKSTEP_COUNTER(k) */
#define EP_LOCKSTEP_CNT_CHECKPOINTS          0u
#define EP_LOCKSTEP_CNT_ROLLBACKS            1u
#define EP_LOCKSTEP_CNT_MISMATCH_FETCH       2u
#define EP_LOCKSTEP_CNT_MISMATCH_DATA        3u
#define EP_LOCKSTEP_CNT_MISMATCH_STATE       4u
#define EP_LOCKSTEP_CNT_MISMATCH_CONTROL     5u
#define EP_LOCKSTEP_CNT_ALERTS               6u
#define EP_LOCKSTEP_CNT_HALT_TIMEOUTS        7u
#define EP_LOCKSTEP_CNT_SLOT_CORRECTED       8u
#define EP_LOCKSTEP_CNT_SLOT_UNCORRECTABLE   9u
#define EP_LOCKSTEP_CNT_PARITY_ERRORS        10u
#define EP_LOCKSTEP_CNT_DRAIN_ERRORS         11u
#define EP_LOCKSTEP_CNT_SELFTESTS            12u

/* event log entry words */
#define EP_LOCKSTEP_LOG_TIME_LO              0u
#define EP_LOCKSTEP_LOG_TIME_HI              1u
#define EP_LOCKSTEP_LOG_INFO                 2u
#define EP_LOCKSTEP_LOG_VALUE                3u

/* event log entry word 2 */
#define EP_LOCKSTEP_LOG_KIND_SHIFT           0u
#define EP_LOCKSTEP_LOG_KIND_MASK            0xFu
#define EP_LOCKSTEP_LOG_CAUSE_SHIFT          4u
#define EP_LOCKSTEP_LOG_CAUSE_MASK           0xFu
#define EP_LOCKSTEP_LOG_GROUP_SHIFT          8u
#define EP_LOCKSTEP_LOG_GROUP_MASK           0x3u
#define EP_LOCKSTEP_LOG_BIT_SHIFT            10u
#define EP_LOCKSTEP_LOG_BIT_MASK             0xFFu
#define EP_LOCKSTEP_LOG_DEVICE_REPEAT        (1u << 18)
#define EP_LOCKSTEP_LOG_ABANDONED            (1u << 19)
#define EP_LOCKSTEP_LOG_NO_SLOT              (1u << 20)
#define EP_LOCKSTEP_LOG_PASSED               (1u << 21)

/* event log entry kinds */
#define EP_LOCKSTEP_EVENT_CHECKPOINT         1u
#define EP_LOCKSTEP_EVENT_ROLLBACK           2u
#define EP_LOCKSTEP_EVENT_FATAL              3u
#define EP_LOCKSTEP_EVENT_DRAIN_ERROR        4u
#define EP_LOCKSTEP_EVENT_SELFTEST           5u
#define EP_LOCKSTEP_EVENT_SLOT_FIXED         6u

#endif
