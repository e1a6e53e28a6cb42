#ifndef BDO_OTL_REGS_H
#define BDO_OTL_REGS_H

#include <stdint.h>

/* FIELD ACCESS */
static inline uint32_t bdo_otl_field_get(uint32_t word, uint32_t mask, unsigned shift)
{
  return (word & mask) >> shift;
}

static inline uint32_t bdo_otl_field_set(uint32_t word, uint32_t mask, unsigned shift,
                                         uint32_t value)
{
  return (word & ~mask) | ((value << shift) & mask);
}

/* IDENTIFICATION */
#define BDO_OTL_REG_ID                          0x0000u
#define BDO_OTL_ID_MINOR_SHIFT                  0u
#define BDO_OTL_ID_MINOR_MASK                   0x000000FFu
#define BDO_OTL_ID_MAJOR_SHIFT                  8u
#define BDO_OTL_ID_MAJOR_MASK                   0x0000FF00u
#define BDO_OTL_ID_BLOCK_SHIFT                  16u
#define BDO_OTL_ID_BLOCK_MASK                   0xFFFF0000u
#define BDO_OTL_ID_VALUE                        0xBD010101u

#define BDO_OTL_REG_BUILD                       0x0004u
#define BDO_OTL_BUILD_ERROR_COUNT_BITS_SHIFT    0u
#define BDO_OTL_BUILD_ERROR_COUNT_BITS_MASK     0x0000001Fu
#define BDO_OTL_BUILD_LLM_RESTORE_SHIFT         8u
#define BDO_OTL_BUILD_LLM_RESTORE_MASK          0x00000100u
#define BDO_OTL_BUILD_LLM_INSERT_SHIFT          9u
#define BDO_OTL_BUILD_LLM_INSERT_MASK           0x00000200u
#define BDO_OTL_BUILD_DEFAULT                   0x00000310u

/* CONFIGURATION */
#define BDO_OTL_REG_FRAME_CTRL                  0x0100u
#define BDO_OTL_FRAME_CTRL_PERIOD_SHIFT         0u
#define BDO_OTL_FRAME_CTRL_PERIOD_MASK          0x000003FFu
#define BDO_OTL_FRAME_CTRL_RESET                0x000001D3u

#define BDO_OTL_REG_LANE_CTRL                   0x0104u
#define BDO_OTL_LANE_CTRL_LOF_PERIODS_SHIFT     0u
#define BDO_OTL_LANE_CTRL_LOF_PERIODS_MASK      0x00000FFFu
#define BDO_OTL_LANE_CTRL_LOR_PERIODS_SHIFT     16u
#define BDO_OTL_LANE_CTRL_LOR_PERIODS_MASK      0x0FFF0000u
#define BDO_OTL_LANE_CTRL_RESET                 0x0A0A0A0Au

#define BDO_OTL_REG_ALIGN_CTRL                  0x0108u
#define BDO_OTL_ALIGN_CTRL_LOL_PERIODS_SHIFT    0u
#define BDO_OTL_ALIGN_CTRL_LOL_PERIODS_MASK     0x00000FFFu
#define BDO_OTL_ALIGN_CTRL_HIGH_SKEW_SHIFT      16u
#define BDO_OTL_ALIGN_CTRL_HIGH_SKEW_MASK       0x00FF0000u
#define BDO_OTL_ALIGN_CTRL_RESET                0x003F0A0Au

/* The reset value follows the build: LLM_RESTORE and LLM_INSERT of BUILD */
#define BDO_OTL_REG_LLM_CTRL                    0x010Cu
#define BDO_OTL_LLM_CTRL_RESTORE_SHIFT          0u
#define BDO_OTL_LLM_CTRL_RESTORE_MASK           0x00000001u
#define BDO_OTL_LLM_CTRL_INSERT_SHIFT           1u
#define BDO_OTL_LLM_CTRL_INSERT_MASK            0x00000002u
#define BDO_OTL_LLM_CTRL_RESET_DEFAULT          0x00000003u

#define BDO_OTL_REG_TX_CTRL                     0x0110u
#define BDO_OTL_TX_CTRL_LATENCY_SHIFT           0u
#define BDO_OTL_TX_CTRL_LATENCY_MASK            0x0000003Fu
#define BDO_OTL_TX_CTRL_RESET                   0x00000000u

/* STATUS */
/* Receive position: 5p + q is position q of physical lane p */
#define BDO_OTL_POSITIONS                       20u

/* BLOCK bits are shared by BLOCK_STATUS, BLOCK_STICKY and BLOCK_MASK */
#define BDO_OTL_REG_BLOCK_STATUS                0x0200u
#define BDO_OTL_BLOCK_STATUS_RESET              0x00000002u
#define BDO_OTL_BLOCK_ALIGNED_SHIFT             0u
#define BDO_OTL_BLOCK_ALIGNED_MASK              0x00000001u
#define BDO_OTL_BLOCK_OOL_SHIFT                 1u
#define BDO_OTL_BLOCK_OOL_MASK                  0x00000002u
#define BDO_OTL_BLOCK_LOL_SHIFT                 2u
#define BDO_OTL_BLOCK_LOL_MASK                  0x00000004u
#define BDO_OTL_BLOCK_HIGH_SKEW_SHIFT           3u
#define BDO_OTL_BLOCK_HIGH_SKEW_MASK            0x00000008u

/* Alarm bits [5:0] are shared by LANE_STATUS, LANE_STICKY and LANE_MASK */
#define BDO_OTL_REG_LANE_STATUS(position)       (0x0280u + 4u * (unsigned)(position))
#define BDO_OTL_LANE_STATUS_RESET               0x00000005u
#define BDO_OTL_LANE_OOF_SHIFT                  0u
#define BDO_OTL_LANE_OOF_MASK                   0x00000001u
#define BDO_OTL_LANE_LOF_SHIFT                  1u
#define BDO_OTL_LANE_LOF_MASK                   0x00000002u
#define BDO_OTL_LANE_OOR_SHIFT                  2u
#define BDO_OTL_LANE_OOR_MASK                   0x00000004u
#define BDO_OTL_LANE_LOR_SHIFT                  3u
#define BDO_OTL_LANE_LOR_MASK                   0x00000008u
#define BDO_OTL_LANE_OOLLM_SHIFT                4u
#define BDO_OTL_LANE_OOLLM_MASK                 0x00000010u
#define BDO_OTL_LANE_OOMFAS_SHIFT               5u
#define BDO_OTL_LANE_OOMFAS_MASK                0x00000020u
#define BDO_OTL_LANE_ALARMS_MASK                0x0000003Fu
#define BDO_OTL_LANE_STATUS_IF_SHIFT            7u
#define BDO_OTL_LANE_STATUS_IF_MASK             0x00000080u
#define BDO_OTL_LANE_STATUS_NUMBER_SHIFT        8u
#define BDO_OTL_LANE_STATUS_NUMBER_MASK         0x00001F00u
#define BDO_OTL_LANE_STATUS_NUMBER_VALID_SHIFT  15u
#define BDO_OTL_LANE_STATUS_NUMBER_VALID_MASK   0x00008000u

#define BDO_OTL_REG_LANE_SKEW(position)         (0x0300u + 4u * (unsigned)(position))
#define BDO_OTL_LANE_SKEW_WORDS_SHIFT           0u
#define BDO_OTL_LANE_SKEW_WORDS_MASK            0x000000FFu

/* STICKY BITS AND MASKS */
#define BDO_OTL_MASK_OFFSET                     0x0080u

#define BDO_OTL_REG_BLOCK_STICKY                0x0400u
#define BDO_OTL_REG_BLOCK_MASK                  0x0480u
#define BDO_OTL_BLOCK_TX_MISSING_SHIFT          8u
#define BDO_OTL_BLOCK_TX_MISSING_MASK           0x00000100u
#define BDO_OTL_BLOCK_TX_UNEXPECTED_SHIFT       9u
#define BDO_OTL_BLOCK_TX_UNEXPECTED_MASK        0x00000200u
#define BDO_OTL_BLOCK_TX_SOF_ERROR_SHIFT        10u
#define BDO_OTL_BLOCK_TX_SOF_ERROR_MASK         0x00000400u
#define BDO_OTL_BLOCK_COUNTERS_LATCHED_SHIFT    16u
#define BDO_OTL_BLOCK_COUNTERS_LATCHED_MASK     0x00010000u

/* One LANE_MASK register enables the LANE_STICKY bits of every position */
#define BDO_OTL_REG_LANE_STICKY(position)       (0x0500u + 4u * (unsigned)(position))
#define BDO_OTL_REG_LANE_MASK                   0x0580u

#define BDO_OTL_REG_IRQ_SUMMARY                 0x0600u
#define BDO_OTL_IRQ_SUMMARY_LANE_SHIFT          0u
#define BDO_OTL_IRQ_SUMMARY_LANE_MASK           0x000FFFFFu
#define BDO_OTL_IRQ_SUMMARY_BLOCK_SHIFT         24u
#define BDO_OTL_IRQ_SUMMARY_BLOCK_MASK          0x01000000u

/* LATCHED ERROR COUNTERS */
#define BDO_OTL_REG_FAS_COUNT(position)         (0x0800u + 4u * (unsigned)(position))
#define BDO_OTL_REG_LLM_COUNT(position)         (0x0880u + 4u * (unsigned)(position))
#define BDO_OTL_REG_MFAS_COUNT(position)        (0x0900u + 4u * (unsigned)(position))
/* COUNT is ERROR_COUNT_BITS of BUILD wide and saturates at all-ones */
#define BDO_OTL_COUNT_SHIFT                     0u
#define BDO_OTL_COUNT_MASK(bits)                ((uint32_t)((1ul << (unsigned)(bits)) - 1ul))
#define BDO_OTL_COUNT_MASK_DEFAULT              0x0000FFFFu

#endif
