#ifndef CMB_REGS_H
#define CMB_REGS_H

/* REGISTER OFFSETS */
#define CMB_ID                    0x000u
#define CMB_CTRL                  0x004u
#define CMB_STATUS                0x008u
#define CMB_RING_BASE_LO          0x010u
#define CMB_RING_BASE_HI          0x014u
#define CMB_RING_SIZE             0x018u
#define CMB_RING_HEAD             0x01Cu
#define CMB_RING_TAIL             0x020u
#define CMB_IRQ_STATUS            0x024u
#define CMB_IRQ_ENABLE            0x028u
#define CMB_ERR_CAUSE             0x02Cu
#define CMB_ERR_ADDR_LO           0x030u
#define CMB_ERR_ADDR_HI           0x034u
#define CMB_LAST_TAG              0x038u
#define CMB_CNT_CYCLES            0x040u
#define CMB_CNT_EVENTS            0x044u
#define CMB_CNT_MACS_LO           0x048u
#define CMB_CNT_MACS_HI           0x04Cu
#define CMB_CNT_STALL_HAZARD      0x050u
#define CMB_CNT_STALL_INPUT       0x054u
#define CMB_CNT_STALL_OUTPUT      0x058u
#define CMB_CNT_STALL_WEIGHT      0x05Cu
#define CMB_CNT_LAYERS            0x060u
#define CMB_CNT_STALL_BLOCK       0x064u

#define CMB_ID_VALUE              0x434D4201u

/* CTRL */
#define CMB_CTRL_ENABLE           (1u << 0)
#define CMB_CTRL_ABORT            (1u << 1)  /* write 1, reads zero */
#define CMB_CTRL_CLEAR            (1u << 2)  /* write 1, reads zero */

/* STATUS */
#define CMB_STATUS_BUSY           (1u << 0)
#define CMB_STATUS_HALTED         (1u << 1)
#define CMB_STATUS_ABORTING       (1u << 2)

/* RING */
#define CMB_RING_BASE_LO_MASK     0xFFFFFFF0u
#define CMB_RING_BASE_HI_MASK     0x000000FFu
#define CMB_RING_INDEX_MASK       0x0000FFFFu
#define CMB_RING_SLOT_BYTES       16u

/* IRQ_STATUS AND IRQ_ENABLE */
#define CMB_IRQ_CMD               (1u << 0)
#define CMB_IRQ_ERROR             (1u << 1)
#define CMB_IRQ_ABORTED           (1u << 2)

/* ERR_CAUSE */
#define CMB_ERR_CAUSE_CODE_MASK   0x000000FFu
#define CMB_ERR_CAUSE_CHAN_SHIFT  8
#define CMB_ERR_CAUSE_CHAN_MASK   0x00000F00u
#define CMB_ERR_CAUSE_SLOT_SHIFT  16
#define CMB_ERR_CAUSE_SLOT_MASK   0xFFFF0000u
#define CMB_ERR_ADDR_HI_MASK      0x000000FFu
#define CMB_LAST_TAG_MASK         0x0000FFFFu

/* ERROR CODES */
#define CMB_ERR_NONE              0x00u
#define CMB_ERR_AXI_SLVERR        0x01u
#define CMB_ERR_AXI_DECERR        0x02u
#define CMB_ERR_BAD_OPCODE        0x03u
#define CMB_ERR_DESC_MODE         0x10u
#define CMB_ERR_DESC_SHAPE        0x11u
#define CMB_ERR_DESC_ACC          0x12u
#define CMB_ERR_DESC_TILE         0x13u
#define CMB_ERR_DESC_CARRY        0x14u
#define CMB_ERR_DESC_STRIP        0x15u
#define CMB_ERR_DESC_WEIGHTS      0x16u
#define CMB_ERR_DESC_BUFFER       0x17u
#define CMB_ERR_DESC_ORDER        0x18u
#define CMB_ERR_DESC_GROUPS       0x19u
#define CMB_ERR_DESC_MERGE        0x1Au
#define CMB_ERR_PARAM             0x1Bu
#define CMB_ERR_IBUF_OVERFLOW     0x20u
#define CMB_ERR_OUT_OVERFLOW      0x21u

/* ERROR CHANNELS (the AXI ID of the failing burst) */
#define CMB_CHAN_CMD              0x0u
#define CMB_CHAN_WEIGHT           0x1u
#define CMB_CHAN_PTR_RD           0x2u
#define CMB_CHAN_EVT_RD           0x3u
#define CMB_CHAN_DENSE_RD         0x4u
#define CMB_CHAN_EVT_WR           0x8u
#define CMB_CHAN_PTR_WR           0x9u
#define CMB_CHAN_DENSE_WR         0xAu
#define CMB_CHAN_NONE             0xFu  /* errors found without an AXI transfer */

/* OPCODES */
#define CMB_OP_LAYER              0x01u
#define CMB_OP_MERGE              0x02u
#define CMB_OP_BARRIER            0x03u
#define CMB_OP_INTERRUPT          0x04u

/* COMMAND SLOT */
#define CMB_CMD_OPCODE_BYTE       0
#define CMB_CMD_FLAGS_BYTE        1
#define CMB_CMD_TAG_BYTE          2   /* bytes 3:2 */
#define CMB_CMD_ADDR_BYTE         4   /* bytes 8:4, 16-byte aligned */

#define CMB_CMD_WORD0(opcode, tag) \
  (((unsigned)(opcode) & 0xFFu) | (((unsigned)(tag) & 0xFFFFu) << 16))

/* DESCRIPTOR SIZES */
#define CMB_LAYER_DESC_BYTES      128u
#define CMB_MERGE_DESC_BYTES      64u

#endif
