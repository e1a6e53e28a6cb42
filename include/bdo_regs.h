#ifndef BDO_REGS_H
#define BDO_REGS_H

#include <stdint.h>

/* FIELD ACCESS */
static inline uint32_t bdo_field_get(uint32_t word, uint32_t mask, unsigned shift)
{
  return (word & mask) >> shift;
}

static inline uint32_t bdo_field_set(uint32_t word, uint32_t mask, unsigned shift, uint32_t value)
{
  return (word & ~mask) | ((value << shift) & mask);
}

/* IDENTIFICATION */
#define BDO_REG_ID                      0x0000u
#define BDO_ID_MINOR_SHIFT              0u
#define BDO_ID_MINOR_MASK               0x000000FFu
#define BDO_ID_MAJOR_SHIFT              8u
#define BDO_ID_MAJOR_MASK               0x0000FF00u
#define BDO_ID_BLOCK_SHIFT              16u
#define BDO_ID_BLOCK_MASK               0xFFFF0000u
#define BDO_ID_VALUE                    0xBD000101u

#define BDO_REG_BUILD                   0x0004u
#define BDO_BUILD_TCM_LEVELS_SHIFT      0u
#define BDO_BUILD_TCM_LEVELS_MASK       0x00000007u
#define BDO_BUILD_FTFL_SHIFT            4u
#define BDO_BUILD_FTFL_MASK             0x00000010u
#define BDO_BUILD_APS_SHIFT             5u
#define BDO_BUILD_APS_MASK              0x00000020u
#define BDO_BUILD_GCC_SHIFT             6u
#define BDO_BUILD_GCC_MASK              0x00000040u
#define BDO_BUILD_DEFAULT               0x00000076u
#define BDO_BUILD_SMPM_TCM              0x00000006u
#define BDO_BUILD_SMPM                  0x00000000u

/* CONFIGURATION */
#define BDO_REG_ALIGN_CTRL              0x0100u
#define BDO_ALIGN_CTRL_LOF_FRAMES_SHIFT 0u
#define BDO_ALIGN_CTRL_LOF_FRAMES_MASK  0x00000FFFu
#define BDO_ALIGN_CTRL_LOM_FRAMES_SHIFT 16u
#define BDO_ALIGN_CTRL_LOM_FRAMES_MASK  0x0FFF0000u
#define BDO_ALIGN_CTRL_RESET            0x0A0A0A0Au

#define BDO_REG_PERSIST_CTRL            0x0104u
#define BDO_PERSIST_CTRL_TTI_SHIFT      0u
#define BDO_PERSIST_CTRL_TTI_MASK       0x0000000Fu
#define BDO_PERSIST_CTRL_STAT_SHIFT     4u
#define BDO_PERSIST_CTRL_STAT_MASK      0x000000F0u
#define BDO_PERSIST_CTRL_PT_SHIFT       8u
#define BDO_PERSIST_CTRL_PT_MASK        0x00000F00u
#define BDO_PERSIST_CTRL_RESET          0x00000333u

#define BDO_REG_TX_CTRL                 0x0108u
#define BDO_TX_CTRL_CLIENT_LATENCY_SHIFT 0u
#define BDO_TX_CTRL_CLIENT_LATENCY_MASK 0x0000000Fu
#define BDO_TX_CTRL_MAINT_SHIFT         4u
#define BDO_TX_CTRL_MAINT_MASK          0x00000030u
#define BDO_TX_CTRL_FEC_PASS_SHIFT      8u
#define BDO_TX_CTRL_FEC_PASS_MASK       0x00000100u
#define BDO_TX_CTRL_SM_IAE_SHIFT        12u
#define BDO_TX_CTRL_SM_IAE_MASK         0x00001000u
#define BDO_TX_CTRL_RESET               0x00000000u

#define BDO_MAINT_NONE                  0u
#define BDO_MAINT_AIS                   1u
#define BDO_MAINT_LCK                   2u
#define BDO_MAINT_OCI                   3u

#define BDO_REG_PT_CTRL                 0x010Cu
#define BDO_PT_CTRL_EXPECTED_PT_SHIFT   0u
#define BDO_PT_CTRL_EXPECTED_PT_MASK    0x000000FFu
#define BDO_PT_CTRL_RESET               0x00000007u

#define BDO_REG_FTFL_CTRL               0x0110u
#define BDO_FTFL_CTRL_INS_FTFL_SHIFT    0u
#define BDO_FTFL_CTRL_INS_FTFL_MASK     0x00000001u
#define BDO_FTFL_CTRL_PERSIST_SHIFT     8u
#define BDO_FTFL_CTRL_PERSIST_MASK      0x00000F00u
#define BDO_FTFL_CTRL_RESET             0x00000300u

#define BDO_REG_APS_CTRL                0x0114u
#define BDO_APS_CTRL_INS_APS_SHIFT      0u
#define BDO_APS_CTRL_INS_APS_MASK       0x00000001u
#define BDO_APS_CTRL_LEVEL_SHIFT        4u
#define BDO_APS_CTRL_LEVEL_MASK         0x00000070u
#define BDO_APS_CTRL_PERSIST_SHIFT      8u
#define BDO_APS_CTRL_PERSIST_MASK       0x00000F00u
#define BDO_APS_CTRL_RESET              0x00000300u

#define BDO_REG_APS_TX_VALUE            0x0118u
#define BDO_APS_TX_VALUE_SHIFT          0u
#define BDO_APS_TX_VALUE_MASK           0xFFFFFFFFu
#define BDO_APS_TX_VALUE_RESET          0x00000000u

#define BDO_REG_GCC_CTRL                0x011Cu
#define BDO_GCC_CTRL_INS_GCC1_SHIFT     0u
#define BDO_GCC_CTRL_INS_GCC1_MASK      0x00000001u
#define BDO_GCC_CTRL_INS_GCC2_SHIFT     1u
#define BDO_GCC_CTRL_INS_GCC2_MASK      0x00000002u
#define BDO_GCC_CTRL_IDLE_SHIFT         8u
#define BDO_GCC_CTRL_IDLE_MASK          0x0000FF00u
#define BDO_GCC_CTRL_RESET              0x00000000u

/* Trail index: 0 SM, 1 PM, 2 to 7 TCM1 to TCM6 */
#define BDO_TRAIL_SM                    0u
#define BDO_TRAIL_PM                    1u
#define BDO_TRAIL_TCM(level)            ((unsigned)(level) + 1u)
#define BDO_TRAILS                      8u

/* Bits [7:2], [11:9] and [31:15] are reserved: they read as zero and ignore writes */
#define BDO_REG_TRAIL_CTRL(trail)       (0x0200u + 4u * (unsigned)(trail))
#define BDO_TRAIL_CTRL_MODE_SHIFT       0u
#define BDO_TRAIL_CTRL_MODE_MASK        0x00000003u
#define BDO_TRAIL_CTRL_TIM_ACTION_SHIFT 8u
#define BDO_TRAIL_CTRL_TIM_ACTION_MASK  0x00000100u
#define BDO_TRAIL_CTRL_TX_STAT_SHIFT    12u
#define BDO_TRAIL_CTRL_TX_STAT_MASK     0x00007000u
#define BDO_TRAIL_CTRL_RESET            0x00001000u

/* Slot-held: kept by the trail engine, which serves each access in a free cycle */
#define BDO_REG_TIM_MASK(trail)         (0x0240u + 4u * (unsigned)(trail))
#define BDO_TIM_MASK_SAPI_SHIFT         0u
#define BDO_TIM_MASK_SAPI_MASK          0x00000001u
#define BDO_TIM_MASK_DAPI_SHIFT         1u
#define BDO_TIM_MASK_DAPI_MASK          0x00000002u
#define BDO_TIM_MASK_OPER_SHIFT         2u
#define BDO_TIM_MASK_OPER_MASK          0x00000004u
#define BDO_TIM_MASK_RESET              0x00000000u

#define BDO_MODE_OFF                    0u
#define BDO_MODE_MONITOR                1u
#define BDO_MODE_TERMINATE              2u
/* Mode 3 is reserved and acts as monitor */

#define BDO_STAT_LTC                    0u
#define BDO_STAT_NORMAL                 1u
#define BDO_STAT_IAE                    2u
#define BDO_STAT_LCK                    5u
#define BDO_STAT_OCI                    6u
#define BDO_STAT_AIS                    7u

/* STATUS */
/* ALIGN and ACTION bits are shared by the status, sticky and mask registers */
#define BDO_REG_ALIGN_STATUS            0x0300u
#define BDO_ALIGN_OOF_SHIFT             0u
#define BDO_ALIGN_OOF_MASK              0x00000001u
#define BDO_ALIGN_LOF_SHIFT             1u
#define BDO_ALIGN_LOF_MASK              0x00000002u
#define BDO_ALIGN_OOM_SHIFT             2u
#define BDO_ALIGN_OOM_MASK              0x00000004u
#define BDO_ALIGN_LOM_SHIFT             3u
#define BDO_ALIGN_LOM_MASK              0x00000008u

#define BDO_REG_ACTION_STATUS           0x0304u
#define BDO_ACTION_AIS_SHIFT            0u
#define BDO_ACTION_AIS_MASK             0x00000001u
#define BDO_ACTION_SIGNAL_FAIL_SHIFT    1u
#define BDO_ACTION_SIGNAL_FAIL_MASK     0x00000002u
/* TCM_REMOVE bit 8 + n - 1 is TCMn */
#define BDO_ACTION_TCM_REMOVE_SHIFT     8u
#define BDO_ACTION_TCM_REMOVE_MASK      0x00003F00u

#define BDO_REG_PT_STATUS               0x0308u
#define BDO_PT_STATUS_ACCEPTED_PT_SHIFT 0u
#define BDO_PT_STATUS_ACCEPTED_PT_MASK  0x000000FFu
#define BDO_PT_STATUS_PLM_SHIFT         8u
#define BDO_PT_STATUS_PLM_MASK          0x00000100u

#define BDO_REG_FTFL_STATUS             0x030Cu
#define BDO_FTFL_STATUS_FWD_SHIFT       0u
#define BDO_FTFL_STATUS_FWD_MASK        0x000000FFu
#define BDO_FTFL_STATUS_BWD_SHIFT       8u
#define BDO_FTFL_STATUS_BWD_MASK        0x0000FF00u

#define BDO_REG_TX_STATUS               0x0310u
#define BDO_TX_STATUS_LATENCY_SHIFT     0u
#define BDO_TX_STATUS_LATENCY_MASK      0x0000000Fu

/* APS level: 0 ODU path, 1 to 6 TCM1 to TCM6, 7 ODU SNC/I */
#define BDO_APS_LEVELS                  8u
/* APS_STATUS and APS_TX_VALUE hold column 5 in [31:24] down to column 8 in [7:0] */
#define BDO_REG_APS_STATUS(level)       (0x0320u + 4u * (unsigned)(level))
#define BDO_APS_STATUS_SHIFT            0u
#define BDO_APS_STATUS_MASK             0xFFFFFFFFu

#define BDO_GCC_CHANNELS                3u
#define BDO_REG_GCC_STATUS(channel)     (0x0340u + 4u * (unsigned)(channel))
#define BDO_GCC_STATUS_OVERFLOWS_SHIFT  0u
#define BDO_GCC_STATUS_OVERFLOWS_MASK   0x0000FFFFu
#define BDO_GCC_STATUS_UNDERRUNS_SHIFT  16u
#define BDO_GCC_STATUS_UNDERRUNS_MASK   0xFFFF0000u

/* Raw defects in [7:0], correlated defects in [15:8] */
#define BDO_REG_DEFECT_STATUS(trail)    (0x0400u + 4u * (unsigned)(trail))
#define BDO_DEFECT_RAW_SHIFT            0u
#define BDO_DEFECT_RAW_MASK             0x000000FFu
#define BDO_DEFECT_CORRELATED_SHIFT     8u
#define BDO_DEFECT_CORRELATED_MASK      0x0000FF00u
#define BDO_DEFECT_LTC                  0x01u
#define BDO_DEFECT_AIS                  0x02u
#define BDO_DEFECT_OCI                  0x04u
#define BDO_DEFECT_LCK                  0x08u
#define BDO_DEFECT_BIAE                 0x10u
#define BDO_DEFECT_IAE                  0x20u
#define BDO_DEFECT_BDI                  0x40u
#define BDO_DEFECT_TIM                  0x80u

/* STICKY BITS AND MASKS */
#define BDO_REG_ALIGN_STICKY            0x0500u
#define BDO_REG_ACTION_STICKY           0x0504u
#define BDO_REG_CHAN_STICKY             0x0508u
#define BDO_REG_EVENT_STICKY            0x050Cu
/* Slot-held, raw defects only, in the bit order of DEFECT_STATUS [7:0] */
#define BDO_REG_DEFECT_STICKY(trail)    (0x0540u + 4u * (unsigned)(trail))
#define BDO_DEFECT_STICKY_RAW_SHIFT     0u
#define BDO_DEFECT_STICKY_RAW_MASK      0x000000FFu
#define BDO_DEFECT_STICKY_RESET         0x00000000u

#define BDO_MASK_OFFSET                 0x0080u
#define BDO_REG_ALIGN_MASK              0x0580u
#define BDO_REG_ACTION_MASK             0x0584u
#define BDO_REG_CHAN_MASK               0x0588u
#define BDO_REG_EVENT_MASK              0x058Cu
#define BDO_REG_DEFECT_MASK(trail)      (0x05C0u + 4u * (unsigned)(trail))
#define BDO_DEFECT_MASK_RAW_SHIFT       0u
#define BDO_DEFECT_MASK_RAW_MASK        0x000000FFu
#define BDO_DEFECT_MASK_RESET           0x00000000u

#define BDO_CHAN_PLM_SHIFT              0u
#define BDO_CHAN_PLM_MASK               0x00000001u
#define BDO_CHAN_PT_CHANGE_SHIFT        1u
#define BDO_CHAN_PT_CHANGE_MASK         0x00000002u
#define BDO_CHAN_FTFL_CHANGE_SHIFT      2u
#define BDO_CHAN_FTFL_CHANGE_MASK       0x00000004u
#define BDO_CHAN_APS_CHANGE_SHIFT       8u
#define BDO_CHAN_APS_CHANGE_MASK        0x0000FF00u
#define BDO_CHAN_GCC_OVERFLOW_SHIFT     16u
#define BDO_CHAN_GCC_OVERFLOW_MASK      0x00070000u
#define BDO_CHAN_GCC_UNDERRUN_SHIFT     20u
#define BDO_CHAN_GCC_UNDERRUN_MASK      0x00700000u

#define BDO_EVENT_MISSING_RSP_SHIFT     0u
#define BDO_EVENT_MISSING_RSP_MASK      0x00000001u
#define BDO_EVENT_UNEXPECTED_RSP_SHIFT  1u
#define BDO_EVENT_UNEXPECTED_RSP_MASK   0x00000002u
#define BDO_EVENT_COUNTERS_LATCHED_SHIFT 2u
#define BDO_EVENT_COUNTERS_LATCHED_MASK 0x00000004u
#define BDO_EVENT_LATENCY_DROP_SHIFT    3u
#define BDO_EVENT_LATENCY_DROP_MASK     0x00000008u

#define BDO_REG_IRQ_SUMMARY             0x0600u
#define BDO_IRQ_SUMMARY_ALIGN_SHIFT     0u
#define BDO_IRQ_SUMMARY_ALIGN_MASK      0x00000001u
#define BDO_IRQ_SUMMARY_ACTION_SHIFT    1u
#define BDO_IRQ_SUMMARY_ACTION_MASK     0x00000002u
#define BDO_IRQ_SUMMARY_CHAN_SHIFT      2u
#define BDO_IRQ_SUMMARY_CHAN_MASK       0x00000004u
#define BDO_IRQ_SUMMARY_EVENT_SHIFT     3u
#define BDO_IRQ_SUMMARY_EVENT_MASK      0x00000008u
#define BDO_IRQ_SUMMARY_DEFECT_SHIFT    8u
#define BDO_IRQ_SUMMARY_DEFECT_MASK     0x0000FF00u

/* LATCHED COUNTERS */
#define BDO_REG_FEC_CORRECTED           0x0700u
#define BDO_REG_FEC_UNCORRECTABLE       0x0704u

#define BDO_REG_NEAR_END_COUNT(trail)   (0x0800u + 8u * (unsigned)(trail))
#define BDO_REG_FAR_END_COUNT(trail)    (0x0804u + 8u * (unsigned)(trail))
#define BDO_COUNT_SHIFT                 0u
#define BDO_COUNT_MASK                  0x01FFFFFFu

/* RAM WINDOW (byte b of the shared RAM at BDO_RAM_WINDOW + b, little-endian words) */
#define BDO_RAM_WINDOW                  0x1000u
#define BDO_RAM_WINDOW_SIZE             0x1000u
#define BDO_RAM_REGION_BYTES            0x0200u

#define BDO_RAM_TRAIL(trail)            (0x0100u * (unsigned)(trail))
#define BDO_RAM_TTI_EXPECTED            0x0000u
#define BDO_RAM_TTI_BANK_A              0x0040u
#define BDO_RAM_TTI_BANK_B              0x0080u
#define BDO_RAM_TTI_TX                  0x00C0u
#define BDO_RAM_TTI_BYTES               64u
#define BDO_RAM_PSI_RX                  0x0800u
#define BDO_RAM_PSI_TX                  0x0900u
#define BDO_RAM_FTFL_RX                 0x0A00u
#define BDO_RAM_FTFL_TX                 0x0B00u

#define BDO_RAM_TTI_ADDR(trail, region, index) \
  (BDO_RAM_WINDOW + BDO_RAM_TRAIL(trail) + (region) + (unsigned)(index))

#endif
