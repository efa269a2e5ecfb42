/* Dashoguz-PRML registers */

#ifndef DSG_REGS_H
#define DSG_REGS_H

#include <stdint.h>

/* Register offsets from the block's APB base */
#define DSG_ID               0x000u
#define DSG_BUILD            0x004u
#define DSG_CTRL             0x008u
#define DSG_ZONE_SEL         0x00Cu
#define DSG_ZONE_STATUS      0x010u
#define DSG_SM1              0x014u
#define DSG_SM2              0x018u
#define DSG_SM_LEN           0x01Cu
#define DSG_INT_STATUS       0x020u
#define DSG_INT_ENABLE       0x024u
#define DSG_LAST_STATUS      0x028u
#define DSG_RECORD_COUNT     0x02Cu
#define DSG_ERROR_COUNT      0x030u
#define DSG_OVERRUN_COUNT    0x034u
#define DSG_WR_STATUS        0x038u
#define DSG_WR_COUNT         0x03Cu
#define DSG_SRV_PRE          0x040u
#define DSG_SRV_SAM          0x044u
#define DSG_SRV_FIELDS       0x048u
#define DSG_SRV_BURST        0x04Cu
#define DSG_SRV_PHASE        0x050u
#define DSG_SRV_GAIN         0x054u
#define DSG_SRV_WEAK         0x058u
#define DSG_READERS          0x05Cu
#define DSG_LAST_READERS     0x060u
#define DSG_SRV_STATUS       0x080u
#define DSG_SRV_SAM_POS      0x084u
#define DSG_SRV_TRACK        0x088u
#define DSG_SRV_WEDGE        0x08Cu
#define DSG_SRV_BURST_A      0x090u
#define DSG_SRV_BURST_B      0x094u
#define DSG_SRV_BURST_C      0x098u
#define DSG_SRV_BURST_D      0x09Cu
#define DSG_SRV_AMP          0x0A0u
#define DSG_SRV_COUNT        0x0A4u
#define DSG_SRV_TEMPLATE     0x100u
#define DSG_SRV_STEP         0x180u
#define DSG_ZONE_TWO_TABLE   0x400u
#define DSG_ZONE_TABLE       0x800u

#define DSG_ID_VALUE         0x44534701u

/* Field access */
#define DSG_FIELD_GET(value, shift, width) \
  (((uint32_t)(value) >> (shift)) & ((1u << (width)) - 1u))
#define DSG_FIELD_PUT(value, shift, width) \
  (((uint32_t)(value) & ((1u << (width)) - 1u)) << (shift))

/* BUILD */
#define DSG_BUILD_LANES_SHIFT      0
#define DSG_BUILD_LANES_WIDTH      4
#define DSG_BUILD_TAPS_SHIFT       4
#define DSG_BUILD_TAPS_WIDTH       4
#define DSG_BUILD_SIGN_SIGN        (1u << 8)
#define DSG_BUILD_ENGINES_SHIFT    9
#define DSG_BUILD_ENGINES_WIDTH    5
#define DSG_BUILD_SLOTS_SHIFT      14
#define DSG_BUILD_SLOTS_WIDTH      3
#define DSG_BUILD_RESULTS_SHIFT    17
#define DSG_BUILD_RESULTS_WIDTH    5

/* CTRL */
#define DSG_CTRL_EQ_FREEZE         (1u << 0)
#define DSG_CTRL_LOOP_FREEZE       (1u << 1)
#define DSG_CTRL_TA_ENABLE         (1u << 2)

/* ZONE_SEL and ZONE_STATUS */
#define DSG_ZONES                  32u
#define DSG_ZONE_WORDS             16u
#define DSG_ZONE_TWO_WORDS         8u
#define DSG_ZONE_SEL_MASK          0x1Fu
#define DSG_ZONE_STATUS_ZONE_MASK  0x1Fu
#define DSG_ZONE_STATUS_VALID      (1u << 8)
#define DSG_ZONE_STATUS_BUSY       (1u << 9)
#define DSG_ZONE_STATUS_EPOCH_SHIFT 12
#define DSG_ZONE_STATUS_EPOCH_WIDTH 4

/* SM_LEN */
#define DSG_SM_LEN_MASK            0x3Fu
#define DSG_SM_LEN_MIN             16u
#define DSG_SM_LEN_MAX             32u

/* INT_STATUS and INT_ENABLE */
#define DSG_INT_RECORD             (1u << 0)
#define DSG_INT_RECORD_ERROR       (1u << 1)
#define DSG_INT_OVERRUN            (1u << 2)
#define DSG_INT_WR_DONE            (1u << 3)
#define DSG_INT_WR_ERROR           (1u << 4)
#define DSG_INT_COMMIT             (1u << 5)
#define DSG_INT_CHAN_RESET         (1u << 6)
#define DSG_INT_SRV_RESULT         (1u << 7)
#define DSG_INT_SRV_ERROR          (1u << 8)
#define DSG_INT_ALL                0x1FFu

/* WR_STATUS */
#define DSG_WR_REFUSED             (1u << 0)
#define DSG_WR_BAD_LAST            (1u << 1)
#define DSG_WR_GATE_DROP           (1u << 2)
#define DSG_WR_UNDERRUN            (1u << 3)
#define DSG_WR_DONE                (1u << 4)

/* Status word of a read-stream record, also in LAST_STATUS */
#define DSG_STATUS_SEQ_SHIFT          0
#define DSG_STATUS_SEQ_WIDTH          7
#define DSG_STATUS_ZONE_SHIFT         7
#define DSG_STATUS_ZONE_WIDTH         5
#define DSG_STATUS_GLOBAL_ITERS_SHIFT 12
#define DSG_STATUS_GLOBAL_ITERS_WIDTH 4
#define DSG_STATUS_LOCAL_ITERS_SHIFT  16
#define DSG_STATUS_LOCAL_ITERS_WIDTH  4
#define DSG_STATUS_REASON_SHIFT       20
#define DSG_STATUS_REASON_WIDTH       4
#define DSG_STATUS_HAS_DATA           (1u << 24)
#define DSG_STATUS_CRC_OK             (1u << 25)
#define DSG_STATUS_CONVERGED          (1u << 26)
#define DSG_STATUS_PARTIAL            (1u << 27)
#define DSG_STATUS_SM2_FRAMED         (1u << 28)
#define DSG_STATUS_SUMS_APPLIED       (1u << 29)
#define DSG_STATUS_ABORTED            (1u << 30)
#define DSG_STATUS_ERROR              (1u << 31)

/* End reasons in the status word */
#define DSG_END_OK                 0u
#define DSG_END_NO_TONE            1u
#define DSG_END_SYNC_TIMEOUT       2u
#define DSG_END_GATE_DROP          3u
#define DSG_END_NO_ZONE            4u
#define DSG_END_NO_SLOT            5u
#define DSG_END_RECLAIMED          6u
#define DSG_END_ABORTED            7u
#define DSG_END_SERVO              8u

/* READERS, reader count of the build */
#define DSG_READERS_MASK           0x3u

/* LAST_READERS, reader status of the sector of LAST_STATUS */
#define DSG_RD_AMP0_SHIFT          0
#define DSG_RD_AMP1_SHIFT          8
#define DSG_RD_AMP_WIDTH           8
#define DSG_RD_PRIMARY             (1u << 16)
#define DSG_RD_TWO_READER          (1u << 17)
#define DSG_RD_FALLBACK            (1u << 18)

/* Address of word w of zone entry z, words 16 to 23 at 0x400 */
#define DSG_ZONE_WORD(z, w) \
  ((uint32_t)(w) < DSG_ZONE_WORDS \
       ? (DSG_ZONE_TABLE + 64u * (uint32_t)(z) + 4u * (uint32_t)(w)) \
       : (DSG_ZONE_TWO_TABLE + 32u * (uint32_t)(z) + 4u * ((uint32_t)(w) - DSG_ZONE_WORDS)))

/* Zone word 0 */
#define DSG_Z0_TARGET_G0_SHIFT     0
#define DSG_Z0_TARGET_G1_SHIFT     8
#define DSG_Z0_TARGET_G2_SHIFT     16
#define DSG_Z0_TARGET_WIDTH        6
#define DSG_Z0_TA_RETRIP_SHIFT     6
#define DSG_Z0_TA_RETRIP_WIDTH     2
#define DSG_Z0_TA_GAP_STEP_SHIFT   14
#define DSG_Z0_TA_GAP_STEP_WIDTH   2
#define DSG_Z0_TA_RELEASE_SHIFT    24
#define DSG_Z0_TA_RELEASE_WIDTH    8

/* Zone word 1 */
#define DSG_Z1_PREAMBLE_LEN_SHIFT  0
#define DSG_Z1_PREAMBLE_LEN_WIDTH  10
#define DSG_Z1_TA_HOLD_SHIFT       10
#define DSG_Z1_TA_HOLD_WIDTH       6
#define DSG_Z1_GAP_LEN_SHIFT       16
#define DSG_Z1_GAP_LEN_WIDTH       11
#define DSG_Z1_TONE_HYST_SHIFT     27
#define DSG_Z1_TONE_HYST_WIDTH     5

/* Zone word 2 */
#define DSG_Z2_SYNC_TOL_SHIFT      0
#define DSG_Z2_SYNC_TOL_WIDTH      4
#define DSG_Z2_LOCK_TIMEOUT_SHIFT  16
#define DSG_Z2_LOCK_TIMEOUT_WIDTH  10
#define DSG_Z2_SYNC_WINDOW_SHIFT   26
#define DSG_Z2_SYNC_WINDOW_WIDTH   6

/* Zone word 3 */
#define DSG_Z3_ITER_LOCAL_SHIFT    0
#define DSG_Z3_ITER_GLOBAL_SHIFT   8
#define DSG_Z3_ITER_WIDTH          4
#define DSG_Z3_LDPC_OFFSET_SHIFT   16
#define DSG_Z3_LDPC_OFFSET_WIDTH   3

/* Zone words 4 to 7, tap t is in word 4 + t / 3 at bit 10 * (t % 3) */
#define DSG_TAP_WORD(t)            (4u + (uint32_t)(t) / 3u)
#define DSG_TAP_SHIFT(t)           (10u * ((uint32_t)(t) % 3u))
#define DSG_TAP_WIDTH              10

/* Zone word 7 */
#define DSG_Z7_TONE_MISS_SHIFT     10
#define DSG_Z7_TONE_MISS_WIDTH     6
#define DSG_Z7_EQ_MU_ACQ_SHIFT     16
#define DSG_Z7_EQ_MU_TRK_SHIFT     20
#define DSG_Z7_EQ_LEAK_SHIFT       24
#define DSG_Z7_SYNC_MARGIN_SHIFT   28
#define DSG_Z7_SYNC_MARGIN_WIDTH   4

/* Zone word 8 */
#define DSG_Z8_EQ_GEAR_SHIFT       0
#define DSG_Z8_EQ_ERR_THRESH_SHIFT 16
#define DSG_Z8_EQ_ERR_LIMIT_SHIFT  24

/* Zone word 9 */
#define DSG_Z9_GAIN_INIT_SHIFT     0
#define DSG_Z9_AGC_ACQ_SHIFT       8
#define DSG_Z9_AGC_TRK_SHIFT       12
#define DSG_Z9_AGC_GEAR_SHIFT      16

/* Zone word 10 */
#define DSG_Z10_TIM_KP_ACQ_SHIFT   0
#define DSG_Z10_TIM_KP_TRK_SHIFT   4
#define DSG_Z10_TIM_KI_ACQ_SHIFT   8
#define DSG_Z10_TIM_KI_TRK_SHIFT   12
#define DSG_Z10_TIM_GEAR_SHIFT     16

/* Zone word 11 */
#define DSG_Z11_TIM_FREQ_SHIFT     0
#define DSG_Z11_DFE_ACQ_SHIFT      16
#define DSG_Z11_DFE_TRK_SHIFT      20
#define DSG_Z11_ASYM_A_SHIFT       24

/* Zone word 12 */
#define DSG_Z12_TA_LEVEL_SHIFT      0
#define DSG_Z12_TA_CLIP_COUNT_SHIFT 8
#define DSG_Z12_POLE_CODE_SHIFT     16
#define DSG_Z12_POLE_TA_SHIFT       20
#define DSG_Z12_TONE_WINDOW_SHIFT   24

/* Zone words 13 and 14, level k is in word 13 + k / 4 at bit 8 * (k % 4) */
#define DSG_DET_LEVEL_WORD(k)      (13u + (uint32_t)(k) / 4u)
#define DSG_DET_LEVEL_SHIFT(k)     (8u * ((uint32_t)(k) % 4u))
#define DSG_DET_LEVEL_WIDTH        7

/* Zone word 15, precompensation code k at bit 4 k */
#define DSG_PRECOMP_SHIFT(k)       (4u * (uint32_t)(k))
#define DSG_PRECOMP_WIDTH          4

/* Zone word 16, combination taps 0 to 2 of the primary placed as in word 4 */
#define DSG_Z16_TWO_READER         (1u << 30)
#define DSG_Z16_PRIMARY            (1u << 31)

/* Zone words 16 to 19 and 20 to 23, combination tap t of the primary and the secondary */
#define DSG_COMB_PRI_WORD(t)       (16u + (uint32_t)(t) / 3u)
#define DSG_COMB_SEC_WORD(t)       (20u + (uint32_t)(t) / 3u)
#define DSG_COMB_SHIFT(t)          DSG_TAP_SHIFT(t)

/* Zone word 19 */
#define DSG_Z19_RD_DELAY_SHIFT       10
#define DSG_Z19_RD_DELAY_WIDTH       4
#define DSG_Z19_SEC_AGC_SHIFT_SHIFT  16
#define DSG_Z19_SEC_OFS_SHIFT_SHIFT  20
#define DSG_Z19_SEC_AMP_TARGET_SHIFT 24

/* Zone word 23 */
#define DSG_Z23_SEC_GAIN_INIT_SHIFT  16
#define DSG_Z23_SEC_ASYM_A_SHIFT     24

/* SRV_PRE */
#define DSG_SRV_PRE_LEN_SHIFT      0
#define DSG_SRV_PRE_LEN_WIDTH      9
#define DSG_SRV_PRE_LEN_MIN        32u
#define DSG_SRV_PRE_LEN_MAX        256u
#define DSG_SRV_SETTLE_SHIFT       16
#define DSG_SRV_SETTLE_WIDTH       6
#define DSG_SRV_SETTLE_MIN         12u
#define DSG_SRV_SETTLE_MAX         63u
#define DSG_SRV_DFT_LEN_SHIFT      24
#define DSG_SRV_DFT_LEN_WIDTH      7
#define DSG_SRV_DFT_LEN_MIN        8u
#define DSG_SRV_DFT_LEN_MAX        64u
#define DSG_SRV_PRE_RESET          0x100C0040u

/* SRV_SAM */
#define DSG_SRV_SAM_PATTERN_SHIFT  0
#define DSG_SRV_SAM_PATTERN_WIDTH  16
#define DSG_SRV_SAM_LEN_SHIFT      16
#define DSG_SRV_SAM_LEN_WIDTH      5
#define DSG_SRV_SAM_LEN_MIN        8u
#define DSG_SRV_SAM_LEN_MAX        16u
#define DSG_SRV_SAM_WINDOW_SHIFT   24
#define DSG_SRV_SAM_WINDOW_WIDTH   4
#define DSG_SRV_SAM_TOL_SHIFT      28
#define DSG_SRV_SAM_TOL_WIDTH      2
#define DSG_SRV_SAM_RESET          0x18100F31u
/* Accepted only with len >= 2 K + 2 tol + 1, K = (window + 2) / 4 */
#define DSG_SRV_SAM_K(window)      (((uint32_t)(window) + 2u) / 4u)
#define DSG_SRV_SAM_ALLOWED(len, window, tol) \
  ((uint32_t)(len) >= 2u * DSG_SRV_SAM_K(window) + 2u * (uint32_t)(tol) + 1u)

/* SRV_FIELDS */
#define DSG_SRV_TRACK_BITS_SHIFT   0
#define DSG_SRV_TRACK_BITS_WIDTH   5
#define DSG_SRV_TRACK_BITS_MIN     1u
#define DSG_SRV_TRACK_BITS_MAX     24u
#define DSG_SRV_WEDGE_BITS_SHIFT   8
#define DSG_SRV_WEDGE_BITS_WIDTH   4
#define DSG_SRV_WEDGE_BITS_MAX     12u
#define DSG_SRV_FIELDS_RESET       0x00000810u

/* SRV_BURST */
#define DSG_SRV_BURST_LEN_SHIFT    0
#define DSG_SRV_BURST_LEN_WIDTH    7
#define DSG_SRV_BURST_LEN_MIN      16u
#define DSG_SRV_BURST_LEN_MAX      64u
#define DSG_SRV_BURST_GAP_SHIFT    8
#define DSG_SRV_BURST_GAP_WIDTH    5
#define DSG_SRV_BURST_EDGE_SHIFT   16
#define DSG_SRV_BURST_EDGE_WIDTH   3
#define DSG_SRV_BURST_EDGE_MIN     1u
#define DSG_SRV_BURST_RESET        0x00020420u

/* SRV_PHASE and SRV_GAIN */
#define DSG_SRV_PHASE_OFS_MASK     0xFFFFu
#define DSG_SRV_GAIN_MASK          0xFFu
#define DSG_SRV_GAIN_RESET         0x80u

/* SRV_WEAK, threshold in 2^-16 of the preamble magnitude */
#define DSG_SRV_WEAK_SHIFT         0
#define DSG_SRV_WEAK_WIDTH         12
#define DSG_SRV_WEAK_MASK          0xFFFu
#define DSG_SRV_WEAK_RESET         0x400u

/* SRV_STATUS, also the status of srv_result */
#define DSG_SRV_STATUS_CODE_SHIFT  0
#define DSG_SRV_STATUS_CODE_WIDTH  3
#define DSG_SRV_VALID_AMP          (1u << 8)
#define DSG_SRV_VALID_SAM          (1u << 9)
#define DSG_SRV_VALID_TRACK        (1u << 10)
#define DSG_SRV_VALID_WEDGE        (1u << 11)
#define DSG_SRV_VALID_BURST(k)     (1u << (12u + (uint32_t)(k)))
#define DSG_SRV_READER             (1u << 16)

/* Servo status codes */
#define DSG_SRV_OK                 0u
#define DSG_SRV_REFUSED            1u
#define DSG_SRV_SAM_MISSED         2u
#define DSG_SRV_GATE_DROP          3u

/* Servo result fields */
#define DSG_SRV_SAM_POS_MASK       0xFFFu
#define DSG_SRV_TRACK_MASK         0xFFFFFFu
#define DSG_SRV_WEDGE_MASK         0xFFFu
#define DSG_SRV_MAG_MASK           0x7FFFFFFu

/* Address of burst k (A to D for k = 0 to 3) */
#define DSG_SRV_BURST_MAG(k)       (DSG_SRV_BURST_A + 4u * (uint32_t)(k))

/* Template entry i (0 to 31), signed 8 bits */
#define DSG_SRV_TEMPLATE_LEN       32u
#define DSG_SRV_TEMPLATE_ENTRY(i)  (DSG_SRV_TEMPLATE + 4u * (uint32_t)(i))
#define DSG_SRV_TEMPLATE_MASK      0xFFu

/* srv_step of zone z, servo bits per sample with 16 fraction bits */
#define DSG_SRV_STEP_ZONE(z)       (DSG_SRV_STEP + 4u * (uint32_t)(z))
#define DSG_SRV_STEP_MASK          0xFFFFu
#define DSG_SRV_STEP_MIN           0x1000u
#define DSG_SRV_STEP_MAX           0x4000u
#define DSG_SRV_STEP_RESET         0x1000u

/* Four-bit and sixteen-bit fields of words 7 to 12 */
#define DSG_SHIFT_FIELD_WIDTH      4
#define DSG_GEAR_WIDTH             16
#define DSG_BYTE_FIELD_WIDTH       8

#endif
