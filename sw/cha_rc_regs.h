/* Region cache register map */

#ifndef CHA_RC_REGS_H
#define CHA_RC_REGS_H

#include <stdint.h>

/* Block parameters */
#define CHA_RC_HOMES 4u
#define CHA_RC_TAGS 64u
#define CHA_RC_COUNTERS 8u
#define CHA_RC_ERRLOG_DEPTH 8u

/* Registers */
#define CHA_RC_FAB_CTRL_OFFSET 0x000u
#define CHA_RC_FAB_STATUS_OFFSET 0x004u
#define CHA_RC_MISS_TIMEOUT_OFFSET 0x008u
#define CHA_RC_HOME_CMD_OFFSET 0x00Cu
#define CHA_RC_HOME_STATUS_OFFSET 0x010u
#define CHA_RC_IRQ_STATUS_OFFSET 0x014u
#define CHA_RC_IRQ_ENABLE_OFFSET 0x018u
#define CHA_RC_LINES_VALID_BASE 0x020u
#define CHA_RC_LINES_VALID_OFFSET(home) (CHA_RC_LINES_VALID_BASE + 4u * (uint32_t)(home))
#define CHA_RC_ERRLOG_INFO_OFFSET 0x040u
#define CHA_RC_ERRLOG_ADDR_LO_OFFSET 0x044u
#define CHA_RC_ERRLOG_ADDR_HI_OFFSET 0x048u
#define CHA_RC_ERRLOG_POP_OFFSET 0x04Cu
#define CHA_RC_ERRLOG_STATUS_OFFSET 0x050u
#define CHA_RC_COUNTER_BASE 0x080u
#define CHA_RC_COUNTER_OFFSET(index) (CHA_RC_COUNTER_BASE + 4u * (uint32_t)(index))
#define CHA_RC_COUNTER_CLEAR_OFFSET 0x0A0u

/* FAB_CTRL fields */
#define CHA_RC_FAB_CTRL_ENABLE (1u << 0)

/* FAB_STATUS fields */
#define CHA_RC_FAB_STATUS_PORT_READY (1u << 0)
#define CHA_RC_FAB_STATUS_RESET_HOLD (1u << 1)
#define CHA_RC_FAB_STATUS_FAB_IN_RESET (1u << 2)
#define CHA_RC_FAB_STATUS_REQS_SHIFT 8u
#define CHA_RC_FAB_STATUS_REQS_MASK 0x00007F00u

/* MISS_TIMEOUT field, 0 disables the timeout */
#define CHA_RC_MISS_TIMEOUT_MASK 0x00FFFFFFu
#define CHA_RC_MISS_TIMEOUT_RESET 0x00010000u

/* HOME_CMD and HOME_STATUS fields */
#define CHA_RC_HOME_CMD_ABORT(home) (1u << (0u + (uint32_t)(home)))
#define CHA_RC_HOME_STATUS_ABORT_BUSY(home) (1u << (0u + (uint32_t)(home)))
#define CHA_RC_HOME_STATUS_EPOCH_SHIFT(home) (8u + 2u * (uint32_t)(home))
#define CHA_RC_HOME_STATUS_EPOCH_MASK(home) (0x3u << CHA_RC_HOME_STATUS_EPOCH_SHIFT(home))

/* IRQ_STATUS and IRQ_ENABLE bits */
#define CHA_RC_IRQ_RECORD (1u << 0)
#define CHA_RC_IRQ_RECORD_LOST (1u << 1)
#define CHA_RC_IRQ_TIMEOUT (1u << 2)
#define CHA_RC_IRQ_ABORT_DONE(home) (1u << (4u + (uint32_t)(home)))
#define CHA_RC_IRQ_ALL 0x000000F7u

/* LINES_VALID field */
#define CHA_RC_LINES_VALID_MASK 0x000003FFu

/* ERRLOG_INFO fields */
#define CHA_RC_ERRLOG_INFO_VALID (1u << 31)
#define CHA_RC_ERRLOG_INFO_CODE_SHIFT 24u
#define CHA_RC_ERRLOG_INFO_CODE_MASK 0x0F000000u
#define CHA_RC_ERRLOG_INFO_HOME_SHIFT 16u
#define CHA_RC_ERRLOG_INFO_HOME_MASK 0x00030000u
#define CHA_RC_ERRLOG_INFO_ID_SHIFT 0u
#define CHA_RC_ERRLOG_INFO_ID_MASK 0x000000FFu

/* ERRLOG_ADDR_HI field: byte address bits [47:32] */
#define CHA_RC_ERRLOG_ADDR_HI_MASK 0x0000FFFFu

/* ERRLOG_STATUS fields */
#define CHA_RC_ERRLOG_STATUS_COUNT_SHIFT 0u
#define CHA_RC_ERRLOG_STATUS_COUNT_MASK 0x0000000Fu
#define CHA_RC_ERRLOG_STATUS_LOST_SHIFT 16u
#define CHA_RC_ERRLOG_STATUS_LOST_MASK 0xFFFF0000u

/* COUNTER_CLEAR field */
#define CHA_RC_COUNTER_CLEAR_ALL (1u << 0)

/* Counter indices */
#define CHA_RC_COUNTER_HITS 0u
#define CHA_RC_COUNTER_MISSES 1u
#define CHA_RC_COUNTER_RECALLS 2u
#define CHA_RC_COUNTER_RECALL_DATA 3u
#define CHA_RC_COUNTER_WRITEBACKS 4u
#define CHA_RC_COUNTER_EVICTS 5u
#define CHA_RC_COUNTER_ERROR_ANSWERS 6u
#define CHA_RC_COUNTER_TIMEOUTS 7u

/* Error codes */
#define CHA_RC_ERR_NONE 0x0u
#define CHA_RC_ERR_ANSWER 0x1u
#define CHA_RC_ERR_MISS_TIMEOUT 0x2u
#define CHA_RC_ERR_WB_TIMEOUT 0x3u
#define CHA_RC_ERR_UNEXP_RSP 0x4u
#define CHA_RC_ERR_UNEXP_DATA 0x5u
#define CHA_RC_ERR_UNEXP_RECALL 0x6u
#define CHA_RC_ERR_ABORT 0x7u

/* Register access through a mapped base address */
static inline uint32_t cha_rc_read(volatile uint32_t *base, uint32_t offset)
{
    return base[offset / 4u];
}

static inline void cha_rc_write(volatile uint32_t *base, uint32_t offset, uint32_t value)
{
    base[offset / 4u] = value;
}

#endif /* CHA_RC_REGS_H */
