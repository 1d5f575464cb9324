/* Suevite-RDC register map, version 1.0 */
#ifndef SRDC_REGS_H
#define SRDC_REGS_H

#include <stdint.h>

#define SRDC_ID_VALUE      0x53524443u
#define SRDC_VERSION_VALUE 0x00010000u /* 1.0: major in bits 31:16, minor in 15:0 */

/* Register offsets */
#define SRDC_ID             0x0000u
#define SRDC_VERSION        0x0004u
#define SRDC_CTRL           0x0008u
#define SRDC_STATUS         0x000Cu
#define SRDC_INT_STATUS     0x0010u
#define SRDC_INT_ENABLE     0x0014u
#define SRDC_CNT_OVF_COLS   0x0040u
#define SRDC_CNT_OVERRUN    0x0044u
#define SRDC_CNT_STAT_LOST  0x0048u
#define SRDC_CNT_EB_LOST    0x004Cu
#define SRDC_STAT(w)        (0x0080u + 4u * (uint32_t)(w))
#define SRDC_STAT_WORDS     7u
#define SRDC_STAT_POP_WORD  6u
#define SRDC_FE_LOOP        0x0100u
#define SRDC_FE_TA          0x0104u
#define SRDC_FE_NCO         0x0108u
#define SRDC_FE_GAINS       0x010Cu
#define SRDC_FE_ACQ         0x0110u
#define SRDC_FE_SYNC        0x0114u
#define SRDC_FE_SYNC_WIN    0x0118u
#define SRDC_FE_SYNC_TOL    0x011Cu
#define SRDC_FE_SLIP        0x0120u
#define SRDC_DET            0x0140u

/* Tables, shadow copy only */
#define SRDC_BANK_ENTRIES      16u
#define SRDC_BANK_ENTRY_WORDS  32u
#define SRDC_BANK(entry, word) (0x1000u + 0x80u * (uint32_t)(entry) + 4u * (uint32_t)(word))
#define SRDC_THR_BINS          16u
#define SRDC_THR_LO(bin)       (0x3000u + 8u * (uint32_t)(bin))
#define SRDC_THR_HI(bin)       (0x3004u + 8u * (uint32_t)(bin))
#define SRDC_THR_HYST          0x3080u
#define SRDC_THR_HYST_MASK     0x0000FFFFu
#define SRDC_THR_DEC(t, l)     (0x3084u + 4u * (2u * (uint32_t)(t) + (uint32_t)(l)))
#define SRDC_THR_OWN           0x3094u
#define SRDC_THR_CROSS         0x3098u
#define SRDC_THR_SRTR_HYST     0x309Cu
#define SRDC_THR_SRTR_LO(bin)  (0x309Cu + 4u * (uint32_t)(bin))

/* CTRL */
#define SRDC_CTRL_DP_RESET (1u << 0)
#define SRDC_CTRL_SWAP     (1u << 1)

/* STATUS */
#define SRDC_STATUS_SWAP_PENDING      (1u << 0)
#define SRDC_STATUS_COPY_BUSY         (1u << 1)
#define SRDC_STATUS_FLUSH_BUSY        (1u << 2)
#define SRDC_STATUS_PAIR_LOST         (1u << 3)
#define SRDC_STATUS_STAT_LEVEL_SHIFT  8u
#define SRDC_STATUS_STAT_LEVEL_MASK   (0x1Fu << 8)
#define SRDC_STATUS_STAT_LOST         (1u << 16)

/* INT_STATUS and INT_ENABLE */
#define SRDC_INT_RECORD      (1u << 0)
#define SRDC_INT_LOST        (1u << 1)
#define SRDC_INT_SWAP_DONE   (1u << 2)
#define SRDC_INT_SHADOW_FREE (1u << 3)
#define SRDC_INT_FLUSH_DONE  (1u << 4)
#define SRDC_INT_ALL         0x1Fu

/* Sector status bits, in STAT0 and in TUSER of the closing beat */
#define SRDC_ST_SYNC_MISS  (1u << 0)
#define SRDC_ST_DESC_LATE  (1u << 1)
#define SRDC_ST_TRUNCATED  (1u << 2)
#define SRDC_ST_OVERFLOW   (1u << 3)
#define SRDC_ST_OVERRUN    (1u << 4)
#define SRDC_ST_FLUSHED    (1u << 5)
#define SRDC_ST_NO_SLOT    (1u << 6)
#define SRDC_ST_ABANDONED  (1u << 7)

/* STAT0 */
#define SRDC_STAT0_TAG_SHIFT     0u
#define SRDC_STAT0_TAG_MASK      0x0000FFFFu
#define SRDC_STAT0_STATUS_SHIFT  16u
#define SRDC_STAT0_STATUS_MASK   (0xFFu << 16)
#define SRDC_STAT0_SYNC_FOUND    (1u << 24)
#define SRDC_STAT0_SYNC_VALID    (1u << 25)
#define SRDC_STAT0_VALID         (1u << 31)

/* STAT1 */
#define SRDC_STAT1_COLUMNS_SHIFT     0u
#define SRDC_STAT1_COLUMNS_MASK      0x0000FFFFu
#define SRDC_STAT1_ERASE_COLS_SHIFT  16u
#define SRDC_STAT1_ERASE_COLS_MASK   (0xFFFFu << 16)

/* STAT2 */
#define SRDC_STAT2_SLIPS_SHIFT      0u
#define SRDC_STAT2_SLIPS_MASK       0x0000FFFFu
#define SRDC_STAT2_FINAL_BIN_SHIFT  16u
#define SRDC_STAT2_FINAL_BIN_MASK   (0xFu << 16)
#define SRDC_STAT2_BIN_VALID        (1u << 20)

/* STAT3 to STAT6, one byte per offset bin */
#define SRDC_STAT_HIST_WORD(bin)  (3u + (uint32_t)(bin) / 4u)
#define SRDC_STAT_HIST_SHIFT(bin) (8u * ((uint32_t)(bin) % 4u))

/* FE_LOOP */
#define SRDC_FE_LOOP_BL_SHIFT_SHIFT    0u
#define SRDC_FE_LOOP_BL_SHIFT_MASK     0x0000000Fu
#define SRDC_FE_LOOP_GAIN_SHIFT_SHIFT  4u
#define SRDC_FE_LOOP_GAIN_SHIFT_MASK   0x000000F0u
#define SRDC_FE_LOOP_GAIN_INIT_SHIFT   8u
#define SRDC_FE_LOOP_GAIN_INIT_MASK    0x0000FF00u
#define SRDC_FE_LOOP_ASYM_SHIFT        16u
#define SRDC_FE_LOOP_ASYM_MASK         0x00FF0000u

/* FE_TA */
#define SRDC_FE_TA_THRESH_SHIFT  0u
#define SRDC_FE_TA_THRESH_MASK   0x000000FFu
#define SRDC_FE_TA_SHIFT_SHIFT   8u
#define SRDC_FE_TA_SHIFT_MASK    0x00000F00u
#define SRDC_FE_TA_GUARD_SHIFT   16u
#define SRDC_FE_TA_GUARD_MASK    0x00FF0000u

/* FE_NCO */
#define SRDC_FE_NCO_STEP_SHIFT  0u
#define SRDC_FE_NCO_STEP_MASK   0x00FFFFFFu

/* FE_GAINS */
#define SRDC_FE_GAINS_ACQ_KP_SHIFT  0u
#define SRDC_FE_GAINS_ACQ_KP_MASK   0x0000000Fu
#define SRDC_FE_GAINS_ACQ_KI_SHIFT  4u
#define SRDC_FE_GAINS_ACQ_KI_MASK   0x000000F0u
#define SRDC_FE_GAINS_TRK_KP_SHIFT  8u
#define SRDC_FE_GAINS_TRK_KP_MASK   0x00000F00u
#define SRDC_FE_GAINS_TRK_KI_SHIFT  12u
#define SRDC_FE_GAINS_TRK_KI_MASK   0x0000F000u

/* FE_ACQ */
#define SRDC_FE_ACQ_LEN_SHIFT       0u
#define SRDC_FE_ACQ_LEN_MASK        0x0000FFFFu
#define SRDC_FE_ACQ_PREAMBLE_SHIFT  16u
#define SRDC_FE_ACQ_PREAMBLE_MASK   0xFFFF0000u

/* FE_SYNC */
#define SRDC_FE_SYNC_PATTERN_SHIFT  0u
#define SRDC_FE_SYNC_PATTERN_MASK   0x0000FFFFu
#define SRDC_FE_SYNC_MASK_SHIFT     16u
#define SRDC_FE_SYNC_MASK_MASK      0xFFFF0000u

/* FE_SYNC_WIN */
#define SRDC_FE_SYNC_WIN_START_SHIFT  0u
#define SRDC_FE_SYNC_WIN_START_MASK   0x0000FFFFu
#define SRDC_FE_SYNC_WIN_LEN_SHIFT    16u
#define SRDC_FE_SYNC_WIN_LEN_MASK     0xFFFF0000u

/* FE_SYNC_TOL */
#define SRDC_FE_SYNC_TOL_SHIFT        0u
#define SRDC_FE_SYNC_TOL_MASK         0x0000000Fu
#define SRDC_FE_SYNC_R1_PHASE_SHIFT   8u
#define SRDC_FE_SYNC_R1_PHASE_MASK    0x0000FF00u

/* FE_SLIP */
#define SRDC_FE_SLIP_THRESH_SHIFT  0u
#define SRDC_FE_SLIP_THRESH_MASK   0x000000FFu
#define SRDC_FE_SLIP_LEN_SHIFT     8u
#define SRDC_FE_SLIP_LEN_MASK      0x0000FF00u

/* DET */
#define SRDC_DET_LLR_SHIFT_SHIFT  0u
#define SRDC_DET_LLR_SHIFT_MASK   0x00000007u
#define SRDC_DET_LMS_EN           0x00000100u

/* Reset values of the configuration registers */
#define SRDC_FE_LOOP_RESET      0x00004086u
#define SRDC_FE_TA_RESET        0x00100460u
#define SRDC_FE_NCO_RESET       0x00400000u
#define SRDC_FE_GAINS_RESET     0x00007677u
#define SRDC_FE_ACQ_RESET       0x01000060u
#define SRDC_FE_SYNC_RESET      0xFFFFA3C5u
#define SRDC_FE_SYNC_WIN_RESET  0x00B0009Cu
#define SRDC_FE_SYNC_TOL_RESET  0x00000002u
#define SRDC_FE_SLIP_RESET      0x00000A32u
#define SRDC_DET_RESET          0x00000104u

/* Bank entry words */
#define SRDC_BANK_COEF_WORDS     24u
#define SRDC_BANK_COEF_LO_SHIFT  0u
#define SRDC_BANK_COEF_LO_MASK   0x000003FFu
#define SRDC_BANK_COEF_HI_SHIFT  16u
#define SRDC_BANK_COEF_HI_MASK   0x03FF0000u
#define SRDC_BANK_TARGET_WORD(track)  (24u + 2u * (uint32_t)(track))
#define SRDC_BANK_NP_WORD(track)      (25u + 2u * (uint32_t)(track))
#define SRDC_BANK_H0_SHIFT  0u
#define SRDC_BANK_H1_SHIFT  8u
#define SRDC_BANK_H2_SHIFT  16u
#define SRDC_BANK_G1_SHIFT  0u
#define SRDC_BANK_G2_SHIFT  8u
#define SRDC_BANK_TAP_MASK  0x7Fu
#define SRDC_BANK_P1_SHIFT  16u
#define SRDC_BANK_P2_SHIFT  24u
#define SRDC_BANK_NP_MASK   0x3Fu

#endif
