#ifndef WWK_ROUTER_REGS_H
#define WWK_ROUTER_REGS_H

/* REGISTER OFFSETS */
#define WWK_ID_OFFSET                 0x000u
#define WWK_PORT_ENABLE_OFFSET        0x004u
#define WWK_LINK_STATUS_OFFSET        0x008u
#define WWK_TIMEOUT_PRESCALE_OFFSET   0x00Cu
#define WWK_TIMEOUT_LIMIT_OFFSET      0x010u
#define WWK_SCRUB_PERIOD_OFFSET       0x014u
#define WWK_TIMECODE_OFFSET           0x018u
#define WWK_BUILD_OFFSET              0x01Cu
#define WWK_IRQ_STATUS_OFFSET         0x020u
#define WWK_IRQ_ENABLE_OFFSET         0x024u
#define WWK_DISAGREE_OFFSET(replica)  (0x028u + 4u * (unsigned)(replica))
#define WWK_DISAGREE_0_OFFSET         0x028u
#define WWK_DISAGREE_1_OFFSET         0x02Cu
#define WWK_DISAGREE_2_OFFSET         0x030u
#define WWK_ECC_CORRECTED_OFFSET      0x034u
#define WWK_ECC_UNCORRECTABLE_OFFSET  0x038u
#define WWK_ECC_LAST_INDEX_OFFSET     0x03Cu
#define WWK_TIMEOUT_FLAGS_OFFSET      0x040u
#define WWK_INVALID_FLAGS_OFFSET      0x044u
#define WWK_CMD_DROPPED_OFFSET        0x048u
#define WWK_PARITY_ERRORS_OFFSET      0x04Cu
#define WWK_TABLE_OFFSET(index)       (0x400u + 4u * (unsigned)(index))

/* ID */
#define WWK_ID_VALUE                  0x57574B01u

/* PORT_ENABLE, bit p enables port p, bit 0 always reads 1 */
#define WWK_PORT_ENABLE_MASK          0x0001FFFFu
#define WWK_PORT_ENABLE_WRITABLE      0x0001FFFEu
#define WWK_PORT_ENABLE_RESET         0x0001FFFFu
#define WWK_PORT_BIT(port)            (1u << (unsigned)(port))

/* LINK_STATUS, bit p is the link of port p, bit 0 always reads 1 */
#define WWK_LINK_STATUS_MASK          0x0001FFFFu

/* TIMEOUT_PRESCALE, cycles per tick, 0 behaves as 1 */
#define WWK_TIMEOUT_PRESCALE_MASK     0x0000FFFFu
#define WWK_TIMEOUT_PRESCALE_SHIFT    0u
#define WWK_TIMEOUT_PRESCALE_RESET    4000u

/* TIMEOUT_LIMIT, ticks without progress, 0 disables */
#define WWK_TIMEOUT_LIMIT_MASK        0x0000000Fu
#define WWK_TIMEOUT_LIMIT_SHIFT       0u
#define WWK_TIMEOUT_LIMIT_RESET       8u

/* SCRUB_PERIOD, cycles between scrub reads, 0 disables */
#define WWK_SCRUB_PERIOD_MASK         0x0000FFFFu
#define WWK_SCRUB_PERIOD_SHIFT        0u
#define WWK_SCRUB_PERIOD_RESET        1024u

/* TIMECODE, flags in 7:6 and count in 5:0 */
#define WWK_TIMECODE_MASK             0x000000FFu
#define WWK_TIMECODE_COUNT_MASK       0x0000003Fu
#define WWK_TIMECODE_COUNT_SHIFT      0u
#define WWK_TIMECODE_FLAGS_MASK       0x000000C0u
#define WWK_TIMECODE_FLAGS_SHIFT      6u
#define WWK_TIMECODE_RESET            0u

/* BUILD */
#define WWK_BUILD_TMR                 0x00000001u
#define WWK_BUILD_TIMECODE            0x00000002u

/* IRQ_STATUS (write one to clear) AND IRQ_ENABLE */
#define WWK_IRQ_DISAGREE_SHIFT        0u
#define WWK_IRQ_CORRECTED_SHIFT       1u
#define WWK_IRQ_UNCORRECTABLE_SHIFT   2u
#define WWK_IRQ_TIMEOUT_SHIFT         3u
#define WWK_IRQ_INVALID_ADDR_SHIFT    4u
#define WWK_IRQ_CMD_DROPPED_SHIFT     5u
#define WWK_IRQ_PARITY_SHIFT          6u
#define WWK_IRQ_DISAGREE              (1u << WWK_IRQ_DISAGREE_SHIFT)
#define WWK_IRQ_CORRECTED             (1u << WWK_IRQ_CORRECTED_SHIFT)
#define WWK_IRQ_UNCORRECTABLE         (1u << WWK_IRQ_UNCORRECTABLE_SHIFT)
#define WWK_IRQ_TIMEOUT               (1u << WWK_IRQ_TIMEOUT_SHIFT)
#define WWK_IRQ_INVALID_ADDR          (1u << WWK_IRQ_INVALID_ADDR_SHIFT)
#define WWK_IRQ_CMD_DROPPED           (1u << WWK_IRQ_CMD_DROPPED_SHIFT)
#define WWK_IRQ_PARITY                (1u << WWK_IRQ_PARITY_SHIFT)
#define WWK_IRQ_MASK                  0x0000007Fu
#define WWK_IRQ_STATUS_RESET          0u
#define WWK_IRQ_ENABLE_RESET          0u

/* COUNTERS, saturating, any write clears */
#define WWK_COUNT_MASK                0x0000FFFFu
#define WWK_COUNT_RESET               0u

/* ECC_LAST_INDEX */
#define WWK_ECC_LAST_INDEX_MASK       0x000000FFu
#define WWK_ECC_LAST_INDEX_RESET      0u

/* TIMEOUT_FLAGS AND INVALID_FLAGS (write one to clear), bit p is input p */
#define WWK_PORT_FLAGS_MASK           0x0001FFFFu
#define WWK_PORT_FLAGS_RESET          0u

/* TABLE WINDOW, entry i serves logical address 32 + i, written whole */
#define WWK_TABLE_WORDS               224u
#define WWK_TABLE_FIRST_HEADER        32u
#define WWK_TABLE_INDEX(header)       ((unsigned)(header) - WWK_TABLE_FIRST_HEADER)
#define WWK_TABLE_MASK_MASK           0x0001FFFFu
#define WWK_TABLE_MASK_SHIFT          0u
#define WWK_TABLE_DELETE_SHIFT        17u
#define WWK_TABLE_DELETE              (1u << WWK_TABLE_DELETE_SHIFT)
#define WWK_TABLE_HIGH_PRIO_SHIFT     18u
#define WWK_TABLE_HIGH_PRIO           (1u << WWK_TABLE_HIGH_PRIO_SHIFT)
#define WWK_TABLE_RESET               0u

/* COMMAND PACKETS, lengths count the bytes before EOP */
#define WWK_CMD_HEADER                0x00u
#define WWK_CMD_MAX_PATH              8u
#define WWK_CMD_OP_READ               0x01u
#define WWK_CMD_OP_WRITE              0x02u
#define WWK_CMD_CRC_POLY              0x07u
#define WWK_CMD_CRC_INIT              0x00u
#define WWK_CMD_BYTES(path_len)       ((unsigned)(path_len) + 9u)
#define WWK_REPLY_BYTES(path_len)     ((unsigned)(path_len) + 9u)

/* REPLY STATUS */
#define WWK_STATUS_OK                 0x00u
#define WWK_STATUS_CRC                0x01u
#define WWK_STATUS_LENGTH             0x02u
#define WWK_STATUS_OPCODE             0x03u
#define WWK_STATUS_ADDRESS            0x04u
#define WWK_STATUS_TABLE              0x05u

#endif
