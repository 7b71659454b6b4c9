#ifndef EP_RT_REGS_H
#define EP_RT_REGS_H

/* registers, byte offsets from the block base */
#define EP_RT_ID                      0x000u
#define EP_RT_VERSION                 0x004u
#define EP_RT_CTRL                    0x008u
#define EP_RT_STATUS                  0x00Cu
#define EP_RT_STRAPS                  0x010u
#define EP_RT_STATUS_BITS             0x014u
#define EP_RT_RESP_DELAY              0x018u
#define EP_RT_RTRT_TIMEOUT            0x01Cu
#define EP_RT_VECTOR                  0x020u
#define EP_RT_BIT_WORD                0x024u
#define EP_RT_SYNC_DATA               0x028u
#define EP_RT_SYNC_TAG_LO             0x02Cu
#define EP_RT_SYNC_TAG_HI             0x030u
#define EP_RT_LAST_COMMAND            0x034u
#define EP_RT_LAST_STATUS             0x038u
#define EP_RT_SELECTED_WORD           0x03Cu
#define EP_RT_LOCK                    0x040u
#define EP_RT_LOG_BASE                0x044u
#define EP_RT_LOG_SIZE                0x048u
#define EP_RT_LOG_WR_INDEX            0x04Cu
#define EP_RT_LOG_RD_INDEX            0x050u
#define EP_RT_LOG_OVERFLOW            0x054u
#define EP_RT_IRQ_STATUS              0x058u
#define EP_RT_IRQ_MASK                0x05Cu
#define EP_RT_CNT_VALID               0x060u
#define EP_RT_CNT_ERROR               0x064u
#define EP_RT_CNT_ILLEGAL             0x068u
#define EP_RT_CNT_SUPERSEDED          0x06Cu
#define EP_RT_COMMAND                 0x070u

#define EP_RT_ID_VALUE                0x45505254u
#define EP_RT_VERSION_VALUE           0x00000100u

/* register fields */
#define EP_RT_VERSION_MINOR_SHIFT     0u
#define EP_RT_VERSION_MINOR_MASK      0xFFu
#define EP_RT_VERSION_MAJOR_SHIFT     8u
#define EP_RT_VERSION_MAJOR_MASK      0xFFu
#define EP_RT_CTRL_ENABLE             (1u << 0)
#define EP_RT_CTRL_BCAST_ENABLE       (1u << 1)
#define EP_RT_CTRL_DBC_ACCEPT         (1u << 2)
#define EP_RT_STATUS_INIT_BUSY        (1u << 0)
#define EP_RT_STATUS_ENABLED          (1u << 1)
#define EP_RT_STATUS_MESSAGE          (1u << 2)
#define EP_RT_STATUS_SHUTDOWN_A       (1u << 3)
#define EP_RT_STATUS_SHUTDOWN_B       (1u << 4)
#define EP_RT_STATUS_TF_INHIBIT       (1u << 5)
#define EP_RT_STRAPS_LIVE_MASK        0x1Fu
#define EP_RT_STRAPS_LIVE_PARITY      (1u << 5)
#define EP_RT_STRAPS_PARITY_GOOD      (1u << 6)
#define EP_RT_STRAPS_LATCHED_SHIFT    8u
#define EP_RT_STRAPS_LATCHED_MASK     0x1Fu
#define EP_RT_STRAPS_LATCHED_VALID    (1u << 16)
#define EP_RT_BITS_TERMINAL_FLAG      (1u << 0)
#define EP_RT_BITS_SUBSYSTEM_FLAG     (1u << 1)
#define EP_RT_BITS_BUSY               (1u << 2)
#define EP_RT_BITS_SERVICE_REQUEST    (1u << 3)
#define EP_RT_WORD_MASK               0xFFFFu
#define EP_RT_LAST_COMMAND_VALID      (1u << 16)
#define EP_RT_LOG_BASE_MASK           0x3FF0u
#define EP_RT_LOG_INDEX_MASK          0x3FFu
#define EP_RT_IRQ_LOG                 (1u << 0)
#define EP_RT_IRQ_OVERFLOW            (1u << 1)
#define EP_RT_IRQ_FAILSAFE            (1u << 2)
#define EP_RT_IRQ_RESET_RT            (1u << 3)
#define EP_RT_COMMAND_CLEAR_COUNTERS  (1u << 0)

/* limits and reset values */
#define EP_RT_RESP_DELAY_MIN          320u
#define EP_RT_RESP_DELAY_MAX          768u
#define EP_RT_RESP_DELAY_RESET        384u
#define EP_RT_RTRT_TIMEOUT_MIN        256u
#define EP_RT_RTRT_TIMEOUT_MAX        8191u
#define EP_RT_RTRT_TIMEOUT_RESET      3648u
#define EP_RT_LOG_SIZE_MIN            4u
#define EP_RT_LOG_SIZE_MAX            9u
#define EP_RT_LOG_BASE_RESET          0x3C00u
#define EP_RT_LOG_SIZE_RESET          4u

/* message ram, host byte addresses */
#define EP_RT_RAM_BASE                0x4000u
#define EP_RT_RAM_BYTES               0x4000u
#define EP_RT_DESC_BASE               0x0000u
#define EP_RT_DESC_STRIDE             16u
#define EP_RT_DESC_STATE_OFFSET       8u
#define EP_RT_DESC_TRANSMIT           32u
#define EP_RT_ILLEGAL_BASE            0x0400u
#define EP_RT_DATA_BASE               0x0600u
#define EP_RT_LOG_ENTRY_BYTES         16u

/* descriptor of subaddress sa, receive (tr 0) or transmit (tr 1) */
#define EP_RT_DESC(tr, sa)            (EP_RT_DESC_BASE + EP_RT_DESC_STRIDE * (EP_RT_DESC_TRANSMIT * (tr) + (sa)))

/* illegal-command table bit of {broadcast, tr, subaddress, count or mode code} */
#define EP_RT_ILLEGAL_INDEX(bc, tr, sa, count) \
  ((((bc) & 1u) << 11) | (((tr) & 1u) << 10) | (((sa) & 0x1Fu) << 5) | ((count) & 0x1Fu))
#define EP_RT_ILLEGAL_BYTE(index)     (EP_RT_ILLEGAL_BASE + ((index) >> 3))
#define EP_RT_ILLEGAL_BIT(index)      (1u << ((index) & 7u))

/* a word address is ram byte 2 * address */
#define EP_RT_WORD_BYTE(address)      (2u * (address))

/* descriptor configuration row, bit positions in the 64-bit row */
#define EP_RT_CFG_MODE_SHIFT          0u
#define EP_RT_CFG_MODE_MASK           0x3u
#define EP_RT_CFG_IRQ_BIT             2u
#define EP_RT_CFG_LOG_SUCCESS_BIT     3u
#define EP_RT_CFG_SWAP_TOGGLE_BIT     4u
#define EP_RT_CFG_BUFFER0_SHIFT       16u
#define EP_RT_CFG_BUFFER1_SHIFT       32u
#define EP_RT_CFG_BUFFER_MASK         0x1FFFu
#define EP_RT_CFG_RING_LOG2_SHIFT     48u
#define EP_RT_CFG_RING_LOG2_MASK      0xFu

/* buffer modes */
#define EP_RT_MODE_SINGLE             0u
#define EP_RT_MODE_PING_PONG          1u
#define EP_RT_MODE_CIRCULAR           2u

/* descriptor state row, bit positions in the 64-bit row */
#define EP_RT_STATE_RING_POINTER_MASK 0x1FFFu
#define EP_RT_STATE_CURRENT_BIT       13u
#define EP_RT_STATE_FRESH_BIT         14u
#define EP_RT_STATE_SWAP_APPLIED_BIT  15u
#define EP_RT_STATE_WRAP_COUNT_SHIFT  16u
#define EP_RT_STATE_MSG_COUNT_SHIFT   24u
#define EP_RT_STATE_COUNT_MASK        0xFFu
#define EP_RT_STATE_TAG_SHIFT         32u

/* event log entry row 0 */
#define EP_RT_LOG_TAG_MASK            0xFFFFFFFFFFFFull
#define EP_RT_LOG_STATUS_SHIFT        48u

/* event log entry row 1 */
#define EP_RT_LOG_COMMAND_SHIFT       0u
#define EP_RT_LOG_SECOND_SHIFT        16u
#define EP_RT_LOG_DATA_ADDR_SHIFT     32u
#define EP_RT_LOG_DATA_ADDR_MASK      0x1FFFu
#define EP_RT_LOG_WORDS_SHIFT         45u
#define EP_RT_LOG_WORDS_MASK          0x3Fu
#define EP_RT_LOG_OUTCOME_SHIFT       51u
#define EP_RT_LOG_OUTCOME_MASK        0xFu
#define EP_RT_LOG_BUS_BIT             55u
#define EP_RT_LOG_BROADCAST_BIT       56u

/* outcome codes */
#define EP_RT_OUT_OK                  0u
#define EP_RT_OUT_ILLEGAL             1u
#define EP_RT_OUT_DATA_ERROR          2u
#define EP_RT_OUT_WORD_COUNT          3u
#define EP_RT_OUT_SUPERSEDED          4u
#define EP_RT_OUT_NO_STATUS           5u
#define EP_RT_OUT_BAD_STATUS          6u
#define EP_RT_OUT_BUSY                7u
#define EP_RT_OUT_SHUTDOWN            8u
#define EP_RT_OUT_FAILSAFE            9u
#define EP_RT_OUT_LATE_REPLY          10u
#define EP_RT_OUT_DISABLED            11u

#endif
