/* Bluefish-MCD register map */

#ifndef BMCD_REGS_H
#define BMCD_REGS_H

#include <stdint.h>

/* Address map */
#define BMCD_PHASE_BASE 0x1000u
#define BMCD_COEF_BASE 0x2000u
#define BMCD_PLAN_BASE 0x4000u
#define BMCD_TERM_BASE 0x8000u

#define BMCD_PHASE_WORDS 64u
#define BMCD_COEF_WORDS 512u
#define BMCD_PLAN_WORDS 2048u
#define BMCD_TERM_WORDS 4096u

#define BMCD_PHASE(slot) (BMCD_PHASE_BASE + 4u * (slot))
#define BMCD_COEF(n) (BMCD_COEF_BASE + 4u * (n))
#define BMCD_PLAN(ts, slot) (BMCD_PLAN_BASE + 4u * (64u * (ts) + (slot)))
#define BMCD_TERM(terminal) (BMCD_TERM_BASE + 4u * (terminal))

/* Block registers */
#define BMCD_ID 0x000u
#define BMCD_BUILD 0x004u
#define BMCD_FRAME_CFG 0x008u
#define BMCD_FRAME_ACTIVE 0x00Cu
#define BMCD_PLAN_COMMIT 0x010u
#define BMCD_PLAN_STATUS 0x014u
#define BMCD_TIME_STATUS 0x018u
#define BMCD_INT_STATUS 0x020u
#define BMCD_INT_ENABLE 0x024u
#define BMCD_ECC_INJECT 0x028u
#define BMCD_SCRUB_PERIOD 0x080u
#define BMCD_MEM_STATUS 0x084u
#define BMCD_COEF_ERROR_ROW 0x088u
#define BMCD_PLAN_ERROR_ADDRESS 0x08Cu
#define BMCD_TERM_ERROR_ADDRESS 0x090u

#define BMCD_ID_VALUE 0x424D4344u
#define BMCD_BUILD_A (1u << 0)
#define BMCD_BUILD_VERSION_SHIFT 8
#define BMCD_BUILD_VERSION_MASK (0xFFu << 8)

/* FRAME_CFG and FRAME_ACTIVE */
#define BMCD_FRAME_N_TS_SHIFT 0
#define BMCD_FRAME_N_TS_MASK (0x3Fu << 0)
#define BMCD_FRAME_L_TS_SHIFT 16
#define BMCD_FRAME_L_TS_MASK (0x3FFu << 16)
#define BMCD_N_TS_MAX 32u
#define BMCD_L_TS_MIN 19u
#define BMCD_FRAME_CFG_RESET 0x00400010u

/* PLAN_COMMIT */
#define BMCD_PLAN_COMMIT_GO (1u << 0)

/* PLAN_STATUS */
#define BMCD_PLAN_PENDING (1u << 0)
#define BMCD_PLAN_PASSED (1u << 1)
#define BMCD_PLAN_LOCKED (1u << 2)
#define BMCD_PLAN_TAKEN (1u << 3)
#define BMCD_PLAN_ACTIVE_BANK (1u << 4)
#define BMCD_PLAN_ERASING (1u << 5)
#define BMCD_PLAN_REJECT_CAUSE_SHIFT 8
#define BMCD_PLAN_REJECT_CAUSE_MASK (0x1Fu << 8)
#define BMCD_PLAN_REJECT_ENTRY_SHIFT 16
#define BMCD_PLAN_REJECT_ENTRY_MASK (0x7FFu << 16)

/* Reject causes, in REJECT_CAUSE */
#define BMCD_REJECT_MALFORMED (1u << 0)
#define BMCD_REJECT_UNCORRECTABLE (1u << 1)
#define BMCD_REJECT_OVERLOAD (1u << 2)
#define BMCD_REJECT_RATE_GUARD (1u << 3)
#define BMCD_REJECT_GAP (1u << 4)

/* TIME_STATUS */
#define BMCD_TIME_LOCKED (1u << 0)
#define BMCD_TIME_MISSED (1u << 1)
#define BMCD_TIME_FRAME_SHIFT 8
#define BMCD_TIME_FRAME_MASK (0xFFu << 8)
#define BMCD_TIME_TS_SHIFT 16
#define BMCD_TIME_TS_MASK (0x1Fu << 16)

/* INT_STATUS and INT_ENABLE */
#define BMCD_INT_COMMIT_DONE (1u << 0)
#define BMCD_INT_COMMIT_REJECTED (1u << 1)
#define BMCD_INT_STROBE_MISSING (1u << 2)
#define BMCD_INT_STROBE_EARLY (1u << 3)
#define BMCD_INT_STROBE_LATE (1u << 4)
#define BMCD_INT_PLAN_UNCORRECTABLE (1u << 5)
#define BMCD_INT_COEF_UNCORRECTABLE (1u << 6)
#define BMCD_INT_TERM_UNCORRECTABLE (1u << 7)
#define BMCD_INT_ECC_CORRECTED (1u << 8)
#define BMCD_INT_SWEEP_DONE (1u << 9)

/* ECC_INJECT */
#define BMCD_ECC_FLIP_BIT0 (1u << 0)
#define BMCD_ECC_FLIP_BIT1 (1u << 1)

/* MEM_STATUS and capture registers */
#define BMCD_MEM_SWEEP (1u << 0)
#define BMCD_COEF_ERROR_ROW_MASK (0x1Fu << 0)
#define BMCD_COEF_ERROR_WORD_SHIFT 8
#define BMCD_COEF_ERROR_WORD_MASK (0x3u << 8)
#define BMCD_PLAN_ERROR_ENTRY_MASK (0x7FFu << 0)
#define BMCD_PLAN_ERROR_BANK (1u << 11)
#define BMCD_TERM_ERROR_MASK (0xFFFu << 0)

/* Event counters, cleared by any write */
#define BMCD_CNT_STROBE_MISSING 0x040u
#define BMCD_CNT_STROBE_EARLY 0x044u
#define BMCD_CNT_STROBE_LATE 0x048u
#define BMCD_CNT_COMMIT_DONE 0x04Cu
#define BMCD_CNT_COMMIT_REJECTED 0x050u
#define BMCD_CNT_DESCRIPTORS 0x054u
#define BMCD_CNT_RELOCK_ERASURES 0x058u
#define BMCD_CNT_PLAN_CORRECTED 0x05Cu
#define BMCD_CNT_PLAN_UNCORRECTABLE 0x060u
#define BMCD_CNT_COEF_CORRECTED 0x064u
#define BMCD_CNT_COEF_UNCORRECTABLE 0x068u
#define BMCD_CNT_TERM_CORRECTED 0x06Cu
#define BMCD_CNT_TERM_UNCORRECTABLE 0x070u

/* bmcd_in */
#define BMCD_IN_CFG 0x100u
#define BMCD_IN_GAIN 0x104u
#define BMCD_IN_SAT_THRESHOLD 0x108u
#define BMCD_IN_POWER 0x10Cu
#define BMCD_IN_SATURATED 0x110u
#define BMCD_OUT_SATURATED 0x114u
#define BMCD_BEAM_GAPS 0x118u
#define BMCD_POWER 0x11Cu
#define BMCD_PEAK 0x120u

#define BMCD_IN_DC_ENABLE (1u << 0)
#define BMCD_IN_DC_SHIFT_SHIFT 8
#define BMCD_IN_DC_SHIFT_MASK (0x1Fu << 8)
#define BMCD_IN_GAIN_UNITY 4096u
#define BMCD_IN_POWER_WINDOW_MASK (0x1Fu << 0)
#define BMCD_IN_POWER_RESTART (1u << 8)

/* Slot enables */
#define BMCD_SLOT_FORCE_ON_LO 0x200u
#define BMCD_SLOT_FORCE_ON_HI 0x204u
#define BMCD_SLOT_FORCE_OFF_LO 0x208u
#define BMCD_SLOT_FORCE_OFF_HI 0x20Cu
#define BMCD_SLOT_ENABLE_LO 0x210u
#define BMCD_SLOT_ENABLE_HI 0x214u

/* Plan entry */
#define BMCD_ENTRY_TYPE_SHIFT 0
#define BMCD_ENTRY_RATE_SHIFT 2
#define BMCD_ENTRY_MOD_SHIFT 4
#define BMCD_ENTRY_LENGTH_SHIFT 6
#define BMCD_ENTRY_TERMINAL_SHIFT 14

#define BMCD_TYPE_EMPTY 0u
#define BMCD_TYPE_DATA 1u
#define BMCD_TYPE_SYNC 2u
#define BMCD_TYPE_ACQ 3u
#define BMCD_RATE_4096 0u
#define BMCD_RATE_2048 1u
#define BMCD_RATE_1024 2u
#define BMCD_MOD_QPSK 0u
#define BMCD_MOD_8PSK 1u

/* Build one plan entry, length in symbols from 1 to 256 */
static inline uint32_t bmcd_plan_entry(uint32_t type, uint32_t rate, uint32_t modulation,
                                       uint32_t length, uint32_t terminal)
{
    return (type << BMCD_ENTRY_TYPE_SHIFT) | (rate << BMCD_ENTRY_RATE_SHIFT) |
           (modulation << BMCD_ENTRY_MOD_SHIFT) | ((length - 1u) << BMCD_ENTRY_LENGTH_SHIFT) |
           (terminal << BMCD_ENTRY_TERMINAL_SHIFT);
}

#endif
