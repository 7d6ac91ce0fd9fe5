/* Mangaia-ISL register map */

#ifndef MG_REGS_H
#define MG_REGS_H

#include <stdint.h>

/* Control and status */
#define MG_ID                   0x000u
#define MG_BUILD                0x004u
#define MG_CMD                  0x008u
#define MG_STATUS               0x00Cu
#define MG_IRQ_STATUS           0x010u
#define MG_IRQ_ENABLE           0x014u
#define MG_END_CAUSE            0x018u
#define MG_ARQ_STATE            0x01Cu
#define MG_PHY_IN_USE           0x020u

#define MG_ID_VALUE             0x4D470100u

#define MG_CMD_CONNECT          (1u << 0)
#define MG_CMD_TEARDOWN         (1u << 1)
#define MG_CMD_CLEAR_COUNTERS   (1u << 2)
#define MG_CMD_CAPTURE          (1u << 3)
#define MG_CMD_RELEASE          (1u << 4)

#define MG_STATUS_ACTIVE        (1u << 0)
#define MG_STATUS_COMMITTED     (1u << 1)
#define MG_STATUS_HAILING       (1u << 2)
#define MG_STATUS_CALLER        (1u << 3)
#define MG_STATUS_SESSION(v)    (((v) >> 4) & 0xFu)
#define MG_STATUS_STATE(v)      (((v) >> 8) & 0xFu)
#define MG_STATUS_ACQ(v)        (((v) >> 12) & 0x7u)
#define MG_STATUS_TRK_LOCK      (1u << 15)
#define MG_STATUS_MARKER_LOCK   (1u << 16)
#define MG_STATUS_BUF_READY     (1u << 17)
#define MG_STATUS_FULL_DUPLEX   (1u << 18)
#define MG_STATUS_TX_TURN       (1u << 19)
#define MG_STATUS_CODE_RATE(v)  (((v) >> 20) & 0x3u)
#define MG_STATUS_DETECT        (1u << 22)
#define MG_STATUS_LEADIN        (1u << 23)
#define MG_STATUS_ESN0(v)       (((v) >> 24) & 0xFFu)

#define MG_PHY_IN_USE_TX_RATE_DIV(v)  (((v) >> 0) & 0xFFu)
#define MG_PHY_IN_USE_TX_MOD(v)       (((v) >> 8) & 0x3u)
#define MG_PHY_IN_USE_RX_RATE_DIV(v)  (((v) >> 16) & 0xFFu)
#define MG_PHY_IN_USE_RX_MOD(v)       (((v) >> 24) & 0x3u)
#define MG_PHY_IN_USE_COMMITTED       (1u << 28)

#define MG_IRQ_SEQ_DONE         (1u << 0)
#define MG_IRQ_EXP_DONE         (1u << 1)
#define MG_IRQ_RX_DONE          (1u << 2)
#define MG_IRQ_SESSION_UP       (1u << 3)
#define MG_IRQ_SESSION_END      (1u << 4)
#define MG_IRQ_DMA_ERROR        (1u << 5)
#define MG_IRQ_LIVE_PARITY      (1u << 6)
#define MG_IRQ_SHADOW_PARITY    (1u << 7)
#define MG_IRQ_DOUBLE_ERROR     (1u << 8)
#define MG_IRQ_RX_WAITING       (1u << 9)
#define MG_IRQ_TMR_UPSET        (1u << 10)

#define MG_END_NONE             0u
#define MG_END_HOST             1u
#define MG_END_RETX_LIMIT       2u
#define MG_END_WATCHDOG         3u
#define MG_END_REFETCH_ERROR    4u
#define MG_END_PEER             5u
#define MG_END_NEW_SESSION      6u

/* Configuration, shadow copies */
#define MG_CFG_ADDR             0x040u
#define MG_CFG_MODE             0x044u
#define MG_CFG_FWD_FREQ         0x048u
#define MG_CFG_FWD_PHY          0x04Cu
#define MG_CFG_REV_FREQ         0x050u
#define MG_CFG_REV_PHY          0x054u
#define MG_CFG_HAIL_FREQ        0x058u
#define MG_CFG_HAIL_PHY         0x05Cu
#define MG_CFG_ARQ              0x060u
#define MG_CFG_SENDER_TIMEOUT   0x064u
#define MG_CFG_PLCW_TIMER       0x068u
#define MG_CFG_RECOVERY         0x06Cu
#define MG_CFG_WATCHDOG         0x070u
#define MG_CFG_SWITCH_DEADLINE  0x074u
#define MG_CFG_TURN             0x078u
#define MG_CFG_ADAPT            0x07Cu
#define MG_CFG_DFE              0x080u
#define MG_CFG_ACQ0             0x084u
#define MG_CFG_ACQ1             0x088u
#define MG_CFG_TRK0             0x08Cu
#define MG_CFG_TRK1             0x090u
#define MG_CFG_RX               0x094u
#define MG_CFG_TX0              0x098u
#define MG_CFG_TX1              0x09Cu

/* Live copy of a configuration register */
#define MG_LIVE(cfg)            ((cfg) + 0x100u)

#define MG_MODE_ENABLE          (1u << 0)
#define MG_MODE_CALLER          (1u << 1)
#define MG_MODE_AUTO_REHAIL     (1u << 2)
#define MG_MODE_FULL_DUPLEX     (1u << 3)
#define MG_MODE_PIN_PARAMS      (1u << 4)
#define MG_MODE_PIN_CODE_RATE   (1u << 5)
#define MG_MODE_PINNED_RATE(r)  (((r) & 0x3u) << 6)
#define MG_MODE_SCRUB           (1u << 8)

#define MG_PHY(rate_div, modulation, rolloff) \
  (((rate_div) & 0xFFu) | (((modulation) & 0x3u) << 8) | (((rolloff) & 0x3u) << 10))

#define MG_MOD_BPSK             0u
#define MG_MOD_QPSK             1u
#define MG_MOD_DBPSK            2u
#define MG_MOD_DQPSK            3u

#define MG_RATE_UNCODED         0u
#define MG_RATE_1_2             1u
#define MG_RATE_2_3             2u
#define MG_RATE_4_5             3u

/* Descriptor rings */
#define MG_SEQ_RING             0x200u
#define MG_EXP_RING             0x220u
#define MG_RX_RING              0x240u

#define MG_RING_BASE_LO         0x00u
#define MG_RING_BASE_HI         0x04u
#define MG_RING_SIZE            0x08u
#define MG_RING_HEAD            0x0Cu
#define MG_RING_TAIL            0x10u
#define MG_RING_CTRL            0x14u

#define MG_RING_ENABLE          (1u << 0)
#define MG_RING_STOPPED         (1u << 8)
#define MG_RING_CAUSE(v)        (((v) >> 9) & 0x7u)

struct mg_desc {
  uint64_t addr;
  uint32_t ctrl;
  uint32_t reserved;
};

#define MG_DESC_LEN(v)          ((v) & 0x7FFu)
#define MG_DESC_SEQ(v)          (((v) >> 16) & 0xFFu)
#define MG_DESC_SESSION(v)      (((v) >> 24) & 0xFu)
#define MG_DESC_EXP             (1u << 28)
#define MG_DESC_STATUS(v)       (((v) >> 29) & 0x3u)
#define MG_DESC_OWN             (1u << 31)

#define MG_TXS_ACKED            0u
#define MG_TXS_SENT             1u
#define MG_TXS_UNCONFIRMED      2u
#define MG_TXS_DROPPED          3u

/* Counters */
#define MG_CNT_EXP_TX           0x400u
#define MG_CNT_SEQ_TX           0x404u
#define MG_CNT_SEQ_RETX         0x408u
#define MG_CNT_TOTAL_TX         0x40Cu
#define MG_CNT_EXP_RX_OK        0x410u
#define MG_CNT_SEQ_RX_OK        0x414u
#define MG_CNT_SEQ_RX_GAP       0x418u
#define MG_CNT_SEQ_RX_REP       0x41Cu
#define MG_CNT_TOTAL_RX         0x420u
#define MG_CNT_PLCW_TX          0x424u
#define MG_CNT_PLCW_RX          0x428u
#define MG_CNT_BLK_OK           0x42Cu
#define MG_CNT_BLK_UNCORRECTABLE 0x430u
#define MG_CNT_BLK_DROPPED_BUSY 0x434u
#define MG_CNT_HDR_BAD          0x438u
#define MG_CNT_CRC_ERROR        0x43Cu
#define MG_CNT_LEN_ERROR        0x440u
#define MG_CNT_PARTIAL_DROP     0x444u
#define MG_CNT_CTRL_BAD         0x448u
#define MG_CNT_NO_BUFFER        0x44Cu
#define MG_CNT_ADDR_MISMATCH    0x450u
#define MG_CNT_SEC              0x454u
#define MG_CNT_DED              0x458u
#define MG_CNT_TX_ABORT         0x45Cu
#define MG_CNT_GO_BACK          0x460u
#define MG_CNT_TIMEOUT          0x464u
#define MG_CNT_MARKER_LOST      0x468u
#define MG_CNT_PARITY           0x46Cu
#define MG_CNT_LOSS_OF_LOCK     0x470u
#define MG_CNT_CYCLE_SLIP       0x474u
#define MG_CNT_TMR_UPSET        0x478u

/* Snapshot */
#define MG_SNAP_AGC             0x800u
#define MG_SNAP_NCO             0x804u
#define MG_SNAP_TIMING          0x808u
#define MG_SNAP_TIMING_FREQ     0x80Cu
#define MG_SNAP_CARRIER_FREQ    0x810u
#define MG_SNAP_TAP(k)          (0x814u + 4u * (k))
#define MG_SNAP_SYM(k)          (0x900u + 4u * (k))

#endif
