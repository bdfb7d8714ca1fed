/* rb_ldpc register map */
#ifndef RB_LDPC_REGS_H
#define RB_LDPC_REGS_H

#include <stdint.h>

/* pool registers */
#define RB_LDPC_ID                  0x0000u
#define RB_LDPC_CTRL                0x0004u
#define RB_LDPC_STATUS              0x0008u
#define RB_LDPC_PROF_BUSY           0x000Cu
#define RB_LDPC_IRQ_STATUS          0x0010u
#define RB_LDPC_IRQ_ENABLE          0x0014u

/* statistics */
#define RB_LDPC_STAT_PKT_IN         0x0020u
#define RB_LDPC_STAT_PARITY_OK      0x0024u
#define RB_LDPC_STAT_PARITY_FAIL    0x0028u
#define RB_LDPC_STAT_FORMAT_ERR     0x002Cu
#define RB_LDPC_STAT_TABLE_ERR      0x0030u
#define RB_LDPC_STAT_ITER_SUM       0x0034u
#define RB_LDPC_STAT_CLEAR          0x0038u

/* profiles */
#define RB_LDPC_PROF_CFG(p)         (0x0100u + 0x10u * (uint32_t)(p))
#define RB_LDPC_PROF_DEC(p)         (0x0104u + 0x10u * (uint32_t)(p))
#define RB_LDPC_PROF_CTRL(p)        (0x0108u + 0x10u * (uint32_t)(p))

/* code table */
#define RB_LDPC_TABLE(p, e)         (0x2000u + 0x400u * (uint32_t)(p) + 4u * (uint32_t)(e))

/* field values */
#define RB_LDPC_ID_VALUE            0x4C440001u
#define RB_LDPC_CTRL_ENABLE         (1u << 0)
#define RB_LDPC_STATUS_IDLE         (1u << 0)
#define RB_LDPC_STATUS_CORE_BUSY(s) (((s) >> 4) & 0xFu)
#define RB_LDPC_STATUS_QUEUE(s)     (((s) >> 8) & 0xFu)
#define RB_LDPC_IRQ_PARITY_FAIL     (1u << 0)
#define RB_LDPC_IRQ_FORMAT_ERR      (1u << 1)
#define RB_LDPC_IRQ_TABLE_ERR       (1u << 2)
#define RB_LDPC_STAT_CLEAR_ALL      (1u << 0)
#define RB_LDPC_CFG(z, nb, mb)      ((uint32_t)(z) | ((uint32_t)(nb) << 8) | ((uint32_t)(mb) << 16))
#define RB_LDPC_DEC(iter, et, offset) \
    ((uint32_t)(iter) | ((uint32_t)(et) << 8) | ((uint32_t)(offset) << 12))
#define RB_LDPC_PCTRL_ENABLE        (1u << 0)
#define RB_LDPC_PCTRL_BUSY          (1u << 1)
#define RB_LDPC_TENT(col, shift, last) \
    ((uint32_t)(col) | ((uint32_t)(shift) << 8) | ((uint32_t)(last) << 16))

/* status beat, as four 32-bit words */
#define RB_LDPC_ST_TAG(w)           ((w)[0])
#define RB_LDPC_ST_PROFILE(w)       ((w)[1] & 0x7u)
#define RB_LDPC_ST_CORE(w)          (((w)[1] >> 4) & 0x3u)
#define RB_LDPC_ST_ERROR(w)         (((w)[1] >> 8) & 0x7u)
#define RB_LDPC_ST_PARITY(w)        (((w)[1] >> 12) & 0x1u)
#define RB_LDPC_ST_ITERATIONS(w)    (((w)[1] >> 16) & 0x3Fu)
#define RB_LDPC_ST_FLIPS(w)         ((w)[2] & 0xFFFu)
#define RB_LDPC_ST_INFO_BITS(w)     (((w)[2] >> 16) & 0x7FFu)

/* error codes */
#define RB_LDPC_ERR_NONE            0u
#define RB_LDPC_ERR_SHORT           1u
#define RB_LDPC_ERR_LONG            2u
#define RB_LDPC_ERR_DISABLED        3u
#define RB_LDPC_ERR_TABLE           4u

#endif
