/* roller-sccc registers and ring formats */

#ifndef RSC_REGS_H
#define RSC_REGS_H

#include <stdint.h>

/* Control and status */
#define RSC_ID                  0x000u
#define RSC_CTRL                0x004u
#define RSC_STATUS              0x008u
#define RSC_IRQ_STATUS          0x00Cu
#define RSC_IRQ_ENABLE          0x010u
#define RSC_ABORT               0x014u
#define RSC_HALT_CLEAR          0x018u

/* Rings */
#define RSC_SQ_BASE_LO          0x020u
#define RSC_SQ_BASE_HI          0x024u
#define RSC_SQ_SIZE             0x028u
#define RSC_SQ_TAIL             0x02Cu
#define RSC_SQ_HEAD             0x030u
#define RSC_CQ_BASE_LO          0x040u
#define RSC_CQ_BASE_HI          0x044u
#define RSC_CQ_SIZE             0x048u
#define RSC_CQ_HEAD             0x04Cu
#define RSC_CQ_TAIL             0x050u

/* Receive path */
#define RSC_RX_CHAN             0x080u
#define RSC_RX_SLOT             0x084u
#define RSC_MARKER_LO           0x088u
#define RSC_MARKER_HI           0x08Cu
#define RSC_SYNC_THRESH         0x090u
#define RSC_FLYWHEEL            0x094u
#define RSC_CHAN_THRESH         0x098u

/* Configuration slots */
#define RSC_NUM_SLOTS           4u
#define RSC_CFG_SLOT(n)         (0x100u + 0x40u * (n))
#define RSC_CFG_SLOT0           RSC_CFG_SLOT(0)
#define RSC_CFG_SLOT1           RSC_CFG_SLOT(1)
#define RSC_CFG_SLOT2           RSC_CFG_SLOT(2)
#define RSC_CFG_SLOT3           RSC_CFG_SLOT(3)
#define RSC_SLOT_K              0x00u
#define RSC_SLOT_PUNCT          0x04u
#define RSC_SLOT_QPP_F1         0x08u
#define RSC_SLOT_QPP_F2         0x0Cu
#define RSC_SLOT_CRC            0x10u
#define RSC_SLOT_POLY           0x14u
#define RSC_SLOT_OPTIONS        0x18u
#define RSC_SLOT_COMMIT         0x1Cu
#define RSC_SLOT_STATUS         0x20u

/* Edge tables */
#define RSC_TRELLIS_OUTER       0x200u
#define RSC_TRELLIS_INNER       0x280u
#define RSC_TRELLIS_ROWS        32u
#define RSC_TABLE_CFG           0x300u
#define RSC_TABLE_COMMIT        0x304u
#define RSC_TABLE_STATUS        0x308u

/* Statistics */
#define RSC_STAT_CPL(status)    (0x400u + 4u * (status))
#define RSC_STAT_OK             0x400u
#define RSC_STAT_CRC_FAIL       0x404u
#define RSC_STAT_SYNC_LOST      0x408u
#define RSC_STAT_PARITY         0x40Cu
#define RSC_STAT_BUS_ERR        0x410u
#define RSC_STAT_ABORTED        0x414u
#define RSC_STAT_DESC_ERR       0x418u
#define RSC_STAT_FRAMES         0x420u
#define RSC_STAT_FLYWHEEL       0x424u
#define RSC_STAT_SLIPS          0x428u
#define RSC_STAT_LOSSES         0x42Cu
#define RSC_STAT_INVERSIONS     0x430u
#define RSC_STAT_OVERFLOWS      0x434u
#define RSC_STAT_ITERATIONS     0x438u
#define RSC_STAT_DESKEWS        0x43Cu

/* Error log */
#define RSC_ERR_INFO            0x480u
#define RSC_ERR_TAG             0x484u
#define RSC_ERR_ADDR_LO         0x488u
#define RSC_ERR_ADDR_HI         0x48Cu
#define RSC_ERR_COUNT           0x490u
#define RSC_ERR_POP             0x494u
#define RSC_ERR_LOG_DEPTH       4u

/* Field access */
#define RSC_FIELD(value, shift, mask)   (((uint32_t)(value) >> (shift)) & (mask))
#define RSC_PLACE(value, shift, mask)   (((uint32_t)(value) & (mask)) << (shift))

/* ID */
#define RSC_ID_ENGINES_SHIFT    0
#define RSC_ID_ENGINES_MASK     0xFu
#define RSC_ID_STEPS_SHIFT      4
#define RSC_ID_STEPS_MASK       0xFu
#define RSC_ID_VERSION_SHIFT    8
#define RSC_ID_VERSION_MASK     0xFFu
#define RSC_ID_MINOR_SHIFT      8
#define RSC_ID_MINOR_MASK       0xFu
#define RSC_ID_MAJOR_SHIFT      12
#define RSC_ID_MAJOR_MASK       0xFu
#define RSC_ID_IDENT_SHIFT      16
#define RSC_ID_IDENT_MASK       0xFFFFu
#define RSC_ID_IDENT            0x5CCCu
#define RSC_ID_MAJOR            1u
#define RSC_ID_MINOR            2u
#define RSC_ID_VERSION          0x12u

/* CTRL */
#define RSC_CTRL_ENABLE         (1u << 0)
#define RSC_CTRL_RX_ENABLE      (1u << 1)

/* STATUS */
#define RSC_STATUS_BUSY                 (1u << 0)
#define RSC_STATUS_HALTED               (1u << 1)
#define RSC_STATUS_SLOT_BUSY_SHIFT      2
#define RSC_STATUS_SLOT_BUSY_MASK       0xFu
#define RSC_STATUS_OUTER_PENDING        (1u << 6)
#define RSC_STATUS_INNER_PENDING        (1u << 7)
#define RSC_STATUS_SYNC_STATE_SHIFT     8
#define RSC_STATUS_SYNC_STATE_MASK      0x7u
#define RSC_SYNC_SEARCH                 0u
#define RSC_SYNC_VERIFY                 1u
#define RSC_SYNC_LOCK                   2u
#define RSC_SYNC_FLYWHEEL               3u

/* IRQ_STATUS and IRQ_ENABLE */
#define RSC_IRQ_CPL             (1u << 0)
#define RSC_IRQ_ERR             (1u << 1)
#define RSC_IRQ_HALT            (1u << 2)
#define RSC_IRQ_SYNC_LOSS       (1u << 3)
#define RSC_IRQ_PARITY          (1u << 4)
#define RSC_IRQ_ALL             0x1Fu

/* ABORT and HALT_CLEAR */
#define RSC_ABORT_SQ_INDEX_MASK 0xFFFFu
#define RSC_ABORT_VALID         (1u << 31)
#define RSC_HALT_CLEAR_CLEAR    (1u << 0)

/* Rings */
#define RSC_SQ_BASE_LO_MASK     0xFFFFFFE0u
#define RSC_CQ_BASE_LO_MASK     0xFFFFFFF0u
#define RSC_RING_LOG2_MASK      0xFu
#define RSC_RING_INDEX_MASK     0xFFFFu
#define RSC_SQ_ENTRY_BYTES      32u
#define RSC_CQ_ENTRY_BYTES      16u

/* RX_CHAN */
#define RSC_RX_CHAN_EN_A        (1u << 0)
#define RSC_RX_CHAN_EN_B        (1u << 1)
#define RSC_RX_CHAN_WEIGHT_A_SHIFT      8
#define RSC_RX_CHAN_WEIGHT_B_SHIFT      12
#define RSC_RX_CHAN_WEIGHT_MASK         0xFu
#define RSC_RX_WEIGHT_ONE               8u

/* RX_SLOT, SYNC_THRESH and FLYWHEEL */
#define RSC_RX_SLOT_MASK                0x3u
#define RSC_SYNC_THRESH_ACQUIRE_SHIFT   0
#define RSC_SYNC_THRESH_TRACK_SHIFT     16
#define RSC_SYNC_THRESH_MASK            0xFFFu
#define RSC_FLYWHEEL_MISSES_MASK        0xFu
#define RSC_CHAN_THRESH_MASK            0xFFFu

/* Slot fields */
#define RSC_SLOT_K_MASK                 0x3FFFu
#define RSC_SLOT_PUNCT_PERIOD_SHIFT     0
#define RSC_SLOT_PUNCT_PERIOD_MASK      0xFu
#define RSC_SLOT_PUNCT_MASK_SHIFT       16
#define RSC_SLOT_PUNCT_MASK_MASK        0xFFFFu
#define RSC_SLOT_QPP_MASK               0x7FFFu
#define RSC_SLOT_CRC_LEN_MASK           0x3u
#define RSC_CRC_NONE                    0u
#define RSC_CRC_16                      1u
#define RSC_CRC_24                      2u
#define RSC_CRC_32                      3u
#define RSC_SLOT_OPTIONS_SCALE_SHIFT    0
#define RSC_SLOT_OPTIONS_SCALE_MASK     0x1Fu
#define RSC_SLOT_OPTIONS_ALGORITHM_SHIFT 8
#define RSC_SLOT_OPTIONS_ALGORITHM_MASK 0x3u
#define RSC_ALGORITHM_SOVA_HAGENAUER    0u
#define RSC_ALGORITHM_SOVA_BATTAIL      1u
#define RSC_ALGORITHM_MAX_LOG_MAP       2u
#define RSC_SCALE_ONE                   16u
#define RSC_SLOT_COMMIT_GO              (1u << 0)
#define RSC_SLOT_ST_COMMITTED           (1u << 0)
#define RSC_SLOT_ST_VALID               (1u << 1)
#define RSC_SLOT_ST_S_DIVIDES_N         (1u << 2)
#define RSC_SLOT_ST_BUSY                (1u << 3)
#define RSC_SLOT_ST_GENERATION_SHIFT    8
#define RSC_SLOT_ST_GENERATION_MASK     0xFFu
#define RSC_SLOT_ST_N_SHIFT             16
#define RSC_SLOT_ST_N_MASK              0x7FFFu

/* Typical puncture patterns, PERIOD and MASK */
#define RSC_PUNCT(period, mask) \
  (RSC_PLACE(period, RSC_SLOT_PUNCT_PERIOD_SHIFT, RSC_SLOT_PUNCT_PERIOD_MASK) | \
   RSC_PLACE(mask, RSC_SLOT_PUNCT_MASK_SHIFT, RSC_SLOT_PUNCT_MASK_MASK))
#define RSC_PUNCT_R1_2          RSC_PUNCT(1u, 0x03u)
#define RSC_PUNCT_R2_3          RSC_PUNCT(2u, 0x07u)
#define RSC_PUNCT_R3_4          RSC_PUNCT(3u, 0x17u)
#define RSC_PUNCT_R4_5          RSC_PUNCT(4u, 0x57u)

/* Edge table rows */
#define RSC_EDGE_C_SHIFT        0
#define RSC_EDGE_C_MASK         0x3u
#define RSC_EDGE_M_SHIFT        2
#define RSC_EDGE_M_MASK         0x1u
#define RSC_EDGE_QE_SHIFT       3
#define RSC_EDGE_QS_SHIFT       7
#define RSC_EDGE_STATE_MASK     0xFu
#define RSC_EDGE(qs, qe, m, c) \
  (RSC_PLACE(qs, RSC_EDGE_QS_SHIFT, RSC_EDGE_STATE_MASK) | \
   RSC_PLACE(qe, RSC_EDGE_QE_SHIFT, RSC_EDGE_STATE_MASK) | \
   RSC_PLACE(m, RSC_EDGE_M_SHIFT, RSC_EDGE_M_MASK) | \
   RSC_PLACE(c, RSC_EDGE_C_SHIFT, RSC_EDGE_C_MASK))

/* TABLE_CFG, TABLE_COMMIT and TABLE_STATUS */
#define RSC_TABLE_CFG_NU_OUTER_SHIFT    0
#define RSC_TABLE_CFG_NU_INNER_SHIFT    4
#define RSC_TABLE_CFG_NU_MASK           0x7u
#define RSC_TABLE_OUTER                 (1u << 0)
#define RSC_TABLE_INNER                 (1u << 1)
#define RSC_TABLE_ST_OUTER_VALID        (1u << 0)
#define RSC_TABLE_ST_INNER_VALID        (1u << 1)
#define RSC_TABLE_ST_OUTER_PENDING      (1u << 4)
#define RSC_TABLE_ST_INNER_PENDING      (1u << 5)

/* Error log fields */
#define RSC_ERR_INFO_SOURCE_SHIFT       0
#define RSC_ERR_INFO_SOURCE_MASK        0xFu
#define RSC_ERR_INFO_CODE_SHIFT         8
#define RSC_ERR_INFO_CODE_MASK          0xFFu
#define RSC_ERR_INFO_SQ_INDEX_SHIFT     16
#define RSC_ERR_INFO_SQ_INDEX_MASK      0xFFFFu
#define RSC_ERR_COUNT_LEVEL_MASK        0x7u
#define RSC_ERR_COUNT_DROPPED_SHIFT     16
#define RSC_ERR_COUNT_DROPPED_MASK      0xFFFFu
#define RSC_ERR_POP_POP                 (1u << 0)
#define RSC_ERR_POP_CLEAR_DROPPED       (1u << 1)

/* Error sources and codes */
#define RSC_ERR_SRC_NONE                0u
#define RSC_ERR_SRC_CPL_WRITE           1u
#define RSC_ERR_SRC_BUS                 2u
#define RSC_ERR_SRC_PARITY              3u
#define RSC_ERR_SRC_DESC                4u
#define RSC_ERR_BUS_RESP_MASK           0x3u
#define RSC_ERR_BUS_KIND_SHIFT          4
#define RSC_ERR_BUS_KIND_MASK           0x3u
#define RSC_BUS_DESC_READ               0u
#define RSC_BUS_DATA_READ               1u
#define RSC_BUS_DATA_WRITE              2u
#define RSC_MEM_FRAME                   0u
#define RSC_MEM_EXT_O2I                 1u
#define RSC_MEM_EXT_I2O                 2u
#define RSC_MEM_DECISION                3u
#define RSC_MEM_ENC_ILV                 4u
#define RSC_ERR_PAR_WORD_MASK           0xFFFFu
#define RSC_ERR_PAR_BANK_SHIFT          16
#define RSC_ERR_PAR_BANK_MASK           0xFu
#define RSC_ERR_PAR_BUFFER              (1u << 20)
#define RSC_DESC_CHECK_OPCODE           1u
#define RSC_DESC_CHECK_SLOT             2u
#define RSC_DESC_CHECK_S_DIVIDES_N      3u
#define RSC_DESC_CHECK_MAX_ITER         4u
#define RSC_DESC_CHECK_OUTER_TRELLIS    5u
#define RSC_DESC_CHECK_INNER_TRELLIS    6u
#define RSC_DESC_CHECK_ALIGNMENT        7u
#define RSC_DESC_CHECK_FRAME            8u

/* Opcodes and statuses */
#define RSC_OP_DECODE           0x01u
#define RSC_OP_ENCODE           0x02u
#define RSC_ST_OK               0u
#define RSC_ST_CRC_FAIL         1u
#define RSC_ST_SYNC_LOST        2u
#define RSC_ST_PARITY           3u
#define RSC_ST_BUS_ERR          4u
#define RSC_ST_ABORTED          5u
#define RSC_ST_DESC_ERR         6u
#define RSC_STOP_CRC            (1u << 0)
#define RSC_STOP_STABLE         (1u << 1)
#define RSC_MAX_ITER            16u

/* Descriptor, 32 bytes */
struct rsc_desc {
  uint64_t word0;
  uint64_t out_addr;
  uint64_t in_addr;
  uint64_t reserved;
};

#define RSC_DESC_OPCODE_SHIFT   0
#define RSC_DESC_OPCODE_MASK    0xFFull
#define RSC_DESC_SLOT_SHIFT     8
#define RSC_DESC_SLOT_MASK      0x3ull
#define RSC_DESC_MAX_ITER_SHIFT 16
#define RSC_DESC_MAX_ITER_MASK  0x1Full
#define RSC_DESC_STOP_SHIFT     24
#define RSC_DESC_STOP_MASK      0x3ull
#define RSC_DESC_TAG_SHIFT      32
#define RSC_DESC_TAG_MASK       0xFFFFFFFFull

#define RSC_DESC_WORD0(opcode, slot, max_iter, stop, tag) \
  ((((uint64_t)(opcode) & RSC_DESC_OPCODE_MASK) << RSC_DESC_OPCODE_SHIFT) | \
   (((uint64_t)(slot) & RSC_DESC_SLOT_MASK) << RSC_DESC_SLOT_SHIFT) | \
   (((uint64_t)(max_iter) & RSC_DESC_MAX_ITER_MASK) << RSC_DESC_MAX_ITER_SHIFT) | \
   (((uint64_t)(stop) & RSC_DESC_STOP_MASK) << RSC_DESC_STOP_SHIFT) | \
   (((uint64_t)(tag) & RSC_DESC_TAG_MASK) << RSC_DESC_TAG_SHIFT))

/* Completion, 16 bytes */
struct rsc_cpl {
  uint64_t word0;
  uint64_t word1;
};

#define RSC_CPL_TAG_SHIFT               0
#define RSC_CPL_TAG_MASK                0xFFFFFFFFull
#define RSC_CPL_STATUS_SHIFT            32
#define RSC_CPL_STATUS_MASK             0xFFull
#define RSC_CPL_ITERS_SHIFT             40
#define RSC_CPL_ITERS_MASK              0x1Full
#define RSC_CPL_SQ_INDEX_SHIFT          48
#define RSC_CPL_SQ_INDEX_MASK           0xFFFFull
#define RSC_CPL_CORRECTED_SHIFT         0
#define RSC_CPL_CORRECTED_MASK          0xFFFFFFFFull
#define RSC_CPL_SYNC_OFFSET_SHIFT       32
#define RSC_CPL_SYNC_OFFSET_MASK        0xFFFFull
#define RSC_CPL_SYNC_VALID              (1ull << 48)
#define RSC_CPL_INVERTED                (1ull << 49)
#define RSC_CPL_FLYWHEEL                (1ull << 50)

#define RSC_CPL_GET(word, field) \
  (((word) >> RSC_CPL_##field##_SHIFT) & RSC_CPL_##field##_MASK)

#endif
