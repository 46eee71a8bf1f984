/* ============================================================================
 * pjt_bdt_regs.h : register offsets and fields of the trigger classifier
 * ============================================================================
 */
#ifndef PJT_BDT_REGS_H
#define PJT_BDT_REGS_H

/* ----------------------------------------------------------------------------
 * Sizes
 * ----------------------------------------------------------------------------
 */
#define PJT_BDT_INPUTS_MAX                       8u
#define PJT_BDT_ENGINES_MAX                      8u
#define PJT_BDT_DECISIONS                        4u
#define PJT_BDT_TREES_PER_ENGINE                 14u
#define PJT_BDT_TREES(e)                         (PJT_BDT_TREES_PER_ENGINE * (unsigned)(e))
#define PJT_BDT_LEVELS                           4u
#define PJT_BDT_NODES                            15u
#define PJT_BDT_LEAVES                           16u
#define PJT_BDT_FEATURES                         32u
#define PJT_BDT_ETA_OFFSET_MAX                   114u

/* ----------------------------------------------------------------------------
 * Offsets
 * ----------------------------------------------------------------------------
 */
#define PJT_BDT_ID                               0x0000u
#define PJT_BDT_VERSION                          0x0004u
#define PJT_BDT_SIZE                             0x0008u
#define PJT_BDT_CONTROL                          0x0010u
#define PJT_BDT_ALIGN_DELAY                      0x0014u
#define PJT_BDT_STATUS                           0x0018u
#define PJT_BDT_TREE_COUNT                       0x001Cu
#define PJT_BDT_INPUT_MASK                       0x0020u
#define PJT_BDT_HT_THRESHOLD                     0x0024u
#define PJT_BDT_MASS_SHIFT                       0x0028u
#define PJT_BDT_ENABLE                           0x002Cu
#define PJT_BDT_BIAS                             0x0030u
#define PJT_BDT_THRESHOLD_BASE                   0x0040u
#define PJT_BDT_ETA_OFFSET_BASE                  0x0060u
#define PJT_BDT_FRAMING_STICKY                   0x0080u
#define PJT_BDT_ALIGN_STICKY                     0x0084u
#define PJT_BDT_UPSTREAM_STICKY                  0x0088u
#define PJT_BDT_CROSSING_COUNT                   0x00A0u
#define PJT_BDT_EMPTY_COUNT                      0x00A4u
#define PJT_BDT_ORBIT_ERROR_COUNT                0x00A8u
#define PJT_BDT_DECISION_COUNT_BASE              0x00B0u
#define PJT_BDT_FRAMING_COUNT_BASE               0x0100u
#define PJT_BDT_ALIGN_COUNT_BASE                 0x0120u
#define PJT_BDT_UPSTREAM_COUNT_BASE              0x0140u
#define PJT_BDT_TREE_BASE                        0x4000u

/* Decision bit k and input p */
#define PJT_BDT_THRESHOLD(k)                     (PJT_BDT_THRESHOLD_BASE + 4u * (unsigned)(k))
#define PJT_BDT_ETA_OFFSET(p)                    (PJT_BDT_ETA_OFFSET_BASE + 4u * (unsigned)(p))
#define PJT_BDT_DECISION_COUNT(k)                (PJT_BDT_DECISION_COUNT_BASE + 4u * (unsigned)(k))
#define PJT_BDT_FRAMING_COUNT(p)                 (PJT_BDT_FRAMING_COUNT_BASE + 4u * (unsigned)(p))
#define PJT_BDT_ALIGN_COUNT(p)                   (PJT_BDT_ALIGN_COUNT_BASE + 4u * (unsigned)(p))
#define PJT_BDT_UPSTREAM_COUNT(p)                (PJT_BDT_UPSTREAM_COUNT_BASE + 4u * (unsigned)(p))

/* ----------------------------------------------------------------------------
 * Tree table
 * ----------------------------------------------------------------------------
 */
/* Tree t is row t mod 14 of engine t div 14. Word 15 of a tree is unmapped. */
#define PJT_BDT_ENGINE_STRIDE                    0x800u
#define PJT_BDT_TREE_STRIDE                      0x80u
#define PJT_BDT_TREE_LEAF_WORD                   16u
#define PJT_BDT_TREE(t) \
  (PJT_BDT_TREE_BASE + PJT_BDT_ENGINE_STRIDE * ((unsigned)(t) / PJT_BDT_TREES_PER_ENGINE) + \
   PJT_BDT_TREE_STRIDE * ((unsigned)(t) % PJT_BDT_TREES_PER_ENGINE))
#define PJT_BDT_TREE_WORD(t, w)                  (PJT_BDT_TREE(t) + 4u * (unsigned)(w))

/* Node j of level L is word 2^L - 1 + j, leaf l is word 16 + l */
#define PJT_BDT_TREE_NODE(t, L, j) \
  PJT_BDT_TREE_WORD(t, (1u << (unsigned)(L)) - 1u + (unsigned)(j))
#define PJT_BDT_TREE_LEAF(t, l) \
  PJT_BDT_TREE_WORD(t, PJT_BDT_TREE_LEAF_WORD + (unsigned)(l))

/* ----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------
 */
#define PJT_BDT_ID_RESET                         0x504A4254u
#define PJT_BDT_VERSION_RESET                    0x00010002u
#define PJT_BDT_CONTROL_RESET                    0x00000000u
#define PJT_BDT_ALIGN_DELAY_RESET                0x00000000u
#define PJT_BDT_STATUS_RESET                     0x00000008u
#define PJT_BDT_TREE_COUNT_RESET                 0x00000000u
#define PJT_BDT_INPUT_MASK_RESET                 0x00000000u
#define PJT_BDT_HT_THRESHOLD_RESET               0x00000000u
#define PJT_BDT_MASS_SHIFT_RESET                 0x00000000u
#define PJT_BDT_ENABLE_RESET                     0x00000000u
#define PJT_BDT_BIAS_RESET                       0x00000000u
#define PJT_BDT_THRESHOLD_RESET                  0x00000000u
#define PJT_BDT_ETA_OFFSET_RESET                 0x00000000u
#define PJT_BDT_STICKY_RESET                     0x00000000u
#define PJT_BDT_COUNT_RESET                      0x00000000u

/* ----------------------------------------------------------------------------
 * Fields
 * ----------------------------------------------------------------------------
 */
#define PJT_BDT_VERSION_MINOR_SHIFT              0u
#define PJT_BDT_VERSION_MINOR_MASK               0x0000FFFFu
#define PJT_BDT_VERSION_MAJOR_SHIFT              16u
#define PJT_BDT_VERSION_MAJOR_MASK               0xFFFF0000u

#define PJT_BDT_SIZE_INPUTS_SHIFT                0u
#define PJT_BDT_SIZE_INPUTS_MASK                 0x0000000Fu
#define PJT_BDT_SIZE_ENGINES_SHIFT               8u
#define PJT_BDT_SIZE_ENGINES_MASK                0x00000F00u
#define PJT_BDT_SIZE_TREES_SHIFT                 16u
#define PJT_BDT_SIZE_TREES_MASK                  0x00FF0000u

#define PJT_BDT_CONTROL_RESYNC_SHIFT             0u
#define PJT_BDT_CONTROL_RESYNC_MASK              0x00000001u
#define PJT_BDT_CONTROL_COUNTER_CLEAR_SHIFT      1u
#define PJT_BDT_CONTROL_COUNTER_CLEAR_MASK       0x00000002u
#define PJT_BDT_CONTROL_APPLY_HOLD_SHIFT         2u
#define PJT_BDT_CONTROL_APPLY_HOLD_MASK          0x00000004u

#define PJT_BDT_ALIGN_DELAY_DELAY_SHIFT          0u
#define PJT_BDT_ALIGN_DELAY_DELAY_MASK           0x000000FFu

#define PJT_BDT_STATUS_LOCKED_SHIFT              0u
#define PJT_BDT_STATUS_LOCKED_MASK               0x00000001u
#define PJT_BDT_STATUS_DRAINING_SHIFT            1u
#define PJT_BDT_STATUS_DRAINING_MASK             0x00000002u
#define PJT_BDT_STATUS_MARKER_PENDING_SHIFT      2u
#define PJT_BDT_STATUS_MARKER_PENDING_MASK       0x00000004u
#define PJT_BDT_STATUS_TABLE_IDLE_SHIFT          3u
#define PJT_BDT_STATUS_TABLE_IDLE_MASK           0x00000008u
#define PJT_BDT_STATUS_ENABLE_SHIFT              4u
#define PJT_BDT_STATUS_ENABLE_MASK               0x00000010u
#define PJT_BDT_STATUS_EPOCH_SHIFT               5u
#define PJT_BDT_STATUS_EPOCH_MASK                0x00000020u

#define PJT_BDT_TREE_COUNT_COUNT_SHIFT           0u
#define PJT_BDT_TREE_COUNT_COUNT_MASK            0x0000007Fu

/* INPUT_MASK, bit p for input p */
#define PJT_BDT_INPUT_MASK_MASK_SHIFT            0u
#define PJT_BDT_INPUT_MASK_MASK_MASK             0x000000FFu
#define PJT_BDT_INPUT(p)                         (1u << (unsigned)(p))

#define PJT_BDT_HT_THRESHOLD_THRESHOLD_SHIFT     0u
#define PJT_BDT_HT_THRESHOLD_THRESHOLD_MASK      0x00001FFFu

#define PJT_BDT_MASS_SHIFT_SHIFT_SHIFT           0u
#define PJT_BDT_MASS_SHIFT_SHIFT_MASK            0x0000001Fu

#define PJT_BDT_ENABLE_ENABLE_SHIFT              0u
#define PJT_BDT_ENABLE_ENABLE_MASK               0x00000001u

/* BIAS and THRESHOLD are two's complement */
#define PJT_BDT_BIAS_BIAS_SHIFT                  0u
#define PJT_BDT_BIAS_BIAS_MASK                   0x003FFFFFu

#define PJT_BDT_THRESHOLD_THRESHOLD_SHIFT        0u
#define PJT_BDT_THRESHOLD_THRESHOLD_MASK         0x00FFFFFFu

#define PJT_BDT_ETA_OFFSET_OFFSET_SHIFT          0u
#define PJT_BDT_ETA_OFFSET_OFFSET_MASK           0x0000007Fu

/* FRAMING_STICKY, ALIGN_STICKY and UPSTREAM_STICKY, bit p for input p */
#define PJT_BDT_STICKY_INPUTS_SHIFT              0u
#define PJT_BDT_STICKY_INPUTS_MASK               0x000000FFu

#define PJT_BDT_CROSSING_COUNT_COUNT_SHIFT       0u
#define PJT_BDT_CROSSING_COUNT_COUNT_MASK        0xFFFFFFFFu
#define PJT_BDT_EMPTY_COUNT_COUNT_SHIFT          0u
#define PJT_BDT_EMPTY_COUNT_COUNT_MASK           0xFFFFFFFFu
#define PJT_BDT_ORBIT_ERROR_COUNT_COUNT_SHIFT    0u
#define PJT_BDT_ORBIT_ERROR_COUNT_COUNT_MASK     0x0000FFFFu
#define PJT_BDT_DECISION_COUNT_COUNT_SHIFT       0u
#define PJT_BDT_DECISION_COUNT_COUNT_MASK        0xFFFFFFFFu

/* FRAMING_COUNT, ALIGN_COUNT and UPSTREAM_COUNT of every input */
#define PJT_BDT_INPUT_COUNT_SHIFT                0u
#define PJT_BDT_INPUT_COUNT_MASK                 0x0000FFFFu

/* Tree table words */
#define PJT_BDT_NODE_THRESHOLD_SHIFT             0u
#define PJT_BDT_NODE_THRESHOLD_MASK              0x0000FFFFu
#define PJT_BDT_NODE_FEATURE_SHIFT               16u
#define PJT_BDT_NODE_FEATURE_MASK                0x001F0000u
#define PJT_BDT_LEAF_VALUE_SHIFT                 0u
#define PJT_BDT_LEAF_VALUE_MASK                  0x0000FFFFu

#endif /* PJT_BDT_REGS_H */
