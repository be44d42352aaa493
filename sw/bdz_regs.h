/* =============================================================================
 * bdz_regs.h : Badajoz-MSC register offsets, fields and reset values
 * ============================================================================= */

#ifndef BDZ_REGS_H
#define BDZ_REGS_H

/* ============================================================================
 * Register offsets
 * ============================================================================ */

#define BDZ_ID                 0x000u
#define BDZ_CONFIG             0x004u
#define BDZ_CACHE_CTRL         0x010u
#define BDZ_WAY_MASK0          0x018u
#define BDZ_WAY_MASK1          0x01Cu
#define BDZ_SCHED_CTRL         0x020u
#define BDZ_WR_WATERMARK       0x024u
#define BDZ_REF_CTRL           0x028u
#define BDZ_PD_CTRL            0x02Cu
#define BDZ_SR_CTRL            0x030u
#define BDZ_MAINT_CMD          0x040u
#define BDZ_MAINT_STATUS       0x044u
#define BDZ_MAINT_START_LO     0x048u
#define BDZ_MAINT_START_HI     0x04Cu
#define BDZ_MAINT_END_LO       0x050u
#define BDZ_MAINT_END_HI       0x054u
#define BDZ_WAY_PWR_CMD        0x060u
#define BDZ_WAY_PWR_STATUS     0x064u
#define BDZ_IRQ_STATUS         0x080u
#define BDZ_IRQ_ENABLE         0x084u
#define BDZ_ERR_INJ_TAG        0x0A0u
#define BDZ_ERR_INJ_NEAR       0x0A4u
#define BDZ_ERR_LOG_INFO       0x0C0u
#define BDZ_ERR_LOG_SET        0x0C4u
#define BDZ_ERR_LOG_ADDR_LO    0x0C8u
#define BDZ_ERR_LOG_ADDR_HI    0x0CCu
#define BDZ_ERR_CNT_TAG_CE     0x0E0u
#define BDZ_ERR_CNT_TAG_UE     0x0E4u
#define BDZ_ERR_CNT_NEAR_CE    0x0E8u
#define BDZ_ERR_CNT_NEAR_UE    0x0ECu
#define BDZ_ERR_CNT_FAR_RD     0x0F0u
#define BDZ_ERR_CNT_FAR_WR     0x0F4u

/* DRAM timings, one field per register starting at bit 0 */
#define BDZ_T_RCD              0x100u
#define BDZ_T_RP               0x104u
#define BDZ_T_RAS              0x108u
#define BDZ_T_RC               0x10Cu
#define BDZ_T_RL               0x110u
#define BDZ_T_WL               0x114u
#define BDZ_T_CCD              0x118u
#define BDZ_T_RRD              0x11Cu
#define BDZ_T_FAW              0x120u
#define BDZ_T_WR               0x124u
#define BDZ_T_RTP              0x128u
#define BDZ_T_WTR              0x12Cu
#define BDZ_T_RTW              0x130u
#define BDZ_T_REFI             0x134u
#define BDZ_T_RFCAB            0x138u
#define BDZ_T_RFCPB            0x13Cu
#define BDZ_T_XP               0x140u
#define BDZ_T_XS               0x144u
#define BDZ_T_CKE              0x148u
#define BDZ_T_INIT             0x14Cu

/* channel counters, channel c in 0..3 */
#define BDZ_CH_BASE(c)         (0x200u + 0x40u * (unsigned)(c))
#define BDZ_CH_ACT(c)          (BDZ_CH_BASE(c) + 0x00u)
#define BDZ_CH_RD(c)           (BDZ_CH_BASE(c) + 0x04u)
#define BDZ_CH_WR(c)           (BDZ_CH_BASE(c) + 0x08u)
#define BDZ_CH_REFAB(c)        (BDZ_CH_BASE(c) + 0x0Cu)
#define BDZ_CH_REFPB(c)        (BDZ_CH_BASE(c) + 0x10u)
#define BDZ_CH_POSTPONE(c)     (BDZ_CH_BASE(c) + 0x14u)
#define BDZ_CH_IDLE(c)         (BDZ_CH_BASE(c) + 0x18u)
#define BDZ_CH_PD(c)           (BDZ_CH_BASE(c) + 0x1Cu)
#define BDZ_CH_SR(c)           (BDZ_CH_BASE(c) + 0x20u)

/* slice counters, slice s in 0..1 */
#define BDZ_SL_BASE(s)         (0x300u + 0x40u * (unsigned)(s))
#define BDZ_SL_LOOKUP(s)       (BDZ_SL_BASE(s) + 0x00u)
#define BDZ_SL_HIT(s)          (BDZ_SL_BASE(s) + 0x04u)
#define BDZ_SL_ROW_HIT(s)      (BDZ_SL_BASE(s) + 0x08u)
#define BDZ_SL_MISS(s)         (BDZ_SL_BASE(s) + 0x0Cu)
#define BDZ_SL_ALLOC(s)        (BDZ_SL_BASE(s) + 0x10u)
#define BDZ_SL_EVICT(s)        (BDZ_SL_BASE(s) + 0x14u)
#define BDZ_SL_FAR_DMD(s)      (BDZ_SL_BASE(s) + 0x18u)
#define BDZ_SL_FAR_PF(s)       (BDZ_SL_BASE(s) + 0x1Cu)
#define BDZ_SL_FAR_WR(s)       (BDZ_SL_BASE(s) + 0x20u)
#define BDZ_SL_PF_DROP(s)      (BDZ_SL_BASE(s) + 0x24u)

/* tag-cache counters, zero in a build without tags in DRAM */
#define BDZ_SL_LINE_HIT(s)     (BDZ_SL_BASE(s) + 0x28u)
#define BDZ_SL_LINE_MISS(s)    (BDZ_SL_BASE(s) + 0x2Cu)
#define BDZ_SL_LINE_WB(s)      (BDZ_SL_BASE(s) + 0x30u)
#define BDZ_SL_LINE_NEXT(s)    (BDZ_SL_BASE(s) + 0x34u)

/* ============================================================================
 * Fields
 * ============================================================================ */

#define BDZ_ID_MINOR_SHIFT              0u
#define BDZ_ID_MINOR_MASK               0x0000000Fu
#define BDZ_ID_MAJOR_SHIFT              4u
#define BDZ_ID_MAJOR_MASK               0x000000F0u
#define BDZ_ID_IDENT_SHIFT              8u
#define BDZ_ID_IDENT_MASK               0xFFFFFF00u
#define BDZ_ID_IDENT                    0x42445Au
#define BDZ_ID_MAJOR                    1u
#define BDZ_ID_MINOR                    0u

#define BDZ_CONFIG_SET_W_SHIFT          0u
#define BDZ_CONFIG_SET_W_MASK           0x0000001Fu
#define BDZ_CONFIG_LINE_W_SHIFT         8u
#define BDZ_CONFIG_LINE_W_MASK          0x00001F00u
#define BDZ_CONFIG_DRAM_TAGS            0x00010000u

#define BDZ_CACHE_CTRL_ALLOC_ON_HINT    0x00000001u
#define BDZ_CACHE_CTRL_ALLOC_ON_TOUCH   0x00000002u
#define BDZ_CACHE_CTRL_PF_ENABLE        0x00000010u
#define BDZ_CACHE_CTRL_PF_THR_SHIFT     8u
#define BDZ_CACHE_CTRL_PF_THR_MASK      0x00000F00u

/* partition p uses WAY_MASK0 for p < 8 and WAY_MASK1 otherwise */
#define BDZ_WAY_MASK_REG(p)             ((p) < 8 ? BDZ_WAY_MASK0 : BDZ_WAY_MASK1)
#define BDZ_WAY_MASK_SHIFT(p)           (4u * ((unsigned)(p) & 7u))
#define BDZ_WAY_MASK_MASK(p)            (0xFu << BDZ_WAY_MASK_SHIFT(p))

#define BDZ_SCHED_CTRL_AGE_CAP_SHIFT    0u
#define BDZ_SCHED_CTRL_AGE_CAP_MASK     0x000003FFu
#define BDZ_SCHED_CTRL_ROW_IDLE_SHIFT   16u
#define BDZ_SCHED_CTRL_ROW_IDLE_MASK    0x00FF0000u

#define BDZ_WR_WATERMARK_LO_SHIFT       0u
#define BDZ_WR_WATERMARK_LO_MASK        0x0000003Fu
#define BDZ_WR_WATERMARK_HI_SHIFT       8u
#define BDZ_WR_WATERMARK_HI_MASK        0x00003F00u

#define BDZ_REF_CTRL_POSTPONE_SHIFT     0u
#define BDZ_REF_CTRL_POSTPONE_MASK      0x0000000Fu

#define BDZ_PD_CTRL_ENABLE              0x00000001u
#define BDZ_PD_CTRL_IDLE_SHIFT          16u
#define BDZ_PD_CTRL_IDLE_MASK           0x03FF0000u

#define BDZ_SR_CTRL_ENABLE              0x00000001u
#define BDZ_SR_CTRL_IDLE_SHIFT          16u
#define BDZ_SR_CTRL_IDLE_MASK           0xFFFF0000u

#define BDZ_MAINT_CMD_START             0x00000001u
#define BDZ_MAINT_CMD_OP_INVALIDATE     0x00000002u
#define BDZ_MAINT_CMD_RANGE             0x00000004u

#define BDZ_MAINT_STATUS_BUSY           0x00000001u
#define BDZ_MAINT_STATUS_DONE           0x00000002u
#define BDZ_MAINT_STATUS_INIT           0x00000004u

/* superblock numbers are address bits 43:11, bit 32 sits in the HI register */
#define BDZ_MAINT_SB_HI_MASK            0x00000001u
#define BDZ_SB_SHIFT                    11u

#define BDZ_WAY_PWR_WAYS_SHIFT          0u
#define BDZ_WAY_PWR_WAYS_MASK           0x00000007u
#define BDZ_WAY_PWR_STATUS_BUSY         0x00000100u

#define BDZ_IRQ_MAINT_DONE              0x00000001u
#define BDZ_IRQ_PWR_DONE                0x00000002u
#define BDZ_IRQ_TAG_UE                  0x00000004u
#define BDZ_IRQ_NEAR_UE                 0x00000008u
#define BDZ_IRQ_FAR_RD_ERR              0x00000010u
#define BDZ_IRQ_FAR_WR_ERR              0x00000020u
#define BDZ_IRQ_CE                      0x00000040u
#define BDZ_IRQ_LINE_LOST               0x00000080u
#define BDZ_IRQ_ALL                     0x000000FFu

/* arm reads 1 until the corrupted tag entry has been written */
#define BDZ_ERR_INJ_TAG_ARM             0x00000001u
#define BDZ_ERR_INJ_TAG_SLICE_SHIFT     4u
#define BDZ_ERR_INJ_TAG_SLICE_MASK      0x00000010u
#define BDZ_ERR_INJ_TAG_DOUBLE          0x00000100u

#define BDZ_ERR_INJ_NEAR_ARM            0x00000001u
#define BDZ_ERR_INJ_NEAR_CHANNEL_SHIFT  4u
#define BDZ_ERR_INJ_NEAR_CHANNEL_MASK   0x00000030u
#define BDZ_ERR_INJ_NEAR_DOUBLE         0x00000100u

/*
 * The log keeps the first logged error after a clear. Any other logged
 * error, even one in the same cycle, sets OVERFLOW and leaves the log as it
 * is. The ERR_CNT registers count every error event.
 */
#define BDZ_ERR_LOG_VALID               0x00000001u
#define BDZ_ERR_LOG_OVERFLOW            0x00000002u
#define BDZ_ERR_LOG_KIND_SHIFT          4u
#define BDZ_ERR_LOG_KIND_MASK           0x00000070u
#define BDZ_ERR_LOG_UNIT_SHIFT          8u
#define BDZ_ERR_LOG_UNIT_MASK           0x00000300u
#define BDZ_ERR_LOG_WAY_SHIFT           12u
#define BDZ_ERR_LOG_WAY_MASK            0x00003000u
#define BDZ_ERR_LOG_SET_MASK            0x0003FFFFu
#define BDZ_ERR_LOG_ADDR_HI_MASK        0x00000FFFu

#define BDZ_ERR_KIND_TAG                1u
#define BDZ_ERR_KIND_NEAR               2u
#define BDZ_ERR_KIND_FAR_RD             3u
#define BDZ_ERR_KIND_FAR_WR             4u
/* a lost line logs its slice and line index, with address zero */
#define BDZ_ERR_KIND_LINE_LOST          6u

/* ============================================================================
 * Reset values
 * ============================================================================ */

#define BDZ_ID_RESET                    0x42445A10u
#define BDZ_CACHE_CTRL_RESET            0x00000413u
#define BDZ_WAY_MASK_RESET              0xFFFFFFFFu
#define BDZ_SCHED_CTRL_RESET            0x00200100u
#define BDZ_WR_WATERMARK_RESET          0x00001808u
#define BDZ_REF_CTRL_RESET              0x00000008u
#define BDZ_PD_CTRL_RESET               0x00400001u
#define BDZ_SR_CTRL_RESET               0x10000001u
#define BDZ_MAINT_CMD_RESET             0x00000000u
#define BDZ_MAINT_STATUS_RESET          0x00000004u
#define BDZ_WAY_PWR_CMD_RESET           0x00000004u
#define BDZ_WAY_PWR_STATUS_RESET        0x00000004u
#define BDZ_IRQ_STATUS_RESET            0x00000000u
#define BDZ_IRQ_ENABLE_RESET            0x0000003Fu
#define BDZ_IRQ_ENABLE_RESET_DRAM_TAGS  0x000000BFu

#define BDZ_T_RCD_RESET                 7u
#define BDZ_T_RP_RESET                  7u
#define BDZ_T_RAS_RESET                 15u
#define BDZ_T_RC_RESET                  22u
#define BDZ_T_RL_RESET                  8u
#define BDZ_T_WL_RESET                  3u
#define BDZ_T_CCD_RESET                 2u
#define BDZ_T_RRD_RESET                 2u
#define BDZ_T_FAW_RESET                 12u
#define BDZ_T_WR_RESET                  7u
#define BDZ_T_RTP_RESET                 3u
#define BDZ_T_WTR_RESET                 4u
#define BDZ_T_RTW_RESET                 8u
#define BDZ_T_REFI_RESET                1755u
#define BDZ_T_RFCAB_RESET               160u
#define BDZ_T_RFCPB_RESET               72u
#define BDZ_T_XP_RESET                  4u
#define BDZ_T_XS_RESET                  170u
#define BDZ_T_CKE_RESET                 3u
#define BDZ_T_INIT_RESET                64u

#endif /* BDZ_REGS_H */
