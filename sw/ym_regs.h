/* yurt-met registers, written by hand from the register map of the yurt-met interface */

#ifndef YM_REGS_H
#define YM_REGS_H

#include <stdint.h>

/* Block identification: [31:16] 0x594D, [15:8] major, [7:0] minor release */
#define YM_ID                      0x000u
#define YM_ID_VALUE                0x594D0107u

/* Control and status */
#define YM_CTRL                    0x004u
#define YM_CTRL_ENABLE             (1u << 0)

#define YM_STATUS                  0x008u
#define YM_STATUS_RUNNING          (1u << 0)
#define YM_STATUS_LOCKED           (1u << 1)
#define YM_STATUS_BUSY             (1u << 2)
#define YM_STATUS_ACTIVE_BANK      (1u << 3)
#define YM_STATUS_SWITCH_PENDING   (1u << 4)

/* Interrupts: IRQ_STATUS is sticky and write-one-to-clear, IRQ_MASK has the same bits */
#define YM_IRQ_STATUS              0x00Cu
#define YM_IRQ_MASK                0x010u
#define YM_IRQ_SYNC_ERROR          (1u << 0)
#define YM_IRQ_LATE_COMMIT         (1u << 1)
#define YM_IRQ_RECORD_CUT          (1u << 2)
#define YM_IRQ_RECORD_DROP         (1u << 3)
#define YM_IRQ_CASCADE_INCOMPLETE  (1u << 4)
#define YM_IRQ_WATCHDOG            (1u << 5)
#define YM_IRQ_TOPN_CUT            (1u << 6)
#define YM_IRQ_TOPN_DROP           (1u << 7)
#define YM_IRQ_ALL                 0xFFu

#define YM_COUNTER_CLEAR           0x014u
#define YM_COUNTER_CLEAR_ALL       (1u << 0)

/* Static settings, written only while CTRL.enable and STATUS.busy are clear */
#define YM_LATENCY                 0x020u
#define YM_LATENCY_MASK            0x1FFu
#define YM_LATENCY_MIN             352u
#define YM_LATENCY_MAX             508u
#define YM_LATENCY_RESET           384u

#define YM_LINK_ENABLE             0x024u
#define YM_LINK_ENABLE_MASK        0x3Fu
#define YM_LINK_ENABLE_RESET       0x3Fu

#define YM_LINK_ID                 0x028u
#define YM_LINK_ID_SHIFT(link)     (3u * (link))
#define YM_LINK_ID_FIELD_MASK      0x7u
#define YM_LINK_ID_RESET           0x2C688u

#define YM_CHAIN_POS               0x02Cu
#define YM_CHAIN_POS_MASK          0x7u

#define YM_RELOCK                  0x030u
#define YM_RELOCK_MASK             0xFFu
#define YM_RELOCK_MIN              1u
#define YM_RELOCK_RESET            4u

#define YM_TIMEOUT                 0x034u
#define YM_TIMEOUT_MASK            0xFFu
#define YM_TIMEOUT_MIN             1u
#define YM_TIMEOUT_RESET           16u

#define YM_SAT_POLICY              0x038u
#define YM_SAT_POLICY_MASK         0x3Fu

#define YM_CASCADE_WINDOW          0x03Cu
#define YM_CASCADE_WINDOW_MASK     0x3Fu
#define YM_CASCADE_WINDOW_MAX      35u
#define YM_CASCADE_WINDOW_RESET    32u

#define YM_DEFAULT_Z0              0x040u
#define YM_DEFAULT_Z0_MASK         0x3FFu

/* Slot count of the timer, read-only, 16 bits, wrapping, not cleared by COUNTER_CLEAR */
#define YM_SLOT_COUNT              0x050u

/* Counters, read-only, 16 bits, saturating */
#define YM_SYNC_ERRORS             0x054u
#define YM_RECORD_DROPS            0x058u
#define YM_RECORD_CUTS             0x05Cu
#define YM_CASCADE_DISCARDS        0x060u
#define YM_WATCHDOG_COUNT          0x064u
#define YM_TOPN_CUTS               0x068u
#define YM_TOPN_DROPS              0x06Cu
#define YM_COUNTER_MASK            0xFFFFu

/* Banked settings, written to and read from the staging bank */
#define YM_TRK_CUT                 0x100u
#define YM_CLU_CUT                 0x104u
#define YM_MU_CUT                  0x108u
#define YM_CUT_PT_MIN_SHIFT        0u
#define YM_CUT_PT_MIN_MASK         0x3FFFu
#define YM_CUT_QUAL_MIN_SHIFT      16u
#define YM_CUT_QUAL_MIN_MASK       0x7u
#define YM_CUT_ETA_MAX_SHIFT       20u
#define YM_CUT_ETA_MAX_MASK        0x7FFu
#define YM_CUT_RESET               0x7FF00000u

#define YM_Z0_RANGE                0x10Cu
#define YM_Z0_RANGE_MIN_SHIFT      0u
#define YM_Z0_RANGE_MAX_SHIFT      16u
#define YM_Z0_RANGE_FIELD_MASK     0x3FFu
#define YM_Z0_RANGE_RESET          0x01FF0200u

#define YM_LINK_DR2                0x110u
#define YM_LINK_DR2_RESET          1024u
#define YM_ENERGY_MARGIN           0x114u
#define YM_ENERGY_MARGIN_MASK      0x3FFFu
#define YM_ENERGY_MARGIN_RESET     0x3FFFu
#define YM_MUON_DR2                0x118u
#define YM_MUON_DR2_RESET          256u
#define YM_PV_DZ                   0x11Cu
#define YM_PV_DZ_MASK              0x3FFu
#define YM_PV_DZ_RESET             40u
#define YM_CONE_DR2                0x120u
#define YM_CONE_DR2_RESET          16384u
#define YM_MIN_DR2                 0x124u
#define YM_MIN_DR2_RESET           16u
#define YM_DR2_MASK                0x1FFFFu

#define YM_ZONE_ETA01              0x128u
#define YM_ZONE_ETA0_SHIFT         0u
#define YM_ZONE_ETA1_SHIFT         16u
#define YM_ZONE_ETA01_RESET        0x07FF07FFu
#define YM_ZONE_ETA2               0x12Cu
#define YM_ZONE_ETA2_RESET         0x7FFu
#define YM_ZONE_ETA_MASK           0x7FFu

#define YM_LOG_OFFSET              0x130u
#define YM_LOG_OFFSET_MASK         0x3FFu

/* Seeded-cone jets: a write outside the range is refused */
#define YM_JET_SEED_PT             0x134u
#define YM_JET_SEED_PT_MASK        0x3FFFu
#define YM_JET_SEED_PT_MIN         1u
#define YM_JET_SEED_PT_MAX         16383u
#define YM_JET_SEED_PT_RESET       20u

#define YM_JET_CONE_DR2            0x138u
#define YM_JET_CONE_DR2_MASK       0x3FFFFu
#define YM_JET_CONE_DR2_MIN        1u
#define YM_JET_CONE_DR2_MAX        261121u
#define YM_JET_CONE_DR2_RESET      65536u

/* HT and MHT jets: every value is legal */
#define YM_HT_JET_PT               0x13Cu
#define YM_HT_JET_PT_MASK          0x1FFFFFu
#define YM_HT_JET_PT_RESET         120u

/* Write the event number at which the staging bank becomes active */
#define YM_COMMIT                  0x140u
#define YM_COMMIT_EVENT_MASK       0xFFFFu

#define YM_HT_JET_ETA              0x144u
#define YM_HT_JET_ETA_MASK         0x7FFu
#define YM_HT_JET_ETA_RESET        2047u

/* Isolation seeds and their dR2 bounds: a write outside the range is refused */
#define YM_ISO_E_PT                0x148u
#define YM_ISO_G_PT                0x14Cu
#define YM_ISO_TAU_PT              0x150u
#define YM_ISO_PT_MASK             0x3FFFu
#define YM_ISO_PT_MIN              1u
#define YM_ISO_PT_MAX              16383u
#define YM_ISO_E_PT_RESET          40u
#define YM_ISO_G_PT_RESET          40u
#define YM_ISO_TAU_PT_RESET        60u

#define YM_ISO_EG_CONE_DR2         0x154u
#define YM_ISO_EG_INNER_DR2        0x158u
#define YM_ISO_TAU_CONE_DR2        0x15Cu
#define YM_ISO_TAU_INNER_DR2       0x160u
#define YM_ISO_DR2_MASK            0x3FFFFu
#define YM_ISO_CONE_DR2_MIN        1u
#define YM_ISO_INNER_DR2_MIN       0u
#define YM_ISO_DR2_MAX             261121u
#define YM_ISO_EG_CONE_DR2_RESET   36864u
#define YM_ISO_EG_INNER_DR2_RESET  64u
#define YM_ISO_TAU_CONE_DR2_RESET  65536u
#define YM_ISO_TAU_INNER_DR2_RESET 4096u

/* Hadronic taus: a write outside the range is refused, TAU_ISO_REL takes every value */
#define YM_TAU_SIGNAL_DR2          0x164u
#define YM_TAU_SIGNAL_DR2_MASK     0x3FFFFu
#define YM_TAU_SIGNAL_DR2_MIN      1u
#define YM_TAU_SIGNAL_DR2_MAX      261121u
#define YM_TAU_SIGNAL_DR2_RESET    4096u

#define YM_TAU_PI0_PT              0x168u
#define YM_TAU_PI0_PT_MASK         0x3FFFu
#define YM_TAU_PI0_PT_MIN          1u
#define YM_TAU_PI0_PT_MAX          16383u
#define YM_TAU_PI0_PT_RESET        10u

/* TAU_ISO_REL is in 1/128: a tau is isolated when 128 x iso <= TAU_ISO_REL x pT */
#define YM_TAU_ISO_REL             0x16Cu
#define YM_TAU_ISO_REL_MASK        0xFFu
#define YM_TAU_ISO_REL_ONE         128u
#define YM_TAU_ISO_REL_RESET       32u

/* Jet energy calibration: every value is legal, and both table banks must be written before the
   enable is set */
#define YM_JET_CAL_CTRL            0x170u
#define YM_JET_CAL_ENABLE          (1u << 0)
#define YM_JET_CAL_SHIFT_SHIFT     8u
#define YM_JET_CAL_SHIFT_MASK      0xFu
#define YM_JET_CAL_ENABLE_RESET    0u
#define YM_JET_CAL_SHIFT_RESET     5u
#define YM_JET_CAL_CTRL_RESET      0x00000500u

/* Drop counters per link and reason, read-only, 16 bits, saturating */
#define YM_DROPS(link, reason)     (0x400u + 64u * (link) + 4u * (reason))

enum ym_drop_reason {
  YM_REASON_CRC = 0,
  YM_REASON_SHORT = 1,
  YM_REASON_LONG = 2,
  YM_REASON_TIMEOUT = 3,
  YM_REASON_OVERCAP = 4,
  YM_REASON_SKIPPED = 5,
  YM_REASON_STALE = 6,
  YM_REASON_DUPLICATE = 7,
  YM_REASON_WINDOW = 8,
  YM_REASON_INCOMPLETE = 9,
  YM_REASON_RANGE = 10,
  YM_REASON_CUT = 11,
  YM_REASON_SATURATED = 12,
  YM_REASON_CAP = 13,
  YM_REASON_GARBAGE = 14,
  YM_REASON_SILENT = 15
};

#define YM_NUM_LINKS               6u
#define YM_NUM_REASONS             16u

/* Weight table of the staging bank: one byte per eta zone, 256 words */
#define YM_WTABLE(index)           (0x800u + 4u * (index))
#define YM_WTABLE_WORDS            256u
#define YM_WTABLE_ZONE_SHIFT(zone) (8u * (zone))

/* Calibration table of the staging bank: word 16e + b / 2 holds the factor of eta bin e and pT
   bin b, in [11:0] for an even b and in [27:16] for an odd b, with 1024 for 1.0 */
#define YM_JET_CAL(index)          (0xC00u + 4u * (index))
#define YM_JET_CAL_WORDS           256u
#define YM_JET_CAL_INDEX(eta_bin, pt_bin) (16u * (eta_bin) + (pt_bin) / 2u)
#define YM_JET_CAL_EVEN_SHIFT      0u
#define YM_JET_CAL_ODD_SHIFT       16u
#define YM_JET_CAL_FACTOR_MASK     0xFFFu
#define YM_JET_CAL_FACTOR_ONE      1024u

#endif /* YM_REGS_H */
