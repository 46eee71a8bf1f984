/* ============================================================================
 * pjt_regs.h : register offsets and fields of Pericona-JTP
 * ============================================================================
 */
#ifndef PJT_REGS_H
#define PJT_REGS_H

/* ----------------------------------------------------------------------------
 * Sizes
 * ----------------------------------------------------------------------------
 */
#define PJT_LINKS                            18u
#define PJT_TAG_BIASES                       9u
#define PJT_TAG_WEIGHTS                      220u
#define PJT_TAG_WEIGHT_WORDS                 55u

/* ----------------------------------------------------------------------------
 * Offsets
 * ----------------------------------------------------------------------------
 */
#define PJT_ID                               0x000u
#define PJT_VERSION                          0x004u
#define PJT_BUILD                            0x008u
#define PJT_CONTROL                          0x010u
#define PJT_ALIGN_DELAY                      0x014u
#define PJT_STATUS                           0x018u
#define PJT_LINK_MASK                        0x020u
#define PJT_SEED_THRESHOLD                   0x024u
#define PJT_VETO_FRACTION                    0x028u
#define PJT_TAG_SHIFT                        0x02Cu
#define PJT_CRC_STICKY                       0x030u
#define PJT_ALIGN_STICKY                     0x034u
#define PJT_INCOMPLETE_STICKY                0x038u
#define PJT_CROSSING_COUNT                   0x040u
#define PJT_EMPTY_COUNT                      0x044u
#define PJT_ORBIT_ERROR_COUNT                0x048u
#define PJT_MAC_OP_COUNT                     0x04Cu
#define PJT_CRC_ERROR_COUNT_BASE             0x100u
#define PJT_ALIGN_ERROR_COUNT_BASE           0x180u
#define PJT_INCOMPLETE_COUNT_BASE            0x200u
#define PJT_TAG_BIAS_BASE                    0x300u
#define PJT_TAG_WEIGHT_BASE                  0x400u

/* Link l, bias j and weight i. Weight i sits in byte (i mod 4) of the word. */
#define PJT_CRC_ERROR_COUNT(l)               (PJT_CRC_ERROR_COUNT_BASE + 4u * (unsigned)(l))
#define PJT_ALIGN_ERROR_COUNT(l)             (PJT_ALIGN_ERROR_COUNT_BASE + 4u * (unsigned)(l))
#define PJT_INCOMPLETE_COUNT(l)              (PJT_INCOMPLETE_COUNT_BASE + 4u * (unsigned)(l))
#define PJT_TAG_BIAS(j)                      (PJT_TAG_BIAS_BASE + 4u * (unsigned)(j))
#define PJT_TAG_WEIGHT_BYTE(i)               (PJT_TAG_WEIGHT_BASE + (unsigned)(i))
#define PJT_TAG_WEIGHT_WORD(i)               (PJT_TAG_WEIGHT_BASE + ((unsigned)(i) & ~3u))
#define PJT_TAG_WEIGHT_SHIFT(i)              (8u * ((unsigned)(i) & 3u))
#define PJT_TAG_WEIGHT_MASK(i)               (0xFFu << PJT_TAG_WEIGHT_SHIFT(i))

/* ----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------
 */
#define PJT_ID_RESET                         0x504A5450u
#define PJT_VERSION_RESET                    0x00010001u
#define PJT_SEED_THRESHOLD_RESET             16u
#define PJT_VETO_FRACTION_RESET              64u

/* ----------------------------------------------------------------------------
 * Fields
 * ----------------------------------------------------------------------------
 */
#define PJT_VERSION_MINOR_SHIFT              0u
#define PJT_VERSION_MINOR_MASK               0x0000FFFFu
#define PJT_VERSION_MAJOR_SHIFT              16u
#define PJT_VERSION_MAJOR_MASK               0xFFFF0000u

#define PJT_BUILD_TAG_BUILD_SHIFT            0u
#define PJT_BUILD_TAG_BUILD_MASK             0x00000001u
#define PJT_BUILD_RINGS_SHIFT                8u
#define PJT_BUILD_RINGS_MASK                 0x0000FF00u
#define PJT_BUILD_SECTORS_SHIFT              16u
#define PJT_BUILD_SECTORS_MASK               0x00FF0000u

#define PJT_CONTROL_RESYNC_SHIFT             0u
#define PJT_CONTROL_RESYNC_MASK              0x00000001u
#define PJT_CONTROL_COUNTER_CLEAR_SHIFT      1u
#define PJT_CONTROL_COUNTER_CLEAR_MASK       0x00000002u
#define PJT_CONTROL_APPLY_HOLD_SHIFT         2u
#define PJT_CONTROL_APPLY_HOLD_MASK          0x00000004u

#define PJT_ALIGN_DELAY_DELAY_SHIFT          0u
#define PJT_ALIGN_DELAY_DELAY_MASK           0x0000003Fu

#define PJT_STATUS_LOCKED_SHIFT              0u
#define PJT_STATUS_LOCKED_MASK               0x00000001u
#define PJT_STATUS_DRAINING_SHIFT            1u
#define PJT_STATUS_DRAINING_MASK             0x00000002u
#define PJT_STATUS_MARKER_PENDING_SHIFT      2u
#define PJT_STATUS_MARKER_PENDING_MASK       0x00000004u
#define PJT_STATUS_WEIGHT_HOLD_SHIFT         3u
#define PJT_STATUS_WEIGHT_HOLD_MASK          0x00000008u
#define PJT_STATUS_EPOCH_SHIFT               4u
#define PJT_STATUS_EPOCH_MASK                0x00000010u

#define PJT_LINK_MASK_MASK_SHIFT             0u
#define PJT_LINK_MASK_MASK_MASK              0x0003FFFFu

#define PJT_SEED_THRESHOLD_THRESHOLD_SHIFT   0u
#define PJT_SEED_THRESHOLD_THRESHOLD_MASK    0x000001FFu

#define PJT_VETO_FRACTION_FRACTION_SHIFT     0u
#define PJT_VETO_FRACTION_FRACTION_MASK      0x000000FFu

#define PJT_TAG_SHIFT_CONV_SHIFT             0u
#define PJT_TAG_SHIFT_CONV_MASK              0x0000001Fu
#define PJT_TAG_SHIFT_DENSE_SHIFT            8u
#define PJT_TAG_SHIFT_DENSE_MASK             0x00001F00u
#define PJT_TAG_SHIFT_OUTPUT_SHIFT           16u
#define PJT_TAG_SHIFT_OUTPUT_MASK            0x001F0000u

/* CRC_STICKY, ALIGN_STICKY and INCOMPLETE_STICKY, bit l for link l */
#define PJT_STICKY_LINKS_SHIFT               0u
#define PJT_STICKY_LINKS_MASK                0x0003FFFFu
#define PJT_STICKY_LINK(l)                   (1u << (unsigned)(l))

#define PJT_CROSSING_COUNT_COUNT_SHIFT       0u
#define PJT_CROSSING_COUNT_COUNT_MASK        0xFFFFFFFFu
#define PJT_EMPTY_COUNT_COUNT_SHIFT          0u
#define PJT_EMPTY_COUNT_COUNT_MASK           0xFFFFFFFFu
#define PJT_ORBIT_ERROR_COUNT_COUNT_SHIFT    0u
#define PJT_ORBIT_ERROR_COUNT_COUNT_MASK     0x0000FFFFu
#define PJT_MAC_OP_COUNT_COUNT_SHIFT         0u
#define PJT_MAC_OP_COUNT_COUNT_MASK          0xFFFFFFFFu

/* CRC_ERROR_COUNT, ALIGN_ERROR_COUNT and INCOMPLETE_COUNT of every link */
#define PJT_LINK_COUNT_SHIFT                 0u
#define PJT_LINK_COUNT_MASK                  0x0000FFFFu

#define PJT_TAG_BIAS_BIAS_SHIFT              0u
#define PJT_TAG_BIAS_BIAS_MASK               0x0000FFFFu

/* ----------------------------------------------------------------------------
 * Network parameter indices
 * ----------------------------------------------------------------------------
 */
/* Bias j: Bc[o] at j = o, Bd[k] at j = 4 + k, Bo at j = 8 */
#define PJT_BIAS_CONV(o)                     ((unsigned)(o))
#define PJT_BIAS_DENSE(k)                    (4u + (unsigned)(k))
#define PJT_BIAS_OUTPUT                      8u

/* Weight i: Wc[o][ky][kx][c], then Wd[j][k], then Wo[j] */
#define PJT_WEIGHT_CONV(o, ky, kx, c) \
  ((((unsigned)(o) * 3u + (unsigned)(ky)) * 3u + (unsigned)(kx)) * 2u + (unsigned)(c))
#define PJT_WEIGHT_DENSE(j, k)               (72u + (unsigned)(j) * 36u + (unsigned)(k))
#define PJT_WEIGHT_OUTPUT(j)                 (216u + (unsigned)(j))

#endif /* PJT_REGS_H */
