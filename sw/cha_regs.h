/* Cartmel-HA register map */

#ifndef CHA_REGS_H
#define CHA_REGS_H

#include <stdint.h>

/* Block parameters */
#define CHA_NUM_REGIONS 4u
#define CHA_CREDITS_PER_REGION 8u
#define CHA_ID_VALUE 0x43480001u

/* Global registers */
#define CHA_ID_OFFSET 0x000u
#define CHA_CONFIG_OFFSET 0x004u
#define CHA_TIMEOUT_OFFSET 0x010u
#define CHA_WALK_LIMIT_OFFSET 0x014u
#define CHA_IRQ_STATUS_OFFSET 0x020u
#define CHA_IRQ_ENABLE_OFFSET 0x024u
#define CHA_ERRLOG_STATUS_OFFSET 0x030u
#define CHA_ERRLOG_INFO_OFFSET 0x034u
#define CHA_ERRLOG_ADDR_LO_OFFSET 0x038u
#define CHA_ERRLOG_ADDR_HI_OFFSET 0x03Cu
#define CHA_ERRLOG_POP_OFFSET 0x040u
#define CHA_DROP_UNEXPECTED_OFFSET 0x044u

/* Region blocks */
#define CHA_REGION_BASE 0x100u
#define CHA_REGION_STRIDE 0x040u
#define CHA_REGION_OFFSET(region, reg) (CHA_REGION_BASE + CHA_REGION_STRIDE * (uint32_t)(region) + (reg))

#define CHA_REGION_STATE 0x00u
#define CHA_REGION_CMD 0x04u
#define CHA_REGION_WIN0_BASE_LO 0x08u
#define CHA_REGION_WIN0_BASE_HI 0x0Cu
#define CHA_REGION_WIN0_LIMIT_LO 0x10u
#define CHA_REGION_WIN0_LIMIT_HI 0x14u
#define CHA_REGION_WIN1_BASE_LO 0x18u
#define CHA_REGION_WIN1_BASE_HI 0x1Cu
#define CHA_REGION_WIN1_LIMIT_LO 0x20u
#define CHA_REGION_WIN1_LIMIT_HI 0x24u
#define CHA_REGION_WIN_ENABLE 0x28u
#define CHA_REGION_CREDITS 0x2Cu
#define CHA_REGION_DROP_STALE 0x30u
#define CHA_REGION_DROP_ISOLATED 0x34u
#define CHA_REGION_DROP_CREDIT 0x38u
#define CHA_REGION_CREDIT_COUNT 0x3Cu

/* CONFIG fields */
#define CHA_CONFIG_REGIONS_SHIFT 0u
#define CHA_CONFIG_REGIONS_MASK 0x0000000Fu
#define CHA_CONFIG_TRACKERS_SHIFT 4u
#define CHA_CONFIG_TRACKERS_MASK 0x00000FF0u
#define CHA_CONFIG_VICTIMS_SHIFT 12u
#define CHA_CONFIG_VICTIMS_MASK 0x000FF000u

/* TIMEOUT and WALK_LIMIT fields */
#define CHA_TIMEOUT_MASK 0x00FFFFFFu
#define CHA_TIMEOUT_RESET 4096u
#define CHA_WALK_LIMIT_MASK 0x0000001Fu
#define CHA_WALK_LIMIT_RESET 16u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define CHA_IRQ_QUIESCE_DONE(region) (1u << (0u + (uint32_t)(region)))
#define CHA_IRQ_REGION_FAILED(region) (1u << (4u + (uint32_t)(region)))
#define CHA_IRQ_SCRUB_DONE(region) (1u << (8u + (uint32_t)(region)))
#define CHA_IRQ_ERROR_LOGGED (1u << 16)
#define CHA_IRQ_LOG_OVERFLOW (1u << 17)
#define CHA_IRQ_MEMORY_ERROR (1u << 18)
#define CHA_IRQ_ALL 0x00070FFFu

/* ERRLOG_STATUS fields */
#define CHA_ERRLOG_COUNT_SHIFT 0u
#define CHA_ERRLOG_COUNT_MASK 0x000000FFu
#define CHA_ERRLOG_OVERFLOW_SHIFT 16u
#define CHA_ERRLOG_OVERFLOW_MASK 0xFFFF0000u
#define CHA_ERRLOG_DEPTH 16u

/* ERRLOG_INFO fields */
#define CHA_ERRLOG_CODE_SHIFT 0u
#define CHA_ERRLOG_CODE_MASK 0x0000000Fu
#define CHA_ERRLOG_PORT_SHIFT 4u
#define CHA_ERRLOG_PORT_MASK 0x00000070u
#define CHA_ERRLOG_TXN_ID_SHIFT 16u
#define CHA_ERRLOG_TXN_ID_MASK 0x00FF0000u
#define CHA_ERRLOG_VALID (1u << 31)
#define CHA_ERRLOG_ADDR_HI_MASK 0x0000FFFFu

/* Error codes */
#define CHA_ERR_NONE 0x0u
#define CHA_ERR_WINDOW 0x1u
#define CHA_ERR_INSTANCE 0x2u
#define CHA_ERR_OPCODE 0x3u
#define CHA_ERR_STALE_EPOCH 0x4u
#define CHA_ERR_ISOLATED 0x5u
#define CHA_ERR_UNEXP_RSP 0x6u
#define CHA_ERR_UNEXP_DATA 0x7u
#define CHA_ERR_MEM_RRESP 0x8u
#define CHA_ERR_MEM_BRESP 0x9u
#define CHA_ERR_MEM_POISON 0xAu
#define CHA_ERR_TIMEOUT 0xBu
#define CHA_ERR_NO_CREDIT 0xCu

/* Port numbers in error records */
#define CHA_PORT_REGION(region) ((uint32_t)(region))
#define CHA_PORT_HOST CHA_NUM_REGIONS

/* Region STATE fields */
#define CHA_STATE_SHIFT 0u
#define CHA_STATE_MASK 0x00000003u
#define CHA_EPOCH_SHIFT 4u
#define CHA_EPOCH_MASK 0x00000030u
#define CHA_STATE_ISOLATED 0u
#define CHA_STATE_ACTIVE 1u
#define CHA_STATE_QUIESCING 2u
#define CHA_STATE_FAILED 3u

/* Region CMD bits */
#define CHA_CMD_QUIESCE (1u << 0)
#define CHA_CMD_ENABLE (1u << 1)

/* CREDIT_COUNT field */
#define CHA_CREDIT_COUNT_MASK 0x0000000Fu

/* Window registers hold line addresses: bits [5:0] of the LO words read as zero */
#define CHA_WIN_LO_MASK 0xFFFFFFC0u
#define CHA_WIN_HI_MASK 0x0000FFFFu
#define CHA_WIN_ENABLE_WIN0 (1u << 0)
#define CHA_WIN_ENABLE_WIN1 (1u << 1)

/* Register access through a mapped base address */
static inline uint32_t cha_read(volatile uint32_t *base, uint32_t offset)
{
    return base[offset / 4u];
}

static inline void cha_write(volatile uint32_t *base, uint32_t offset, uint32_t value)
{
    base[offset / 4u] = value;
}

#endif /* CHA_REGS_H */
