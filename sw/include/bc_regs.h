#ifndef BC_REGS_H
#define BC_REGS_H

#include <stdint.h>

/* organization, full size unless the build defines another */
#ifndef BC_NUM_CORES
#define BC_NUM_CORES 128u
#endif
#ifndef BC_FILES_PER_CORE
#define BC_FILES_PER_CORE 4u
#endif
#define BC_NUM_FILES (BC_NUM_CORES * BC_FILES_PER_CORE)
#ifndef BC_NUM_IDS
#define BC_NUM_IDS 1024u
#endif
#define BC_WORDS_PER_FILE (BC_NUM_IDS / 64u)
#ifndef BC_NUM_BANKS
#define BC_NUM_BANKS 8u
#endif
#define BC_PAGE_BYTES 0x1000u

/* doorbell port: one page per file */
#define BC_DB_PAGE(file) ((uint32_t)(file) * BC_PAGE_BYTES)
#define BC_DB_SET 0x000u

/* remote doorbell port: the same page per file */
#define BC_RD_PAGE(file) BC_DB_PAGE(file)
#define BC_RD_SET BC_DB_SET

/* register port: one page per slot */
#define BC_SLOT(core, slot) ((uint32_t)(core) * BC_FILES_PER_CORE + (uint32_t)(slot))
#define BC_RG_PAGE(slot) ((uint32_t)(slot) * BC_PAGE_BYTES)
#define BC_RG_CLAIM 0x000u
#define BC_RG_TOP 0x008u
#define BC_RG_THRESHOLD 0x010u
#define BC_THRESHOLD_MASK 0x3FFu
#define BC_RG_DELIVER 0x018u
#define BC_RG_SET_PEND 0x020u
#define BC_RG_CLEAR_PEND 0x028u
#define BC_RG_SET_EN 0x030u
#define BC_RG_CLEAR_EN 0x038u
#define BC_RG_COMPLETE 0x040u
#define BC_RG_PENDING(word) (0x100u + 8u * (uint32_t)(word))
#define BC_RG_ENABLE(word) (0x180u + 8u * (uint32_t)(word))
#define BC_RG_TAKE(word) (0x200u + 8u * (uint32_t)(word))
#define BC_RG_RESTORE(word) (0x280u + 8u * (uint32_t)(word))

/* claim and top result, also the completion value */
#define BC_CLAIM_ID(value) ((uint32_t)(value) & 0x3FFu)
#define BC_CLAIM_FILE(value) (((uint32_t)(value) >> 16) & 0x1FFu)
#define BC_CLAIM_VALUE(file, id) ((((uint32_t)(file) & 0x1FFu) << 16) | ((uint32_t)(id) & 0x3FFu))

#define BC_DELIVER_ENABLE 0x1u

/* configuration port */
#define BC_CFG_ID 0x000u
#define BC_CFG_ID_VALUE 0x42430100u
#define BC_CFG_STATUS 0x004u
#define BC_STATUS_INIT_DONE 0x1u
#define BC_STATUS_SWAP_BUSY 0x2u
#define BC_STATUS_REMOTE_BUSY 0x4u
#define BC_CFG_ERR_CTRL 0x010u
#define BC_ERR_CTRL_UE_IRQ 0x1u
#define BC_ERR_CTRL_THROTTLE_IRQ 0x2u
#define BC_CFG_ERR_STATUS 0x014u
#define BC_ERR_STATUS_CE 0x1u
#define BC_ERR_STATUS_UE 0x2u
#define BC_CFG_ERR_LOC 0x018u
#define BC_ERR_LOC_ROW(value) ((uint32_t)(value) & 0x3FFu)
#define BC_ERR_LOC_BANK(value) (((uint32_t)(value) >> 10) & 0x7u)
#define BC_ERR_LOC_ENABLE_WORD 0x2000u
#define BC_ERR_LOC_DOUBLE 0x4000u
#define BC_ERR_LOC_VALID 0x80000000u
#define BC_ERR_LOC_VALUE(row, bank) ((((uint32_t)(bank) & 0x7u) << 10) | ((uint32_t)(row) & 0x3FFu))
#define BC_CFG_ERR_CE_COUNT 0x01Cu
#define BC_CFG_ERR_UE_COUNT 0x020u
#define BC_CFG_INJECT 0x024u
#define BC_INJECT_VALUE(bank, first, second, two)                                \
  (0x80000000u | ((two) ? 0x01000000u : 0u) | (((uint32_t)(bank) & 0x7u) << 16) | \
   (((uint32_t)(second) & 0xFFu) << 8) | ((uint32_t)(first) & 0xFFu))
#define BC_INJECT_FIRST(value) ((uint32_t)(value) & 0xFFu)
#define BC_INJECT_SECOND(value) (((uint32_t)(value) >> 8) & 0xFFu)
#define BC_INJECT_BANK(value) (((uint32_t)(value) >> 16) & 0x7u)
#define BC_INJECT_TWO 0x01000000u
#define BC_INJECT_ARMED 0x80000000u
#define BC_CFG_DB_DROP_COUNT 0x030u
#define BC_CFG_DB_ERR_COUNT 0x034u
#define BC_CFG_REG_ERR_COUNT 0x038u
#define BC_CFG_WIRED_DROP_COUNT 0x03Cu
#define BC_CFG_BANK_IDLE 0x040u
#define BC_BANK_IDLE_MASK 0xFFu
#define BC_BANK_IDLE_RESET 32u
#define BC_CFG_BANK_STATUS 0x044u
#define BC_CFG_SRAM_READS 0x048u
#define BC_CFG_SRAM_WRITES 0x04Cu
#define BC_CFG_MOD_PRESCALE 0x050u
#define BC_MOD_PRESCALE_MASK 0xFFFFu
#define BC_CFG_REMOTE_DROP_COUNT 0x054u
#define BC_CFG_REMOTE_ERR_COUNT 0x058u
#define BC_CFG_RATE_PRESCALE 0x05Cu
#define BC_RATE_PRESCALE_MASK 0xFFFFu

/* remote access, bit i of register j is file 32 j + i */
#define BC_REMOTE_EN_REGS 16u
#define BC_CFG_REMOTE_EN(reg) (0x080u + 4u * (uint32_t)(reg))
#define BC_REMOTE_EN_REG(file) ((uint32_t)(file) / 32u)
#define BC_REMOTE_EN_BIT(file) (1u << ((uint32_t)(file) % 32u))

/* moderation, one register per file */
#define BC_CFG_MODERATION(file) (0x1000u + 4u * (uint32_t)(file))
#define BC_MOD_URGENCY(value) ((uint32_t)(value) & 0x3FFu)
#define BC_MOD_COUNT(value) (((uint32_t)(value) >> 12) & 0xFu)
#define BC_MOD_TIMER(value) (((uint32_t)(value) >> 16) & 0xFFFu)
#define BC_MOD_VALUE(urgency, count, timer)                                      \
  (((uint32_t)(urgency) & 0x3FFu) | (((uint32_t)(count) & 0xFu) << 12) |        \
   (((uint32_t)(timer) & 0xFFFu) << 16))

/* guest file swap */
#define BC_CFG_SLOT_FILE(slot) (0x2000u + 4u * (uint32_t)(slot))
#define BC_SLOT_FILE(value) ((uint32_t)(value) & 0x1FFu)
#define BC_CFG_SWAP 0x2800u
#define BC_SWAP_VALUE(first, second) \
  (((uint32_t)(first) & 0x1FFu) | (((uint32_t)(second) & 0x1FFu) << 16))
#define BC_SWAP_FIRST(value) ((uint32_t)(value) & 0x1FFu)
#define BC_SWAP_SECOND(value) (((uint32_t)(value) >> 16) & 0x1FFu)
#define BC_SWAP_BUSY 0x80000000u

/* steering core sets, bit i of word j is core 32 j + i */
#ifndef BC_NUM_CORE_SETS
#define BC_NUM_CORE_SETS 16u
#endif
#define BC_CORE_SET_WORDS 4u
#define BC_CFG_CORE_SET(set, word) (0x3000u + 16u * (uint32_t)(set) + 4u * (uint32_t)(word))

/* wired source routes */
#ifndef BC_NUM_WIRED
#define BC_NUM_WIRED 256u
#endif
#define BC_CFG_ROUTE(source) (0x4000u + 4u * (uint32_t)(source))
#define BC_ROUTE_ENABLE 0x1u
#define BC_ROUTE_LEVEL 0x2u
#define BC_ROUTE_INVERT 0x4u
#define BC_ROUTE_STEER 0x8u
#define BC_ROUTE_IDENTITY(id) (((uint32_t)(id) & 0x3FFu) << 4)
#define BC_ROUTE_FILE(file) (((uint32_t)(file) & 0x1FFu) << 16)
#define BC_ROUTE_CORE_SET(set) (((uint32_t)(set) & 0xFu) << 16)
#define BC_ROUTE_SLOT(slot) (((uint32_t)(slot) & 0x3u) << 20)

/* doorbell rate limiters, one window for each doorbell port */
#define BC_NUM_LIMITERS 32u
#define BC_DEVICE_ID_MASK 0xFFFFu
#define BC_DB_LIMIT_BASE 0x5000u
#define BC_RD_LIMIT_BASE 0x5400u
#define BC_LIMIT_MATCH(base, limiter) ((uint32_t)(base) + 0x000u + 4u * (uint32_t)(limiter))
#define BC_LIMIT_CFG(base, limiter) ((uint32_t)(base) + 0x080u + 4u * (uint32_t)(limiter))
#define BC_LIMIT_TOKENS(base, limiter) ((uint32_t)(base) + 0x100u + 4u * (uint32_t)(limiter))
#define BC_LIMIT_THROTTLED(base) ((uint32_t)(base) + 0x180u)
#define BC_LIMIT_THROTTLE_COUNT(base) ((uint32_t)(base) + 0x184u)
#define BC_LIMIT_MATCH_VALUE(value, mask) \
  (((uint32_t)(value) & 0xFFFFu) | (((uint32_t)(mask) & 0xFFFFu) << 16))
#define BC_LIMIT_ENABLE 0x1u
#define BC_LIMIT_RATE(rate) (((uint32_t)(rate) & 0xFFu) << 8)
#define BC_LIMIT_BURST(burst) (((uint32_t)(burst) & 0x3FFu) << 16)
#define BC_LIMIT_TOKENS_MASK 0x3FFu

#endif
