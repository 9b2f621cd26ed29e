/* Fennimore-MLSE register map */
#ifndef FM_MLSE_REGS_H
#define FM_MLSE_REGS_H

#include <stdint.h>

/* Identification and builds */
#define FM_ID_VALUE 0x464D4C01u
#define FM_LARGE_CONTEXTS 64u
#define FM_SMALL_CONTEXTS 8u
#define FM_LARGE_POOL_ROWS 512u
#define FM_SMALL_POOL_ROWS 128u
#define FM_LARGE_RLS_POOL_ROWS 256u
#define FM_LARGE_TABLE_ENTRIES 256u
#define FM_SMALL_TABLE_ENTRIES 64u
#define FM_LARGE_TAPS 8u
#define FM_SMALL_TAPS 4u
#define FM_LARGE_FF_TAPS 16u
#define FM_SMALL_FF_TAPS 8u
#define FM_TIMING_BEATS 2u
#define FM_STATUS_BEATS(taps) (3u + (taps))
#define FM_STATUS_BEATS_FF(taps, ff_taps) (FM_STATUS_BEATS(taps) + (ff_taps))
#define FM_STATUS_BEATS_TIMING(taps) (FM_STATUS_BEATS(taps) + FM_TIMING_BEATS)

/* Global registers */
#define FM_REG_ID 0x000u
#define FM_REG_BUILD0 0x004u
#define FM_REG_BUILD1 0x008u
#define FM_REG_GLB_ERR 0x00Cu
#define FM_REG_GLB_IRQ_EN 0x010u
#define FM_REG_DROP_COUNT 0x014u

/* Context blocks */
#define FM_CTX_BASE 0x1000u
#define FM_CTX_STRIDE 0x400u
#define FM_CTX_ADDR(ctx, offset) (FM_CTX_BASE + (uint32_t)(ctx) * FM_CTX_STRIDE + (offset))

#define FM_CTX_CTRL 0x000u
#define FM_CTX_STATUS 0x004u
#define FM_CTX_ERR 0x008u
#define FM_CTX_TRELLIS 0x010u
#define FM_CTX_EST 0x014u
#define FM_CTX_MU 0x018u
#define FM_CTX_PHASE 0x01Cu
#define FM_CTX_FF 0x020u
#define FM_CTX_BURST 0x024u
#define FM_CTX_OUTPUT 0x028u
#define FM_CTX_POOL 0x02Cu
#define FM_CTX_INIT_PHASE 0x030u
#define FM_CTX_INIT_FREQ 0x034u
#define FM_CTX_TIMING 0x038u
#define FM_CTX_TIMING_GAIN 0x03Cu
#define FM_CTX_INIT_TAP(i) (0x040u + 4u * (i))
#define FM_CTX_INIT_EPOCH 0x060u
#define FM_CTX_INIT_DRIFT 0x064u
#define FM_CTX_KNOWN(word) (0x080u + 4u * (word))
#define FM_CTX_FF_INIT_TAP(i) (0x0C0u + 4u * (i))
#define FM_CTX_SUBSET(word) (0x100u + 4u * (word))
#define FM_CTX_BURSTS 0x200u
#define FM_CTX_SYMBOLS 0x204u
#define FM_CTX_DROPPED 0x208u
#define FM_CTX_SATURATION 0x20Cu
#define FM_CTX_LAST_METRIC 0x210u
#define FM_CTX_LAST_FLAGS 0x214u
#define FM_CTX_SAVED_PHASE 0x280u
#define FM_CTX_SAVED_FREQ 0x284u
#define FM_CTX_SAVED_TAP(i) (0x288u + 4u * (i))
#define FM_CTX_SAVED_FF 0x2A8u
#define FM_CTX_SAVED_EPOCH 0x2ACu
#define FM_CTX_SAVED_DRIFT 0x2B0u
#define FM_CTX_SAVED_TIMING 0x2B4u
#define FM_CTX_SAVED_ANTENNAS 0x2B8u
#define FM_CTX_SAVED_FF_TAP(i) (0x2C0u + 4u * (i))

#define FM_KNOWN_WORDS 10u
#define FM_KNOWN_TAIL_FIRST 64u
#define FM_LABELS_PER_WORD 8u
#define FM_LABEL_SHIFT(entry) (4u * ((entry) % FM_LABELS_PER_WORD))
#define FM_LABEL_MASK 0xFu

/* Field helpers */
#define FM_FIELD(name, value) (((uint32_t)(value) << name##_SHIFT) & name##_MASK)
#define FM_FIELD_GET(name, reg) (((uint32_t)(reg) & name##_MASK) >> name##_SHIFT)

/* BUILD0 */
#define FM_BUILD0_STATES_SHIFT 0u
#define FM_BUILD0_STATES_MASK 0x0000FFFFu
#define FM_BUILD0_CONTEXTS_SHIFT 16u
#define FM_BUILD0_CONTEXTS_MASK 0x00FF0000u
#define FM_BUILD0_LANES_SHIFT 24u
#define FM_BUILD0_LANES_MASK 0xFF000000u

/* BUILD1 */
#define FM_BUILD1_TAPS_SHIFT 0u
#define FM_BUILD1_TAPS_MASK 0x0000000Fu
#define FM_BUILD1_FF_TAPS_SHIFT 4u
#define FM_BUILD1_FF_TAPS_MASK 0x000001F0u
#define FM_BUILD1_M_MAX_SHIFT 16u
#define FM_BUILD1_M_MAX_MASK 0x001F0000u
#define FM_BUILD1_RLS_SHIFT 24u
#define FM_BUILD1_RLS_MASK 0x01000000u
#define FM_BUILD1_TIMING_SHIFT 25u
#define FM_BUILD1_TIMING_MASK 0x02000000u
#define FM_BUILD1_TWO_ANTENNAS_SHIFT 26u
#define FM_BUILD1_TWO_ANTENNAS_MASK 0x04000000u

/* GLB_ERR and GLB_IRQ_EN */
#define FM_GLB_COMMIT_REFUSED (1u << 0)
#define FM_GLB_BEAT_DROPPED (1u << 1)
#define FM_GLB_BURST_ERROR (1u << 2)
#define FM_GLB_ABORT (1u << 3)
#define FM_GLB_SATURATION (1u << 4)
#define FM_GLB_FROZEN_WRITE (1u << 5)

/* CTRL */
#define FM_CTRL_ENABLE (1u << 0)
#define FM_CTRL_RESET (1u << 1)
#define FM_CTRL_COMMIT (1u << 2)

/* STATUS */
#define FM_STATUS_FROZEN (1u << 0)
#define FM_STATUS_ACTIVE (1u << 1)
#define FM_STATUS_IN_BURST (1u << 2)
#define FM_STATUS_CHECK_BUSY (1u << 3)
#define FM_STATUS_REASONS_SHIFT 8u
#define FM_STATUS_REASONS_MASK 0x0003FF00u
#define FM_REASON_TRELLIS (1u << 8)
#define FM_REASON_TAPS (1u << 9)
#define FM_REASON_ESTIMATOR (1u << 10)
#define FM_REASON_FILTER (1u << 11)
#define FM_REASON_BURST (1u << 12)
#define FM_REASON_TABLE (1u << 13)
#define FM_REASON_POOL (1u << 14)
#define FM_REASON_FEATURE (1u << 15)
#define FM_REASON_TIMING (1u << 16)
#define FM_REASON_ANTENNAS (1u << 17)

/* ERR */
#define FM_ERR_REFUSED (1u << 0)
#define FM_ERR_FROZEN_WRITE (1u << 1)
#define FM_ERR_SHORT (1u << 2)
#define FM_ERR_ODD (1u << 3)
#define FM_ERR_ABORTED (1u << 4)
#define FM_ERR_SATURATION (1u << 5)
#define FM_ERR_DROPPED (1u << 6)

/* TRELLIS */
#define FM_TRELLIS_M_LOG_SHIFT 0u
#define FM_TRELLIS_M_LOG_MASK 0x00000007u
#define FM_TRELLIS_N_SHIFT 4u
#define FM_TRELLIS_N_MASK 0x000000F0u
#define FM_TRELLIS_K_SHIFT 8u
#define FM_TRELLIS_K_MASK 0x00000700u
#define FM_TRELLIS_Z_SHIFT 12u
#define FM_TRELLIS_Z_MASK 0x00007000u
#define FM_TRELLIS_NU_SHIFT 16u
#define FM_TRELLIS_NU_MASK 0x000F0000u
#define FM_TRELLIS_L_SHIFT 20u
#define FM_TRELLIS_L_MASK 0x00700000u
#define FM_TRELLIS_INIT_STATE_SHIFT 24u
#define FM_TRELLIS_INIT_STATE_MASK 0xFF000000u

/* EST */
#define FM_EST_KIND_SHIFT 0u
#define FM_EST_KIND_MASK 0x00000003u
#define FM_EST_FIXED 0u
#define FM_EST_LMS 1u
#define FM_EST_RLS 2u
#define FM_EST_BM_SHIFT_SHIFT 4u
#define FM_EST_BM_SHIFT_MASK 0x000000F0u
#define FM_EST_BLIND_SHIFT 8u
#define FM_EST_BLIND_MASK 0x00000100u
#define FM_EST_FROM_SAVED_SHIFT 9u
#define FM_EST_FROM_SAVED_MASK 0x00000200u
#define FM_EST_TWO_ANTENNAS_SHIFT 10u
#define FM_EST_TWO_ANTENNAS_MASK 0x00000400u
#define FM_EST_FORGET_SHIFT 16u
#define FM_EST_FORGET_MASK 0xFFFF0000u
#define FM_EST_FORGET_MIN 0xE000u
#define FM_EST_FORGET_MAX 0xFFC0u

/* MU */
#define FM_MU_MU_SHIFT 0u
#define FM_MU_MU_MASK 0x0000FFFFu
#define FM_MU_FF_MU_SHIFT 16u
#define FM_MU_FF_MU_MASK 0xFFFF0000u

/* PHASE */
#define FM_PHASE_G1_SHIFT 0u
#define FM_PHASE_G1_MASK 0x0000FFFFu
#define FM_PHASE_G2_SHIFT 16u
#define FM_PHASE_G2_MASK 0xFFFF0000u

/* FF */
#define FM_FF_MODE_SHIFT 0u
#define FM_FF_MODE_MASK 0x00000003u
#define FM_FF_BYPASS 0u
#define FM_FF_SURVIVOR 1u
#define FM_FF_SHARED 2u
#define FM_FF_TAPS_SHIFT 4u
#define FM_FF_TAPS_MASK 0x000001F0u
#define FM_FF_BASE_SHIFT 16u
#define FM_FF_BASE_MASK 0x003F0000u
#define FM_FF_INIT_SHIFT 24u
#define FM_FF_INIT_MASK 0x01000000u

/* BURST */
#define FM_BURST_PRE_LEN_SHIFT 0u
#define FM_BURST_PRE_LEN_MASK 0x0000007Fu
#define FM_BURST_TAIL_LEN_SHIFT 8u
#define FM_BURST_TAIL_LEN_MASK 0x00001F00u
#define FM_BURST_TB_DEPTH_SHIFT 16u
#define FM_BURST_TB_DEPTH_MASK 0x007F0000u
#define FM_BURST_SOVA_WIN_SHIFT 24u
#define FM_BURST_SOVA_WIN_MASK 0x7F000000u

/* OUTPUT */
#define FM_OUTPUT_LOCK_THR_SHIFT 0u
#define FM_OUTPUT_LOCK_THR_MASK 0x00000FFFu
#define FM_OUTPUT_LLR_SHIFT_SHIFT 16u
#define FM_OUTPUT_LLR_SHIFT_MASK 0x00070000u

/* POOL */
#define FM_POOL_SLOT_BASE_SHIFT 0u
#define FM_POOL_SLOT_BASE_MASK 0x000001FFu
#define FM_POOL_RLS_BASE_SHIFT 16u
#define FM_POOL_RLS_BASE_MASK 0x00FF0000u

/* INIT_PHASE, INIT_FREQ, SAVED_PHASE and SAVED_FREQ */
#define FM_ANGLE_SHIFT 0u
#define FM_ANGLE_MASK 0x00FFFFFFu

/* TIMING and TIMING_GAIN */
#define FM_TIMING_ENABLE (1u << 0)
#define FM_TIMING_GAIN_G1_SHIFT 0u
#define FM_TIMING_GAIN_G1_MASK 0x0000FFFFu
#define FM_TIMING_GAIN_G2_SHIFT 16u
#define FM_TIMING_GAIN_G2_MASK 0xFFFF0000u

/* INIT_EPOCH, INIT_DRIFT, SAVED_EPOCH and SAVED_DRIFT: signed, 22 fraction bits of a T/2 sample */
#define FM_EPOCH_SHIFT 0u
#define FM_EPOCH_MASK 0x00FFFFFFu
#define FM_EPOCH_FRAC 22u

/* SAVED_FF, SAVED_TIMING and SAVED_ANTENNAS */
#define FM_SAVED_FF_VALID (1u << 0)
#define FM_SAVED_TIMING_VALID (1u << 0)
#define FM_SAVED_TWO_ANTENNAS (1u << 0)

/* INIT_TAPS, SAVED_TAPS, FF_INIT_TAPS and SAVED_FF_TAPS */
#define FM_TAP_RE_SHIFT 0u
#define FM_TAP_RE_MASK 0x0000FFFFu
#define FM_TAP_IM_SHIFT 16u
#define FM_TAP_IM_MASK 0xFFFF0000u

/* LAST_FLAGS, bits 31:24 of status beat 0 */
#define FM_FLAGS_LOCK (1u << 0)
#define FM_FLAGS_SHORT (1u << 1)
#define FM_FLAGS_ODD (1u << 2)
#define FM_FLAGS_ABORTED (1u << 3)
#define FM_FLAGS_SATURATED (1u << 4)

/* Output stream, data beat */
#define FM_BEAT_LABEL_SHIFT 0u
#define FM_BEAT_LABEL_MASK 0x0000000Fu
#define FM_BEAT_LLR_SHIFT(bit) (4u + 6u * (bit))
#define FM_BEAT_LLR_MASK(bit) (0x3Fu << FM_BEAT_LLR_SHIFT(bit))

/* Output stream, status beat 0 */
#define FM_BEAT_METRIC_SHIFT 0u
#define FM_BEAT_METRIC_MASK 0x0003FFFFu
#define FM_BEAT_LOCK (1u << 24)
#define FM_BEAT_SHORT (1u << 25)
#define FM_BEAT_ODD (1u << 26)
#define FM_BEAT_ABORTED (1u << 27)
#define FM_BEAT_SATURATED (1u << 28)

/* Output stream, first timing beat (tau, then delta'), both sign-extended */
#define FM_BEAT_EPOCH_INDEX(taps) (3u + (taps))

#endif /* FM_MLSE_REGS_H */
