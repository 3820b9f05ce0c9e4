#ifndef ERH_REGS_H
#define ERH_REGS_H

#include <stdint.h>

/* identification and control */
#define ERH_REG_ID 0x000u
#define ERH_REG_BUILD 0x004u
#define ERH_REG_CTRL 0x008u
#define ERH_REG_STATUS 0x00cu
#define ERH_REG_IRQ_STATUS 0x010u
#define ERH_REG_IRQ_ENABLE 0x014u
#define ERH_REG_PLAN_PROD 0x018u
#define ERH_REG_PLAN_CONS 0x01cu

/* front end */
#define ERH_REG_AGC_TARGET 0x020u
#define ERH_REG_AGC_CTRL 0x024u
#define ERH_REG_DC_CTRL 0x028u
#define ERH_REG_FLOOR_INIT 0x030u
#define ERH_REG_DET_K 0x034u
#define ERH_REG_FLOOR_CTRL 0x038u
#define ERH_REG_FLOOR_GATE 0x03cu
#define ERH_REG_DET_ENERGY 0x040u

/* demodulator and decoder */
#define ERH_REG_FADE_LEVEL 0x044u
#define ERH_REG_RING_RATIO 0x048u
#define ERH_REG_EXT_SCALE 0x04cu
#define ERH_REG_ITER_CAP 0x050u
#define ERH_REG_SYNC_TIMING 0x054u
#define ERH_REG_SYNC_PHASE 0x058u
#define ERH_REG_SNR_REF 0x068u

/* pilot blocks held before the frequency choice, four bits per modcod */
#define ERH_REG_FREQ_PILOTS0 0x060u
#define ERH_REG_FREQ_PILOTS1 0x064u
#define ERH_REG_FREQ_PILOTS(modcod) (0x060u + 4u * ((modcod) / 8u))
#define ERH_FREQ_PILOTS_SHIFT(modcod) (4u * ((modcod) % 8u))
#define ERH_FREQ_PILOTS_MASK 0xfu
#define ERH_FREQ_PILOTS_MAX 4u

/* tables */
#define ERH_REG_MODCOD_THRESH(modcod) (0x080u + 4u * (modcod))
#define ERH_REG_MARGIN_TABLE(index) (0x0c0u + 4u * (index))

/* counters, a write clears */
#define ERH_REG_CNT_OVERRUN 0x100u
#define ERH_REG_CNT_SATURATION 0x104u
#define ERH_REG_CNT_DETECTED 0x108u
#define ERH_REG_CNT_NOT_DETECTED 0x10cu
#define ERH_REG_CNT_DECODED 0x110u
#define ERH_REG_CNT_CRC_FAILED 0x114u
#define ERH_REG_CNT_TRUNCATED 0x118u
#define ERH_REG_CNT_DROPPED 0x11cu
#define ERH_REG_CNT_REJECTED 0x120u

/* live status */
#define ERH_REG_SAMPLE_TIME 0x140u
#define ERH_REG_FLOOR 0x144u
#define ERH_REG_AGC_GAIN 0x148u

/* plan entries */
#define ERH_PLAN_ENTRIES 64u
#define ERH_REG_PLAN_BASE 0x400u
#define ERH_REG_PLAN_START(slot) (ERH_REG_PLAN_BASE + 16u * (slot) + 0x0u)
#define ERH_REG_PLAN_APLEN(slot) (ERH_REG_PLAN_BASE + 16u * (slot) + 0x4u)
#define ERH_REG_PLAN_FORMAT(slot) (ERH_REG_PLAN_BASE + 16u * (slot) + 0x8u)
#define ERH_REG_PLAN_TERMINAL(slot) (ERH_REG_PLAN_BASE + 16u * (slot) + 0xcu)

/* field values */
#define ERH_ID_VALUE 0x45524844u

#define ERH_BUILD_ENGINES(value) ((value) & 0xffu)
#define ERH_BUILD_MAX_K(value) ((((value) >> 8) & 0xffu) * 64u)
#define ERH_BUILD_LLR_WIDTH(value) (((value) >> 16) & 0xfu)

#define ERH_CTRL_ENABLE (1u << 0)
#define ERH_CTRL_AGC_ENABLE (1u << 1)

#define ERH_FADE_LEVEL_LEVEL(value) ((value) & 0xffu)
#define ERH_FADE_LEVEL_PILOT(value) (((value) & 0xffu) << 8)
#define ERH_FADE_LEVEL_WINDOW_LEVEL(value) (((value) & 0xffu) << 16)
#define ERH_FADE_LEVEL_WINDOW(value) (((value) & 0x3fu) << 24)
#define ERH_FADE_LEVEL_RESET 0x18708040u

#define ERH_SNR_REF_AGE_FULL(value) ((value) & 0xfffu)
#define ERH_SNR_REF_AGE_SHIFT(value) (((value) & 0xfu) << 12)
#define ERH_SNR_REF_ENABLE (1u << 16)
#define ERH_SNR_REF_ERASE (1u << 17)
#define ERH_SNR_REF_NOISE_MARGIN(value) (((value) & 0x1fu) << 18)
#define ERH_SNR_REF_SIGNAL_MARGIN(value) (((value) & 0x1fu) << 23)

#define ERH_STATUS_BANK_STATE(value, bank) (((value) >> (2u * (bank))) & 0x3u)
#define ERH_STATUS_ARMED (1u << 8)
#define ERH_STATUS_DECODING (1u << 9)
#define ERH_STATUS_RING_EMPTY (1u << 10)
#define ERH_STATUS_PENDING(value) (((value) >> 16) & 0x7fu)

#define ERH_BANK_FREE 0u
#define ERH_BANK_FILLING 1u
#define ERH_BANK_FULL 2u
#define ERH_BANK_DECODING 3u

#define ERH_IRQ_REPORT (1u << 0)
#define ERH_IRQ_OVERRUN (1u << 1)
#define ERH_IRQ_DROPPED (1u << 2)
#define ERH_IRQ_REJECTED (1u << 3)
#define ERH_IRQ_CRC_FAILED (1u << 4)
#define ERH_IRQ_RING_EMPTY (1u << 5)

#define ERH_ITER_CAP(cap) ((uint32_t)(cap) & 0x1fu)
#define ERH_ITER_CAP_STOP_ENABLE (1u << 8)

#define ERH_AGC_CTRL(shift, gain_init) ((((uint32_t)(gain_init) & 0xfffu) << 16) | ((uint32_t)(shift) & 0xfu))

#define ERH_PLAN_INDEX_MASK 0x7fu
#define ERH_PLAN_FORMAT(kbits, modcod) ((((uint32_t)(modcod) & 0xfu) << 16) | ((uint32_t)(kbits) & 0xffffu))
#define ERH_APERTURE_MAX 2048u

/* outcomes and reject reasons in the report */
#define ERH_OUTCOME_DECODED 0u
#define ERH_OUTCOME_CRC_FAILED 1u
#define ERH_OUTCOME_NOT_DETECTED 2u
#define ERH_OUTCOME_TRUNCATED 3u
#define ERH_OUTCOME_DROPPED 4u
#define ERH_OUTCOME_REJECTED 5u

#define ERH_REASON_NONE 0u
#define ERH_REASON_MODCOD 1u
#define ERH_REASON_SIZE_UNLISTED 2u
#define ERH_REASON_SIZE_ABOVE_MAX 3u
#define ERH_REASON_APLEN_ZERO 4u
#define ERH_REASON_APLEN_LONG 5u
#define ERH_REASON_ORDER 6u
#define ERH_REASON_LATE 7u

/* report beats, as 64-bit words */
#define ERH_REPORT_BEATS 4u

#define ERH_RPT0_START(beat) ((uint32_t)((beat) & 0xffffffffu))
#define ERH_RPT0_APLEN(beat) ((uint32_t)(((beat) >> 32) & 0xffffu))
#define ERH_RPT0_TERMINAL(beat) ((uint32_t)(((beat) >> 48) & 0xffffu))

#define ERH_RPT1_KBITS(beat) ((uint32_t)((beat) & 0xffffu))
#define ERH_RPT1_MODCOD(beat) ((uint32_t)(((beat) >> 16) & 0xfu))
#define ERH_RPT1_SLOT(beat) ((uint32_t)(((beat) >> 20) & 0x3fu))
#define ERH_RPT1_OUTCOME(beat) ((uint32_t)(((beat) >> 26) & 0x7u))
#define ERH_RPT1_REASON(beat) ((uint32_t)(((beat) >> 29) & 0xfu))
#define ERH_RPT1_CRC_OK(beat) ((uint32_t)(((beat) >> 33) & 0x1u))
#define ERH_RPT1_FADE(beat) ((uint32_t)(((beat) >> 34) & 0x1u))
#define ERH_RPT1_ESN0_REF(beat) ((uint32_t)(((beat) >> 35) & 0x1u))
#define ERH_RPT1_ITERATIONS(beat) ((uint32_t)(((beat) >> 40) & 0xffu))
#define ERH_RPT1_ESN0(beat) ((int16_t)(((beat) >> 48) & 0xffffu))

#define ERH_RPT2_UW_TIME(beat) ((uint32_t)((beat) & 0xffffffffu))
#define ERH_RPT2_METRIC(beat) ((uint32_t)(((beat) >> 32) & 0xffffffffu))

#define ERH_RPT3_FREQ(beat) ((int16_t)((beat) & 0xffffu))
#define ERH_RPT3_TIMING(beat) ((int16_t)(((beat) >> 16) & 0xffffu))

#endif
