#ifndef WWK_EDAC_REGS_H
#define WWK_EDAC_REGS_H

/* REGISTER OFFSETS */
#define WWK_EDAC_ID_OFFSET                0x000u
#define WWK_EDAC_CTRL_OFFSET              0x004u
#define WWK_EDAC_STATUS_OFFSET            0x008u
#define WWK_EDAC_BUILD_OFFSET             0x00Cu
#define WWK_EDAC_SCRUB_PERIOD_OFFSET      0x010u
#define WWK_EDAC_SCRUB_POSITION_OFFSET    0x014u
#define WWK_EDAC_ERROR_LOG_OFFSET         0x018u
#define WWK_EDAC_INJECT_DATA_OFFSET       0x01Cu
#define WWK_EDAC_INJECT_CHECK_OFFSET      0x020u
#define WWK_EDAC_INJECT_ARM_OFFSET        0x024u
#define WWK_EDAC_IRQ_STATUS_OFFSET        0x028u
#define WWK_EDAC_IRQ_ENABLE_OFFSET        0x02Cu
#define WWK_EDAC_SWEEPS_OFFSET            0x040u
#define WWK_EDAC_CORRECTED_HOST_OFFSET    0x044u
#define WWK_EDAC_CORRECTED_SCRUB_OFFSET   0x048u
#define WWK_EDAC_UNCORRECTABLE_OFFSET     0x04Cu
#define WWK_EDAC_WB_WRITTEN_OFFSET        0x050u
#define WWK_EDAC_WB_SKIPPED_OFFSET        0x054u
#define WWK_EDAC_WB_CANCELLED_OFFSET      0x058u
#define WWK_EDAC_PARITY_ERRORS_OFFSET     0x05Cu
#define WWK_EDAC_DISAGREE_OFFSET(replica) (0x060u + 4u * (unsigned)(replica))
#define WWK_EDAC_DISAGREE_0_OFFSET        0x060u
#define WWK_EDAC_DISAGREE_1_OFFSET        0x064u
#define WWK_EDAC_DISAGREE_2_OFFSET        0x068u

/* ID */
#define WWK_EDAC_ID_VALUE                 0x57454301u

/* CTRL, INIT_START starts the init sweep and reads 0 */
#define WWK_EDAC_CTRL_SCRUB_EN            (1u << 0)
#define WWK_EDAC_CTRL_WB_EN               (1u << 1)
#define WWK_EDAC_CTRL_INIT_START          (1u << 8)
#define WWK_EDAC_CTRL_MASK                0x00000003u
#define WWK_EDAC_CTRL_RESET               0x00000003u

/* STATUS */
#define WWK_EDAC_STATUS_INIT_BUSY         (1u << 0)
#define WWK_EDAC_STATUS_LOG_VALID         (1u << 1)
#define WWK_EDAC_STATUS_WB_SHIFT          4u
#define WWK_EDAC_STATUS_WB_MASK           0x000000F0u
#define WWK_EDAC_STATUS_WB_BANK(bank)     (1u << (WWK_EDAC_STATUS_WB_SHIFT + (unsigned)(bank)))

/* BUILD */
#define WWK_EDAC_BUILD_BANKS_MASK         0x000000FFu
#define WWK_EDAC_BUILD_BANKS_SHIFT        0u
#define WWK_EDAC_BUILD_LOG2_WORDS_MASK    0x0000FF00u
#define WWK_EDAC_BUILD_LOG2_WORDS_SHIFT   8u
#define WWK_EDAC_BUILD_STARVE_MASK        0x00FF0000u
#define WWK_EDAC_BUILD_STARVE_SHIFT       16u
#define WWK_EDAC_BUILD_TMR                (1u << 24)

/* SCRUB_PERIOD, cycles between scrub reads, 0 stops the scrubber */
#define WWK_EDAC_SCRUB_PERIOD_MASK        0x0000FFFFu
#define WWK_EDAC_SCRUB_PERIOD_RESET       1024u

/* SCRUB_POSITION, word address of the next scrub read */
#define WWK_EDAC_SCRUB_POSITION_MASK      0x0000FFFFu
#define WWK_EDAC_SCRUB_POSITION_RESET     0u

/* ERROR_LOG, a write with VALID set clears it */
#define WWK_EDAC_LOG_ADDR_MASK            0x0000FFFFu
#define WWK_EDAC_LOG_DOUBLE               (1u << 16)
#define WWK_EDAC_LOG_SCRUB                (1u << 17)
#define WWK_EDAC_LOG_PARTIAL              (1u << 18)
#define WWK_EDAC_LOG_VALID                (1u << 31)
#define WWK_EDAC_ERROR_LOG_RESET          0u

/* ERROR INJECTION */
#define WWK_EDAC_INJECT_DATA_MASK         0xFFFFFFFFu
#define WWK_EDAC_INJECT_CHECK_MASK        0x0000007Fu
#define WWK_EDAC_INJECT_ARM               (1u << 0)

/* IRQ_STATUS (write one to clear) AND IRQ_ENABLE */
#define WWK_EDAC_IRQ_DISAGREE_SHIFT       0u
#define WWK_EDAC_IRQ_PARITY_SHIFT         1u
#define WWK_EDAC_IRQ_CORRECTED_SHIFT      2u
#define WWK_EDAC_IRQ_UNCORRECTABLE_SHIFT  3u
#define WWK_EDAC_IRQ_INIT_DONE_SHIFT      4u
#define WWK_EDAC_IRQ_DISAGREE             (1u << WWK_EDAC_IRQ_DISAGREE_SHIFT)
#define WWK_EDAC_IRQ_PARITY               (1u << WWK_EDAC_IRQ_PARITY_SHIFT)
#define WWK_EDAC_IRQ_CORRECTED            (1u << WWK_EDAC_IRQ_CORRECTED_SHIFT)
#define WWK_EDAC_IRQ_UNCORRECTABLE        (1u << WWK_EDAC_IRQ_UNCORRECTABLE_SHIFT)
#define WWK_EDAC_IRQ_INIT_DONE            (1u << WWK_EDAC_IRQ_INIT_DONE_SHIFT)
#define WWK_EDAC_IRQ_MASK                 0x0000001Fu
#define WWK_EDAC_IRQ_STATUS_RESET         0u
#define WWK_EDAC_IRQ_ENABLE_RESET         0u

/* COUNTERS, saturating, a write with any strobe clears */
#define WWK_EDAC_COUNT_MASK               0x0000FFFFu
#define WWK_EDAC_COUNT_RESET              0u

#endif
