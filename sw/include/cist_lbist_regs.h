/* ============================================================================
 * cist_lbist_regs.h : register map of the logic BIST subsystem
 * ============================================================================
 */

#ifndef CIST_LBIST_REGS_H
#define CIST_LBIST_REGS_H

/* ============================================================================
 * Identification and sizes
 * ============================================================================
 */

#define CIST_LBIST_ID_VALUE                  0x4C424953u
#define CIST_LBIST_VERSION_VALUE             0x00000100u

/* Instance size, the default unless the build defines it */
#ifndef CIST_LBIST_NUM_CHAINS
#define CIST_LBIST_NUM_CHAINS                128u
#endif
#ifndef CIST_LBIST_NUM_DOMAINS
#define CIST_LBIST_NUM_DOMAINS               2u
#endif
#ifndef CIST_LBIST_CHAIN_LEN_W
#define CIST_LBIST_CHAIN_LEN_W               12u
#endif
#ifndef CIST_LBIST_SNAP_DEPTH
#define CIST_LBIST_SNAP_DEPTH                8u
#endif

#define CIST_LBIST_MASK_WORDS                ((CIST_LBIST_NUM_CHAINS + 31u) / 32u)

/* ============================================================================
 * Register offsets (bytes from the block base)
 * ============================================================================
 */

#define CIST_LBIST_REG_ID                    0x000u
#define CIST_LBIST_REG_VERSION               0x004u
#define CIST_LBIST_REG_CMD                   0x008u
#define CIST_LBIST_REG_STATUS                0x00Cu
#define CIST_LBIST_REG_MODE                  0x010u
#define CIST_LBIST_REG_CHAIN_LEN             0x014u
#define CIST_LBIST_REG_PATTERN_COUNT         0x018u
#define CIST_LBIST_REG_SHIFT_DIV             0x01Cu
#define CIST_LBIST_REG_SETTLE                0x020u
#define CIST_LBIST_REG_RESET_WIDTH           0x024u
#define CIST_LBIST_REG_CAPTURE               0x028u
#define CIST_LBIST_REG_INIT_BEATS            0x02Cu
#define CIST_LBIST_REG_TEST_POINT            0x030u
#define CIST_LBIST_REG_SNAP_CFG              0x034u
#define CIST_LBIST_REG_SNAP_POP              0x038u
#define CIST_LBIST_REG_IRQ_STATUS            0x03Cu
#define CIST_LBIST_REG_IRQ_ENABLE            0x040u
#define CIST_LBIST_REG_SNAP_LO               0x048u
#define CIST_LBIST_REG_SNAP_HI               0x04Cu
#define CIST_LBIST_REG_SIG_LO                0x050u
#define CIST_LBIST_REG_SIG_HI                0x054u
#define CIST_LBIST_REG_PRPG_SEED_LO          0x060u
#define CIST_LBIST_REG_PRPG_SEED_HI          0x064u
#define CIST_LBIST_REG_MISR_SEED_LO          0x068u
#define CIST_LBIST_REG_MISR_SEED_HI          0x06Cu
#define CIST_LBIST_REG_GOLDEN_LO             0x070u
#define CIST_LBIST_REG_GOLDEN_HI             0x074u
#define CIST_LBIST_REG_CHAIN_MASK_BASE       0x080u

#define CIST_LBIST_CHAIN_MASK_STRIDE         4u
#define CIST_LBIST_REG_CHAIN_MASK(i)         (CIST_LBIST_REG_CHAIN_MASK_BASE + \
                                             CIST_LBIST_CHAIN_MASK_STRIDE * (unsigned)(i))

/* ============================================================================
 * Reset values
 * ============================================================================
 */

#define CIST_LBIST_STATUS_RESET              0x00000200u
#define CIST_LBIST_SETTLE_RESET              2u
#define CIST_LBIST_RESET_WIDTH_RESET         8u
#define CIST_LBIST_CAPTURE_RESET             (CIST_LBIST_CAPTURE_DOMAINS_MASK | 1u)

/* ============================================================================
 * Fields
 * ============================================================================
 */

/* VERSION */
#define CIST_LBIST_VERSION_MINOR_SHIFT       0u
#define CIST_LBIST_VERSION_MINOR_MASK        0x000000FFu
#define CIST_LBIST_VERSION_MAJOR_SHIFT       8u
#define CIST_LBIST_VERSION_MAJOR_MASK        0x0000FF00u
#define CIST_LBIST_VERSION_MAJOR_VALUE       1u
#define CIST_LBIST_VERSION_MINOR_VALUE       0u

/* CMD, a write with both bits set is an abort */
#define CIST_LBIST_CMD_START                 0x00000001u
#define CIST_LBIST_CMD_ABORT                 0x00000002u

/* STATUS */
#define CIST_LBIST_STATUS_BUSY               0x00000001u
#define CIST_LBIST_STATUS_PHASE_SHIFT        1u
#define CIST_LBIST_STATUS_PHASE_MASK         0x0000000Eu
#define CIST_LBIST_STATUS_DONE               0x00000010u
#define CIST_LBIST_STATUS_PASS               0x00000020u
#define CIST_LBIST_STATUS_FAIL               0x00000040u
#define CIST_LBIST_STATUS_ABORTED            0x00000080u
#define CIST_LBIST_STATUS_REVOKED            0x00000100u
#define CIST_LBIST_STATUS_PART_FREE          0x00000200u
#define CIST_LBIST_STATUS_FLUSHING           0x00000400u
#define CIST_LBIST_STATUS_SNAP_COUNT_SHIFT   16u
#define CIST_LBIST_STATUS_SNAP_COUNT_MASK    0x000F0000u
#define CIST_LBIST_STATUS_SNAP_OVF           0x00100000u

/* STATUS.PHASE */
#define CIST_LBIST_PHASE_IDLE                0u
#define CIST_LBIST_PHASE_REQUEST             1u
#define CIST_LBIST_PHASE_SETUP               2u
#define CIST_LBIST_PHASE_LOAD                3u
#define CIST_LBIST_PHASE_CAPTURE             4u
#define CIST_LBIST_PHASE_UNLOAD              5u
#define CIST_LBIST_PHASE_FINISH              6u

/* MODE, value 3 is refused */
#define CIST_LBIST_MODE_MASK                 0x00000003u
#define CIST_LBIST_MODE_LBIST                0u
#define CIST_LBIST_MODE_COMPRESS             1u
#define CIST_LBIST_MODE_BYPASS               2u

/* Run settings */
#define CIST_LBIST_CHAIN_LEN_MASK            ((1u << CIST_LBIST_CHAIN_LEN_W) - 1u)
#define CIST_LBIST_PATTERN_COUNT_MASK        0x00FFFFFFu
#define CIST_LBIST_SHIFT_DIV_MASK            0x0000000Fu
#define CIST_LBIST_SETTLE_MASK               0x0000000Fu
#define CIST_LBIST_SETTLE_MIN                1u
#define CIST_LBIST_SETTLE_MAX                15u
#define CIST_LBIST_RESET_WIDTH_MASK          0x0000001Fu
#define CIST_LBIST_RESET_WIDTH_MIN           4u
#define CIST_LBIST_RESET_WIDTH_MAX           16u
#define CIST_LBIST_INIT_BEATS_MASK           0x0000000Fu
#define CIST_LBIST_TEST_POINT_EN             0x00000001u

/* CAPTURE */
#define CIST_LBIST_CAPTURE_TRAIN_SHIFT       0u
#define CIST_LBIST_CAPTURE_TRAIN_MASK        0x00000003u
#define CIST_LBIST_CAPTURE_DOMAINS_SHIFT     8u
#define CIST_LBIST_CAPTURE_DOMAINS_MASK      (((1u << CIST_LBIST_NUM_DOMAINS) - 1u) << \
                                             CIST_LBIST_CAPTURE_DOMAINS_SHIFT)

/* SNAP_CFG and SNAP_POP */
#define CIST_LBIST_SNAP_CFG_INTERVAL_SHIFT   0u
#define CIST_LBIST_SNAP_CFG_INTERVAL_MASK    0x0000000Fu
#define CIST_LBIST_SNAP_CFG_EN               0x00000100u
#define CIST_LBIST_SNAP_POP                  0x00000001u

/* IRQ_STATUS and IRQ_ENABLE */
#define CIST_LBIST_IRQ_RUN_END               0x00000001u

/* CHAIN_MASK word i, chain c sits in word c / 32 at bit c % 32 */
#define CIST_LBIST_CHAIN_MASK_WORD(c)        ((unsigned)(c) / 32u)
#define CIST_LBIST_CHAIN_MASK_BIT(c)         (1u << ((unsigned)(c) % 32u))

#endif /* CIST_LBIST_REGS_H */
