#ifndef BHT_REGS_H
#define BHT_REGS_H

#include <stdint.h>

/* identification and control, CTRL is write-only and reads 0 */
#define BHT_ID                        0x0000u
#define BHT_BUILD                     0x0004u
#define BHT_CTRL                      0x0008u
#define BHT_STATUS                    0x000Cu
#define BHT_SCRUB                     0x0010u
#define BHT_TABLE_ERROR               0x0014u

#define BHT_ID_VALUE                  0x42485401u

#define BHT_BUILD_ESTIMATOR_SHIFT     0u
#define BHT_BUILD_ESTIMATOR_MASK      0x00000001u
#define BHT_BUILD_VERTEX_SHIFT        1u
#define BHT_BUILD_VERTEX_MASK         0x00000002u
#define BHT_BUILD_SKEW_SHIFT          8u
#define BHT_BUILD_SKEW_MASK           0x0000FF00u
#define BHT_BUILD_LATENCY_SHIFT       16u
#define BHT_BUILD_LATENCY_MASK        0xFFFF0000u

#define BHT_CTRL_COMMIT               0x00000001u
#define BHT_CTRL_RELOCK               0x00000002u
#define BHT_CTRL_CLEAR_COUNTERS       0x00000004u

#define BHT_STATUS_LOCKED             0x00000001u
#define BHT_STATUS_COMMIT_PENDING     0x00000002u
#define BHT_STATUS_EVENT_ID_SHIFT     16u
#define BHT_STATUS_EVENT_ID_MASK      0xFFFF0000u

#define BHT_SCRUB_ENABLE              0x00000001u

/* latest uncorrectable table find, read-only, cleared with the counters */
#define BHT_TABLE_ERROR_INDEX_SHIFT   0u
#define BHT_TABLE_ERROR_INDEX_MASK    0x000000FFu
#define BHT_TABLE_ERROR_PAIR_SHIFT    8u
#define BHT_TABLE_ERROR_PAIR_MASK     0x00000F00u
#define BHT_TABLE_ERROR_VALID         0x80000000u

/* configuration, the staging set read-write and the active set read-only,
   with the same layout */
#define BHT_STAGE_BASE                0x0100u
#define BHT_ACTIVE_BASE               0x0200u
#define BHT_STAGE(offset)             (BHT_STAGE_BASE + (offset))
#define BHT_ACTIVE(offset)            (BHT_ACTIVE_BASE + (offset))

#define BHT_CFG_LINK_ENABLE           0x00u
#define BHT_CFG_HOUGH                 0x04u
#define BHT_CFG_PHI_BOUNDARY          0x08u
#define BHT_CFG_PHI_ORIGIN            0x0Cu
#define BHT_CFG_ETA_LOW               0x10u
#define BHT_CFG_ETA_HIGH              0x14u
#define BHT_CFG_CUTS                  0x18u
#define BHT_CFG_GAIN                  0x1Cu
#define BHT_CFG_VERTEX_WEIGHT(j)      (0x20u + 4u * (j))

/* reset values of the configuration words */
#define BHT_CFG_LINK_ENABLE_RESET     0x0003FFFFu
#define BHT_CFG_HOUGH_RESET           0x45201B58u
#define BHT_CFG_PHI_BOUNDARY_RESET    0x02002000u
#define BHT_CFG_PHI_ORIGIN_RESET      0x30001000u
#define BHT_CFG_ETA_LOW_RESET         0x00000E00u
#define BHT_CFG_ETA_HIGH_RESET        0x00400200u
#define BHT_CFG_CUTS_RESET            0x0FFF0400u
#define BHT_CFG_GAIN_RESET            0x0004095Du
#define BHT_VERTEX_WEIGHT_RESET(i)    (32u - (i))

#define BHT_LINK_ENABLE_SHIFT         0u
#define BHT_LINK_ENABLE_MASK          0x0003FFFFu

#define BHT_K_SHIFT                   0u
#define BHT_K_MASK                    0x0000FFFFu
#define BHT_BEND_TOL_SHIFT            16u
#define BHT_BEND_TOL_MASK             0x00FF0000u
#define BHT_PEAK_THRESHOLD_SHIFT      24u
#define BHT_PEAK_THRESHOLD_MASK       0x07000000u
#define BHT_MIN_LAYERS_SHIFT          28u
#define BHT_MIN_LAYERS_MASK           0x70000000u

#define BHT_PHI_BOUNDARY_SHIFT        0u
#define BHT_PHI_BOUNDARY_MASK         0x00003FFFu
#define BHT_PHI_MARGIN_SHIFT          16u
#define BHT_PHI_MARGIN_MASK           0x0FFF0000u

#define BHT_PHI_ORIGIN0_SHIFT         0u
#define BHT_PHI_ORIGIN0_MASK          0x00003FFFu
#define BHT_PHI_ORIGIN1_SHIFT         16u
#define BHT_PHI_ORIGIN1_MASK          0x3FFF0000u

/* eta boundaries are signed with 9 fraction bits */
#define BHT_ETA_T1_SHIFT              0u
#define BHT_ETA_T1_MASK               0x00000FFFu
#define BHT_ETA_T2_SHIFT              16u
#define BHT_ETA_T2_MASK               0x0FFF0000u
#define BHT_ETA_T3_SHIFT              0u
#define BHT_ETA_T3_MASK               0x00000FFFu
#define BHT_ETA_MARGIN_SHIFT          16u
#define BHT_ETA_MARGIN_MASK           0x0FFF0000u

#define BHT_RESIDUAL_CUT_SHIFT        0u
#define BHT_RESIDUAL_CUT_MASK         0x00000FFFu
#define BHT_CHI2_CUT_SHIFT            16u
#define BHT_CHI2_CUT_MASK             0x0FFF0000u

#define BHT_QPT_GAIN_SHIFT            0u
#define BHT_QPT_GAIN_MASK             0x0000FFFFu
#define BHT_VERTEX_WINDOW_SHIFT       16u
#define BHT_VERTEX_WINDOW_MASK        0x00FF0000u

/* vertex_weight[4 j + n] sits in byte n of word j */
#define BHT_VERTEX_WEIGHTS            32u
#define BHT_VERTEX_WEIGHT_SHIFT(n)    (8u * (n))
#define BHT_VERTEX_WEIGHT_MASK(n)     (0xFFu << (8u * (n)))

/* counters, read-only, 16 bits, saturating, zero after reset and after
   CTRL.CLEAR_COUNTERS */
#define BHT_COUNTER_MASK              0x0000FFFFu

#define BHT_LINKS                     18u
#define BHT_SECTORS                   8u
#define BHT_PAIRS                     9u

#define BHT_ERR_MISSING               0u
#define BHT_ERR_MISALIGNED            1u
#define BHT_ERR_TIMEOUT               2u
#define BHT_ERR_FRAMING               3u
#define BHT_ERR_CRC                   4u

#define BHT_ERR_KINDS                 5u

#define BHT_LINK_COUNT(link, kind)    (0x0400u + 32u * (link) + 4u * (kind))
#define BHT_TRUNC_COUNT(sector)       (0x0800u + 4u * (sector))
#define BHT_OVERFLOW_COUNT(sector)    (0x0820u + 4u * (sector))
#define BHT_BEND_DROP_COUNT           0x0840u
#define BHT_FIT_REJECT_COUNT          0x0844u
#define BHT_OWNER_DROP_COUNT          0x0848u
#define BHT_EVENT_COUNT               0x084Cu
#define BHT_RESYNC_COUNT              0x0850u
#define BHT_LOCK_COUNT                0x0854u
#define BHT_DUP_DROP_COUNT            0x0858u
#define BHT_CORRECTION_COUNT          0x085Cu
#define BHT_UNCORRECTABLE_COUNT       0x0860u
#define BHT_TABLE_DROP_COUNT          0x0864u
#define BHT_SWEEP_COUNT               0x0868u
#define BHT_UPSET_COUNT               0x086Cu

/* geometry tables, write the low word first; reset leaves them unchanged and
   empties the low word held for the next high-word write */
#define BHT_LUT_ENTRIES               256u
#define BHT_LUT_LOW(pair, entry)      (0x4000u + 0x800u * (pair) + 8u * (entry))
#define BHT_LUT_HIGH(pair, entry)     (BHT_LUT_LOW(pair, entry) + 4u)

/* fields of a table entry, in the 64-bit word */
#define BHT_LUT_ENABLE_SHIFT          63u
#define BHT_LUT_ENABLE_MASK           0x8000000000000000ull
#define BHT_LUT_LAYER_SHIFT           60u
#define BHT_LUT_LAYER_MASK            0x7000000000000000ull
#define BHT_LUT_RADIUS_SHIFT          48u
#define BHT_LUT_RADIUS_MASK           0x0FFF000000000000ull
#define BHT_LUT_PHI_ORIGIN_SHIFT      34u
#define BHT_LUT_PHI_ORIGIN_MASK       0x0000FFFC00000000ull
#define BHT_LUT_PHI_PITCH_SHIFT       26u
#define BHT_LUT_PHI_PITCH_MASK        0x00000003FC000000ull
#define BHT_LUT_Z_ORIGIN_SHIFT        12u
#define BHT_LUT_Z_ORIGIN_MASK         0x0000000003FFF000ull
#define BHT_LUT_Z_PITCH_SHIFT         6u
#define BHT_LUT_Z_PITCH_MASK          0x0000000000000FC0ull
#define BHT_LUT_BEND_SCALE_SHIFT      0u
#define BHT_LUT_BEND_SCALE_MASK       0x000000000000003Full

#define BHT_FIELD(value, name)        (((uint32_t)(value) << name##_SHIFT) & name##_MASK)
#define BHT_GET(word, name)           (((uint32_t)(word) & name##_MASK) >> name##_SHIFT)
#define BHT_LUT_FIELD(value, name)    (((uint64_t)(value) << name##_SHIFT) & name##_MASK)

#endif
