/* Cordierite-D2D register map: APB byte addresses and field masks for software */

#ifndef CD_REGS_H
#define CD_REGS_H

/* Registers */
#define CD_ID           0x000u
#define CD_LINK_CFG     0x004u
#define CD_LINK_CTRL    0x008u
#define CD_LINK_STS     0x00Cu
#define CD_LANE_STS     0x010u
#define CD_RX_MAP0      0x014u
#define CD_RX_MAP1      0x018u
#define CD_RX_MAP2      0x01Cu
#define CD_PWR_CFG      0x020u
#define CD_PWR_TMR      0x024u
#define CD_WPOL_CFG     0x028u
#define CD_CRD_ALLOC0   0x02Cu
#define CD_CRD_ALLOC1   0x030u
#define CD_WRR          0x034u
#define CD_RTX_CFG      0x038u
#define CD_CRD_CFG      0x03Cu
#define CD_ERR_STS      0x040u
#define CD_IRQ_EN       0x044u
#define CD_ERR_LOG      0x048u
#define CD_RMT_CTRL     0x04Cu
#define CD_RMT_WDATA    0x050u
#define CD_RMT_RDATA    0x054u
#define CD_WPOL_THR     0x058u

/* Counters, read-only, 32 bits, wrapping */
#define CD_TX_MSG0      0x100u
#define CD_RX_MSG0      0x120u
#define CD_RES0         0x160u
#define CD_LANE_ERR0    0x180u
#define CD_TX_MSG(c)    (CD_TX_MSG0 + 4u * (c)) /* c = CD_CLASS_* */
#define CD_RX_MSG(c)    (CD_RX_MSG0 + 4u * (c))
#define CD_TX_FLITS     0x140u
#define CD_RX_FLITS     0x144u
#define CD_CRC_ERRS     0x148u
#define CD_NAKS_TX      0x14Cu
#define CD_NAKS_RX      0x150u
#define CD_REPLAYS      0x154u
#define CD_RETRAINS     0x158u
#define CD_TIMEOUTS     0x15Cu
#define CD_RES(s)       (CD_RES0 + 4u * (s)) /* s = CD_PST_* */
#define CD_LANE_ERR(l)  (CD_LANE_ERR0 + 4u * (l)) /* l = physical receive lane 0..17 */
#define CD_WAKE_LAST    0x200u
#define CD_WAKE_MAX     0x204u
#define CD_WAKES        0x208u
#define CD_FEC_CORR     0x20Cu
#define CD_FEC_UNCORR   0x210u

/* Classes and power states */
#define CD_CLASS_RD     0u
#define CD_CLASS_WR     1u
#define CD_CLASS_RSP    2u
#define CD_CLASS_ST     3u
#define CD_CLASS_RAW    4u
#define CD_PST_ACTIVE   0u
#define CD_PST_STANDBY  1u
#define CD_PST_SLEEP    2u
#define CD_PST_OFF      3u

/* CD_ID */
#define CD_ID_VALUE     0xCD2D0110u

/* CD_LINK_CFG */
#define CD_LINK_CFG_RST             0x00000224u
#define CD_LINK_CFG_WIDTH_SHIFT     0u
#define CD_LINK_CFG_WIDTH_MASK      0x00000003u
#define CD_LINK_CFG_WIDTH_X16       0x0u
#define CD_LINK_CFG_WIDTH_X8        0x1u
#define CD_LINK_CFG_WIDTH_X4        0x2u
#define CD_LINK_CFG_SPARE_EN        (1u << 2)
#define CD_LINK_CFG_WPOL_EN         (1u << 3)
#define CD_LINK_CFG_XMON_EN         (1u << 4)
#define CD_LINK_CFG_AUTO_TRAIN      (1u << 5)
#define CD_LINK_CFG_FEC_EN          (1u << 6)
#define CD_LINK_CFG_LT_THRESH_SHIFT 8u
#define CD_LINK_CFG_LT_THRESH_MASK  0x00000F00u

/* CD_LINK_CTRL, write 1, reads zero; each write also sets DISABLE to bit 2 */
#define CD_LINK_CTRL_TRAIN          (1u << 0)
#define CD_LINK_CTRL_RETRAIN        (1u << 1)
#define CD_LINK_CTRL_DISABLE        (1u << 2)

/* CD_LINK_STS */
#define CD_LINK_STS_ACTIVE          (1u << 0)
#define CD_LINK_STS_LSTATE_SHIFT    1u
#define CD_LINK_STS_LSTATE_MASK     0x0000000Eu
#define CD_LINK_STS_TX_WIDTH_SHIFT  4u
#define CD_LINK_STS_TX_WIDTH_MASK   0x00000030u
#define CD_LINK_STS_RX_WIDTH_SHIFT  6u
#define CD_LINK_STS_RX_WIDTH_MASK   0x000000C0u
#define CD_LINK_STS_PSTATE_SHIFT    8u
#define CD_LINK_STS_PSTATE_MASK     0x00000300u
#define CD_LINK_STS_REVERSED        (1u << 10)
#define CD_LINK_STS_SB_UP           (1u << 11)
#define CD_LINK_STS_FEC             (1u << 12)

/* Link states in CD_LINK_STS.LSTATE */
#define CD_LST_DOWN                 0u
#define CD_LST_WAIT_PLL             1u
#define CD_LST_TRAIN                2u
#define CD_LST_ACTIVE               3u
#define CD_LST_RETRAIN              4u
#define CD_LST_SLEEP                5u

/* CD_LANE_STS */
#define CD_LANE_STS_GOOD_MASK       0x0003FFFFu

/* CD_RX_MAP0..2: logical lane n is in CD_RX_MAP(n / 6) at bits 5 * (n % 6) */
#define CD_RX_MAP(n)                (0x014u + 4u * ((n) / 6u))
#define CD_RX_MAP_SHIFT(n)          (5u * ((n) % 6u))
#define CD_RX_MAP_LANE_MASK         0x1Fu

/* CD_PWR_CFG */
#define CD_PWR_CFG_RST              0x00100006u
#define CD_PWR_CFG_QSTATE_SHIFT     0u
#define CD_PWR_CFG_QSTATE_MASK      0x00000003u
#define CD_PWR_CFG_QSTATE_SLEEP     0x2u
#define CD_PWR_CFG_QSTATE_OFF       0x3u
#define CD_PWR_CFG_STANDBY_EN       (1u << 2)
#define CD_PWR_CFG_IDLE_SHIFT       16u
#define CD_PWR_CFG_IDLE_MASK        0xFFFF0000u

/* CD_PWR_TMR */
#define CD_PWR_TMR_RST              0x40001000u
#define CD_PWR_TMR_QACCEPT_SHIFT    0u
#define CD_PWR_TMR_QACCEPT_MASK     0x0000FFFFu
#define CD_PWR_TMR_QACTIVE_IDLE_SHIFT 16u
#define CD_PWR_TMR_QACTIVE_IDLE_MASK  0xFFFF0000u

/* CD_WPOL_CFG */
#define CD_WPOL_CFG_RST             0x00000400u
#define CD_WPOL_CFG_WINDOW_SHIFT    0u
#define CD_WPOL_CFG_WINDOW_MASK     0x0000FFFFu

/* CD_CRD_ALLOC0: dedicated rows of RD, WR, RSP and ST, one byte each */
#define CD_CRD_ALLOC0_RST           0x13111301u
#define CD_CRD_ALLOC0_SHIFT(c)      (8u * (c)) /* c = CD_CLASS_RD..CD_CLASS_ST */
#define CD_CRD_ALLOC0_FIELD_MASK    0xFFu

/* CD_CRD_ALLOC1 */
#define CD_CRD_ALLOC1_RST           0x00006005u
#define CD_CRD_ALLOC1_RAW_SHIFT     0u
#define CD_CRD_ALLOC1_RAW_MASK      0x000000FFu
#define CD_CRD_ALLOC1_POOL_CAP_SHIFT 8u
#define CD_CRD_ALLOC1_POOL_CAP_MASK  0x0000FF00u

/* CD_WRR: 4-bit weight of each class */
#define CD_WRR_RST                  0x00044444u
#define CD_WRR_SHIFT(c)             (4u * (c))
#define CD_WRR_FIELD_MASK           0xFu

/* CD_RTX_CFG */
#define CD_RTX_CFG_RST              0x08080100u
#define CD_RTX_CFG_TIMEOUT_SHIFT    0u
#define CD_RTX_CFG_TIMEOUT_MASK     0x0000FFFFu
#define CD_RTX_CFG_COALESCE_SHIFT   16u
#define CD_RTX_CFG_COALESCE_MASK    0x00FF0000u
#define CD_RTX_CFG_RETRAIN_SHIFT    24u
#define CD_RTX_CFG_RETRAIN_MASK     0xFF000000u

/* CD_CRD_CFG */
#define CD_CRD_CFG_RST              0x00200200u
#define CD_CRD_CFG_POLL_SHIFT       0u
#define CD_CRD_CFG_POLL_MASK        0x0000FFFFu
#define CD_CRD_CFG_ST_FLUSH_SHIFT   16u
#define CD_CRD_CFG_ST_FLUSH_MASK    0x00FF0000u

/* CD_ERR_STS (write 1 to clear), CD_IRQ_EN and CD_ERR_LOG bit numbers */
#define CD_ERR_CRC                  (1u << 0)
#define CD_ERR_RETRAIN              (1u << 1)
#define CD_ERR_LINK_DOWN            (1u << 2)
#define CD_ERR_PROTO                (1u << 3)
#define CD_ERR_SB                   (1u << 4)
#define CD_ERR_CUT_PKT              (1u << 5)
#define CD_ERR_SLVERR               (1u << 6)
#define CD_ERR_LANE                 (1u << 7)
#define CD_ERR_ALL                  0x000000FFu
#define CD_ERR_LOG_BIT_MASK         0x000000FFu

/* CD_RMT_CTRL */
#define CD_RMT_CTRL_ADDR_SHIFT      0u
#define CD_RMT_CTRL_ADDR_MASK       0x00000FFFu
#define CD_RMT_CTRL_WRITE           (1u << 16)
#define CD_RMT_CTRL_ERR             (1u << 30)
#define CD_RMT_CTRL_GO              (1u << 31)
#define CD_RMT_CTRL_BUSY            CD_RMT_CTRL_GO

/* CD_WPOL_THR */
#define CD_WPOL_THR_RST             0x00100C1Eu
#define CD_WPOL_THR_X8_SHIFT        0u
#define CD_WPOL_THR_X8_MASK         0x0000007Fu
#define CD_WPOL_THR_X4_SHIFT        8u
#define CD_WPOL_THR_X4_MASK         0x00007F00u
#define CD_WPOL_THR_BACKLOG_SHIFT   16u
#define CD_WPOL_THR_BACKLOG_MASK    0x00FF0000u

#endif /* CD_REGS_H */
