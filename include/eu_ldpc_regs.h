/* =============================================================================
 * eu_ldpc_regs.h : register offsets, field shifts and masks
 * ============================================================================= */

#ifndef EU_LDPC_REGS_H
#define EU_LDPC_REGS_H

/* -----------------------------------------------------------------------------
 * Identity and build
 * ----------------------------------------------------------------------------- */
#define EU_ID_OFFSET                      0x0000u
#define EU_ID_VALUE                       0x45554C44u

#define EU_BUILD_UNITS_OFFSET             0x0004u
#define EU_BUILD_UNITS_NUM_BF_SHIFT       0u
#define EU_BUILD_UNITS_NUM_BF_MASK        0x000000FFu
#define EU_BUILD_UNITS_NUM_MS_SHIFT       8u
#define EU_BUILD_UNITS_NUM_MS_MASK        0x0000FF00u
#define EU_BUILD_UNITS_NUM_ACC_SHIFT      16u
#define EU_BUILD_UNITS_NUM_ACC_MASK       0x00FF0000u
#define EU_BUILD_UNITS_NUM_SECTIONS_SHIFT 24u
#define EU_BUILD_UNITS_NUM_SECTIONS_MASK  0xFF000000u

#define EU_BUILD_JOBS_OFFSET              0x0008u
#define EU_BUILD_JOBS_NUM_JOBS_SHIFT      0u
#define EU_BUILD_JOBS_NUM_JOBS_MASK       0x0000FFFFu
#define EU_BUILD_JOBS_NUM_DIES_SHIFT      16u
#define EU_BUILD_JOBS_NUM_DIES_MASK       0xFFFF0000u

#define EU_BUILD_SLOTS_OFFSET             0x000Cu
#define EU_BUILD_SLOTS_NORMAL_SHIFT       0u
#define EU_BUILD_SLOTS_NORMAL_MASK        0x000000FFu
#define EU_BUILD_SLOTS_SOFT_SHIFT         8u
#define EU_BUILD_SLOTS_SOFT_MASK          0x0000FF00u
#define EU_BUILD_SLOTS_REBUILD_SHIFT      16u
#define EU_BUILD_SLOTS_REBUILD_MASK       0x00FF0000u

#define EU_BUILD_RECORDS_OFFSET           0x0010u
#define EU_BUILD_RECORDS_ENTRIES_SHIFT    0u
#define EU_BUILD_RECORDS_ENTRIES_MASK     0xFFFFFFFFu

/* -----------------------------------------------------------------------------
 * Interrupts (IRQ_ENABLE has the layout of IRQ_STATUS)
 * ----------------------------------------------------------------------------- */
#define EU_IRQ_STATUS_OFFSET              0x0100u
#define EU_IRQ_ENABLE_OFFSET              0x0104u
#define EU_IRQ_PROTOCOL_ERROR_SHIFT       0u
#define EU_IRQ_PROTOCOL_ERROR_MASK        0x00000001u
#define EU_IRQ_READ_FAIL_SHIFT            1u
#define EU_IRQ_READ_FAIL_MASK             0x00000002u
#define EU_IRQ_LATE_PLANE_SHIFT           2u
#define EU_IRQ_LATE_PLANE_MASK            0x00000004u
#define EU_IRQ_MISCORRECTION_SHIFT        3u
#define EU_IRQ_MISCORRECTION_MASK         0x00000008u
#define EU_IRQ_DUP_CLAIM_SHIFT            4u
#define EU_IRQ_DUP_CLAIM_MASK             0x00000010u
#define EU_IRQ_UNCORRECTABLE_SHIFT        5u
#define EU_IRQ_UNCORRECTABLE_MASK         0x00000020u
#define EU_IRQ_DEADLINE_SHIFT             6u
#define EU_IRQ_DEADLINE_MASK              0x00000040u
#define EU_IRQ_RECORD_ERROR_SHIFT         7u
#define EU_IRQ_RECORD_ERROR_MASK          0x00000080u
#define EU_IRQ_ENC_LENGTH_SHIFT           8u
#define EU_IRQ_ENC_LENGTH_MASK            0x00000100u
#define EU_IRQ_FW_DONE_SHIFT              9u
#define EU_IRQ_FW_DONE_MASK               0x00000200u
#define EU_IRQ_PATROL_DONE_SHIFT          10u
#define EU_IRQ_PATROL_DONE_MASK           0x00000400u
#define EU_IRQ_REBUILD_GUARD_SHIFT        11u
#define EU_IRQ_REBUILD_GUARD_MASK         0x00000800u

/* -----------------------------------------------------------------------------
 * Ladder
 * ----------------------------------------------------------------------------- */
#define EU_RETRY_COUNT_OFFSET             0x0200u
#define EU_RETRY_COUNT_COUNT_SHIFT        0u
#define EU_RETRY_COUNT_COUNT_MASK         0x0000000Fu

#define EU_SOFT_DELTA_OFFSET              0x0204u
#define EU_SOFT_DELTA_DELTA_SHIFT         0u
#define EU_SOFT_DELTA_DELTA_MASK          0x000000FFu

#define EU_BREAK_EVEN_OFFSET              0x0208u
#define EU_BREAK_EVEN_PAGES_SHIFT         0u
#define EU_BREAK_EVEN_PAGES_MASK          0x00000FFFu

#define EU_ERASED_ZEROS_OFFSET            0x020Cu
#define EU_ERASED_ZEROS_ZEROS_SHIFT       0u
#define EU_ERASED_ZEROS_ZEROS_MASK        0x0000FFFFu

/* Entry e of page type p: RETRY_Pp_LO for e = 0 to 3, RETRY_Pp_HI for 4 to 7 */
#define EU_RETRY_P_LO_OFFSET(p)           (0x0220u + 8u * (p))
#define EU_RETRY_P_HI_OFFSET(p)           (0x0224u + 8u * (p))
#define EU_RETRY_ENTRY_OFFSET(p, e)       (0x0220u + 8u * (p) + 4u * ((e) / 4u))
#define EU_RETRY_ENTRY_SHIFT(e)           (8u * ((e) % 4u))
#define EU_RETRY_ENTRY_MASK(e)            (0xFFu << EU_RETRY_ENTRY_SHIFT(e))

/* -----------------------------------------------------------------------------
 * Bit-flipping decoder
 * ----------------------------------------------------------------------------- */
#define EU_BF_LIMITS_OFFSET               0x0300u
#define EU_BF_LIMITS_MAX_ITER_SHIFT       0u
#define EU_BF_LIMITS_MAX_ITER_MASK        0x0000003Fu
#define EU_BF_LIMITS_STALL_LIMIT_SHIFT    8u
#define EU_BF_LIMITS_STALL_LIMIT_MASK     0x00003F00u

/* Weight bound b = 0 to 2 */
#define EU_BF_BOUND_OFFSET(b)             (0x0304u + 4u * (b))
#define EU_BF_BOUND_WEIGHT_SHIFT          0u
#define EU_BF_BOUND_WEIGHT_MASK           0x00001FFFu

/* Threshold level l = 0 to 3 */
#define EU_BF_THRESH_OFFSET(l)            (0x0310u + 4u * (l))
#define EU_BF_THRESH_CLASS0_SHIFT         0u
#define EU_BF_THRESH_CLASS0_MASK          0x00000007u
#define EU_BF_THRESH_CLASS1_SHIFT         8u
#define EU_BF_THRESH_CLASS1_MASK          0x00000700u
#define EU_BF_THRESH_CLASS2_SHIFT         16u
#define EU_BF_THRESH_CLASS2_MASK          0x00070000u

/* -----------------------------------------------------------------------------
 * Min-sum decoder and LLR tables
 * ----------------------------------------------------------------------------- */
#define EU_MS_LIMITS_OFFSET               0x0320u
#define EU_MS_LIMITS_MAX_ITER_SHIFT       0u
#define EU_MS_LIMITS_MAX_ITER_MASK        0x0000003Fu
#define EU_MS_LIMITS_OFFSET_SHIFT         8u
#define EU_MS_LIMITS_OFFSET_MASK          0x00001F00u

/* Table t = 16 x page type + record LLR field, code c = 0 to 7 */
#define EU_LLR_T_LO_OFFSET(t)             (0x1000u + 8u * (t))
#define EU_LLR_T_HI_OFFSET(t)             (0x1004u + 8u * (t))
#define EU_LLR_CODE_OFFSET(t, c)          (0x1000u + 8u * (t) + 4u * ((c) / 4u))
#define EU_LLR_CODE_SHIFT(c)              (8u * ((c) % 4u))
#define EU_LLR_CODE_MASK(c)               (0x1Fu << EU_LLR_CODE_SHIFT(c))
#define EU_LLR_TABLES                     64u

/* -----------------------------------------------------------------------------
 * Deadlines
 * ----------------------------------------------------------------------------- */
#define EU_TICK_PRESCALE_OFFSET           0x0400u
#define EU_TICK_PRESCALE_CYCLES_SHIFT     0u
#define EU_TICK_PRESCALE_CYCLES_MASK      0x0000FFFFu

#define EU_DEADLINE_DEFAULT_OFFSET        0x0404u
#define EU_DEADLINE_DEFAULT_DEFAULT_SHIFT 0u
#define EU_DEADLINE_DEFAULT_DEFAULT_MASK  0xFFFFFFFFu

#define EU_DEADLINE_GUARD_OFFSET          0x0408u
#define EU_DEADLINE_GUARD_GUARD_SHIFT     0u
#define EU_DEADLINE_GUARD_GUARD_MASK      0xFFFFFFFFu

#define EU_TIME_US_OFFSET                 0x040Cu
#define EU_TIME_US_TIME_SHIFT             0u
#define EU_TIME_US_TIME_MASK              0xFFFFFFFFu

/* -----------------------------------------------------------------------------
 * Job table
 * ----------------------------------------------------------------------------- */
#define EU_HOST_LIMIT_OFFSET              0x0500u
#define EU_HOST_LIMIT_LIMIT_SHIFT         0u
#define EU_HOST_LIMIT_LIMIT_MASK          0x000001FFu

#define EU_PATROL_CAP_OFFSET              0x0504u
#define EU_PATROL_CAP_CAP_SHIFT           0u
#define EU_PATROL_CAP_CAP_MASK            0x000001FFu

#define EU_DIE_CREDITS_OFFSET             0x0508u
#define EU_DIE_CREDITS_CREDITS_SHIFT      0u
#define EU_DIE_CREDITS_CREDITS_MASK       0x00000007u

/* -----------------------------------------------------------------------------
 * Record table
 * ----------------------------------------------------------------------------- */
#define EU_REC_BASE_LO_OFFSET             0x0600u
#define EU_REC_BASE_LO_ADDR_SHIFT         0u
#define EU_REC_BASE_LO_ADDR_MASK          0xFFFFFFFFu

#define EU_REC_BASE_HI_OFFSET             0x0604u
#define EU_REC_BASE_HI_ADDR_SHIFT         0u
#define EU_REC_BASE_HI_ADDR_MASK          0x000000FFu

#define EU_REC_BLOCK_BITS_OFFSET          0x0608u
#define EU_REC_BLOCK_BITS_BITS_SHIFT      0u
#define EU_REC_BLOCK_BITS_BITS_MASK       0x0000001Fu

#define EU_REC_CMD_OFFSET                 0x0610u
#define EU_REC_CMD_OP_SHIFT               0u
#define EU_REC_CMD_OP_MASK                0x00000003u
#define EU_REC_CMD_DIE_SHIFT              8u
#define EU_REC_CMD_DIE_MASK               0x00003F00u
#define EU_REC_CMD_BLOCK_SHIFT            16u
#define EU_REC_CMD_BLOCK_MASK             0xFFFF0000u
#define EU_REC_CMD_OP_READ                0u
#define EU_REC_CMD_OP_WRITE               1u
#define EU_REC_CMD_OP_RESET               2u
#define EU_REC_CMD_OP_FLUSH               3u

#define EU_REC_WDATA_OFFSET               0x0614u

#define EU_REC_STATUS_OFFSET              0x0618u
#define EU_REC_STATUS_BUSY_SHIFT          0u
#define EU_REC_STATUS_BUSY_MASK           0x00000001u
#define EU_REC_STATUS_ERR_SHIFT           1u
#define EU_REC_STATUS_ERR_MASK            0x00000002u

#define EU_REC_RDATA_OFFSET               0x061Cu

#define EU_REC_ERR_ADDR_OFFSET            0x0620u
#define EU_REC_ERR_ADDR_WRITE_SHIFT       0u
#define EU_REC_ERR_ADDR_WRITE_MASK        0x00000001u
#define EU_REC_ERR_ADDR_DIE_SHIFT         8u
#define EU_REC_ERR_ADDR_DIE_MASK          0x00003F00u
#define EU_REC_ERR_ADDR_BLOCK_SHIFT       16u
#define EU_REC_ERR_ADDR_BLOCK_MASK        0xFFFF0000u

/* Record layout of REC_WDATA and REC_RDATA */
#define EU_RECORD_BEST_RETRY_SHIFT        0u
#define EU_RECORD_BEST_RETRY_MASK         0x0000000Fu
#define EU_RECORD_LLR_FIELD_SHIFT         4u
#define EU_RECORD_LLR_FIELD_MASK          0x000000F0u
#define EU_RECORD_ERROR_PAGES_SHIFT       8u
#define EU_RECORD_ERROR_PAGES_MASK        0x000FFF00u
#define EU_RECORD_DETECTED_SHIFT          20u
#define EU_RECORD_DETECTED_MASK           0x00100000u
#define EU_RECORD_RESERVED_SHIFT          21u
#define EU_RECORD_RESERVED_MASK           0xFFE00000u

/* -----------------------------------------------------------------------------
 * Status levels
 * ----------------------------------------------------------------------------- */
#define EU_FREE_SLOTS_OFFSET              0x0700u
#define EU_FREE_SLOTS_NORMAL_SHIFT        0u
#define EU_FREE_SLOTS_NORMAL_MASK         0x0000007Fu
#define EU_FREE_SLOTS_SOFT_SHIFT          8u
#define EU_FREE_SLOTS_SOFT_MASK           0x00007F00u
#define EU_FREE_SLOTS_REBUILD_SHIFT       16u
#define EU_FREE_SLOTS_REBUILD_MASK        0x007F0000u

#define EU_JOBS_OFFSET                    0x0704u
#define EU_JOBS_USED_SHIFT                0u
#define EU_JOBS_USED_MASK                 0x000001FFu
#define EU_JOBS_RECOVERING_SHIFT          16u
#define EU_JOBS_RECOVERING_MASK           0x01FF0000u

#define EU_SECTIONS_FREE_OFFSET           0x0708u
#define EU_SECTIONS_FREE_SECTIONS_SHIFT   0u
#define EU_SECTIONS_FREE_SECTIONS_MASK    0x00000007u

#define EU_REC_STATE_OFFSET               0x070Cu
#define EU_REC_STATE_MSHRS_SHIFT          0u
#define EU_REC_STATE_MSHRS_MASK           0x0000001Fu
#define EU_REC_STATE_BUSY_SHIFT           8u
#define EU_REC_STATE_BUSY_MASK            0x00000100u
#define EU_REC_STATE_FLUSH_BUSY_SHIFT     9u
#define EU_REC_STATE_FLUSH_BUSY_MASK      0x00000200u

#define EU_DIE_IDLE_LO_OFFSET             0x0710u
#define EU_DIE_IDLE_LO_IDLE_SHIFT         0u
#define EU_DIE_IDLE_LO_IDLE_MASK          0xFFFFFFFFu
#define EU_DIE_IDLE_HI_OFFSET             0x0714u
#define EU_DIE_IDLE_HI_IDLE_SHIFT         0u
#define EU_DIE_IDLE_HI_IDLE_MASK          0xFFFFFFFFu

#define EU_DIE_CREDITS_OUT_OFFSET         0x0718u
#define EU_DIE_CREDITS_OUT_CREDITS_SHIFT  0u
#define EU_DIE_CREDITS_OUT_CREDITS_MASK   0x000001FFu

#define EU_REBUILD_STATE_OFFSET           0x071Cu
#define EU_REBUILD_STATE_ACC_BUSY_SHIFT   0u
#define EU_REBUILD_STATE_ACC_BUSY_MASK    0x00000003u

/* -----------------------------------------------------------------------------
 * Statistics
 * ----------------------------------------------------------------------------- */
#define EU_STAT_CTRL_OFFSET               0x0800u
#define EU_STAT_CTRL_CLEAR_SHIFT          0u
#define EU_STAT_CTRL_CLEAR_MASK           0x00000001u

#define EU_STAT_OFFSET(n)                 (0x0840u + 4u * (n))
#define EU_STAT_COUNT                     29u
#define EU_STAT_PROTOCOL_ERROR            0u
#define EU_STAT_READ_FAIL                 1u
#define EU_STAT_LATE_PLANE                2u
#define EU_STAT_PLANE_STORED              3u
#define EU_STAT_CPL_CLEAN                 4u
#define EU_STAT_CPL_CORRECTED             5u
#define EU_STAT_CPL_STATUS                6u
#define EU_STAT_MISCORRECTION             7u
#define EU_STAT_DUP_CLAIM                 8u
#define EU_STAT_DEC_FAIL                  9u
#define EU_STAT_ACCEPTED                  10u
#define EU_STAT_RETRY                     11u
#define EU_STAT_UNCORRECTABLE             12u
#define EU_STAT_DEADLINE                  13u
#define EU_STAT_ERASED                    14u
#define EU_STAT_REC_HIT                   15u
#define EU_STAT_REC_MISS                  16u
#define EU_STAT_REC_WRITEBACK             17u
#define EU_STAT_RECORD_ERROR              18u
#define EU_STAT_ENC_DONE                  19u
#define EU_STAT_ENC_LENGTH_ERROR          20u
#define EU_STAT_REBUILD_START             21u
#define EU_STAT_REBUILT                   22u
#define EU_STAT_REBUILD_FAIL              23u
#define EU_STAT_MEMBER                    24u
#define EU_STAT_PATROL_READ               25u
#define EU_STAT_PATROL_BLOCK              26u
#define EU_STAT_PATROL_PASS               27u
#define EU_STAT_REBUILD_GUARD             28u

/* -----------------------------------------------------------------------------
 * Patrol
 * ----------------------------------------------------------------------------- */
#define EU_PATROL_CTRL_OFFSET             0x0900u
#define EU_PATROL_CTRL_START_SHIFT        0u
#define EU_PATROL_CTRL_START_MASK         0x00000001u
#define EU_PATROL_CTRL_STOP_SHIFT         1u
#define EU_PATROL_CTRL_STOP_MASK          0x00000002u
#define EU_PATROL_CTRL_LENGTH_SHIFT       8u
#define EU_PATROL_CTRL_LENGTH_MASK        0x00007F00u

#define EU_PATROL_PAGES_OFFSET            0x0904u
#define EU_PATROL_PAGES_PAGES_SHIFT       0u
#define EU_PATROL_PAGES_PAGES_MASK        0x00001FFFu

#define EU_PATROL_STATUS_OFFSET           0x0908u
#define EU_PATROL_STATUS_BUSY_SHIFT       0u
#define EU_PATROL_STATUS_BUSY_MASK        0x00000001u
#define EU_PATROL_STATUS_NEXT_SHIFT       8u
#define EU_PATROL_STATUS_NEXT_MASK        0x00007F00u
#define EU_PATROL_STATUS_PASSES_SHIFT     16u
#define EU_PATROL_STATUS_PASSES_MASK      0xFFFF0000u

/* List entry i = 0 to 63 */
#define EU_PATROL_LIST_OFFSET(i)          (0x1800u + 4u * (i))
#define EU_PATROL_LIST_BLOCK_SHIFT        0u
#define EU_PATROL_LIST_BLOCK_MASK         0x0000FFFFu
#define EU_PATROL_LIST_DIE_SHIFT          16u
#define EU_PATROL_LIST_DIE_MASK           0x003F0000u
#define EU_PATROL_LIST_ENTRIES            64u

/* -----------------------------------------------------------------------------
 * Stripe groups
 * ----------------------------------------------------------------------------- */
/* Group g = 0 to 15, bit d of LO is die d and bit d of HI is die 32 + d */
#define EU_STRIPE_G_LO_OFFSET(g)          (0x0A00u + 16u * (g))
#define EU_STRIPE_G_HI_OFFSET(g)          (0x0A04u + 16u * (g))
#define EU_STRIPE_G_PARITY_OFFSET(g)      (0x0A08u + 16u * (g))
#define EU_STRIPE_G_LO_MEMBERS_SHIFT      0u
#define EU_STRIPE_G_LO_MEMBERS_MASK       0xFFFFFFFFu
#define EU_STRIPE_G_HI_MEMBERS_SHIFT      0u
#define EU_STRIPE_G_HI_MEMBERS_MASK       0xFFFFFFFFu
#define EU_STRIPE_G_PARITY_DIE_SHIFT      0u
#define EU_STRIPE_G_PARITY_DIE_MASK       0x0000003Fu
#define EU_STRIPE_GROUPS                  16u

#endif /* EU_LDPC_REGS_H */
