/* Chimbote-DAQ register map */
#ifndef CBD_REGS_H
#define CBD_REGS_H

/*
 * Registers are 32 bits wide at byte offsets from the block's base. Only full-word writes are
 * taken. A write that is refused (unmapped or read-only offset, partial strobes, a value out of
 * range, or a write that the current state forbids) answers SLVERR and changes nothing.
 */

/* Identification */
#define CBD_REG_ID                    0x000u
#define CBD_REG_BUILD                 0x004u

/* Control and status */
#define CBD_REG_CONTROL               0x010u
#define CBD_REG_COMMAND               0x014u
#define CBD_REG_STATUS                0x018u
#define CBD_REG_IRQ_STATUS            0x020u
#define CBD_REG_IRQ_ENABLE            0x024u

/* Direct settings */
#define CBD_REG_LINK_ENABLE           0x030u
#define CBD_REG_SILENT_TIMEOUT        0x034u
#define CBD_REG_LATENESS              0x038u
#define CBD_REG_FLUSH_TIMEOUT         0x03Cu

/* Time base and watermark */
#define CBD_REG_TIME_SET_LO           0x040u
#define CBD_REG_TIME_SET_HI           0x044u
#define CBD_REG_TIME_NOW_LO           0x048u
#define CBD_REG_TIME_NOW_HI           0x04Cu
#define CBD_REG_WMARK_LO              0x050u
#define CBD_REG_WMARK_HI              0x054u
#define CBD_REG_FRAME_INDEX           0x058u

/* Host rings */
#define CBD_REG_LM_BASE_LO            0x100u
#define CBD_REG_LM_BASE_HI            0x104u
#define CBD_REG_LM_SIZE               0x108u
#define CBD_REG_LM_RD_PTR             0x10Cu
#define CBD_REG_LM_WR_PTR             0x110u
#define CBD_REG_FR_BASE_LO            0x120u
#define CBD_REG_FR_BASE_HI            0x124u
#define CBD_REG_FR_SIZE               0x128u
#define CBD_REG_FR_RD_PTR             0x12Cu
#define CBD_REG_FR_WR_PTR             0x130u

/* Shadow settings, locked while a set is armed */
#define CBD_REG_ENERGY                0x200u
#define CBD_REG_PILEUP                0x204u
#define CBD_REG_WINDOW                0x208u
#define CBD_REG_DELAY                 0x20Cu
#define CBD_REG_POLICY                0x210u
#define CBD_REG_FRAME_LENGTH_LO       0x214u
#define CBD_REG_FRAME_LENGTH_HI       0x218u
#define CBD_REG_FRAME_START_LO        0x21Cu
#define CBD_REG_FRAME_START_HI        0x220u
#define CBD_REG_T_REF_LO              0x224u
#define CBD_REG_T_REF_HI              0x228u
#define CBD_REG_RATE_MANT             0x22Cu
#define CBD_REG_RATE_SHIFT            0x230u
#define CBD_REG_APPLY_TIME_LO         0x234u
#define CBD_REG_APPLY_TIME_HI         0x238u
#define CBD_REG_ACCEPT(r)             (0x400u + 4u * (r))

/* Settings in use, read only */
#define CBD_ACTIVE_OFFSET             0x100u
#define CBD_REG_ACTIVE_ENERGY         0x300u
#define CBD_REG_ACTIVE_PILEUP         0x304u
#define CBD_REG_ACTIVE_WINDOW         0x308u
#define CBD_REG_ACTIVE_DELAY          0x30Cu
#define CBD_REG_ACTIVE_POLICY         0x310u
#define CBD_REG_ACTIVE_FRAME_LENGTH_LO 0x314u
#define CBD_REG_ACTIVE_FRAME_LENGTH_HI 0x318u
#define CBD_REG_ACTIVE_FRAME_START_LO 0x31Cu
#define CBD_REG_ACTIVE_FRAME_START_HI 0x320u
#define CBD_REG_ACTIVE_T_REF_LO       0x324u
#define CBD_REG_ACTIVE_T_REF_HI       0x328u
#define CBD_REG_ACTIVE_RATE_MANT      0x32Cu
#define CBD_REG_ACTIVE_RATE_SHIFT     0x330u
#define CBD_REG_ACTIVE_APPLY_TIME_LO  0x334u
#define CBD_REG_ACTIVE_APPLY_TIME_HI  0x338u
#define CBD_REG_ACTIVE_ACCEPT(r)      (0x480u + 4u * (r))

/* Status counters, cleared at start and saturating */
#define CBD_REG_MALFORMED(n)          (0x800u + 4u * (n))
#define CBD_REG_FRAME_RECORDS_LOST    0x880u
#define CBD_REG_FRAMES_WRITTEN        0x884u

/* BUILD */
#define CBD_BUILD_NUM_LINKS(v)        ((v) & 0xFFu)
#define CBD_BUILD_WINDOW_DEPTH(v)     (((v) >> 8) & 0xFFu)
#define CBD_BUILD_DELAY_DEPTH(v)      (((v) >> 16) & 0xFFFFu)

/* CONTROL, and COMMAND (one bit per write) */
#define CBD_CONTROL_ENABLE            (1u << 0)
#define CBD_COMMAND_ARM               (1u << 0)
#define CBD_COMMAND_TIME_LOAD         (1u << 1)
#define CBD_COMMAND_DMA_ERROR_CLEAR   (1u << 2)

/* STATUS (ARMED stays set until the shadow registers accept writes again) */
#define CBD_STATUS_RUNNING            (1u << 0)
#define CBD_STATUS_STOPPING           (1u << 1)
#define CBD_STATUS_ARMED              (1u << 2)
#define CBD_STATUS_DMA_IDLE           (1u << 3)
#define CBD_STATUS_DMA_ERROR          (1u << 4)
#define CBD_STATUS_FRAME_CLOSING      (1u << 5)

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define CBD_IRQ_APPLIED               (1u << 0)
#define CBD_IRQ_ARM_REFUSED           (1u << 1)
#define CBD_IRQ_FRAME_WRITTEN         (1u << 2)
#define CBD_IRQ_DMA_ERROR             (1u << 3)
#define CBD_IRQ_FRAME_RECORD_LOST     (1u << 4)
#define CBD_IRQ_SYNC_MISMATCH         (1u << 5)
#define CBD_IRQ_STOPPED               (1u << 6)
#define CBD_IRQ_ALL                   0x7Fu

/* Field widths and limits */
#define CBD_SILENT_TIMEOUT_MASK       0xFFFFFu
#define CBD_SILENT_TIMEOUT_MIN        64u
#define CBD_LATENESS_MASK             0xFFFFu
#define CBD_FLUSH_TIMEOUT_MASK        0xFFFFu
#define CBD_TICK_HI_MASK              0x1FFFFu
#define CBD_WMARK_HI_MASK             0xFFFFFFu
#define CBD_RING_BASE_ALIGN           16u
#define CBD_RING_PTR_MASK             0xFFFFFFu
#define CBD_RING_SIZE_MIN             16u
#define CBD_ENERGY_LOW(v)             ((v) & 0x3FFu)
#define CBD_ENERGY_HIGH(v)            (((v) >> 16) & 0x3FFu)
#define CBD_ENERGY_VALUE(low, high)   (((unsigned)(high) << 16) | (unsigned)(low))
#define CBD_PILEUP_REJECT             (1u << 0)
#define CBD_WINDOW_MASK               0x7FFu
#define CBD_WINDOW_MAX                1024u
#define CBD_DELAY_MASK                0x7FFFu
#define CBD_POLICY_DISCARD            0u
#define CBD_POLICY_ALL                1u
#define CBD_POLICY_HIGHEST            2u
#define CBD_FRAME_LENGTH_HI_MASK      0xFFu
#define CBD_FRAME_LENGTH_MIN          450000ull
#define CBD_FRAME_LENGTH_MAX          0xFFFF800000ull
#define CBD_RATE_SHIFT_MASK           0x7Fu

/* Reset values */
#define CBD_RESET_ID                  0x43424430u
#define CBD_RESET_CONTROL             0x00000000u
#define CBD_RESET_STATUS              CBD_STATUS_DMA_IDLE
#define CBD_RESET_IRQ_STATUS          0x00000000u
#define CBD_RESET_IRQ_ENABLE          0x00000000u
#define CBD_RESET_SILENT_TIMEOUT      256u
#define CBD_RESET_LATENESS            1024u
#define CBD_RESET_FLUSH_TIMEOUT       256u
#define CBD_RESET_TIME_SET_LO         0u
#define CBD_RESET_TIME_SET_HI         0u
#define CBD_RESET_FRAME_INDEX         0u
#define CBD_RESET_LM_BASE_LO          0u
#define CBD_RESET_LM_BASE_HI          0u
#define CBD_RESET_LM_SIZE             0u
#define CBD_RESET_LM_RD_PTR           0u
#define CBD_RESET_LM_WR_PTR           0u
#define CBD_RESET_FR_BASE_LO          0u
#define CBD_RESET_FR_BASE_HI          0u
#define CBD_RESET_FR_SIZE             0u
#define CBD_RESET_FR_RD_PTR           0u
#define CBD_RESET_FR_WR_PTR           0u
#define CBD_RESET_ENERGY              0x03FF0000u
#define CBD_RESET_PILEUP              1u
#define CBD_RESET_WINDOW              230u
#define CBD_RESET_DELAY               14400u
#define CBD_RESET_POLICY              CBD_POLICY_DISCARD
#define CBD_RESET_FRAME_LENGTH_LO     450000000u
#define CBD_RESET_FRAME_LENGTH_HI     0u
#define CBD_RESET_FRAME_START_LO      0u
#define CBD_RESET_FRAME_START_HI      0u
#define CBD_RESET_T_REF_LO            0u
#define CBD_RESET_T_REF_HI            0u
#define CBD_RESET_RATE_MANT           0u
#define CBD_RESET_RATE_SHIFT          0u
#define CBD_RESET_APPLY_TIME_LO       0u
#define CBD_RESET_APPLY_TIME_HI       0u
#define CBD_RESET_FRAME_RECORDS_LOST  0u
#define CBD_RESET_FRAMES_WRITTEN      0u

/* LINK_ENABLE and every ACCEPT row reset to one bit set per link of the build. The active
   copies reset to the values of their shadow registers. */

#endif
