/* ============================================================================
 * cist_lbist_regs_dpi.c : logic BIST register header for the testbench
 * ============================================================================
 */

#include <stdint.h>

#include "cist_lbist_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

struct header_constant {
  const char *name;
  uint64_t    value;
};

#define ENTRY(name) { #name, (uint64_t)(name) }

/* ============================================================================
 * Constants that do not depend on the instance size
 * ============================================================================
 */

static const struct header_constant constants[] = {
  ENTRY(CIST_LBIST_ID_VALUE),
  ENTRY(CIST_LBIST_VERSION_VALUE),
  ENTRY(CIST_LBIST_REG_ID),
  ENTRY(CIST_LBIST_REG_VERSION),
  ENTRY(CIST_LBIST_REG_CMD),
  ENTRY(CIST_LBIST_REG_STATUS),
  ENTRY(CIST_LBIST_REG_MODE),
  ENTRY(CIST_LBIST_REG_CHAIN_LEN),
  ENTRY(CIST_LBIST_REG_PATTERN_COUNT),
  ENTRY(CIST_LBIST_REG_SHIFT_DIV),
  ENTRY(CIST_LBIST_REG_SETTLE),
  ENTRY(CIST_LBIST_REG_RESET_WIDTH),
  ENTRY(CIST_LBIST_REG_CAPTURE),
  ENTRY(CIST_LBIST_REG_INIT_BEATS),
  ENTRY(CIST_LBIST_REG_TEST_POINT),
  ENTRY(CIST_LBIST_REG_SNAP_CFG),
  ENTRY(CIST_LBIST_REG_SNAP_POP),
  ENTRY(CIST_LBIST_REG_IRQ_STATUS),
  ENTRY(CIST_LBIST_REG_IRQ_ENABLE),
  ENTRY(CIST_LBIST_REG_SNAP_LO),
  ENTRY(CIST_LBIST_REG_SNAP_HI),
  ENTRY(CIST_LBIST_REG_SIG_LO),
  ENTRY(CIST_LBIST_REG_SIG_HI),
  ENTRY(CIST_LBIST_REG_PRPG_SEED_LO),
  ENTRY(CIST_LBIST_REG_PRPG_SEED_HI),
  ENTRY(CIST_LBIST_REG_MISR_SEED_LO),
  ENTRY(CIST_LBIST_REG_MISR_SEED_HI),
  ENTRY(CIST_LBIST_REG_GOLDEN_LO),
  ENTRY(CIST_LBIST_REG_GOLDEN_HI),
  ENTRY(CIST_LBIST_REG_CHAIN_MASK_BASE),
  ENTRY(CIST_LBIST_CHAIN_MASK_STRIDE),
  ENTRY(CIST_LBIST_STATUS_RESET),
  ENTRY(CIST_LBIST_SETTLE_RESET),
  ENTRY(CIST_LBIST_RESET_WIDTH_RESET),
  ENTRY(CIST_LBIST_VERSION_MINOR_SHIFT),
  ENTRY(CIST_LBIST_VERSION_MINOR_MASK),
  ENTRY(CIST_LBIST_VERSION_MAJOR_SHIFT),
  ENTRY(CIST_LBIST_VERSION_MAJOR_MASK),
  ENTRY(CIST_LBIST_VERSION_MAJOR_VALUE),
  ENTRY(CIST_LBIST_VERSION_MINOR_VALUE),
  ENTRY(CIST_LBIST_CMD_START),
  ENTRY(CIST_LBIST_CMD_ABORT),
  ENTRY(CIST_LBIST_STATUS_BUSY),
  ENTRY(CIST_LBIST_STATUS_PHASE_SHIFT),
  ENTRY(CIST_LBIST_STATUS_PHASE_MASK),
  ENTRY(CIST_LBIST_STATUS_DONE),
  ENTRY(CIST_LBIST_STATUS_PASS),
  ENTRY(CIST_LBIST_STATUS_FAIL),
  ENTRY(CIST_LBIST_STATUS_ABORTED),
  ENTRY(CIST_LBIST_STATUS_REVOKED),
  ENTRY(CIST_LBIST_STATUS_PART_FREE),
  ENTRY(CIST_LBIST_STATUS_FLUSHING),
  ENTRY(CIST_LBIST_STATUS_SNAP_COUNT_SHIFT),
  ENTRY(CIST_LBIST_STATUS_SNAP_COUNT_MASK),
  ENTRY(CIST_LBIST_STATUS_SNAP_OVF),
  ENTRY(CIST_LBIST_PHASE_IDLE),
  ENTRY(CIST_LBIST_PHASE_REQUEST),
  ENTRY(CIST_LBIST_PHASE_SETUP),
  ENTRY(CIST_LBIST_PHASE_LOAD),
  ENTRY(CIST_LBIST_PHASE_CAPTURE),
  ENTRY(CIST_LBIST_PHASE_UNLOAD),
  ENTRY(CIST_LBIST_PHASE_FINISH),
  ENTRY(CIST_LBIST_MODE_MASK),
  ENTRY(CIST_LBIST_MODE_LBIST),
  ENTRY(CIST_LBIST_MODE_COMPRESS),
  ENTRY(CIST_LBIST_MODE_BYPASS),
  ENTRY(CIST_LBIST_PATTERN_COUNT_MASK),
  ENTRY(CIST_LBIST_SHIFT_DIV_MASK),
  ENTRY(CIST_LBIST_SETTLE_MASK),
  ENTRY(CIST_LBIST_SETTLE_MIN),
  ENTRY(CIST_LBIST_SETTLE_MAX),
  ENTRY(CIST_LBIST_RESET_WIDTH_MASK),
  ENTRY(CIST_LBIST_RESET_WIDTH_MIN),
  ENTRY(CIST_LBIST_RESET_WIDTH_MAX),
  ENTRY(CIST_LBIST_INIT_BEATS_MASK),
  ENTRY(CIST_LBIST_TEST_POINT_EN),
  ENTRY(CIST_LBIST_CAPTURE_TRAIN_SHIFT),
  ENTRY(CIST_LBIST_CAPTURE_TRAIN_MASK),
  ENTRY(CIST_LBIST_CAPTURE_DOMAINS_SHIFT),
  ENTRY(CIST_LBIST_SNAP_CFG_INTERVAL_SHIFT),
  ENTRY(CIST_LBIST_SNAP_CFG_INTERVAL_MASK),
  ENTRY(CIST_LBIST_SNAP_CFG_EN),
  ENTRY(CIST_LBIST_SNAP_POP),
  ENTRY(CIST_LBIST_IRQ_RUN_END),
};

#define CONSTANT_COUNT ((int)(sizeof(constants) / sizeof(constants[0])))

int cist_lbist_hdr_count(void) {
  return CONSTANT_COUNT;
}

const char *cist_lbist_hdr_name(int index) {
  if (index < 0 || index >= CONSTANT_COUNT) {
    return "";
  }
  return constants[index].name;
}

uint64_t cist_lbist_hdr_value(int index) {
  if (index < 0 || index >= CONSTANT_COUNT) {
    return 0;
  }
  return constants[index].value;
}

/* ============================================================================
 * Macros that follow the instance size
 * ============================================================================
 */

/* The size macros are replaced by the arguments, so each derived macro is
 * evaluated for the size under test. */
#undef CIST_LBIST_NUM_CHAINS
#undef CIST_LBIST_NUM_DOMAINS
#undef CIST_LBIST_CHAIN_LEN_W
#define CIST_LBIST_NUM_CHAINS  num_chains
#define CIST_LBIST_NUM_DOMAINS num_domains
#define CIST_LBIST_CHAIN_LEN_W chain_len_w

uint32_t cist_lbist_hdr_mask_words(uint32_t num_chains) {
  return CIST_LBIST_MASK_WORDS;
}

uint32_t cist_lbist_hdr_capture_reset(uint32_t num_domains) {
  return CIST_LBIST_CAPTURE_RESET;
}

uint32_t cist_lbist_hdr_capture_domains_mask(uint32_t num_domains) {
  return CIST_LBIST_CAPTURE_DOMAINS_MASK;
}

uint32_t cist_lbist_hdr_chain_len_mask(uint32_t chain_len_w) {
  return CIST_LBIST_CHAIN_LEN_MASK;
}

uint32_t cist_lbist_hdr_chain_mask_reg(int index) {
  return CIST_LBIST_REG_CHAIN_MASK(index);
}

uint32_t cist_lbist_hdr_chain_mask_word(int chain) {
  return CIST_LBIST_CHAIN_MASK_WORD(chain);
}

uint32_t cist_lbist_hdr_chain_mask_bit(int chain) {
  return CIST_LBIST_CHAIN_MASK_BIT(chain);
}

#ifdef __cplusplus
}
#endif
