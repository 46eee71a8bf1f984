/* ============================================================================
 * pjt_pf_regs.h : register offsets and fields of the correlator
 * ============================================================================
 */
#ifndef PJT_PF_REGS_H
#define PJT_PF_REGS_H

/* ----------------------------------------------------------------------------
 * Sizes and limits
 * ----------------------------------------------------------------------------
 */
#define PJT_PF_CALO_MAX                          4u
#define PJT_PF_TRACK_MAX                         4u
#define PJT_PF_WEIGHTS                           64u
#define PJT_PF_ETA_OFFSET_MAX                    114u
#define PJT_PF_DR2_LIMIT_MAX                     255u
#define PJT_PF_WEIGHT_ONE                        256u

/* ----------------------------------------------------------------------------
 * Offsets
 * ----------------------------------------------------------------------------
 */
#define PJT_PF_ID                                0x000u
#define PJT_PF_VERSION                           0x004u
#define PJT_PF_SIZE                              0x008u
#define PJT_PF_CONTROL                           0x010u
#define PJT_PF_ALIGN_DELAY                       0x014u
#define PJT_PF_STATUS                            0x018u
#define PJT_PF_CALO_MASK                         0x020u
#define PJT_PF_TRACK_MASK                        0x024u
#define PJT_PF_QUALITY_MIN                       0x028u
#define PJT_PF_PT_MIN                            0x02Cu
#define PJT_PF_VERTEX_PT_CAP                     0x030u
#define PJT_PF_VERTEX_MIN                        0x034u
#define PJT_PF_DZ_MAX                            0x038u
#define PJT_PF_DR2_LINK                          0x03Cu
#define PJT_PF_CALO_SCALE                        0x040u
#define PJT_PF_NEUTRAL_MIN                       0x044u
#define PJT_PF_DR2_PUPPI                         0x048u
#define PJT_PF_DR2_MIN                           0x04Cu
#define PJT_PF_PUPPI_PT_CAP                      0x050u
#define PJT_PF_ALPHA_OFFSET                      0x054u
#define PJT_PF_PUPPI_MIN                         0x058u
#define PJT_PF_ETA_OFFSET_BASE                   0x060u
#define PJT_PF_FRAMING_STICKY                    0x080u
#define PJT_PF_CRC_STICKY                        0x084u
#define PJT_PF_ALIGN_STICKY                      0x088u
#define PJT_PF_UPSTREAM_STICKY                   0x08Cu
#define PJT_PF_CROSSING_COUNT                    0x0A0u
#define PJT_PF_EMPTY_COUNT                       0x0A4u
#define PJT_PF_ORBIT_ERROR_COUNT                 0x0A8u
#define PJT_PF_NO_VERTEX_COUNT                   0x0ACu
#define PJT_PF_OVERFLOW_COUNT                    0x0B0u
#define PJT_PF_PILEUP_COUNT                      0x0B4u
#define PJT_PF_CALO_FRAMING_COUNT_BASE           0x100u
#define PJT_PF_CALO_ALIGN_COUNT_BASE             0x110u
#define PJT_PF_CALO_UPSTREAM_COUNT_BASE          0x120u
#define PJT_PF_TRACK_FRAMING_COUNT_BASE          0x140u
#define PJT_PF_TRACK_CRC_COUNT_BASE              0x150u
#define PJT_PF_TRACK_ALIGN_COUNT_BASE            0x160u
#define PJT_PF_WEIGHT_BASE                       0x400u

/* Calorimeter input p, track link t and weight entry i */
#define PJT_PF_ETA_OFFSET(p)                     (PJT_PF_ETA_OFFSET_BASE + 4u * (unsigned)(p))
#define PJT_PF_CALO_FRAMING_COUNT(p)             (PJT_PF_CALO_FRAMING_COUNT_BASE + 4u * (unsigned)(p))
#define PJT_PF_CALO_ALIGN_COUNT(p)               (PJT_PF_CALO_ALIGN_COUNT_BASE + 4u * (unsigned)(p))
#define PJT_PF_CALO_UPSTREAM_COUNT(p)            (PJT_PF_CALO_UPSTREAM_COUNT_BASE + 4u * (unsigned)(p))
#define PJT_PF_TRACK_FRAMING_COUNT(t)            (PJT_PF_TRACK_FRAMING_COUNT_BASE + 4u * (unsigned)(t))
#define PJT_PF_TRACK_CRC_COUNT(t)                (PJT_PF_TRACK_CRC_COUNT_BASE + 4u * (unsigned)(t))
#define PJT_PF_TRACK_ALIGN_COUNT(t)              (PJT_PF_TRACK_ALIGN_COUNT_BASE + 4u * (unsigned)(t))
#define PJT_PF_WEIGHT(i)                         (PJT_PF_WEIGHT_BASE + 4u * (unsigned)(i))

/* ----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------
 */
#define PJT_PF_ID_RESET                          0x504A5046u
#define PJT_PF_VERSION_RESET                     0x00010001u
#define PJT_PF_CONTROL_RESET                     0x00000000u
#define PJT_PF_ALIGN_DELAY_RESET                 0x00000000u
#define PJT_PF_STATUS_RESET                      0x00000000u
#define PJT_PF_CALO_MASK_RESET                   0x00000000u
#define PJT_PF_TRACK_MASK_RESET                  0x00000000u
#define PJT_PF_QUALITY_MIN_RESET                 0x00000000u
#define PJT_PF_PT_MIN_RESET                      0x00000000u
#define PJT_PF_VERTEX_PT_CAP_RESET               0x00001FFFu
#define PJT_PF_VERTEX_MIN_RESET                  0x00000001u
#define PJT_PF_DZ_MAX_RESET                      0x00000020u
#define PJT_PF_DR2_LINK_RESET                    0x00000040u
#define PJT_PF_CALO_SCALE_RESET                  0x00000080u
#define PJT_PF_NEUTRAL_MIN_RESET                 0x00000001u
#define PJT_PF_DR2_PUPPI_RESET                   0x000000FFu
#define PJT_PF_DR2_MIN_RESET                     0x00000001u
#define PJT_PF_PUPPI_PT_CAP_RESET                0x000000FFu
#define PJT_PF_ALPHA_OFFSET_RESET                0x00000000u
#define PJT_PF_PUPPI_MIN_RESET                   0x00000001u
#define PJT_PF_ETA_OFFSET_RESET                  0x00000000u
#define PJT_PF_WEIGHT_RESET                      0x00000100u
#define PJT_PF_STICKY_RESET                      0x00000000u
#define PJT_PF_COUNT_RESET                       0x00000000u

/* ----------------------------------------------------------------------------
 * Fields
 * ----------------------------------------------------------------------------
 */
#define PJT_PF_VERSION_MINOR_SHIFT               0u
#define PJT_PF_VERSION_MINOR_MASK                0x0000FFFFu
#define PJT_PF_VERSION_MAJOR_SHIFT               16u
#define PJT_PF_VERSION_MAJOR_MASK                0xFFFF0000u

#define PJT_PF_SIZE_CALO_SHIFT                   0u
#define PJT_PF_SIZE_CALO_MASK                    0x0000000Fu
#define PJT_PF_SIZE_TRACK_SHIFT                  8u
#define PJT_PF_SIZE_TRACK_MASK                   0x00000F00u

#define PJT_PF_CONTROL_RESYNC_SHIFT              0u
#define PJT_PF_CONTROL_RESYNC_MASK               0x00000001u
#define PJT_PF_CONTROL_COUNTER_CLEAR_SHIFT       1u
#define PJT_PF_CONTROL_COUNTER_CLEAR_MASK        0x00000002u
#define PJT_PF_CONTROL_APPLY_HOLD_SHIFT          2u
#define PJT_PF_CONTROL_APPLY_HOLD_MASK           0x00000004u

#define PJT_PF_ALIGN_DELAY_DELAY_SHIFT           0u
#define PJT_PF_ALIGN_DELAY_DELAY_MASK            0x000000FFu

#define PJT_PF_STATUS_LOCKED_SHIFT               0u
#define PJT_PF_STATUS_LOCKED_MASK                0x00000001u
#define PJT_PF_STATUS_DRAINING_SHIFT             1u
#define PJT_PF_STATUS_DRAINING_MASK              0x00000002u
#define PJT_PF_STATUS_MARKER_PENDING_SHIFT       2u
#define PJT_PF_STATUS_MARKER_PENDING_MASK        0x00000004u
#define PJT_PF_STATUS_EPOCH_SHIFT                3u
#define PJT_PF_STATUS_EPOCH_MASK                 0x00000008u

/* CALO_MASK bit p masks input p, TRACK_MASK bit t masks link t */
#define PJT_PF_CALO_MASK_MASK_SHIFT              0u
#define PJT_PF_CALO_MASK_MASK_MASK               0x0000000Fu
#define PJT_PF_TRACK_MASK_MASK_SHIFT             0u
#define PJT_PF_TRACK_MASK_MASK_MASK              0x0000000Fu

#define PJT_PF_QUALITY_MIN_SHIFT                 0u
#define PJT_PF_QUALITY_MIN_MASK                  0x00000007u
#define PJT_PF_PT_MIN_SHIFT                      0u
#define PJT_PF_PT_MIN_MASK                       0x00001FFFu
#define PJT_PF_VERTEX_PT_CAP_SHIFT               0u
#define PJT_PF_VERTEX_PT_CAP_MASK                0x00001FFFu
#define PJT_PF_VERTEX_MIN_SHIFT                  0u
#define PJT_PF_VERTEX_MIN_MASK                   0x003FFFFFu
#define PJT_PF_DZ_MAX_SHIFT                      0u
#define PJT_PF_DZ_MAX_MASK                       0x000003FFu
#define PJT_PF_DR2_LINK_SHIFT                    0u
#define PJT_PF_DR2_LINK_MASK                     0x000003FFu
#define PJT_PF_CALO_SCALE_SHIFT                  0u
#define PJT_PF_CALO_SCALE_MASK                   0x000000FFu
#define PJT_PF_NEUTRAL_MIN_SHIFT                 0u
#define PJT_PF_NEUTRAL_MIN_MASK                  0x00003FFFu
#define PJT_PF_DR2_PUPPI_SHIFT                   0u
#define PJT_PF_DR2_PUPPI_MASK                    0x000003FFu
#define PJT_PF_DR2_MIN_SHIFT                     0u
#define PJT_PF_DR2_MIN_MASK                      0x000003FFu
#define PJT_PF_PUPPI_PT_CAP_SHIFT                0u
#define PJT_PF_PUPPI_PT_CAP_MASK                 0x000000FFu
#define PJT_PF_ALPHA_OFFSET_SHIFT                0u
#define PJT_PF_ALPHA_OFFSET_MASK                 0x000001FFu
#define PJT_PF_PUPPI_MIN_SHIFT                   0u
#define PJT_PF_PUPPI_MIN_MASK                    0x00003FFFu
#define PJT_PF_ETA_OFFSET_OFFSET_SHIFT           0u
#define PJT_PF_ETA_OFFSET_OFFSET_MASK            0x0000007Fu
#define PJT_PF_WEIGHT_WEIGHT_SHIFT               0u
#define PJT_PF_WEIGHT_WEIGHT_MASK                0x000001FFu

/* Sticky registers: calorimeter input p in bit p, track link t in bit 8 + t */
#define PJT_PF_STICKY_CALO_SHIFT                 0u
#define PJT_PF_STICKY_CALO_MASK                  0x0000000Fu
#define PJT_PF_STICKY_TRACK_SHIFT                8u
#define PJT_PF_STICKY_TRACK_MASK                 0x00000F00u
#define PJT_PF_STICKY_CALO(p)                    (1u << (unsigned)(p))
#define PJT_PF_STICKY_TRACK(t)                   (1u << (PJT_PF_STICKY_TRACK_SHIFT + (unsigned)(t)))

/* Frame counters are 32 bits, orbit error and per-input counters 16 bits */
#define PJT_PF_FRAME_COUNT_MASK                  0xFFFFFFFFu
#define PJT_PF_ERROR_COUNT_MASK                  0x0000FFFFu

#endif /* PJT_PF_REGS_H */
