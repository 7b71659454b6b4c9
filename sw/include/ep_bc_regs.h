#ifndef EP_BC_REGS_H
#define EP_BC_REGS_H

/* registers, byte offsets from the block base */
#define EP_BC_ID               0x000u
#define EP_BC_VERSION          0x004u
#define EP_BC_CTRL             0x008u
#define EP_BC_STATUS           0x00Cu
#define EP_BC_COMMAND          0x010u
#define EP_BC_START_TIME_LO    0x014u
#define EP_BC_START_TIME_HI    0x018u
#define EP_BC_MINOR_PERIOD     0x01Cu
#define EP_BC_MINOR_COUNT      0x020u
#define EP_BC_GAP              0x024u
#define EP_BC_TIMEOUT          0x028u
#define EP_BC_RESP_WINDOW      0x02Cu
#define EP_BC_FAILSAFE         0x030u
#define EP_BC_HEALTH_CFG       0x034u
#define EP_BC_LOG_BASE         0x038u
#define EP_BC_LOG_SIZE         0x03Cu
#define EP_BC_LOG_WR_INDEX     0x040u
#define EP_BC_LOG_RD_INDEX     0x044u
#define EP_BC_LOG_OVERFLOW     0x048u
#define EP_BC_FRAME_STATUS     0x04Cu
#define EP_BC_CNT_COMPLETED    0x050u
#define EP_BC_CNT_FAILED       0x054u
#define EP_BC_CNT_SKIPPED      0x058u
#define EP_BC_CNT_LATE         0x05Cu
#define EP_BC_CNT_OVERRUN      0x060u
#define EP_BC_APER_PUSH        0x080u
#define EP_BC_APER_STATUS      0x084u
#define EP_BC_COMMIT_LO        0x090u
#define EP_BC_COMMIT_HI        0x094u
#define EP_BC_COMMIT_INDEX     0x098u
#define EP_BC_HEALTH_SELECT    0x0A0u
#define EP_BC_HEALTH_SNAP0     0x0A4u
#define EP_BC_HEALTH_SNAP1     0x0A8u
#define EP_BC_HEALTH_SNAP2     0x0ACu
#define EP_BC_HEALTH_SNAP3     0x0B0u
#define EP_BC_HEALTH_RESTORE   0x0B4u
#define EP_BC_DEMOTED_A        0x0B8u
#define EP_BC_DEMOTED_B        0x0BCu
#define EP_BC_POLICY_BASE      0x100u
#define EP_BC_POLICY_STRIDE    0x004u
#define EP_BC_POLICY_COUNT     8u

#define EP_BC_ID_VALUE         0x45504243u
#define EP_BC_VERSION_VALUE    0x00000101u

/* register fields */
#define EP_BC_VERSION_MINOR_SHIFT     0u
#define EP_BC_VERSION_MINOR_MASK      0xFFu
#define EP_BC_VERSION_MAJOR_SHIFT     8u
#define EP_BC_VERSION_MAJOR_MASK      0xFFu
#define EP_BC_CTRL_ENABLE             (1u << 0)
#define EP_BC_CTRL_APER_ENABLE        (1u << 1)
#define EP_BC_STATUS_CLEAR_BUSY       (1u << 0)
#define EP_BC_STATUS_RUNNING          (1u << 1)
#define EP_BC_STATUS_MESSAGE          (1u << 2)
#define EP_BC_STATUS_COMMIT_BUSY      (1u << 3)
#define EP_BC_COMMAND_FLUSH           (1u << 0)
#define EP_BC_COMMAND_CLEAR_COUNTERS  (1u << 1)
#define EP_BC_RESP_MIN_SHIFT          0u
#define EP_BC_RESP_MAX_SHIFT          16u
#define EP_BC_RESP_MASK               0xFFFu
#define EP_BC_DEMOTE_N_SHIFT          0u
#define EP_BC_RESTORE_M_SHIFT         8u
#define EP_BC_THRESHOLD_MASK          0xFFu
#define EP_BC_FRAME_INDEX_MASK        0x3Fu
#define EP_BC_FRAME_TIME_SHIFT        8u
#define EP_BC_HEALTH_RT_MASK          0x1Fu
#define EP_BC_HEALTH_BUS_SHIFT        8u
#define EP_BC_POLICY_RETRIES_MASK     0x7u
#define EP_BC_POLICY_ALTERNATE_FIRST  (1u << 4)
#define EP_BC_POLICY_TRIG_NO_RESPONSE (1u << 8)
#define EP_BC_POLICY_TRIG_FORMAT      (1u << 9)
#define EP_BC_POLICY_TRIG_MSG_ERROR   (1u << 10)
#define EP_BC_POLICY_TRIG_BUSY        (1u << 11)

/* limits */
#define EP_BC_MIN_GAP                 128u
#define EP_BC_MIN_FAILSAFE            43520u
#define EP_BC_APER_DEPTH              16u

/* message ram, host byte addresses */
#define EP_BC_RAM_BASE                0x4000u
#define EP_BC_RAM_BYTES               0x4000u
#define EP_BC_DESC_BASE               0x0000u
#define EP_BC_DESC_STRIDE             16u
#define EP_BC_DESC_RESULT_OFFSET      8u
#define EP_BC_HEALTH_BASE             0x1000u
#define EP_BC_HEALTH_RT_STRIDE        32u
#define EP_BC_HEALTH_BUS_STRIDE       16u
#define EP_BC_MINOR_TABLE_BASE        0x1400u
#define EP_BC_DATA_BASE               0x1500u
#define EP_BC_DATA_ROW_BASE           0x2A0u
#define EP_BC_LOG_ENTRY_BYTES         16u

/* descriptor configuration row, bit positions in the 64-bit row */
#define EP_BC_CFG_COMMAND1_SHIFT      0u
#define EP_BC_CFG_COMMAND2_SHIFT      16u
#define EP_BC_CFG_BUFFER0_SHIFT       32u
#define EP_BC_CFG_BUFFER1_SHIFT       43u
#define EP_BC_CFG_BUFFER_MASK         0x7FFu
#define EP_BC_CFG_POLICY_SHIFT        54u
#define EP_BC_CFG_POLICY_MASK         0x7u
#define EP_BC_CFG_PREFERRED_BUS_BIT   57u
#define EP_BC_CFG_FORCED_BUS_BIT      58u
#define EP_BC_CFG_RT_RT_BIT           59u
#define EP_BC_CFG_PING_PONG_BIT       60u
#define EP_BC_CFG_TAG_WORDS_BIT       61u
#define EP_BC_CFG_LOG_SUCCESS_BIT     62u
#define EP_BC_CFG_SWAP_TOGGLE_BIT     63u

/* descriptor result row, bit positions in the 64-bit row */
#define EP_BC_RES_STATUS1_SHIFT       0u
#define EP_BC_RES_STATUS2_SHIFT       16u
#define EP_BC_RES_RESP_TIME_SHIFT     32u
#define EP_BC_RES_RESP_TIME_MASK      0xFFFu
#define EP_BC_RES_OUTCOME_SHIFT       44u
#define EP_BC_RES_OUTCOME_MASK        0xFu
#define EP_BC_RES_ATTEMPTS_SHIFT      48u
#define EP_BC_RES_ATTEMPTS_MASK       0xFu
#define EP_BC_RES_BUS_BIT             52u
#define EP_BC_RES_CURRENT_BUFFER_BIT  53u
#define EP_BC_RES_SWAP_APPLIED_BIT    54u
#define EP_BC_RES_END_COUNT_SHIFT     55u
#define EP_BC_RES_END_COUNT_MASK      0xFFu

/* health entry row 0 */
#define EP_BC_HEALTH_FAILURES_SHIFT   0u
#define EP_BC_HEALTH_FAILURES_MASK    0xFFFFu
#define EP_BC_HEALTH_CONSEC_SHIFT     16u
#define EP_BC_HEALTH_STREAK_SHIFT     24u
#define EP_BC_HEALTH_COUNT8_MASK      0xFFu
#define EP_BC_HEALTH_DEMOTED_BIT      32u

/* minor-frame table entry and schedule list entry */
#define EP_BC_MINOR_LIST_MASK         0x3FFCu
#define EP_BC_MINOR_COUNT_SHIFT       16u
#define EP_BC_MINOR_COUNT_MASK        0x1FFu
#define EP_BC_LIST_OFFSET_MASK        0xFFFFFFu
#define EP_BC_LIST_INDEX_SHIFT        24u

/* event log entry row 1 */
#define EP_BC_LOG_CODE_MASK           0xFFu
#define EP_BC_LOG_INDEX_SHIFT         8u
#define EP_BC_LOG_BUS_BIT             16u
#define EP_BC_LOG_ATTEMPT_SHIFT       17u
#define EP_BC_LOG_ATTEMPT_MASK        0x7u
#define EP_BC_LOG_DETAIL_SHIFT        32u

/* outcome codes */
#define EP_BC_OUT_OK                  0u
#define EP_BC_OUT_NO_RESPONSE         1u
#define EP_BC_OUT_FORMAT              2u
#define EP_BC_OUT_MSG_ERROR           3u
#define EP_BC_OUT_BUSY                4u
#define EP_BC_OUT_TX_FAULT            5u
#define EP_BC_OUT_DESC_ERROR          6u
#define EP_BC_OUT_SKIPPED             7u
#define EP_BC_OUT_NEVER_FITS          8u
#define EP_BC_OUT_FIT_TIMEOUT         9u

/* event codes */
#define EP_BC_EV_END_COMPLETED        0x01u
#define EP_BC_EV_END_FAILED           0x02u
#define EP_BC_EV_END_SKIPPED          0x03u
#define EP_BC_EV_ATTEMPT_FAILED       0x04u
#define EP_BC_EV_LATE_START           0x10u
#define EP_BC_EV_FRAME_OVERRUN        0x11u
#define EP_BC_EV_OUT_OF_ORDER         0x12u
#define EP_BC_EV_WRONG_BUS            0x20u
#define EP_BC_EV_LATE_RESPONSE        0x21u
#define EP_BC_EV_UNEXPECTED           0x22u
#define EP_BC_EV_FAILSAFE_TRIP        0x23u
#define EP_BC_EV_DEMOTED              0x30u
#define EP_BC_EV_RESTORED             0x31u

#endif
