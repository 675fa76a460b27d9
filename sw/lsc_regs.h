/* Ferrite-LSC registers */

#ifndef LSC_REGS_H
#define LSC_REGS_H

#include <stdint.h>

/* Register offsets */
#define LSC_ID                0x000u
#define LSC_CTRL              0x004u
#define LSC_START_ROUND       0x008u
#define LSC_DEADLINE          0x00Cu
#define LSC_LINK_TIMEOUT      0x010u
#define LSC_STATUS            0x014u
#define LSC_INSTR_LO          0x018u
#define LSC_INSTR_HI          0x01Cu
#define LSC_QUEUE             0x020u
#define LSC_MAP_CTRL          0x024u
#define LSC_FRAME             0x028u
#define LSC_XFORM             0x02Cu
#define LSC_LOG_DATA          0x030u
#define LSC_LOG_STATUS        0x034u
#define LSC_IRQ_STATUS        0x038u
#define LSC_IRQ_ENABLE        0x03Cu
#define LSC_CNT_MASK_LATE     0x040u
#define LSC_CNT_BEAT_LATE     0x044u
#define LSC_CNT_BEAT_DUP      0x048u
#define LSC_CNT_BEAT_TAG      0x04Cu
#define LSC_CNT_ROUND_LOST    0x050u
#define LSC_CNT_DECODER_ERR   0x054u
#define LSC_CNT_SYNC_ERR      0x058u
#define LSC_CNT_PUSH_REFUSED  0x05Cu
#define LSC_CNT_MAP_CONFLICT  0x060u
#define LSC_CNT_LINK_ERR      0x064u
#define LSC_CNT_RECORD_TIMEOUT 0x068u
#define LSC_RECORD_TIMEOUT    0x06Cu
#define LSC_PATCH_RANGE(p)    (0x080u + 8u * (uint32_t)(p))
#define LSC_PATCH_CFG(p)      (0x084u + 8u * (uint32_t)(p))
#define LSC_OUTCOME(i)        (0x400u + 4u * (uint32_t)(i))
#define LSC_MAP(k)            (0x800u + 4u * (uint32_t)(k))

/* Sizes and limits */
#define LSC_NUM_PATCHES       8u
#define LSC_NUM_SLOTS         1024u
#define LSC_NUM_CONTEXTS      4u
#define LSC_NUM_OP_IDS        256u
#define LSC_NUM_MAP_WORDS     128u
#define LSC_QUEUE_DEPTH       64u
#define LSC_COND_DEPTH        16u
#define LSC_LOG_DEPTH         32u
#define LSC_DEADLINE_MIN      1u
#define LSC_DEADLINE_MAX      60u
#define LSC_LINK_TIMEOUT_MIN  8u
#define LSC_RECORD_TIMEOUT_MIN 1u
#define LSC_RECORD_TIMEOUT_MAX 4095u
#define LSC_DISTANCE_MIN      3u
#define LSC_DISTANCE_MAX      15u
#define LSC_COUNTER_MAX       0xFFFFu

/* Reset values */
#define LSC_ID_VALUE              0x4C530001u
#define LSC_CTRL_RESET            0x00000000u
#define LSC_START_ROUND_RESET     0x00000000u
#define LSC_DEADLINE_RESET        48u
#define LSC_LINK_TIMEOUT_RESET    16u
#define LSC_RECORD_TIMEOUT_RESET  256u
#define LSC_STATUS_RESET          0x00000000u
#define LSC_INSTR_LO_RESET        0x00000000u
#define LSC_INSTR_HI_RESET        0x00000000u
#define LSC_QUEUE_RESET           0x00000000u
#define LSC_MAP_CTRL_RESET        0x00000000u
#define LSC_FRAME_RESET           0x00000000u
#define LSC_XFORM_RESET           0x99999999u
#define LSC_LOG_DATA_RESET        0x00000000u
#define LSC_LOG_STATUS_RESET      0x00000100u
#define LSC_IRQ_STATUS_RESET      0x00000000u
#define LSC_IRQ_ENABLE_RESET      0x00000000u
#define LSC_COUNTER_RESET         0x00000000u
#define LSC_PATCH_RANGE_RESET     0x00000000u
#define LSC_PATCH_CFG_RESET       0x00000003u
#define LSC_OUTCOME_RESET         0x00000000u
#define LSC_MAP_RESET             0x00000000u

/* CTRL */
#define LSC_CTRL_RUN_SHIFT        0u
#define LSC_CTRL_RUN_MASK         0x00000001u
#define LSC_CTRL_SYNC_EN_SHIFT    1u
#define LSC_CTRL_SYNC_EN_MASK     0x00000002u
#define LSC_CTRL_SESSION_SHIFT    8u
#define LSC_CTRL_SESSION_MASK     0x0000FF00u

/* START_ROUND */
#define LSC_START_ROUND_SHIFT     0u
#define LSC_START_ROUND_MASK      0x0000FFFFu

/* DEADLINE */
#define LSC_DEADLINE_D_SHIFT      0u
#define LSC_DEADLINE_D_MASK       0x0000003Fu

/* LINK_TIMEOUT */
#define LSC_LINK_TIMEOUT_SHIFT    0u
#define LSC_LINK_TIMEOUT_MASK     0x000000FFu

/* RECORD_TIMEOUT */
#define LSC_RECORD_TIMEOUT_SHIFT  0u
#define LSC_RECORD_TIMEOUT_MASK   0x00000FFFu
#define LSC_RECORD_TIMEOUT_CLEAR_OWED_SHIFT 31u
#define LSC_RECORD_TIMEOUT_CLEAR_OWED_MASK  0x80000000u

/* STATUS */
#define LSC_STATUS_ROUND_SHIFT    0u
#define LSC_STATUS_ROUND_MASK     0x0000FFFFu
#define LSC_STATUS_PHASE_SHIFT    16u
#define LSC_STATUS_PHASE_MASK     0x003F0000u
#define LSC_STATUS_RUNNING_SHIFT  24u
#define LSC_STATUS_RUNNING_MASK   0x01000000u
#define LSC_STATUS_SWAP_SHIFT     25u
#define LSC_STATUS_SWAP_MASK      0x02000000u

/* QUEUE */
#define LSC_QUEUE_LEVEL_SHIFT     0u
#define LSC_QUEUE_LEVEL_MASK      0x0000007Fu
#define LSC_QUEUE_COND_SHIFT      8u
#define LSC_QUEUE_COND_MASK       0x00001F00u
#define LSC_QUEUE_REFUSE_SHIFT    16u
#define LSC_QUEUE_REFUSE_MASK     0x00070000u

/* QUEUE.REFUSE reasons */
#define LSC_REFUSE_NONE           0u
#define LSC_REFUSE_QUEUE_FULL     1u
#define LSC_REFUSE_COND_FULL      2u
#define LSC_REFUSE_ID_BUSY        3u
#define LSC_REFUSE_ID_UNKNOWN     4u
#define LSC_REFUSE_BAD_FIELD      5u
#define LSC_REFUSE_SEQUENCE       6u
#define LSC_REFUSE_NOT_BUILT      7u

/* MAP_CTRL */
#define LSC_MAP_CTRL_SWAP_SHIFT       0u
#define LSC_MAP_CTRL_SWAP_MASK        0x00000001u
#define LSC_MAP_CTRL_CONFLICT_SHIFT   1u
#define LSC_MAP_CTRL_CONFLICT_MASK    0x00000002u

/* FRAME, one bit per patch */
#define LSC_FRAME_X_SHIFT(p)      (0u + (uint32_t)(p))
#define LSC_FRAME_X_MASK(p)       (1u << LSC_FRAME_X_SHIFT(p))
#define LSC_FRAME_Z_SHIFT(p)      (8u + (uint32_t)(p))
#define LSC_FRAME_Z_MASK(p)       (1u << LSC_FRAME_Z_SHIFT(p))

/* XFORM, one 2 x 2 matrix over GF(2) per patch */
#define LSC_XFORM_SHIFT(p)        (4u * (uint32_t)(p))
#define LSC_XFORM_MASK(p)         (0xFu << LSC_XFORM_SHIFT(p))
#define LSC_XFORM_IDENTITY        0x9u
#define LSC_XFORM_H               0x6u
#define LSC_XFORM_S               0xBu

/* LOG_DATA */
#define LSC_LOG_DATA_ID_SHIFT         0u
#define LSC_LOG_DATA_ID_MASK          0x000000FFu
#define LSC_LOG_DATA_OUTCOME_SHIFT    8u
#define LSC_LOG_DATA_OUTCOME_MASK     0x00000100u
#define LSC_LOG_DATA_UNRELIABLE_SHIFT 9u
#define LSC_LOG_DATA_UNRELIABLE_MASK  0x00000200u
#define LSC_LOG_DATA_VALID_SHIFT      15u
#define LSC_LOG_DATA_VALID_MASK       0x00008000u
#define LSC_LOG_DATA_ROUND_SHIFT      16u
#define LSC_LOG_DATA_ROUND_MASK       0xFFFF0000u

/* LOG_STATUS */
#define LSC_LOG_STATUS_LEVEL_SHIFT    0u
#define LSC_LOG_STATUS_LEVEL_MASK     0x0000003Fu
#define LSC_LOG_STATUS_EMPTY_SHIFT    8u
#define LSC_LOG_STATUS_EMPTY_MASK     0x00000100u
#define LSC_LOG_STATUS_OVERFLOW_SHIFT 9u
#define LSC_LOG_STATUS_OVERFLOW_MASK  0x00000200u

/* IRQ_STATUS and IRQ_ENABLE causes */
#define LSC_IRQ_LATE_ROUND_SHIFT      0u
#define LSC_IRQ_LATE_ROUND            0x01u
#define LSC_IRQ_MAP_CONFLICT_SHIFT    1u
#define LSC_IRQ_MAP_CONFLICT          0x02u
#define LSC_IRQ_QUEUE_SHIFT           2u
#define LSC_IRQ_QUEUE                 0x04u
#define LSC_IRQ_LOG_OVERFLOW_SHIFT    3u
#define LSC_IRQ_LOG_OVERFLOW          0x08u
#define LSC_IRQ_DECODER_SHIFT         4u
#define LSC_IRQ_DECODER               0x10u
#define LSC_IRQ_LINK_SHIFT            5u
#define LSC_IRQ_LINK                  0x20u
#define LSC_IRQ_SYNC_SHIFT            6u
#define LSC_IRQ_SYNC                  0x40u
#define LSC_IRQ_ALL                   0x7Fu

/* Counters */
#define LSC_COUNTER_SHIFT             0u
#define LSC_COUNTER_MASK              0x0000FFFFu

/* PATCH_RANGE */
#define LSC_PATCH_RANGE_BASE_SHIFT    0u
#define LSC_PATCH_RANGE_BASE_MASK     0x000003FFu
#define LSC_PATCH_RANGE_COUNT_SHIFT   16u
#define LSC_PATCH_RANGE_COUNT_MASK    0x07FF0000u

/* PATCH_CFG */
#define LSC_PATCH_CFG_DISTANCE_SHIFT  0u
#define LSC_PATCH_CFG_DISTANCE_MASK   0x0000000Fu
#define LSC_PATCH_CFG_ENABLE_SHIFT    8u
#define LSC_PATCH_CFG_ENABLE_MASK     0x00000100u

/* OUTCOME */
#define LSC_OUTCOME_IN_FLIGHT_SHIFT   0u
#define LSC_OUTCOME_IN_FLIGHT_MASK    0x1u
#define LSC_OUTCOME_COMMITTED_SHIFT   1u
#define LSC_OUTCOME_COMMITTED_MASK    0x2u
#define LSC_OUTCOME_OUTCOME_SHIFT     2u
#define LSC_OUTCOME_OUTCOME_MASK      0x4u
#define LSC_OUTCOME_UNRELIABLE_SHIFT  3u
#define LSC_OUTCOME_UNRELIABLE_MASK   0x8u
#define LSC_OUTCOME_OWED_SHIFT        4u
#define LSC_OUTCOME_OWED_MASK         0x10u

/* MAP, eight slots per word */
#define LSC_MAP_WORD(slot)            ((uint32_t)(slot) / 8u)
#define LSC_MAP_SHIFT(slot)           (4u * ((uint32_t)(slot) % 8u))
#define LSC_MAP_ENTRY_CTX_SHIFT       0u
#define LSC_MAP_ENTRY_CTX_MASK        0x3u
#define LSC_MAP_ENTRY_VALID_SHIFT     2u
#define LSC_MAP_ENTRY_VALID_MASK      0x4u
#define LSC_MAP_ENTRY(ctx)            (LSC_MAP_ENTRY_VALID_MASK | ((uint32_t)(ctx) & 0x3u))

/* Instruction opcodes */
#define LSC_OP_IDLE           0u
#define LSC_OP_MERGE_ZZ       1u
#define LSC_OP_MERGE_XX       2u
#define LSC_OP_SPLIT          3u
#define LSC_OP_MEASURE        4u
#define LSC_OP_ROTATE         5u
#define LSC_OP_COND           6u

/* Paulis as {x, z} */
#define LSC_PAULI_I           0u
#define LSC_PAULI_Z           1u
#define LSC_PAULI_X           2u
#define LSC_PAULI_Y           3u

/* Merge roles and links */
#define LSC_ROLE_LOCAL        0u
#define LSC_ROLE_OWNER        1u
#define LSC_ROLE_PARTNER      2u
#define LSC_LINK_EAST         0u
#define LSC_LINK_WEST         1u

/* Measurement bases */
#define LSC_BASIS_Z           0u
#define LSC_BASIS_X           1u

/* Conditions over the outcomes o0 and o1 */
#define LSC_COND_IF_ONE       0u
#define LSC_COND_IF_ZERO      1u
#define LSC_COND_IF_XOR       2u
#define LSC_COND_IF_XNOR      3u
#define LSC_COND_IF_AND       4u
#define LSC_COND_IF_OR        5u
#define LSC_COND_ALWAYS       6u

/* Conditional kinds and gate codes */
#define LSC_COND_KIND_GATE    0u
#define LSC_COND_KIND_PAULI   1u
#define LSC_GATE_S            1u
#define LSC_GATE_SDG          2u

/* Instruction fields, as bit positions in the 64-bit word */
#define LSC_INSTR_OP_SHIFT        60u
#define LSC_INSTR_OP_MASK         0xFu
#define LSC_INSTR_PATCH_A_SHIFT   57u
#define LSC_INSTR_PATCH_B_SHIFT   54u
#define LSC_INSTR_PATCH_MASK      0x7u
#define LSC_INSTR_CTX_SHIFT       52u
#define LSC_INSTR_CTX_MASK        0x3u
#define LSC_INSTR_OP_ID_SHIFT     44u
#define LSC_INSTR_OP_ID_MASK      0xFFu
#define LSC_INSTR_TARGET_SHIFT    41u
#define LSC_INSTR_TARGET_MASK     0x7u
#define LSC_INSTR_PAULI_SHIFT     39u
#define LSC_INSTR_PAULI_MASK      0x3u
#define LSC_INSTR_ROLE_SHIFT      37u
#define LSC_INSTR_ROLE_MASK       0x3u
#define LSC_INSTR_LINK_SHIFT      36u
#define LSC_INSTR_LINK_MASK       0x1u
#define LSC_INSTR_LINK_TAG_SHIFT  34u
#define LSC_INSTR_LINK_TAG_MASK   0x3u
#define LSC_INSTR_BASIS_SHIFT     33u
#define LSC_INSTR_BASIS_MASK      0x1u
#define LSC_INSTR_COUNT_SHIFT     0u
#define LSC_INSTR_COUNT_MASK      0xFFFFu
#define LSC_INSTR_ID0_SHIFT       44u
#define LSC_INSTR_ID1_SHIFT       36u
#define LSC_INSTR_COND_SHIFT      33u
#define LSC_INSTR_COND_MASK       0x7u
#define LSC_INSTR_KIND_SHIFT      32u
#define LSC_INSTR_KIND_MASK       0x1u
#define LSC_INSTR_GATE_SHIFT      28u
#define LSC_INSTR_GATE_MASK       0xFu
#define LSC_INSTR_TAG_SHIFT       0u
#define LSC_INSTR_TAG_MASK        0xFFu

/* Place a value in an instruction field */
#define LSC_INSTR_FIELD(value, shift, mask) \
    (((uint64_t)(value) & (uint64_t)(mask)) << (shift))

/* Build instructions, lsc_instr_merge also for a split */
static inline uint64_t lsc_instr_merge(uint32_t op, uint32_t patch_a, uint32_t patch_b,
                                       uint32_t ctx, uint32_t op_id, uint32_t target,
                                       uint32_t pauli)
{
    return LSC_INSTR_FIELD(op, LSC_INSTR_OP_SHIFT, LSC_INSTR_OP_MASK)
         | LSC_INSTR_FIELD(patch_a, LSC_INSTR_PATCH_A_SHIFT, LSC_INSTR_PATCH_MASK)
         | LSC_INSTR_FIELD(patch_b, LSC_INSTR_PATCH_B_SHIFT, LSC_INSTR_PATCH_MASK)
         | LSC_INSTR_FIELD(ctx, LSC_INSTR_CTX_SHIFT, LSC_INSTR_CTX_MASK)
         | LSC_INSTR_FIELD(op_id, LSC_INSTR_OP_ID_SHIFT, LSC_INSTR_OP_ID_MASK)
         | LSC_INSTR_FIELD(target, LSC_INSTR_TARGET_SHIFT, LSC_INSTR_TARGET_MASK)
         | LSC_INSTR_FIELD(pauli, LSC_INSTR_PAULI_SHIFT, LSC_INSTR_PAULI_MASK);
}

static inline uint64_t lsc_instr_measure(uint32_t patch, uint32_t ctx, uint32_t op_id,
                                         uint32_t target, uint32_t pauli, uint32_t basis)
{
    return LSC_INSTR_FIELD(LSC_OP_MEASURE, LSC_INSTR_OP_SHIFT, LSC_INSTR_OP_MASK)
         | LSC_INSTR_FIELD(patch, LSC_INSTR_PATCH_A_SHIFT, LSC_INSTR_PATCH_MASK)
         | LSC_INSTR_FIELD(ctx, LSC_INSTR_CTX_SHIFT, LSC_INSTR_CTX_MASK)
         | LSC_INSTR_FIELD(op_id, LSC_INSTR_OP_ID_SHIFT, LSC_INSTR_OP_ID_MASK)
         | LSC_INSTR_FIELD(target, LSC_INSTR_TARGET_SHIFT, LSC_INSTR_TARGET_MASK)
         | LSC_INSTR_FIELD(pauli, LSC_INSTR_PAULI_SHIFT, LSC_INSTR_PAULI_MASK)
         | LSC_INSTR_FIELD(basis, LSC_INSTR_BASIS_SHIFT, LSC_INSTR_BASIS_MASK);
}

static inline uint64_t lsc_instr_rotate(uint32_t patch)
{
    return LSC_INSTR_FIELD(LSC_OP_ROTATE, LSC_INSTR_OP_SHIFT, LSC_INSTR_OP_MASK)
         | LSC_INSTR_FIELD(patch, LSC_INSTR_PATCH_A_SHIFT, LSC_INSTR_PATCH_MASK);
}

static inline uint64_t lsc_instr_idle(uint32_t patch, uint32_t rounds)
{
    return LSC_INSTR_FIELD(LSC_OP_IDLE, LSC_INSTR_OP_SHIFT, LSC_INSTR_OP_MASK)
         | LSC_INSTR_FIELD(patch, LSC_INSTR_PATCH_A_SHIFT, LSC_INSTR_PATCH_MASK)
         | LSC_INSTR_FIELD(rounds, LSC_INSTR_COUNT_SHIFT, LSC_INSTR_COUNT_MASK);
}

/* A Pauli conditional takes its Pauli in the low two bits of gate */
static inline uint64_t lsc_instr_cond(uint32_t patch, uint32_t id0, uint32_t id1,
                                      uint32_t cond, uint32_t kind, uint32_t gate,
                                      uint32_t tag)
{
    return LSC_INSTR_FIELD(LSC_OP_COND, LSC_INSTR_OP_SHIFT, LSC_INSTR_OP_MASK)
         | LSC_INSTR_FIELD(patch, LSC_INSTR_PATCH_A_SHIFT, LSC_INSTR_PATCH_MASK)
         | LSC_INSTR_FIELD(id0, LSC_INSTR_ID0_SHIFT, LSC_INSTR_OP_ID_MASK)
         | LSC_INSTR_FIELD(id1, LSC_INSTR_ID1_SHIFT, LSC_INSTR_OP_ID_MASK)
         | LSC_INSTR_FIELD(cond, LSC_INSTR_COND_SHIFT, LSC_INSTR_COND_MASK)
         | LSC_INSTR_FIELD(kind, LSC_INSTR_KIND_SHIFT, LSC_INSTR_KIND_MASK)
         | LSC_INSTR_FIELD(gate, LSC_INSTR_GATE_SHIFT, LSC_INSTR_GATE_MASK)
         | LSC_INSTR_FIELD(tag, LSC_INSTR_TAG_SHIFT, LSC_INSTR_TAG_MASK);
}

/* Words for INSTR_LO and then INSTR_HI */
static inline uint32_t lsc_instr_lo(uint64_t instr)
{
    return (uint32_t)(instr & 0xFFFFFFFFu);
}

static inline uint32_t lsc_instr_hi(uint64_t instr)
{
    return (uint32_t)(instr >> 32);
}

#endif /* LSC_REGS_H */
