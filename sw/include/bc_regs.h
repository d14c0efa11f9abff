#ifndef BC_REGS_H
#define BC_REGS_H

#include <stdint.h>

/* organization */
#define BC_NUM_CORES 128u
#define BC_FILES_PER_CORE 4u
#define BC_NUM_FILES (BC_NUM_CORES * BC_FILES_PER_CORE)
#define BC_NUM_IDS 1024u
#define BC_WORDS_PER_FILE (BC_NUM_IDS / 64u)
#define BC_PAGE_BYTES 0x1000u

/* doorbell port: one page per file */
#define BC_DB_PAGE(file) ((uint32_t)(file) * BC_PAGE_BYTES)
#define BC_DB_SET 0x000u

/* register port: one page per slot */
#define BC_SLOT(core, slot) ((uint32_t)(core) * BC_FILES_PER_CORE + (uint32_t)(slot))
#define BC_RG_PAGE(slot) ((uint32_t)(slot) * BC_PAGE_BYTES)
#define BC_RG_CLAIM 0x000u
#define BC_RG_TOP 0x008u
#define BC_RG_THRESHOLD 0x010u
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
#define BC_CFG_ERR_CTRL 0x010u
#define BC_ERR_CTRL_UE_IRQ 0x1u
#define BC_CFG_ERR_STATUS 0x014u
#define BC_ERR_STATUS_CE 0x1u
#define BC_ERR_STATUS_UE 0x2u
#define BC_CFG_ERR_LOC 0x018u
#define BC_ERR_LOC_ROW(value) ((uint32_t)(value) & 0x3FFu)
#define BC_ERR_LOC_BANK(value) (((uint32_t)(value) >> 10) & 0x7u)
#define BC_ERR_LOC_ENABLE_WORD 0x2000u
#define BC_ERR_LOC_DOUBLE 0x4000u
#define BC_ERR_LOC_VALID 0x80000000u
#define BC_CFG_ERR_CE_COUNT 0x01Cu
#define BC_CFG_ERR_UE_COUNT 0x020u
#define BC_CFG_INJECT 0x024u
#define BC_INJECT_VALUE(bank, first, second, two)                                \
  (0x80000000u | ((two) ? 0x01000000u : 0u) | (((uint32_t)(bank) & 0x7u) << 16) | \
   (((uint32_t)(second) & 0xFFu) << 8) | ((uint32_t)(first) & 0xFFu))
#define BC_CFG_DB_DROP_COUNT 0x030u
#define BC_CFG_DB_ERR_COUNT 0x034u
#define BC_CFG_REG_ERR_COUNT 0x038u
#define BC_CFG_BANK_IDLE 0x040u
#define BC_CFG_BANK_STATUS 0x044u
#define BC_CFG_SRAM_READS 0x048u
#define BC_CFG_SRAM_WRITES 0x04Cu

#endif
