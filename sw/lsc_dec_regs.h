/* Ferrite-LSC decoder registers */

#ifndef LSC_DEC_REGS_H
#define LSC_DEC_REGS_H

#include <stdint.h>

/* Register offsets */
#define LSC_DEC_ID                  0x000u
#define LSC_DEC_CTRL                0x004u
#define LSC_DEC_STATUS              0x008u
#define LSC_DEC_IRQ_STATUS          0x00Cu
#define LSC_DEC_IRQ_ENABLE          0x010u
#define LSC_DEC_GRAPH_ADDR          0x014u
#define LSC_DEC_GRAPH_DATA0         0x018u
#define LSC_DEC_GRAPH_DATA1         0x01Cu
#define LSC_DEC_GRAPH_DATA2         0x020u
#define LSC_DEC_GRAPH_SWAP          0x024u
#define LSC_DEC_OP_ADDR             0x028u
#define LSC_DEC_OP_DATA             0x02Cu
#define LSC_DEC_CNT_LAYERS          0x040u
#define LSC_DEC_CNT_WINDOWS         0x044u
#define LSC_DEC_CNT_MASK_DROP       0x048u
#define LSC_DEC_CNT_NO_MASK         0x04Cu
#define LSC_DEC_CNT_MALFORMED       0x050u
#define LSC_DEC_CNT_FLUSH           0x054u
#define LSC_DEC_CNT_OVERFLOW        0x058u
#define LSC_DEC_CNT_GRAPH_REFUSED   0x05Cu
#define LSC_DEC_CNT_NO_SEAM         0x060u
#define LSC_DEC_CNT_ASYM            0x064u
#define LSC_DEC_MAX_DECODE          0x068u

/* Sizes and limits */
#define LSC_DEC_NUM_SLOTS           1024u
#define LSC_DEC_NUM_BANKS           2u
#define LSC_DEC_NUM_SEAMS           32u
#define LSC_DEC_NUM_OP_IDS          256u
#define LSC_DEC_NUM_NEIGHBORS       4u
#define LSC_DEC_COMMIT_MIN          1u
#define LSC_DEC_COMMIT_MAX          16u
#define LSC_DEC_BUFFER_MIN          1u
#define LSC_DEC_BUFFER_MAX          16u
#define LSC_DEC_WINDOW_MAX          32u
#define LSC_DEC_STORE_LAYERS        64u
#define LSC_DEC_SWAP_CHECK_CYCLES   5120u
#define LSC_DEC_SWAP_AHEAD_ROUNDS   81u
#define LSC_DEC_COUNTER_MAX         0xFFFFFFFFu

/* Reset values */
#define LSC_DEC_ID_VALUE            0x4C440001u
#define LSC_DEC_CTRL_RESET          0x00000404u
#define LSC_DEC_STATUS_RESET        0x00000000u
#define LSC_DEC_IRQ_STATUS_RESET    0x00000000u
#define LSC_DEC_IRQ_ENABLE_RESET    0x00000000u
#define LSC_DEC_GRAPH_ADDR_RESET    0x00000000u
#define LSC_DEC_GRAPH_DATA_RESET    0x00000000u
#define LSC_DEC_GRAPH_SWAP_RESET    0x00000000u
#define LSC_DEC_OP_ADDR_RESET       0x00000000u
#define LSC_DEC_OP_DATA_RESET       0x00000000u
#define LSC_DEC_COUNTER_RESET       0x00000000u
#define LSC_DEC_MAX_DECODE_RESET    0x00000000u

/* CTRL */
#define LSC_DEC_CTRL_C_SHIFT        0u
#define LSC_DEC_CTRL_C_MASK         0x0000001Fu
#define LSC_DEC_CTRL_B_SHIFT        8u
#define LSC_DEC_CTRL_B_MASK         0x00001F00u
#define LSC_DEC_CTRL_FLUSH_SHIFT    16u
#define LSC_DEC_CTRL_FLUSH_MASK     0x00010000u

/* STATUS */
#define LSC_DEC_STATUS_LAYERS_SHIFT         0u
#define LSC_DEC_STATUS_LAYERS_MASK          0x0000007Fu
#define LSC_DEC_STATUS_WINDOW_SHIFT         8u
#define LSC_DEC_STATUS_WINDOW_MASK          0x00000100u
#define LSC_DEC_STATUS_FLUSH_PENDING_SHIFT  9u
#define LSC_DEC_STATUS_FLUSH_PENDING_MASK   0x00000200u
#define LSC_DEC_STATUS_ACTIVE_BANK_SHIFT    10u
#define LSC_DEC_STATUS_ACTIVE_BANK_MASK     0x00000400u
#define LSC_DEC_STATUS_ACTIVE_VALID_SHIFT   11u
#define LSC_DEC_STATUS_ACTIVE_VALID_MASK    0x00000800u
#define LSC_DEC_STATUS_SWAP_PENDING_SHIFT   12u
#define LSC_DEC_STATUS_SWAP_PENDING_MASK    0x00001000u

/* IRQ_STATUS and IRQ_ENABLE causes */
#define LSC_DEC_IRQ_FRAME_SHIFT     0u
#define LSC_DEC_IRQ_FRAME           0x01u
#define LSC_DEC_IRQ_FLUSH_SHIFT     1u
#define LSC_DEC_IRQ_FLUSH           0x02u
#define LSC_DEC_IRQ_CAPACITY_SHIFT  2u
#define LSC_DEC_IRQ_CAPACITY        0x04u
#define LSC_DEC_IRQ_GRAPH_SHIFT     3u
#define LSC_DEC_IRQ_GRAPH           0x08u
#define LSC_DEC_IRQ_OPERATION_SHIFT 4u
#define LSC_DEC_IRQ_OPERATION       0x10u
#define LSC_DEC_IRQ_ALL             0x1Fu

/* GRAPH_ADDR */
#define LSC_DEC_GRAPH_ADDR_SLOT_SHIFT   0u
#define LSC_DEC_GRAPH_ADDR_SLOT_MASK    0x000003FFu
#define LSC_DEC_GRAPH_ADDR_BANK_SHIFT   10u
#define LSC_DEC_GRAPH_ADDR_BANK_MASK    0x00000400u

/* GRAPH_DATA0, word 0 of an entry */
#define LSC_DEC_ENTRY_VALID_SHIFT       0u
#define LSC_DEC_ENTRY_VALID_MASK        0x00000001u
#define LSC_DEC_ENTRY_FRESH_SHIFT       1u
#define LSC_DEC_ENTRY_FRESH_MASK        0x00000002u
#define LSC_DEC_ENTRY_BND_SHIFT         2u
#define LSC_DEC_ENTRY_BND_MASK          0x00000004u
#define LSC_DEC_ENTRY_SEAM_SHIFT        3u
#define LSC_DEC_ENTRY_SEAM_MASK         0x000000F8u
#define LSC_DEC_ENTRY_BND_LABEL_SHIFT   8u
#define LSC_DEC_ENTRY_BND_LABEL_MASK    0x00001F00u

/* GRAPH_DATA1 and GRAPH_DATA2, two neighbors each, n = 0 or 1 within the word */
#define LSC_DEC_NEIGHBOR_SLOT_SHIFT(n)      (16u * (uint32_t)(n))
#define LSC_DEC_NEIGHBOR_SLOT_MASK(n)       (0x000003FFu << LSC_DEC_NEIGHBOR_SLOT_SHIFT(n))
#define LSC_DEC_NEIGHBOR_PRESENT_SHIFT(n)   (16u * (uint32_t)(n) + 10u)
#define LSC_DEC_NEIGHBOR_PRESENT_MASK(n)    (0x00000001u << LSC_DEC_NEIGHBOR_PRESENT_SHIFT(n))
#define LSC_DEC_NEIGHBOR_LABEL_SHIFT(n)     (16u * (uint32_t)(n) + 11u)
#define LSC_DEC_NEIGHBOR_LABEL_MASK(n)      (0x0000001Fu << LSC_DEC_NEIGHBOR_LABEL_SHIFT(n))

/* Edge labels */
#define LSC_DEC_LABEL_OBS_SHIFT         0u
#define LSC_DEC_LABEL_OBS_MASK          0x0Fu
#define LSC_DEC_LABEL_PRESENT_SHIFT     4u
#define LSC_DEC_LABEL_PRESENT_MASK      0x10u
#define LSC_DEC_LABEL_X(p)              (LSC_DEC_LABEL_PRESENT_MASK | (2u * (uint32_t)(p)))
#define LSC_DEC_LABEL_Z(p)              (LSC_DEC_LABEL_PRESENT_MASK | (2u * (uint32_t)(p) + 1u))

/* GRAPH_SWAP */
#define LSC_DEC_GRAPH_SWAP_ROUND_SHIFT      0u
#define LSC_DEC_GRAPH_SWAP_ROUND_MASK       0x0000FFFFu
#define LSC_DEC_GRAPH_SWAP_BANK_SHIFT       16u
#define LSC_DEC_GRAPH_SWAP_BANK_MASK        0x00010000u
#define LSC_DEC_GRAPH_SWAP_PENDING_SHIFT    31u
#define LSC_DEC_GRAPH_SWAP_PENDING_MASK     0x80000000u

/* OP_ADDR */
#define LSC_DEC_OP_ADDR_ID_SHIFT        0u
#define LSC_DEC_OP_ADDR_ID_MASK         0x000000FFu

/* OP_DATA */
#define LSC_DEC_OP_DATA_SEAM_SHIFT      0u
#define LSC_DEC_OP_DATA_SEAM_MASK       0x0000001Fu
#define LSC_DEC_OP_DATA_OPENS_SHIFT     8u
#define LSC_DEC_OP_DATA_OPENS_MASK      0x00000100u

/* Place a value in a register field */
#define LSC_DEC_FIELD(value, shift, mask) \
    ((((uint32_t)(value)) << (shift)) & (uint32_t)(mask))

/* Words of a graph entry, for GRAPH_DATA0 to GRAPH_DATA2 */
static inline uint32_t lsc_dec_entry_word0(uint32_t valid, uint32_t fresh, uint32_t bnd,
                                           uint32_t seam, uint32_t bnd_label)
{
    return LSC_DEC_FIELD(valid, LSC_DEC_ENTRY_VALID_SHIFT, LSC_DEC_ENTRY_VALID_MASK)
         | LSC_DEC_FIELD(fresh, LSC_DEC_ENTRY_FRESH_SHIFT, LSC_DEC_ENTRY_FRESH_MASK)
         | LSC_DEC_FIELD(bnd, LSC_DEC_ENTRY_BND_SHIFT, LSC_DEC_ENTRY_BND_MASK)
         | LSC_DEC_FIELD(seam, LSC_DEC_ENTRY_SEAM_SHIFT, LSC_DEC_ENTRY_SEAM_MASK)
         | LSC_DEC_FIELD(bnd_label, LSC_DEC_ENTRY_BND_LABEL_SHIFT, LSC_DEC_ENTRY_BND_LABEL_MASK);
}

/* One neighbor in half n of GRAPH_DATA1 or GRAPH_DATA2 */
static inline uint32_t lsc_dec_neighbor(uint32_t n, uint32_t slot, uint32_t label)
{
    return LSC_DEC_FIELD(slot, LSC_DEC_NEIGHBOR_SLOT_SHIFT(n), LSC_DEC_NEIGHBOR_SLOT_MASK(n))
         | LSC_DEC_NEIGHBOR_PRESENT_MASK(n)
         | LSC_DEC_FIELD(label, LSC_DEC_NEIGHBOR_LABEL_SHIFT(n), LSC_DEC_NEIGHBOR_LABEL_MASK(n));
}

static inline uint32_t lsc_dec_ctrl(uint32_t commit_layers, uint32_t buffer_layers)
{
    return LSC_DEC_FIELD(commit_layers, LSC_DEC_CTRL_C_SHIFT, LSC_DEC_CTRL_C_MASK)
         | LSC_DEC_FIELD(buffer_layers, LSC_DEC_CTRL_B_SHIFT, LSC_DEC_CTRL_B_MASK);
}

static inline uint32_t lsc_dec_graph_swap(uint32_t bank, uint32_t round)
{
    return LSC_DEC_FIELD(round, LSC_DEC_GRAPH_SWAP_ROUND_SHIFT, LSC_DEC_GRAPH_SWAP_ROUND_MASK)
         | LSC_DEC_FIELD(bank, LSC_DEC_GRAPH_SWAP_BANK_SHIFT, LSC_DEC_GRAPH_SWAP_BANK_MASK);
}

static inline uint32_t lsc_dec_op_data(uint32_t seam, uint32_t opens)
{
    return LSC_DEC_FIELD(seam, LSC_DEC_OP_DATA_SEAM_SHIFT, LSC_DEC_OP_DATA_SEAM_MASK)
         | LSC_DEC_FIELD(opens, LSC_DEC_OP_DATA_OPENS_SHIFT, LSC_DEC_OP_DATA_OPENS_MASK);
}

#endif /* LSC_DEC_REGS_H */
