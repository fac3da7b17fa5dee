/* Grevillea-SLC register map */

#ifndef GSL_REGS_H
#define GSL_REGS_H

/*
 * Byte offsets from the block's base address. Every register is 32 bits.
 * A field named f in the register map has GSL_F_MASK and GSL_F_SHIFT.
 */

/* Identification */
#define GSL_ID_OFFSET                      0x000u
#define GSL_ID_VALUE                       0x47534C43u

#define GSL_VERSION_OFFSET                 0x004u
#define GSL_VERSION_MINOR_SHIFT            0u
#define GSL_VERSION_MINOR_MASK             0x000000FFu
#define GSL_VERSION_MAJOR_SHIFT            8u
#define GSL_VERSION_MAJOR_MASK             0x0000FF00u
#define GSL_VERSION_LANES_SHIFT            16u
#define GSL_VERSION_LANES_MASK             0x000F0000u
#define GSL_VERSION_VCS_SHIFT              24u
#define GSL_VERSION_VCS_MASK               0x0F000000u

/* Link control */
#define GSL_CTRL_OFFSET                    0x008u
#define GSL_LINK_ENABLE_SHIFT              0u
#define GSL_LINK_ENABLE_MASK               0x00000001u
#define GSL_LINK_SOFT_RESET_SHIFT          1u
#define GSL_LINK_SOFT_RESET_MASK           0x00000002u

/* Lanes */
#define GSL_LANE_ENABLE_OFFSET             0x00Cu
#define GSL_LANE_ENABLE_SHIFT              0u
#define GSL_LANE_ENABLE_MASK               0x0000001Fu

#define GSL_LANE_COUNT_OFFSET              0x010u
#define GSL_LANE_COUNT_SHIFT               0u
#define GSL_LANE_COUNT_MASK                0x00000007u
#define GSL_LANE_COUNT_FIXED_SHIFT         8u
#define GSL_LANE_COUNT_FIXED_MASK          0x00000100u

#define GSL_LANE_POLICY_OFFSET             0x014u
#define GSL_LANE_UP_THRESHOLD_SHIFT        0u
#define GSL_LANE_UP_THRESHOLD_MASK         0x000000FFu
#define GSL_LANE_DOWN_THRESHOLD_SHIFT      8u
#define GSL_LANE_DOWN_THRESHOLD_MASK       0x0000FF00u

#define GSL_LANE_TIMING_OFFSET             0x018u
#define GSL_LANE_WINDOW_SHIFT              0u
#define GSL_LANE_WINDOW_MASK               0x0000FFFFu
#define GSL_LANE_DWELL_SHIFT               16u
#define GSL_LANE_DWELL_MASK                0xFFFF0000u

#define GSL_LANE_ERROR_OFFSET              0x01Cu
#define GSL_ERROR_THRESHOLD_SHIFT          0u
#define GSL_ERROR_THRESHOLD_MASK           0x000000FFu
#define GSL_ERROR_LEAK_SHIFT               8u
#define GSL_ERROR_LEAK_MASK                0x0000FF00u

#define GSL_WAKE_OFFSET                    0x020u
#define GSL_WAKE_LEAD_SHIFT                0u
#define GSL_WAKE_LEAD_MASK                 0x000000FFu
#define GSL_JOIN_GUARD_SHIFT               8u
#define GSL_JOIN_GUARD_MASK                0x0000FF00u

/* Virtual channels */
#define GSL_VC_ENABLE_OFFSET               0x024u
#define GSL_VC_ENABLE_SHIFT                0u
#define GSL_VC_ENABLE_MASK                 0x000000FFu

#define GSL_WAIT_TIMEOUT_OFFSET            0x028u
#define GSL_WAIT_TIMEOUT_SHIFT             0u
#define GSL_WAIT_TIMEOUT_MASK              0x0000FFFFu

/* Retry */
#define GSL_ACK_OFFSET                     0x02Cu
#define GSL_ACK_FRAMES_SHIFT               0u
#define GSL_ACK_FRAMES_MASK                0x00000007u
#define GSL_ACK_ON_SIF_SHIFT               8u
#define GSL_ACK_ON_SIF_MASK                0x00000100u
#define GSL_ACK_TIMER_SHIFT                16u
#define GSL_ACK_TIMER_MASK                 0xFFFF0000u

#define GSL_NACK_REPEAT_OFFSET             0x030u
#define GSL_NACK_REPEAT_SHIFT              0u
#define GSL_NACK_REPEAT_MASK               0x0000FFFFu

#define GSL_INIT_INTERVAL_OFFSET           0x034u
#define GSL_INIT_INTERVAL_SHIFT            0u
#define GSL_INIT_INTERVAL_MASK             0x0000FFFFu

/* Schedule and broadcast */
#define GSL_SCHEDULE_SLOTS_OFFSET          0x038u
#define GSL_SCHED_SLOTS_SHIFT              0u
#define GSL_SCHED_SLOTS_MASK               0x000001FFu

#define GSL_BCAST_ACCEPT_OFFSET            0x03Cu
#define GSL_BC_MIN_INTERVAL_SHIFT          0u
#define GSL_BC_MIN_INTERVAL_MASK           0x0000FFFFu
#define GSL_BC_TIMEOUT_SHIFT               16u
#define GSL_BC_TIMEOUT_MASK                0xFFFF0000u

#define GSL_BCAST_RATE_OFFSET              0x040u
#define GSL_BC_TX_INTERVAL_SHIFT           0u
#define GSL_BC_TX_INTERVAL_MASK            0x0000FFFFu

/* Status */
#define GSL_STATUS_OFFSET                  0x080u
#define GSL_LINK_UP_SHIFT                  0u
#define GSL_LINK_UP_MASK                   0x00000001u
#define GSL_LINK_FRESH_SHIFT               1u
#define GSL_LINK_FRESH_MASK                0x00000002u
#define GSL_TX_POLARITY_SHIFT              2u
#define GSL_TX_POLARITY_MASK               0x00000004u
#define GSL_RX_POLARITY_SHIFT              3u
#define GSL_RX_POLARITY_MASK               0x00000008u
#define GSL_RX_ERROR_STATE_SHIFT           4u
#define GSL_RX_ERROR_STATE_MASK            0x00000010u
#define GSL_OUTSTANDING_SHIFT              8u
#define GSL_OUTSTANDING_MASK               0x00001F00u

#define GSL_LANE_STATUS_OFFSET             0x084u
#define GSL_LANE_ACTIVE_SHIFT              0u
#define GSL_LANE_ACTIVE_MASK               0x0000001Fu
#define GSL_LANE_RX_HEALTHY_SHIFT          8u
#define GSL_LANE_RX_HEALTHY_MASK           0x00001F00u
#define GSL_TX_MAP_SHIFT                   16u
#define GSL_TX_MAP_MASK                    0x001F0000u
#define GSL_RX_MAP_SHIFT                   24u
#define GSL_RX_MAP_MASK                    0x1F000000u

#define GSL_LANE_PARTNER_OFFSET            0x088u
#define GSL_PARTNER_HEALTH_SHIFT           0u
#define GSL_PARTNER_HEALTH_MASK            0x0000001Fu

/* Lane n in bits 4n+2 to 4n, n = 0 to 4 */
#define GSL_LANE_STATE_OFFSET              0x08Cu
#define GSL_LANE_STATE_SHIFT(n)            (4u * (n))
#define GSL_LANE_STATE_MASK(n)             (0x7u << (4u * (n)))

/* VC n in byte n % 4 of VC_CREDIT0 (VCs 0 to 3) or VC_CREDIT1 (VCs 4 to 7) */
#define GSL_VC_CREDIT0_OFFSET              0x090u
#define GSL_VC_CREDIT1_OFFSET              0x094u
#define GSL_VC_CREDIT_OFFSET(n)            (0x090u + 4u * ((n) / 4u))
#define GSL_TX_CREDIT_SHIFT(n)             (8u * ((n) % 4u))
#define GSL_TX_CREDIT_MASK(n)              (0xFFu << (8u * ((n) % 4u)))

#define GSL_VC_STATUS_OFFSET               0x098u
#define GSL_VC_BABBLING_SHIFT              0u
#define GSL_VC_BABBLING_MASK               0x000000FFu

#define GSL_LANE_POWER_OFFSET              0x09Cu
#define GSL_LANE_TX_ASLEEP_SHIFT           0u
#define GSL_LANE_TX_ASLEEP_MASK            0x0000001Fu
#define GSL_LANE_RX_ASLEEP_SHIFT           8u
#define GSL_LANE_RX_ASLEEP_MASK            0x00001F00u
#define GSL_LANE_COUNT_NOW_SHIFT           16u
#define GSL_LANE_COUNT_NOW_MASK            0x00070000u

/* Interrupts, the same bits in IRQ_STATUS and IRQ_ENABLE */
#define GSL_IRQ_STATUS_OFFSET              0x0A0u
#define GSL_IRQ_ENABLE_OFFSET              0x0A4u
#define GSL_IRQ_LINK_UP_SHIFT              0u
#define GSL_IRQ_LINK_UP_MASK               0x00000001u
#define GSL_IRQ_LINK_DOWN_SHIFT            1u
#define GSL_IRQ_LINK_DOWN_MASK             0x00000002u
#define GSL_IRQ_LANE_UNHEALTHY_SHIFT       2u
#define GSL_IRQ_LANE_UNHEALTHY_MASK        0x00000004u
#define GSL_IRQ_ECC_DOUBLE_SHIFT           3u
#define GSL_IRQ_ECC_DOUBLE_MASK            0x00000008u
#define GSL_IRQ_ECC_SINGLE_SHIFT           4u
#define GSL_IRQ_ECC_SINGLE_MASK            0x00000010u
#define GSL_IRQ_CREDIT_VIOLATION_SHIFT     5u
#define GSL_IRQ_CREDIT_VIOLATION_MASK      0x00000020u
#define GSL_IRQ_NACK_RECEIVED_SHIFT        6u
#define GSL_IRQ_NACK_RECEIVED_MASK         0x00000040u
#define GSL_IRQ_NACK_SENT_SHIFT            7u
#define GSL_IRQ_NACK_SENT_MASK             0x00000080u
#define GSL_IRQ_FRAME_ERROR_SHIFT          8u
#define GSL_IRQ_FRAME_ERROR_MASK           0x00000100u
#define GSL_IRQ_RESTART_SHIFT              9u
#define GSL_IRQ_RESTART_MASK               0x00000200u
#define GSL_IRQ_RESYNC_SHIFT               10u
#define GSL_IRQ_RESYNC_MASK                0x00000400u
#define GSL_IRQ_BCAST_LOSS_SHIFT           11u
#define GSL_IRQ_BCAST_LOSS_MASK            0x00000800u
#define GSL_IRQ_VC_BABBLING_SHIFT          12u
#define GSL_IRQ_VC_BABBLING_MASK           0x00001000u
#define GSL_IRQ_ALL_MASK                   0x00001FFFu

#define GSL_SCHEDULE_STATUS_OFFSET         0x0A8u
#define GSL_SCHED_SLOT_SHIFT               0u
#define GSL_SCHED_SLOT_MASK                0x000000FFu

/* ECC error capture, cleared by writing GSL_ECC_VALID_MASK */
#define GSL_ECC_CAPTURE_OFFSET             0x0ACu
#define GSL_ECC_ADDRESS_SHIFT              0u
#define GSL_ECC_ADDRESS_MASK               0x000003FFu
#define GSL_ECC_VC_SHIFT                   12u
#define GSL_ECC_VC_MASK                    0x00007000u
#define GSL_ECC_SOURCE_SHIFT               16u
#define GSL_ECC_SOURCE_MASK                0x00070000u
#define GSL_ECC_OVERFLOW_SHIFT             29u
#define GSL_ECC_OVERFLOW_MASK              0x20000000u
#define GSL_ECC_UNCORRECTABLE_SHIFT        30u
#define GSL_ECC_UNCORRECTABLE_MASK         0x40000000u
#define GSL_ECC_VALID_SHIFT                31u
#define GSL_ECC_VALID_MASK                 0x80000000u

/* Per-VC configuration, n = 0 to 7 */
#define GSL_VC_CONFIG_OFFSET(n)            (0x100u + 4u * (n))
#define GSL_VC_PRIORITY_SHIFT              0u
#define GSL_VC_PRIORITY_MASK               0x00000007u
#define GSL_VC_MAX_FRAME_SHIFT             8u
#define GSL_VC_MAX_FRAME_MASK              0x00007F00u

#define GSL_VC_BANDWIDTH_OFFSET(n)         (0x120u + 4u * (n))
#define GSL_VC_BANDWIDTH_SHIFT             0u
#define GSL_VC_BANDWIDTH_MASK              0x0000FFFFu

/* Lane counters, n = 0 to 4 */
#define GSL_LANE_CODE_ERRORS_OFFSET(n)     (0x200u + 16u * (n))
#define GSL_LANE_ALIGN_ERRORS_OFFSET(n)    (0x204u + 16u * (n))
#define GSL_LANE_WORD_ERRORS_OFFSET(n)     (0x208u + 16u * (n))
#define GSL_LANE_HEALTH_LOSSES_OFFSET(n)   (0x20Cu + 16u * (n))

/* Link counters */
#define GSL_FRAME_CRC_ERRORS_OFFSET        0x280u
#define GSL_STRUCTURE_ERRORS_OFFSET        0x284u
#define GSL_CTRL_CRC_ERRORS_OFFSET         0x288u
#define GSL_NACKS_SENT_OFFSET              0x28Cu
#define GSL_NACKS_RECEIVED_OFFSET          0x290u
#define GSL_NACKS_IGNORED_OFFSET           0x294u
#define GSL_RETRIES_SENT_OFFSET            0x298u
#define GSL_FRAMES_RESENT_OFFSET           0x29Cu
#define GSL_RESTARTS_OFFSET                0x2A0u
#define GSL_RESYNCS_OFFSET                 0x2A4u
#define GSL_RETRY_ECC_SINGLE_OFFSET        0x2A8u
#define GSL_RETRY_ECC_DOUBLE_OFFSET        0x2ACu
#define GSL_BCAST_LOCAL_REJECTED_OFFSET    0x2B0u
#define GSL_BCAST_DROPPED_OFFSET           0x2B4u
#define GSL_BCAST_LINK_REJECTED_OFFSET     0x2B8u
#define GSL_BCAST_LOCAL_ACCEPTED_OFFSET    0x2BCu
#define GSL_BCAST_LINK_ACCEPTED_OFFSET     0x2C0u
#define GSL_BCAST_TX_FRAMES_OFFSET         0x2C4u
#define GSL_BCAST_RX_FRAMES_OFFSET         0x2C8u
#define GSL_BCAST_ECC_SINGLE_OFFSET        0x2CCu
#define GSL_BCAST_ECC_DOUBLE_OFFSET        0x2D0u
#define GSL_BCAST_RESTART_DROPS_OFFSET     0x2D4u

/* VC counters, n = 0 to 7 */
#define GSL_VC_TX_FRAMES_OFFSET(n)         (0x300u + 32u * (n))
#define GSL_VC_RX_FRAMES_OFFSET(n)         (0x304u + 32u * (n))
#define GSL_VC_TX_PACKETS_OFFSET(n)        (0x308u + 32u * (n))
#define GSL_VC_RX_PACKETS_OFFSET(n)        (0x30Cu + 32u * (n))
#define GSL_VC_CREDIT_VIOLATIONS_OFFSET(n) (0x310u + 32u * (n))
#define GSL_VC_ECC_SINGLE_OFFSET(n)        (0x314u + 32u * (n))
#define GSL_VC_ECC_DOUBLE_OFFSET(n)        (0x318u + 32u * (n))

/* Schedule table, entry e in byte e % 4 of word e / 4, e = 0 to 255 */
#define GSL_SCHEDULE_OFFSET(e)             (0x400u + 4u * ((e) / 4u))
#define GSL_SCHED_ENTRY_SHIFT(e)           (8u * ((e) % 4u))
#define GSL_SCHED_ENTRY_MASK(e)            (0xFFu << (8u * ((e) % 4u)))
#define GSL_SCHED_ENTRIES                  256u

#endif /* GSL_REGS_H */
