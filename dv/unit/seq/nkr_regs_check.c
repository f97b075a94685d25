/* ==========================================================================
 * nkr_regs_check.c  Register header values for the seq testbench
 * ========================================================================== */
#include <string.h>

#include "sw/nkr_regs.h"

/* Verilator builds this file as C++, a plain C compiler as C11. */
#ifdef __cplusplus
#define NKR_STATIC_ASSERT(condition, message) static_assert(condition, message)
#define NKR_EXPORT extern "C"
#else
#define NKR_STATIC_ASSERT(condition, message) _Static_assert(condition, message)
#define NKR_EXPORT
#endif

/* Compile-time checks */
NKR_STATIC_ASSERT(NKR_REG_ID == 0x0000u, "ID address");
NKR_STATIC_ASSERT(NKR_REG_COMMIT == 0x003Cu, "COMMIT address");
NKR_STATIC_ASSERT(NKR_REG_ACTIVE(NKR_REG_CFG_MTO) == 0x0138u, "ACTIVE copy of CFG_MTO");
NKR_STATIC_ASSERT(NKR_REG_CNT(NKR_CNT_UL_OVF) == 0x00A0u, "UL_OVF counter address");
NKR_STATIC_ASSERT(NKR_REG_SCHED(19) == 0x044Cu, "last schedule slot");
NKR_STATIC_ASSERT(NKR_REG_PILOT(4095) == 0x7FFCu, "last pilot entry");
NKR_STATIC_ASSERT(NKR_ERR_BIT(NKR_ERR_STALE_EPOCH) == 0x01000000u, "last error bit");
NKR_STATIC_ASSERT((NKR_ERR_MASK >> NKR_ERR_STALE_EPOCH) == 1u, "mask ends at the last bit");
NKR_STATIC_ASSERT(NKR_REG_CNT(NKR_CNT_COUNT - 1u) == 0x00C0u, "last counter address");
NKR_STATIC_ASSERT(NKR_REG_DL_SAT(127) == 0x0DFCu, "last DL_SAT of the largest build");
NKR_STATIC_ASSERT((NKR_ERR_MASK & NKR_ERR_BIT(NKR_ERR_COMMIT)) != 0u, "COMMIT inside the mask");
NKR_STATIC_ASSERT(NKR_SCHED_MASK(13) == 0x0C000000u, "symbol 13 class field");

/* Named values for the comparison with nkr_defs.vh, -1 when unknown */
struct nkr_named_value {
  const char *name;
  long long value;
};

static const struct nkr_named_value nkr_values[] = {
    {"NKR_REG_ID", NKR_REG_ID},
    {"NKR_REG_BUILD", NKR_REG_BUILD},
    {"NKR_REG_ROLE", NKR_REG_ROLE},
    {"NKR_REG_CFG_LAYERS", NKR_REG_CFG_LAYERS},
    {"NKR_REG_CFG_PRB", NKR_REG_CFG_PRB},
    {"NKR_REG_CFG_BUNDLE", NKR_REG_CFG_BUNDLE},
    {"NKR_REG_CFG_GAIN", NKR_REG_CFG_GAIN},
    {"NKR_REG_CFG_FLOOR", NKR_REG_CFG_FLOOR},
    {"NKR_REG_CFG_ZF_TH", NKR_REG_CFG_ZF_TH},
    {"NKR_REG_CFG_MM_TH", NKR_REG_CFG_MM_TH},
    {"NKR_REG_CFG_ID", NKR_REG_CFG_ID},
    {"NKR_REG_CFG_BTO", NKR_REG_CFG_BTO},
    {"NKR_REG_CFG_CTO", NKR_REG_CFG_CTO},
    {"NKR_REG_CFG_MTO", NKR_REG_CFG_MTO},
    {"NKR_REG_COMMIT", NKR_REG_COMMIT},
    {"NKR_REG_STATUS", NKR_REG_STATUS},
    {"NKR_REG_ERR", NKR_REG_ERR},
    {"NKR_REG_IRQ_EN", NKR_REG_IRQ_EN},
    {"NKR_REG_IRQ_STATUS", NKR_REG_IRQ_STATUS},
    {"NKR_REG_PWR_SYM", NKR_REG_PWR_SYM},
    {"NKR_REG_PWR_LO", NKR_REG_PWR_LO},
    {"NKR_REG_PWR_HI", NKR_REG_PWR_HI},
    {"NKR_REG_PWR_COUNT", NKR_REG_PWR_COUNT},
    {"NKR_REG_CNT_BASE", NKR_REG_CNT_BASE},
    {"NKR_REG_ACTIVE_OFS", NKR_REG_ACTIVE_OFS},
    {"NKR_REG_SCHED_BASE", NKR_REG_SCHED_BASE},
    {"NKR_REG_SAT_BASE", NKR_REG_SAT_BASE},
    {"NKR_REG_DL_SAT_BASE", NKR_REG_DL_SAT_BASE},
    {"NKR_REG_PILOT_BASE", NKR_REG_PILOT_BASE},
    {"NKR_REG_CAL_BASE", NKR_REG_CAL_BASE},
    {"NKR_ID_VALUE", NKR_ID_VALUE},
    {"NKR_ROLE_ROOT", NKR_ROLE_ROOT},
    {"NKR_ROLE_PARENT_EN", NKR_ROLE_PARENT_EN},
    {"NKR_ROLE_CHILD0_EN", NKR_ROLE_CHILD0_EN},
    {"NKR_ROLE_CHILD1_EN", NKR_ROLE_CHILD1_EN},
    {"NKR_ROLE_UL_EN", NKR_ROLE_UL_EN},
    {"NKR_ROLE_DL_EN", NKR_ROLE_DL_EN},
    {"NKR_COMMIT_ARM", NKR_COMMIT_ARM},
    {"NKR_CLASS_NONE", NKR_CLASS_NONE},
    {"NKR_CLASS_DATA", NKR_CLASS_DATA},
    {"NKR_CLASS_PILOT", NKR_CLASS_PILOT},
    {"NKR_CLASS_DL", NKR_CLASS_DL},
    {"NKR_SLOTS", NKR_SLOTS},
    {"NKR_SYMBOLS", NKR_SYMBOLS},
    {"NKR_ERR_FRAMING", NKR_ERR_FRAMING},
    {"NKR_ERR_IN_SAT", NKR_ERR_IN_SAT},
    {"NKR_ERR_EST_SAT", NKR_ERR_EST_SAT},
    {"NKR_ERR_CFG_ILLEGAL", NKR_ERR_CFG_ILLEGAL},
    {"NKR_ERR_NO_SLOT", NKR_ERR_NO_SLOT},
    {"NKR_ERR_BUNDLE_TO", NKR_ERR_BUNDLE_TO},
    {"NKR_ERR_CHILD_TO", NKR_ERR_CHILD_TO},
    {"NKR_ERR_STALE", NKR_ERR_STALE},
    {"NKR_ERR_MERGE_TO", NKR_ERR_MERGE_TO},
    {"NKR_ERR_ZF_ILL", NKR_ERR_ZF_ILL},
    {"NKR_ERR_MMSE_SING", NKR_ERR_MMSE_SING},
    {"NKR_ERR_WEIGHT_SAT", NKR_ERR_WEIGHT_SAT},
    {"NKR_ERR_GEN_MISM", NKR_ERR_GEN_MISM},
    {"NKR_ERR_LINK_CRC", NKR_ERR_LINK_CRC},
    {"NKR_ERR_REPLAY", NKR_ERR_REPLAY},
    {"NKR_ERR_LINK_DOWN", NKR_ERR_LINK_DOWN},
    {"NKR_ERR_UL_OVF", NKR_ERR_UL_OVF},
    {"NKR_ERR_FIFO_OVF", NKR_ERR_FIFO_OVF},
    {"NKR_ERR_DL_SAT", NKR_ERR_DL_SAT},
    {"NKR_ERR_NO_WEIGHTS", NKR_ERR_NO_WEIGHTS},
    {"NKR_ERR_COMMIT", NKR_ERR_COMMIT},
    {"NKR_ERR_CFG_MISM", NKR_ERR_CFG_MISM},
    {"NKR_ERR_CFG_LATE", NKR_ERR_CFG_LATE},
    {"NKR_ERR_PILOT_UNSET", NKR_ERR_PILOT_UNSET},
    {"NKR_ERR_STALE_EPOCH", NKR_ERR_STALE_EPOCH},
    {"NKR_CNT_UL_RE_IN", NKR_CNT_UL_RE_IN},
    {"NKR_CNT_UL_RE_OUT", NKR_CNT_UL_RE_OUT},
    {"NKR_CNT_UL_RE_FLAG", NKR_CNT_UL_RE_FLAG},
    {"NKR_CNT_BUNDLE_OK", NKR_CNT_BUNDLE_OK},
    {"NKR_CNT_BUNDLE_BAD", NKR_CNT_BUNDLE_BAD},
    {"NKR_CNT_EST_SAT", NKR_CNT_EST_SAT},
    {"NKR_CNT_WEIGHT_SAT", NKR_CNT_WEIGHT_SAT},
    {"NKR_CNT_STALE", NKR_CNT_STALE},
    {"NKR_CNT_UL_OVF", NKR_CNT_UL_OVF},
    {"NKR_CNT_CRC", NKR_CNT_CRC},
    {"NKR_CNT_REPLAY", NKR_CNT_REPLAY},
    {"NKR_CNT_DL_RE_IN", NKR_CNT_DL_RE_IN},
    {"NKR_CNT_DL_RE_OUT", NKR_CNT_DL_RE_OUT},
    {"NKR_CNT_FRAMING", NKR_CNT_FRAMING},
    {"NKR_CNT_FIFO_OVF", NKR_CNT_FIFO_OVF},
    {"NKR_CNT_DL_SAT", NKR_CNT_DL_SAT},
    {"NKR_CNT_STALE_EPOCH", NKR_CNT_STALE_EPOCH},
    {"NKR_CNT_COUNT", NKR_CNT_COUNT},
    {"NKR_RST_LAYERS", NKR_RST_LAYERS},
    {"NKR_RST_PRB_FIRST", NKR_RST_PRB_FIRST},
    {"NKR_RST_PRB_COUNT", NKR_RST_PRB_COUNT},
    {"NKR_RST_P", NKR_RST_P},
    {"NKR_RST_L", NKR_RST_L},
    {"NKR_RST_F", NKR_RST_F},
    {"NKR_RST_GAIN_REF", NKR_RST_GAIN_REF},
    {"NKR_RST_FLOOR", NKR_RST_FLOOR},
    {"NKR_RST_ZF_TH", NKR_RST_ZF_TH},
    {"NKR_RST_MM_TH", NKR_RST_MM_TH},
    {"NKR_RST_BTO", NKR_RST_BTO},
    {"NKR_RST_TIMEOUT", NKR_RST_TIMEOUT},
};

NKR_EXPORT long long nkr_regs_value(const char *name) {
  size_t i;
  for (i = 0; i < sizeof nkr_values / sizeof nkr_values[0]; i++) {
    if (strcmp(nkr_values[i].name, name) == 0) {
      return nkr_values[i].value;
    }
  }
  return -1;
}

/* Field layout of the header against the register images the testbench
 * builds by hand: CFG_BUNDLE with P, L, ZF and F, CFG_PRB, COMMIT. */
NKR_EXPORT unsigned nkr_regs_bundle(unsigned p, unsigned l, unsigned zf, unsigned f) {
  return ((p << NKR_CFG_P_SHIFT) & NKR_CFG_P_MASK) | ((l << NKR_CFG_L_SHIFT) & NKR_CFG_L_MASK) |
         ((zf << NKR_CFG_ZF_SHIFT) & NKR_CFG_ZF_MASK) | ((f << NKR_CFG_F_SHIFT) & NKR_CFG_F_MASK);
}

NKR_EXPORT unsigned nkr_regs_scale(unsigned sum_hi, unsigned sum_lo, unsigned count) {
  return nkr_estimate_scale(((unsigned long long)sum_hi << 32) | sum_lo, count);
}

NKR_EXPORT unsigned nkr_regs_prb(unsigned first, unsigned count) {
  return ((first << NKR_CFG_PRB_FIRST_SHIFT) & NKR_CFG_PRB_FIRST_MASK) |
         ((count << NKR_CFG_PRB_COUNT_SHIFT) & NKR_CFG_PRB_COUNT_MASK);
}

NKR_EXPORT unsigned nkr_regs_commit(unsigned sfn, unsigned slot, unsigned arm) {
  unsigned armed = arm ? NKR_COMMIT_ARM_MASK : 0u;
  return ((sfn << NKR_COMMIT_SFN_SHIFT) & NKR_COMMIT_SFN_MASK) |
         ((slot << NKR_COMMIT_SLOT_SHIFT) & NKR_COMMIT_SLOT_MASK) | armed;
}
