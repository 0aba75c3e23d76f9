#ifndef ACG_REGS_H
#define ACG_REGS_H

/* byte offsets from the APB base */
#define ACG_ID                      0x000u
#define ACG_CTRL                    0x004u
#define ACG_STATUS                  0x008u
#define ACG_GRANT_REQ_HDR           0x010u
#define ACG_GRANT_REQ_DATA          0x014u
#define ACG_GRANT_RSP_HDR           0x018u
#define ACG_GRANT_RSP_DATA          0x01Cu
#define ACG_TAG_TIMEOUT             0x020u
#define ACG_REPLAY_TIMEOUT          0x024u
#define ACG_REPLAY_LIMIT            0x028u
#define ACG_ACK_DELAY               0x02Cu
#define ACG_CTRL_INTERVAL           0x030u
#define ACG_RSP_GRANT_LIMIT         0x034u
#define ACG_ATOMIC_RETRY_LIMIT      0x038u
#define ACG_IRQ_STATUS              0x040u
#define ACG_IRQ_ENABLE              0x044u
#define ACG_PM_CTRL                 0x048u
#define ACG_PM_WINDOW               0x04Cu
#define ACG_PM_THRESHOLD            0x050u
#define ACG_PM_BACKLOG              0x054u
#define ACG_PM_DWELL                0x058u
#define ACG_PM_IDLE                 0x05Cu
#define ACG_ADMIT_LIMIT(s)          (0x100u + 4u * (s))
#define ACG_DST_LIMIT(d)            (0x200u + 4u * (d))
#define ACG_HOLD_LIMIT(s)           (0x300u + 4u * (s))
#define ACG_WIN_BASE_LO(i)          (0x400u + 16u * (i))
#define ACG_WIN_BASE_HI(i)          (0x404u + 16u * (i))
#define ACG_WIN_MASK_LO(i)          (0x408u + 16u * (i))
#define ACG_WIN_MASK_HI(i)          (0x40Cu + 16u * (i))
#define ACG_ERR_INFO                0x800u
#define ACG_ERR_DATA(w)             (0x804u + 4u * (w))
#define ACG_ERR_LOG(c)              (0x800u + 0x20u * (c))
#define ACG_ERR_LOG_INFO(c)         (ACG_ERR_LOG(c) + 0x00u)
#define ACG_ERR_LOG_DATA(c, w)      (ACG_ERR_LOG(c) + 0x04u + 4u * (w))
#define ACG_CNT_FLIT_TX_PAYLOAD     0xA00u
#define ACG_CNT_FLIT_TX_CONTROL     0xA04u
#define ACG_CNT_FLIT_TX_INIT        0xA08u
#define ACG_CNT_FLIT_RX_PAYLOAD     0xA0Cu
#define ACG_CNT_FLIT_RX_CONTROL     0xA10u
#define ACG_CNT_FLIT_RX_INIT        0xA14u
#define ACG_CNT_REPLAYS             0xA18u
#define ACG_CNT_NAKS_SENT           0xA1Cu
#define ACG_CNT_NAKS_RECEIVED       0xA20u
#define ACG_CNT_CRC_ERRORS          0xA24u
#define ACG_CNT_TIMEOUTS            0xA28u
#define ACG_CNT_LATE_RESPONSES      0xA2Cu
#define ACG_CNT_WIDTH_CHANGES       0xA30u
#define ACG_CNT_CYCLES_X4           0xA34u
#define ACG_CNT_CYCLES_X2           0xA38u
#define ACG_CNT_CYCLES_X1           0xA3Cu
#define ACG_CNT_CYCLES_IDLE         0xA40u
#define ACG_CNT_RSP_DROPPED         0xA44u
#define ACG_ADMIT_STALL(s)          (0xB00u + 4u * (s))

#define ACG_NUM_SOURCES             64u
#define ACG_NUM_WINDOWS             64u
#define ACG_NUM_COUNTERS            18u

/* reset values */
#define ACG_ID_VALUE                0x41430100u
#define ACG_CTRL_RESET              0x00000000u
#define ACG_STATUS_RESET            0x00000000u
#define ACG_GRANT_REQ_HDR_RESET     512u
#define ACG_GRANT_REQ_DATA_RESET    128u
#define ACG_GRANT_RSP_HDR_RESET     512u
#define ACG_GRANT_RSP_DATA_RESET    256u
#define ACG_TAG_TIMEOUT_RESET       0u
#define ACG_REPLAY_TIMEOUT_RESET    1024u
#define ACG_REPLAY_LIMIT_RESET      16u
#define ACG_ACK_DELAY_RESET         16u
#define ACG_CTRL_INTERVAL_RESET     64u
#define ACG_RSP_GRANT_LIMIT_RESET   8u
#define ACG_ATOMIC_RETRY_LIMIT_RESET 4u
#define ACG_IRQ_STATUS_RESET        0u
#define ACG_IRQ_ENABLE_RESET        0u
#define ACG_PM_CTRL_RESET           0x00000002u
#define ACG_PM_WINDOW_RESET         1024u
#define ACG_PM_THRESHOLD_RESET      0x01C000E0u
#define ACG_PM_BACKLOG_RESET        128u
#define ACG_PM_DWELL_RESET          2048u
#define ACG_PM_IDLE_RESET           4u
#define ACG_DST_LIMIT_RESET         0x00800100u
#define ACG_HOLD_LIMIT_RESET        0x00800200u
#define ACG_ADMIT_LIMIT_RESET       128u
#define ACG_WIN_RESET               0u
#define ACG_ERR_LOG_RESET           0u
#define ACG_COUNTER_RESET           0u

/* CTRL */
#define ACG_CTRL_LINK_EN_SHIFT      0u
#define ACG_CTRL_LINK_EN_MASK       0x00000001u
#define ACG_CTRL_NODE_ID_SHIFT      8u
#define ACG_CTRL_NODE_ID_MASK       0x00003F00u

/* STATUS */
#define ACG_STATUS_LINK_UP_SHIFT    0u
#define ACG_STATUS_LINK_UP_MASK     0x00000001u
#define ACG_STATUS_WIDTH_SHIFT      1u
#define ACG_STATUS_WIDTH_MASK       0x00000006u
#define ACG_STATUS_LANES_UP_SHIFT   3u
#define ACG_STATUS_LANES_UP_MASK    0x00000008u

/* STATUS.WIDTH codes */
#define ACG_WIDTH_IDLE              0u
#define ACG_WIDTH_X1                1u
#define ACG_WIDTH_X2                2u
#define ACG_WIDTH_X4                3u

/* single-field registers */
#define ACG_GRANT_MASK              0x00000FFFu
#define ACG_TAG_TIMEOUT_MASK        0x0000FFFFu
#define ACG_REPLAY_TIMEOUT_MASK     0x0000FFFFu
#define ACG_REPLAY_LIMIT_MASK       0x000000FFu
#define ACG_ACK_DELAY_MASK          0x000000FFu
#define ACG_CTRL_INTERVAL_MASK      0x000000FFu
#define ACG_RSP_GRANT_LIMIT_MASK    0x000000FFu
#define ACG_ATOMIC_RETRY_LIMIT_MASK 0x0000000Fu
#define ACG_ADMIT_LIMIT_MASK        0x000000FFu

/* GRANT_*: a write is held to MIN..MAX, and MAX is the pool the grant counts */
#define ACG_GRANT_MIN               1u
#define ACG_GRANT_REQ_HDR_MAX       512u
#define ACG_GRANT_REQ_DATA_MAX      128u
#define ACG_GRANT_RSP_HDR_MAX       512u
#define ACG_GRANT_RSP_DATA_MAX      256u

/* PM_CTRL */
#define ACG_PM_CTRL_PREDICT         (1u << 0)
#define ACG_PM_CTRL_IDLE            (1u << 1)
#define ACG_PM_CTRL_FORCE           (1u << 4)
#define ACG_PM_CTRL_FORCE_WIDTH_SHIFT 5u
#define ACG_PM_CTRL_FORCE_WIDTH_MASK 0x00000060u

/* PM_THRESHOLD */
#define ACG_PM_THRESHOLD_LOWER_MASK 0x0000FFFFu
#define ACG_PM_THRESHOLD_UPPER_SHIFT 16u

/* DST_LIMIT and HOLD_LIMIT: a count in bits 9:0, a second count in bits 23:16 */
#define ACG_DST_LIMIT_REQ_MASK      0x000003FFu
#define ACG_DST_LIMIT_WRITE_SHIFT   16u
#define ACG_DST_LIMIT_WRITE_MASK    0x00FF0000u
#define ACG_HOLD_LIMIT_HDR_MASK     0x000003FFu
#define ACG_HOLD_LIMIT_GRANULE_SHIFT 16u
#define ACG_HOLD_LIMIT_GRANULE_MASK 0x00FF0000u

/* tag timeout tick, cycles */
#define ACG_TAG_TIMEOUT_TICK        256u

/* IRQ_STATUS and IRQ_ENABLE */
#define ACG_IRQ_CRC_ERROR           (1u << 0)
#define ACG_IRQ_LINK_DOWN           (1u << 1)
#define ACG_IRQ_PEER_RESET          (1u << 2)
#define ACG_IRQ_TAG_TIMEOUT         (1u << 3)
#define ACG_IRQ_LATE_RESPONSE       (1u << 4)
#define ACG_IRQ_MALFORMED           (1u << 5)
#define ACG_IRQ_HOLD_EXCESS         (1u << 6)
#define ACG_IRQ_NAK                 (1u << 7)
#define ACG_IRQ_REPLAY_LIMIT        (1u << 8)
#define ACG_IRQ_DECERR              (1u << 9)
#define ACG_IRQ_SLVERR              (1u << 10)
#define ACG_IRQ_CREDIT_OVERFLOW     (1u << 11)
#define ACG_IRQ_AXI_PROTOCOL        (1u << 12)
#define ACG_IRQ_RSP_DROPPED         (1u << 13)
#define ACG_IRQ_ALL                 0x00003FFFu

/* error log classes; log c is at ACG_ERR_LOG(c) */
#define ACG_ERR_CLASS_MALFORMED       0u
#define ACG_ERR_CLASS_CRC             1u
#define ACG_ERR_CLASS_NAK             2u
#define ACG_ERR_CLASS_REPLAY_LIMIT    3u
#define ACG_ERR_CLASS_LINK_DOWN       4u
#define ACG_ERR_CLASS_TIMEOUT         5u
#define ACG_ERR_CLASS_LATE_RSP        6u
#define ACG_ERR_CLASS_DECERR          7u
#define ACG_ERR_CLASS_SLVERR          8u
#define ACG_ERR_CLASS_CREDIT_OVERFLOW 9u
#define ACG_ERR_CLASS_AXI_PROTOCOL    10u
#define ACG_ERR_NUM_CLASSES           11u

#define ACG_ERR_LOG_MALFORMED       0x800u
#define ACG_ERR_LOG_CRC             0x820u
#define ACG_ERR_LOG_NAK             0x840u
#define ACG_ERR_LOG_REPLAY_LIMIT    0x860u
#define ACG_ERR_LOG_LINK_DOWN       0x880u
#define ACG_ERR_LOG_TIMEOUT         0x8A0u
#define ACG_ERR_LOG_LATE_RSP        0x8C0u
#define ACG_ERR_LOG_DECERR          0x8E0u
#define ACG_ERR_LOG_SLVERR          0x900u
#define ACG_ERR_LOG_CREDIT_OVERFLOW 0x920u
#define ACG_ERR_LOG_AXI_PROTOCOL    0x940u

/* ERR_INFO of every log; a write of any value to ERR_INFO empties that log */
#define ACG_ERR_INFO_CAUSE_SHIFT    0u
#define ACG_ERR_INFO_CAUSE_MASK     0x0000000Fu
#define ACG_ERR_INFO_SLOT_SHIFT     8u
#define ACG_ERR_INFO_SLOT_MASK      0x00000F00u
#define ACG_ERR_INFO_COUNT_SHIFT    16u
#define ACG_ERR_INFO_COUNT_MASK     0xFFFF0000u
#define ACG_ERR_DATA_WORDS          4u

/* ERR_INFO.CAUSE codes of the malformed-flit log */
#define ACG_ERR_NONE                0u
#define ACG_ERR_SLOT_KIND           1u
#define ACG_ERR_ORPHAN_DATA         2u
#define ACG_ERR_EMPTY_IN_TXN        3u
#define ACG_ERR_HEADER_IN_TXN       4u
#define ACG_ERR_SECOND_HEADER       5u
#define ACG_ERR_BAD_HEADER          6u
#define ACG_ERR_LINK_HEADER         7u

/* counters: 32 bits, wrap at 2^32; a write of any value clears the counter written */

/* window registers; base and mask cover address bits 47:12 */
#define ACG_WIN_ADDR_SHIFT          12u
#define ACG_WIN_LO_MASK             0xFFFFFFFFu
#define ACG_WIN_HI_SHIFT            0u
#define ACG_WIN_HI_MASK             0x0000000Fu
#define ACG_WIN_DST_SHIFT           8u
#define ACG_WIN_DST_MASK            0x00003F00u
#define ACG_WIN_ENABLE_SHIFT        31u
#define ACG_WIN_ENABLE_MASK         0x80000000u

#endif
