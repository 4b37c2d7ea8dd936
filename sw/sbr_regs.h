/* ============================================================================
 * sbr_regs.h : Sambalpur-INR register map for software
 * ============================================================================ */

#ifndef SBR_REGS_H
#define SBR_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Register offsets from the block base
 * ------------------------------------------------------------------------- */

#define SBR_ID                     0x000u
#define SBR_CFG0                   0x004u
#define SBR_CFG1                   0x008u
#define SBR_CTRL                   0x010u
#define SBR_STATUS                 0x014u
#define SBR_WRR_WEIGHTS            0x018u
#define SBR_TICK_DIV               0x01Cu
#define SBR_INT_STATUS             0x020u
#define SBR_INT_ENABLE             0x024u
#define SBR_FREE_SLOTS             0x028u
#define SBR_CMD0                   0x040u
#define SBR_CMD1                   0x044u
#define SBR_CMD2                   0x048u
#define SBR_CMD3                   0x04Cu
#define SBR_CMD4                   0x050u
#define SBR_CMD_PUSH               0x054u
#define SBR_CMD_FREE               0x058u
#define SBR_COMPL                  0x060u
#define SBR_COMPL_COUNT            0x064u
#define SBR_EVENT0                 0x070u
#define SBR_EVENT1                 0x074u
#define SBR_EVENT_POP              0x078u
#define SBR_EVENT2                 0x07Cu
#define SBR_ERR_INJECT             0x080u
#define SBR_COUNTER_GROUP          0x090u
#define SBR_GRP_PACKETS            0x094u
#define SBR_GRP_DROPS              0x098u
#define SBR_GRP_RETRANSMITS        0x09Cu
#define SBR_GRP_ERRORS             0x0A0u
#define SBR_GRP_STATUS             0x0A4u
#define SBR_DROP_COUNT(reason)     (0x100u + 4u * (uint32_t)(reason))
#define SBR_ECC_CORRECTED          0x180u
#define SBR_ECC_UNCORRECTABLE      0x184u
#define SBR_FRAMING_ERRORS         0x188u
#define SBR_COPY_DROPS             0x18Cu
#define SBR_NOTIFY_DROPS           0x190u
#define SBR_PACKETS_IN             0x194u
#define SBR_PACKETS_OUT            0x198u
#define SBR_PARKS                  0x19Cu
#define SBR_REPLAYS                0x1A0u
/* packets of stream 1, 0 at one stream */
#define SBR_PACKETS_IN1            0x1A4u
#define SBR_PACKETS_OUT1           0x1A8u

#define SBR_REG_WINDOW_BYTES       0x1000u
#define SBR_ID_VALUE               0x53425231u

/* ----------------------------------------------------------------------------
 * Field masks and shifts
 * ------------------------------------------------------------------------- */

/* CFG0, CFG1 */
#define SBR_CFG0_SLOTS_SHIFT          0
#define SBR_CFG0_SLOTS_MASK           0x0000FFFFu
#define SBR_CFG0_GROUPS_SHIFT         16
#define SBR_CFG0_GROUPS_MASK          0xFFFF0000u
#define SBR_CFG1_MAX_CHILDREN_SHIFT   0
#define SBR_CFG1_MAX_CHILDREN_MASK    0x000000FFu
#define SBR_CFG1_MAX_WINDOW_SHIFT     8
#define SBR_CFG1_MAX_WINDOW_MASK      0x0000FF00u
#define SBR_CFG1_STREAM_BITS_SHIFT    16
#define SBR_CFG1_STREAM_BITS_MASK     0xFFFF0000u

/* CTRL, one ingress enable per stream (bit 1 reads 0 at one stream) */
#define SBR_CTRL_INGRESS_ENABLE       0x00000001u
#define SBR_CTRL_INGRESS_ENABLE1      0x00000002u

/* STATUS; the streams field holds STREAMS - 1 */
#define SBR_STATUS_INIT_DONE          0x00000001u
#define SBR_STATUS_CMD_QUEUE_FULL     0x00000002u
#define SBR_STATUS_COMPL_NONEMPTY     0x00000004u
#define SBR_STATUS_EVENT_NONEMPTY     0x00000008u
#define SBR_STATUS_STREAMS_SHIFT      4
#define SBR_STATUS_STREAMS_MASK       0x00000030u

/* WRR_WEIGHTS */
#define SBR_WRR_RESULTS_SHIFT         0
#define SBR_WRR_RESULTS_MASK          0x000000FFu
#define SBR_WRR_COPIES_SHIFT          8
#define SBR_WRR_COPIES_MASK           0x0000FF00u
#define SBR_WRR_NOTIFY_SHIFT          16
#define SBR_WRR_NOTIFY_MASK           0x00FF0000u

/* INT_STATUS and INT_ENABLE */
#define SBR_INT_COMPLETION            0x00000001u
#define SBR_INT_EVENT                 0x00000002u
#define SBR_INT_CMD_OVERFLOW          0x00000004u
#define SBR_INT_EVENT_OVERFLOW        0x00000008u
#define SBR_INT_ECC_CORRECTED         0x00000010u
#define SBR_INT_ECC_UNCORRECTABLE     0x00000020u
#define SBR_INT_ALL                   0x0000003Fu

/* CMD0 */
#define SBR_CMD0_OPCODE_SHIFT         0
#define SBR_CMD0_OPCODE_MASK          0x0000000Fu
#define SBR_CMD0_TAG_SHIFT            8
#define SBR_CMD0_TAG_MASK             0x0000FF00u
#define SBR_CMD0_GROUP_SHIFT          16
#define SBR_CMD0_GROUP_MASK           0xFFFF0000u

/* CMD1 */
#define SBR_CMD1_EPOCH_SHIFT          0
#define SBR_CMD1_EPOCH_MASK           0x0000FFFFu
#define SBR_CMD1_CHILDREN_SHIFT       16
#define SBR_CMD1_CHILDREN_MASK        0x007F0000u
#define SBR_CMD1_WINDOW_LOG2_SHIFT    24
#define SBR_CMD1_WINDOW_LOG2_MASK     0x07000000u
#define SBR_CMD1_IS_ROOT              0x08000000u
#define SBR_CMD1_CHILD_ORDER          0x10000000u

/* CMD2 */
#define SBR_CMD2_PARENT_PORT_SHIFT    0
#define SBR_CMD2_PARENT_PORT_MASK     0x000000FFu
#define SBR_CMD2_UP_CHILD_SHIFT       8
#define SBR_CMD2_UP_CHILD_MASK        0x00003F00u
#define SBR_CMD2_MCAST_GROUP_SHIFT    16
#define SBR_CMD2_MCAST_GROUP_MASK     0xFFFF0000u

/* CMD3 */
#define SBR_CMD3_ACC_TIMEOUT_SHIFT    0
#define SBR_CMD3_ACC_TIMEOUT_MASK     0x0000FFFFu
#define SBR_CMD3_WAIT_TIMEOUT_SHIFT   16
#define SBR_CMD3_WAIT_TIMEOUT_MASK    0xFFFF0000u

/* CMD4 */
#define SBR_CMD4_RESEND_SHIFT         0
#define SBR_CMD4_RESEND_MASK          0x0000FFFFu
#define SBR_CMD4_QUOTA_SHIFT          16
#define SBR_CMD4_QUOTA_MASK           0x07FF0000u

/* COMPL (0 when the queue is empty) */
#define SBR_COMPL_GROUP_SHIFT         0
#define SBR_COMPL_GROUP_MASK          0x0000FFFFu
#define SBR_COMPL_TAG_SHIFT           16
#define SBR_COMPL_TAG_MASK            0x00FF0000u
#define SBR_COMPL_OPCODE_SHIFT        24
#define SBR_COMPL_OPCODE_MASK         0x0F000000u
#define SBR_COMPL_STATUS_SHIFT        28
#define SBR_COMPL_STATUS_MASK         0xF0000000u

/* EVENT0 (0 when the queue is empty); EVENT1 holds the chunk sequence */
#define SBR_EVENT0_CODE_SHIFT         0
#define SBR_EVENT0_CODE_MASK          0x000000FFu
#define SBR_EVENT0_SLOT_SHIFT         8
#define SBR_EVENT0_SLOT_MASK          0x0003FF00u
#define SBR_EVENT0_GROUP_SHIFT        18
#define SBR_EVENT0_GROUP_MASK         0x0FFC0000u

/* EVENT2, the destination of a dropped notification (0 for other codes) */
#define SBR_EVENT2_DEST_SHIFT         0
#define SBR_EVENT2_DEST_MASK          0x0000FFFFu
#define SBR_EVENT2_MCAST              0x00010000u

/* ERR_INJECT */
#define SBR_ERR_INJECT_ARM            0x00000001u
#define SBR_ERR_INJECT_TWO_BITS       0x00000002u
#define SBR_ERR_INJECT_BIT_A_SHIFT    2
#define SBR_ERR_INJECT_BIT_A_MASK     0x000000FCu
#define SBR_ERR_INJECT_BIT_B_SHIFT    8
#define SBR_ERR_INJECT_BIT_B_MASK     0x00003F00u
#define SBR_ERR_INJECT_LANE_SHIFT     14
#define SBR_ERR_INJECT_LANE_MASK      0x001FC000u

/* FREE_SLOTS */
#define SBR_FREE_SLOTS_MASK           0x000007FFu

/* CMD_FREE, COMPL_COUNT */
#define SBR_CMD_FREE_MASK             0x0000001Fu
#define SBR_COMPL_COUNT_MASK          0x0000003Fu

/* COUNTER_GROUP (groups not below GROUPS read 0 at 0x094 to 0x0A4) */
#define SBR_COUNTER_GROUP_MASK        0x0000FFFFu

/* GRP_STATUS */
#define SBR_GRP_STATUS_USED_MASK      0x000007FFu
#define SBR_GRP_STATUS_STATE_SHIFT    12u
#define SBR_GRP_STATUS_STATE_MASK     0x00003000u
#define SBR_GRP_STATUS_CHILD_ORDER    0x00004000u
#define SBR_GRP_STATUS_QUOTA_SHIFT    16u
#define SBR_GRP_STATUS_QUOTA_MASK     0x07FF0000u
#define SBR_GROUP_STATE_FREE          0u
#define SBR_GROUP_STATE_ACTIVE        1u
#define SBR_GROUP_STATE_DRAINING      2u
#define SBR_GROUP_STATE_ABORTING      3u

/* ----------------------------------------------------------------------------
 * Command opcodes (CMD0) and completion status (COMPL)
 * ------------------------------------------------------------------------- */

#define SBR_CMD_CREATE                1u
#define SBR_CMD_MODIFY                2u
#define SBR_CMD_RETIRE                3u
#define SBR_CMD_ABORT                 4u
#define SBR_CMD_SET_QUOTA             5u

#define SBR_ST_OK                     0u
#define SBR_ST_ABORTED                1u
#define SBR_ST_BUSY                   2u
#define SBR_ST_BAD_GROUP              3u
#define SBR_ST_BAD_STATE              4u
#define SBR_ST_BAD_ARG                5u

/* ----------------------------------------------------------------------------
 * Data types (dtype field of the aggregation header) and payload limits
 * ------------------------------------------------------------------------- */

#define SBR_DTYPE_FP32                0u
#define SBR_DTYPE_BF16                1u
#define SBR_DTYPE_FP16                2u
#define SBR_DTYPE_INT32               3u
#define SBR_DTYPE_FP8_E4M3            4u
#define SBR_DTYPE_FP8_E5M2            5u

#define SBR_MAX_PAYLOAD_BYTES         1024u
#define SBR_MAX_FP8_PAYLOAD_BYTES     512u

/* ----------------------------------------------------------------------------
 * Drop reasons (index of DROP_COUNT)
 * ------------------------------------------------------------------------- */

#define SBR_DROP_BAD_VERSION          1u
#define SBR_DROP_BAD_OPCODE           2u
#define SBR_DROP_BAD_DTYPE            3u
#define SBR_DROP_BAD_LENGTH           4u
#define SBR_DROP_BAD_FLAGS            5u
#define SBR_DROP_GROUP_RANGE          6u
#define SBR_DROP_GROUP_FREE           7u
#define SBR_DROP_BAD_CHILD            8u
#define SBR_DROP_STALE_EPOCH          9u
#define SBR_DROP_NO_SLOT              10u
#define SBR_DROP_DRAINING             11u
#define SBR_DROP_GROUP_ABORTING       12u
#define SBR_DROP_DUPLICATE            13u
#define SBR_DROP_STALE_CHUNK          14u
#define SBR_DROP_RESULT_AT_ROOT       15u
#define SBR_DROP_RESULT_UNEXPECTED    16u
#define SBR_DROP_MISMATCH             17u
#define SBR_DROP_RETRANSMIT_ANSWERED  18u
#define SBR_DROP_REASONS              19u

/* ----------------------------------------------------------------------------
 * Event record codes (EVENT0)
 * ------------------------------------------------------------------------- */

#define SBR_EV_ECC_CORRECTED          1u
#define SBR_EV_ECC_UNCORRECTABLE      2u
#define SBR_EV_FRAMING                3u
#define SBR_EV_TIMEOUT                4u
#define SBR_EV_EXPIRED                5u
#define SBR_EV_POISON_ABORT           6u
#define SBR_EV_COPY_DROPPED           7u
#define SBR_EV_NOTIFY_DROPPED         8u

/* ----------------------------------------------------------------------------
 * Field helpers
 * ------------------------------------------------------------------------- */

#define SBR_FIELD_GET(value, name)    (((uint32_t)(value) & name##_MASK) >> name##_SHIFT)
#define SBR_FIELD_PUT(field, name)    (((uint32_t)(field) << name##_SHIFT) & name##_MASK)

#endif /* SBR_REGS_H */
