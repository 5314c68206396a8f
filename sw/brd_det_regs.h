/* Register map of the Brainerd-NBLDPC noise-predictive detector */
#ifndef BRD_DET_REGS_H
#define BRD_DET_REGS_H

#include <stdint.h>

#define BRD_DET_NUM_SETS 8u
#define BRD_DET_NUM_BRANCHES 32u

/* Byte offsets */
#define BRD_DET_ID_OFFSET 0x000u
#define BRD_DET_CTRL_OFFSET 0x004u
#define BRD_DET_STATUS_OFFSET 0x008u
#define BRD_DET_GAIN_OFFSET 0x00Cu
#define BRD_DET_SECTOR_COUNT_OFFSET 0x010u
#define BRD_DET_LENGTH_ERROR_COUNT_OFFSET 0x014u
#define BRD_DET_SET_BASE 0x100u
#define BRD_DET_MEAN_BASE 0x200u
#define BRD_DET_SET_OFFSET(set) (BRD_DET_SET_BASE + 4u * (uint32_t)(set))
#define BRD_DET_MEAN_OFFSET(branch) (BRD_DET_MEAN_BASE + 4u * (uint32_t)(branch))

/* Reset values */
#define BRD_DET_ID_RESET 0x42445431u
#define BRD_DET_CTRL_RESET 0x0u
#define BRD_DET_STATUS_RESET 0x0u
#define BRD_DET_GAIN_RESET 0x001u
#define BRD_DET_SECTOR_COUNT_RESET 0u
#define BRD_DET_LENGTH_ERROR_COUNT_RESET 0u
#define BRD_DET_SET_RESET 0u
#define BRD_DET_MEAN_RESET 0u

/* CTRL, write 1 to act, reads 0 */
#define BRD_DET_CTRL_COMMIT_SHIFT 0u
#define BRD_DET_CTRL_COMMIT_MASK 0x1u
#define BRD_DET_CTRL_CLEAR_SHIFT 1u
#define BRD_DET_CTRL_CLEAR_MASK 0x2u
#define BRD_DET_CTRL_WRITABLE_MASK 0x3u

/* STATUS */
#define BRD_DET_STATUS_PENDING_SHIFT 0u
#define BRD_DET_STATUS_PENDING_MASK 0x1u
#define BRD_DET_STATUS_ACTIVE_BANK_SHIFT 1u
#define BRD_DET_STATUS_ACTIVE_BANK_MASK 0x2u
#define BRD_DET_STATUS_SECTOR_OPEN_SHIFT 2u
#define BRD_DET_STATUS_SECTOR_OPEN_MASK 0x4u
#define BRD_DET_STATUS_BANK0_WINDOWS_SHIFT 8u
#define BRD_DET_STATUS_BANK0_WINDOWS_MASK 0xFF00u
#define BRD_DET_STATUS_BANK1_WINDOWS_SHIFT 16u
#define BRD_DET_STATUS_BANK1_WINDOWS_MASK 0xFF0000u

/* GAIN */
#define BRD_DET_GAIN_GAIN_SHIFT 0u
#define BRD_DET_GAIN_GAIN_MASK 0xFFu
#define BRD_DET_GAIN_GAIN_SHIFT_SHIFT 8u
#define BRD_DET_GAIN_GAIN_SHIFT_MASK 0xF00u
#define BRD_DET_GAIN_WRITABLE_MASK 0xFFFu

/* SET[c], coefficients q(c, i) in two's complement and bias B(c) */
#define BRD_DET_SET_Q0_SHIFT 0u
#define BRD_DET_SET_Q0_MASK 0xFFu
#define BRD_DET_SET_Q1_SHIFT 8u
#define BRD_DET_SET_Q1_MASK 0xFF00u
#define BRD_DET_SET_Q2_SHIFT 16u
#define BRD_DET_SET_Q2_MASK 0xFF0000u
#define BRD_DET_SET_BIAS_SHIFT 24u
#define BRD_DET_SET_BIAS_MASK 0xFF000000u

/* MEAN[p], M(p) in two's complement */
#define BRD_DET_MEAN_VALUE_SHIFT 0u
#define BRD_DET_MEAN_VALUE_MASK 0xFFFFu
#define BRD_DET_MEAN_WRITABLE_MASK 0xFFFFu

#define BRD_DET_FIELD_GET(value, field) (((value) & field##_MASK) >> field##_SHIFT)
#define BRD_DET_FIELD_SET(value, field) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

#endif
