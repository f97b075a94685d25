/* ==========================================================================
 * nkr_regs.h  Nekkar-MIMO register map for software
 * ========================================================================== */
#ifndef NKR_REGS_H
#define NKR_REGS_H

/* Byte addresses on the APB port. Registers are 32 bits wide. */

/* --------------------------------------------------------------------------
 * Register addresses
 * -------------------------------------------------------------------------- */
#define NKR_REG_ID             0x0000u /* RO */
#define NKR_REG_BUILD          0x0004u /* RO */
#define NKR_REG_ROLE           0x0008u /* RW */
#define NKR_REG_CFG_LAYERS     0x0010u /* shadowed */
#define NKR_REG_CFG_PRB        0x0014u /* shadowed */
#define NKR_REG_CFG_BUNDLE     0x0018u /* shadowed */
#define NKR_REG_CFG_GAIN       0x001Cu /* shadowed */
#define NKR_REG_CFG_FLOOR      0x0020u /* shadowed */
#define NKR_REG_CFG_ZF_TH      0x0024u /* shadowed */
#define NKR_REG_CFG_MM_TH      0x0028u /* shadowed */
#define NKR_REG_CFG_ID         0x002Cu /* shadowed */
#define NKR_REG_CFG_BTO        0x0030u /* shadowed */
#define NKR_REG_CFG_CTO        0x0034u /* shadowed */
#define NKR_REG_CFG_MTO        0x0038u /* shadowed */
#define NKR_REG_COMMIT         0x003Cu /* RW */
#define NKR_REG_STATUS         0x0040u /* RO */
#define NKR_REG_ERR            0x0044u /* W1C */
#define NKR_REG_IRQ_EN         0x0048u /* RW */
#define NKR_REG_IRQ_STATUS     0x004Cu /* RO */
#define NKR_REG_PWR_SYM        0x0050u /* RO, a read latches the meter */
#define NKR_REG_PWR_LO         0x0054u /* RO */
#define NKR_REG_PWR_HI         0x0058u /* RO */
#define NKR_REG_PWR_COUNT      0x005Cu /* RO */
#define NKR_REG_CNT_BASE       0x0080u /* RC, counter n at +4n */
#define NKR_REG_ACTIVE_OFS     0x0100u /* RO copy of CFG_LAYERS to CFG_MTO */
#define NKR_REG_SCHED_BASE     0x0400u /* RW, slot s at +4s */
#define NKR_REG_SAT_BASE       0x0800u /* RC, antenna a at +4a */
#define NKR_REG_DL_SAT_BASE    0x0C00u /* RC, antenna a at +4a */
#define NKR_REG_PILOT_BASE     0x4000u /* RW, subcarrier k at +4k */
#define NKR_REG_CAL_BASE       0x8000u /* RW, antenna a at +4a */

#define NKR_REG_CNT(n)         (NKR_REG_CNT_BASE + 4u * (unsigned)(n))
#define NKR_REG_ACTIVE(reg)    ((reg) + NKR_REG_ACTIVE_OFS)
#define NKR_REG_SCHED(s)       (NKR_REG_SCHED_BASE + 4u * (unsigned)(s))
#define NKR_REG_SAT(a)         (NKR_REG_SAT_BASE + 4u * (unsigned)(a))
#define NKR_REG_DL_SAT(a)      (NKR_REG_DL_SAT_BASE + 4u * (unsigned)(a))
#define NKR_REG_PILOT(k)       (NKR_REG_PILOT_BASE + 4u * (unsigned)(k))
#define NKR_REG_CAL(a)         (NKR_REG_CAL_BASE + 4u * (unsigned)(a))

#define NKR_ID_VALUE           0x4E4B5231u
#define NKR_SLOTS              20u
#define NKR_SYMBOLS            14u
#define NKR_PILOT_ENTRIES      4096u
#define NKR_CNT_COUNT          17u

/* --------------------------------------------------------------------------
 * Fields
 * -------------------------------------------------------------------------- */
/* BUILD */
#define NKR_BUILD_ANTENNAS_SHIFT   0u
#define NKR_BUILD_ANTENNAS_MASK    0x000000FFu
#define NKR_BUILD_LAYERS_SHIFT     8u
#define NKR_BUILD_LAYERS_MASK      0x00001F00u
#define NKR_BUILD_PRBS_SHIFT       16u
#define NKR_BUILD_PRBS_MASK        0x01FF0000u

/* ROLE, bit positions */
#define NKR_ROLE_ROOT              0u
#define NKR_ROLE_PARENT_EN         1u
#define NKR_ROLE_CHILD0_EN         2u
#define NKR_ROLE_CHILD1_EN         3u
#define NKR_ROLE_UL_EN             8u
#define NKR_ROLE_DL_EN             9u
#define NKR_ROLE_MASK              0x0000030Fu

/* CFG_LAYERS */
#define NKR_CFG_K_SHIFT            0u
#define NKR_CFG_K_MASK             0x0000001Fu

/* CFG_PRB */
#define NKR_CFG_PRB_FIRST_SHIFT    0u
#define NKR_CFG_PRB_FIRST_MASK     0x000001FFu
#define NKR_CFG_PRB_COUNT_SHIFT    16u
#define NKR_CFG_PRB_COUNT_MASK     0x01FF0000u

/* CFG_BUNDLE */
#define NKR_CFG_P_SHIFT            0u
#define NKR_CFG_P_MASK             0x00000007u
#define NKR_CFG_L_SHIFT            8u
#define NKR_CFG_L_MASK             0x00000700u
#define NKR_CFG_ZF_SHIFT           16u
#define NKR_CFG_ZF_MASK            0x00010000u
#define NKR_CFG_F_SHIFT            24u
#define NKR_CFG_F_MASK             0x07000000u
#define NKR_CFG_F_MIN              1u
#define NKR_CFG_F_MAX              6u

/* CFG_GAIN, CFG_FLOOR, CFG_ZF_TH, CFG_MM_TH, CFG_ID and the timeouts */
#define NKR_CFG_GAIN_SHIFT         0u
#define NKR_CFG_GAIN_MASK          0x0000000Fu
#define NKR_CFG_VALUE16_SHIFT      0u
#define NKR_CFG_VALUE16_MASK       0x0000FFFFu
#define NKR_CFG_ID_SHIFT           0u
#define NKR_CFG_ID_MASK            0x000000FFu

/* COMMIT */
#define NKR_COMMIT_SFN_SHIFT       0u
#define NKR_COMMIT_SFN_MASK        0x000003FFu
#define NKR_COMMIT_SLOT_SHIFT      10u
#define NKR_COMMIT_SLOT_MASK       0x00007C00u
#define NKR_COMMIT_ARM             31u
#define NKR_COMMIT_ARM_MASK        0x80000000u

/* STATUS */
#define NKR_STATUS_LINK_SHIFT      0u
#define NKR_STATUS_LINK_MASK       0x0000000Fu
#define NKR_STATUS_LINK_UP         0u
#define NKR_STATUS_LINK_DN0        1u
#define NKR_STATUS_LINK_DN1        2u
#define NKR_STATUS_ARMED           8u
#define NKR_STATUS_ARMED_MASK      0x00000100u

/* PWR_SYM {sfn, slot, symbol} */
#define NKR_PWR_SYMBOL_SHIFT       0u
#define NKR_PWR_SYMBOL_MASK        0x0000000Fu
#define NKR_PWR_SLOT_SHIFT         4u
#define NKR_PWR_SLOT_MASK          0x000001F0u
#define NKR_PWR_SFN_SHIFT          9u
#define NKR_PWR_SFN_MASK           0x0007FE00u
#define NKR_PWR_HI_MASK            0x0000FFFFu

/* SCHED, symbol y class at [2y+1:2y] */
#define NKR_SCHED_SHIFT(y)         (2u * (unsigned)(y))
#define NKR_SCHED_MASK(y)          (3u << NKR_SCHED_SHIFT(y))
#define NKR_CLASS_NONE             0u
#define NKR_CLASS_DATA             1u
#define NKR_CLASS_PILOT            2u
#define NKR_CLASS_DL               3u

/* SAT and DL_SAT */
#define NKR_SAT_MASK               0x0000FFFFu

/* PILOT, Q1.14 */
#define NKR_PILOT_I_SHIFT          0u
#define NKR_PILOT_I_MASK           0x0000FFFFu
#define NKR_PILOT_Q_SHIFT          16u
#define NKR_PILOT_Q_MASK           0xFFFF0000u

/* --------------------------------------------------------------------------
 * Error and interrupt bits (ERR, IRQ_EN, IRQ_STATUS)
 * -------------------------------------------------------------------------- */
#define NKR_ERR_FRAMING            0u
#define NKR_ERR_IN_SAT             1u
#define NKR_ERR_EST_SAT            2u
#define NKR_ERR_CFG_ILLEGAL        3u
#define NKR_ERR_NO_SLOT            4u
#define NKR_ERR_BUNDLE_TO          5u
#define NKR_ERR_CHILD_TO           6u
#define NKR_ERR_STALE              7u
#define NKR_ERR_MERGE_TO           8u
#define NKR_ERR_ZF_ILL             9u
#define NKR_ERR_MMSE_SING          10u
#define NKR_ERR_WEIGHT_SAT         11u
#define NKR_ERR_GEN_MISM           12u
#define NKR_ERR_LINK_CRC           13u
#define NKR_ERR_REPLAY             14u
#define NKR_ERR_LINK_DOWN          15u
#define NKR_ERR_UL_OVF             16u
#define NKR_ERR_FIFO_OVF           17u
#define NKR_ERR_DL_SAT             18u
#define NKR_ERR_NO_WEIGHTS         19u
#define NKR_ERR_COMMIT             20u /* event, not an error */
#define NKR_ERR_CFG_MISM           21u
#define NKR_ERR_CFG_LATE           22u /* COMMIT named the slot in progress */
#define NKR_ERR_PILOT_UNSET        23u /* pilot entry unwritten since reset */
#define NKR_ERR_STALE_EPOCH        24u /* tree frame of another link session */
#define NKR_ERR_MASK               0x01FFFFFFu
#define NKR_ERR_BIT(e)             (1u << (e))

/* --------------------------------------------------------------------------
 * Event counters, CNT n
 * -------------------------------------------------------------------------- */
#define NKR_CNT_UL_RE_IN           0u
#define NKR_CNT_UL_RE_OUT          1u
#define NKR_CNT_UL_RE_FLAG         2u
#define NKR_CNT_BUNDLE_OK          3u
#define NKR_CNT_BUNDLE_BAD         4u
#define NKR_CNT_EST_SAT            5u
#define NKR_CNT_WEIGHT_SAT         6u
#define NKR_CNT_STALE              7u
#define NKR_CNT_UL_OVF             8u
#define NKR_CNT_CRC                9u
#define NKR_CNT_REPLAY             10u
#define NKR_CNT_DL_RE_IN           11u
#define NKR_CNT_DL_RE_OUT          12u
#define NKR_CNT_FRAMING            13u
#define NKR_CNT_FIFO_OVF           14u
#define NKR_CNT_DL_SAT             15u
#define NKR_CNT_STALE_EPOCH        16u

/* --------------------------------------------------------------------------
 * Reset values of the configuration sets
 * -------------------------------------------------------------------------- */
/* NKR_RST_LAYERS and NKR_RST_PRB_COUNT are the values of the default build
 * (64 antennas, 16 layers, 273 PRBs). A build resets K to its layer count and
 * the PRB count to its PRB count, both read from BUILD. */
#define NKR_RST_LAYERS             16u
#define NKR_RST_PRB_FIRST          0u
#define NKR_RST_PRB_COUNT          273u
#define NKR_RST_P                  2u
#define NKR_RST_L                  4u
#define NKR_RST_F                  4u
#define NKR_RST_GAIN_REF           0u
#define NKR_RST_FLOOR              0x0400u
#define NKR_RST_ZF_TH              0x0010u
#define NKR_RST_MM_TH              0x4000u
#define NKR_RST_BTO                32768u
#define NKR_RST_TIMEOUT            4096u /* CFG_CTO and CFG_MTO */

/* --------------------------------------------------------------------------
 * Estimate scale from the power meter
 * -------------------------------------------------------------------------- */
/* F from the power sum {PWR_HI, PWR_LO} and PWR_COUNT of a pilot symbol:
 * F = min(6, max(1, floor(15 - log2(sum / count) / 2))). */
static inline unsigned nkr_estimate_scale(unsigned long long power_sum, unsigned count) {
  unsigned f;
  for (f = NKR_CFG_F_MIN; f < NKR_CFG_F_MAX; f++) {
    if (power_sum > ((unsigned long long)count << (28u - 2u * f))) {
      return f;
    }
  }
  return NKR_CFG_F_MAX;
}

#endif /* NKR_REGS_H */
