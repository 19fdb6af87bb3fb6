/* ============================================================================
 * cist_regs.h : register map of the self-test manager
 * ============================================================================
 */

#ifndef CIST_REGS_H
#define CIST_REGS_H

/* ============================================================================
 * Identification and sizes
 * ============================================================================
 */

#define CIST_ID_VALUE               0x43495354u
#define CIST_LIB_ENTRIES            256u
#define CIST_MAX_CORES              64u
#define CIST_CORES_PER_CLUSTER      4u
#define CIST_LOG_DEPTH              16u

/* ============================================================================
 * Register offsets (bytes from the block base)
 * ============================================================================
 */

#define CIST_REG_ID                 0x0000u
#define CIST_REG_PARAMS             0x0004u
#define CIST_REG_CTRL               0x0008u
#define CIST_REG_STATUS             0x000Cu
#define CIST_REG_WINDOW_LEN         0x0010u
#define CIST_REG_EPOCH_DEADLINE     0x0014u
#define CIST_REG_TEST_BASE_LO       0x0018u
#define CIST_REG_TEST_BASE_HI       0x001Cu
#define CIST_REG_SCR_BASE_LO        0x0020u
#define CIST_REG_SCR_BASE_HI        0x0024u
#define CIST_REG_RST_PULSE          0x0028u
#define CIST_REG_DRAIN_LIMIT        0x002Cu
#define CIST_REG_IRQ_STATUS         0x0030u
#define CIST_REG_IRQ_ENABLE         0x0034u
#define CIST_REG_ROT_LEN            0x0040u
#define CIST_REG_EPOCH_COUNT        0x0044u
#define CIST_REG_VERSION            0x0048u
#define CIST_REG_QUAR_LO            0x0050u
#define CIST_REG_QUAR_HI            0x0054u
#define CIST_REG_QUAR_SET           0x0058u
#define CIST_REG_QUAR_CLR           0x005Cu
#define CIST_REG_SUSPECT_CLR        0x0060u
#define CIST_REG_LOG_STATUS         0x0070u
#define CIST_REG_LOG_META           0x0074u
#define CIST_REG_LOG_COUNTS         0x0078u
#define CIST_REG_LOG_SIG_LO         0x007Cu
#define CIST_REG_LOG_SIG_HI         0x0080u
#define CIST_REG_LOG_POP            0x0084u
#define CIST_REG_LOG_CYCLES         0x0088u
#define CIST_REG_PASS_SEL           0x0090u
#define CIST_REG_PASS_LO            0x0094u
#define CIST_REG_PASS_HI            0x0098u
#define CIST_REG_ROT_BASE           0x0400u
#define CIST_REG_DESC_BASE          0x1000u

#define CIST_ROT_STRIDE             4u
#define CIST_DESC_STRIDE            16u
#define CIST_REG_ROT(i)             (CIST_REG_ROT_BASE + CIST_ROT_STRIDE * (unsigned)(i))
#define CIST_REG_DESC(i, word)      (CIST_REG_DESC_BASE + CIST_DESC_STRIDE * (unsigned)(i) + \
                                     4u * (unsigned)(word))

/* ============================================================================
 * Reset values
 * ============================================================================
 */

#define CIST_WINDOW_LEN_RESET       8000u
#define CIST_SCR_BASE_LO_RESET      0x00001000u
#define CIST_RST_PULSE_RESET        16u
#define CIST_DRAIN_LIMIT_RESET      1024u
#define CIST_ROT_LEN_RESET          1u

/* ============================================================================
 * Fields
 * ============================================================================
 */

/* PARAMS */
#define CIST_PARAMS_CLUSTERS_SHIFT  0u
#define CIST_PARAMS_CLUSTERS_MASK   0x000000FFu
#define CIST_PARAMS_CPC_SHIFT       8u
#define CIST_PARAMS_CPC_MASK        0x0000FF00u
#define CIST_PARAMS_WRAPPER_EN      0x00010000u

/* VERSION */
#define CIST_VERSION_MINOR_SHIFT    0u
#define CIST_VERSION_MINOR_MASK     0x000000FFu
#define CIST_VERSION_MAJOR_SHIFT    8u
#define CIST_VERSION_MAJOR_MASK     0x0000FF00u
#define CIST_VERSION_MAJOR_VALUE    1u
#define CIST_VERSION_MINOR_VALUE    0u

/* CTRL */
#define CIST_CTRL_TEST_EN           0x00000001u
#define CIST_CTRL_EPOCH_AUTO        0x00000002u
#define CIST_CTRL_EPOCH_OPEN        0x00000004u
#define CIST_CTRL_EPOCH_CLOSE       0x00000008u
#define CIST_CTRL_IMG_SRC           0x00000010u

/* STATUS */
#define CIST_STATUS_EPOCH_OPEN      0x00000001u
#define CIST_STATUS_BUSY            0x00000002u
#define CIST_STATUS_TAG_SHIFT       4u
#define CIST_STATUS_TAG_MASK        0x000000F0u
#define CIST_STATUS_SNIPPET_SHIFT   8u
#define CIST_STATUS_SNIPPET_MASK    0x0000FF00u
#define CIST_STATUS_WINDOW_VALID    0x00010000u

/* Base registers, low words keep their alignment bits at zero */
#define CIST_TEST_BASE_LO_MASK      0xFFFFF000u
#define CIST_SCR_BASE_LO_MASK       0xFFFFFC00u
#define CIST_BASE_HI_MASK           0x000000FFu

/* Limits */
#define CIST_RST_PULSE_MASK         0x0000003Fu
#define CIST_RST_PULSE_MIN          1u
#define CIST_RST_PULSE_MAX          32u
#define CIST_DRAIN_LIMIT_MASK       0x0000FFFFu
#define CIST_ROT_LEN_MASK           0x000001FFu
#define CIST_ROT_LEN_MAX            256u
#define CIST_CORE_MASK              0x0000003Fu
#define CIST_ROT_SNIPPET_MASK       0x000000FFu

/* IRQ_STATUS and IRQ_ENABLE */
#define CIST_IRQ_EPOCH_DONE         0x00000001u
#define CIST_IRQ_EPOCH_MISSED       0x00000002u
#define CIST_IRQ_IMAGE_BAD          0x00000004u
#define CIST_IRQ_QUARANTINE         0x00000008u
#define CIST_IRQ_LOG                0x00000010u
#define CIST_IRQ_LOG_OVERFLOW       0x00000020u
#define CIST_IRQ_RETRY_DROP         0x00000040u
#define CIST_IRQ_ALL                0x0000007Fu

/* LOG_STATUS */
#define CIST_LOG_STATUS_COUNT_SHIFT 0u
#define CIST_LOG_STATUS_COUNT_MASK  0x000000FFu
#define CIST_LOG_STATUS_LOST_SHIFT  16u
#define CIST_LOG_STATUS_LOST_MASK   0xFFFF0000u

/* LOG_META */
#define CIST_LOG_META_CORE_SHIFT    0u
#define CIST_LOG_META_CORE_MASK     0x0000003Fu
#define CIST_LOG_META_SNIPPET_SHIFT 6u
#define CIST_LOG_META_SNIPPET_MASK  0x00003FC0u
#define CIST_LOG_META_EPOCH_SHIFT   14u
#define CIST_LOG_META_EPOCH_MASK    0x0003C000u
#define CIST_LOG_META_CAUSE_SHIFT   18u
#define CIST_LOG_META_CAUSE_MASK    0x000C0000u
#define CIST_LOG_META_CLASS_SHIFT   20u
#define CIST_LOG_META_CLASS_MASK    0x00300000u

/* LOG_COUNTS, LOG_CYCLES and LOG_POP */
#define CIST_LOG_RETIRED_MASK       0x000FFFFFu
#define CIST_LOG_CYCLES_MASK        0x003FFFFFu
#define CIST_LOG_POP_HEAD           0x00000001u

/* PASS_SEL */
#define CIST_PASS_SEL_SNIPPET_MASK  0x000000FFu
#define CIST_PASS_SEL_PREV          0x00000100u

/* ============================================================================
 * Descriptor entry, four words of 16 bytes
 * ============================================================================
 */

#define CIST_DESC_WORD_ADDR_LO      0u
#define CIST_DESC_WORD_ADDR_HI      1u
#define CIST_DESC_WORD_CRC          2u
#define CIST_DESC_WORD_CTRL         3u

#define CIST_DESC_ADDR_ALIGN        256u
#define CIST_DESC_ADDR_HI_MASK      0x000000FFu
#define CIST_DESC_LEN_SHIFT         16u
#define CIST_DESC_LEN_MASK          0x1FFF0000u
#define CIST_DESC_LEN_MIN           32u
#define CIST_DESC_LEN_MAX           4096u
#define CIST_DESC_LEN_GRAIN         16u
#define CIST_DESC_ENABLE            0x00000001u
#define CIST_DESC_STATUS_SHIFT      4u
#define CIST_DESC_STATUS_MASK       0x00000070u

/* Descriptor status */
#define CIST_DESC_NEW               0u
#define CIST_DESC_GOOD              1u
#define CIST_DESC_CRC_ERR           2u
#define CIST_DESC_AXI_ERR           3u
#define CIST_DESC_BAD_DESC          4u

/* Verdict cause and class, as in LOG_META */
#define CIST_CAUSE_PASS             0u
#define CIST_CAUSE_MISMATCH         1u
#define CIST_CAUSE_HANG             2u
#define CIST_CAUSE_ERRANT           3u

#define CIST_CLASS_PASS             0u
#define CIST_CLASS_FIRST            1u
#define CIST_CLASS_TRANSIENT        2u
#define CIST_CLASS_PERMANENT        3u

#endif /* CIST_REGS_H */
