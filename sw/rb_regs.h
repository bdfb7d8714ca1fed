/* Runner-BDM register map */
#ifndef RB_REGS_H
#define RB_REGS_H

#include <stdint.h>

/* global registers */
#define RB_ID               0x0000u
#define RB_STATUS           0x0004u
#define RB_UW_LO            0x0010u
#define RB_UW_HI            0x0014u
#define RB_DET_THR          0x0018u
#define RB_HDR_THR          0x001Cu
#define RB_TIM_LOOP         0x0020u
#define RB_CAR_LOOP         0x0024u
#define RB_AGC              0x0028u
#define RB_LOCK_THR         0x002Cu
#define RB_PUNCT23          0x0030u
#define RB_PUNCT34          0x0034u
#define RB_DET_FLOOR        0x0038u
#define RB_CRC_POLY         0x0040u
#define RB_CRC_CFG          0x0044u
#define RB_CRC_INIT         0x0048u
#define RB_CRC_XOROUT       0x004Cu
#define RB_RING_BASE_LO     0x0060u
#define RB_RING_BASE_HI     0x0064u
#define RB_RING_SIZE        0x0068u
#define RB_RING_CTRL        0x006Cu
#define RB_RING_PROD        0x0070u
#define RB_RING_CONS        0x0074u
#define RB_RING_FAIL        0x0078u
#define RB_RING_RSVD        0x007Cu
#define RB_IRQ_STATUS       0x0080u
#define RB_IRQ_ENABLE       0x0084u
#define RB_IRQ_COAL         0x0088u
#define RB_LANE_ERR         0x0090u
#define RB_AXI_ERR          0x0094u
#define RB_DRAINED_LO       0x00A0u
#define RB_DRAINED_HI       0x00A4u
#define RB_ALARM_LO         0x00A8u
#define RB_ALARM_HI         0x00ACu

/* per-channel registers */
#define RB_CH(c)            (0x1000u + 16u * (uint32_t)(c))
#define RB_CH_CTRL(c)       (RB_CH(c) + 0x0u)
#define RB_CH_STEP(c)       (RB_CH(c) + 0x4u)
#define RB_CH_ALARM(c)      (RB_CH(c) + 0x8u)
#define RB_CH_STATUS(c)     (RB_CH(c) + 0xCu)

/* statistics counters */
#define RB_STAT(c, k)       (0x2000u + 64u * (uint32_t)(c) + 4u * (uint32_t)(k))
#define RB_STAT_DETECTED    0u
#define RB_STAT_NO_HEADER   1u
#define RB_STAT_RESERVED    2u
#define RB_STAT_MESSAGES    3u
#define RB_STAT_CRC_FAIL    4u
#define RB_STAT_BIT_ERRORS  5u
#define RB_STAT_DROPPED     6u
#define RB_STAT_ABORTED     7u
#define RB_STAT_OVERFLOW    8u
#define RB_STAT_LOCK_LOSS   9u

/* fields */
#define RB_STATUS_READY         (1u << 0)
#define RB_STATUS_RING_IDLE     (1u << 1)
#define RB_STATUS_RING_STOPPED  (1u << 2)
#define RB_CRC_CFG_DEGREE(d)    ((uint32_t)(d) & 0x3Fu)
#define RB_CRC_CFG_REFLECT      (1u << 8)
#define RB_RING_CTRL_ENABLE     (1u << 0)
#define RB_RING_FAIL_SLOT(v)    ((v) & 0xFFFFu)
#define RB_RING_FAIL_LATER(v)   (((v) >> 16) & 0xFFFFu)
#define RB_PUNCT(period, mask)  ((((uint32_t)(period) & 0xFu) << 16) | ((uint32_t)(mask) & 0xFFFFu))
#define RB_IRQ_COAL_SET(n, t)   ((((uint32_t)(t) & 0xFFFFFFu) << 8) | ((uint32_t)(n) & 0xFFu))
#define RB_CH_CTRL_ENABLE       (1u << 0)
#define RB_CH_ALARM_SET(t, w)   ((((uint32_t)(w) & 0xFFu) << 16) | ((uint32_t)(t) & 0xFFu))
#define RB_CH_STATUS_DRAINED    (1u << 0)
#define RB_CH_STATUS_ALARM      (1u << 1)

/* interrupt causes */
#define RB_IRQ_RECORDS      (1u << 0)
#define RB_IRQ_LANE         (1u << 1)
#define RB_IRQ_HEADER       (1u << 2)
#define RB_IRQ_OVERFLOW     (1u << 3)
#define RB_IRQ_DROP         (1u << 4)
#define RB_IRQ_AXI          (1u << 5)
#define RB_IRQ_ALARM        (1u << 6)

/* record layout */
#define RB_RECORD_BYTES     64u
#define RB_REC_BITS         0u
#define RB_REC_TIME         32u
#define RB_REC_SEQ          40u
#define RB_REC_INFO         44u
#define RB_REC_BSEQ         48u
#define RB_REC_BIT_ERRORS   50u
#define RB_REC_SNR          52u
#define RB_REC_FREQ         54u
#define RB_REC_CHECK        56u
#define RB_INFO_CHANNEL(w)  ((w) & 0x3Fu)
#define RB_INFO_RATE(w)     (((w) >> 6) & 0x3u)
#define RB_INFO_INDEX(w)    (((w) >> 8) & 0x7u)
#define RB_INFO_COUNT(w)    ((((w) >> 11) & 0x7u) + 1u)
#define RB_INFO_SPARE(w)    (((w) >> 14) & 0x1u)
#define RB_INFO_CRC_PASS(w) (((w) >> 15) & 0x1u)
#define RB_INFO_LOCK(w)     (((w) >> 16) & 0x1u)
#define RB_INFO_ALARM(w)    (((w) >> 17) & 0x1u)

#endif
