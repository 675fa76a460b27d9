/* Register header values for the testbench */

#include <stdint.h>
#include <stdio.h>

#include "../../sw/lsc_regs.h"

/* Verilator builds this file as C++, so keep the exported names unmangled */
#ifdef __cplusplus
extern "C" {
#endif

struct header_register {
    const char *name;
    uint32_t offset;
    uint32_t reset;
};

struct header_field {
    const char *reg;
    const char *name;
    uint32_t shift;
    uint32_t mask;
};

struct header_constant {
    const char *name;
    uint32_t value;
};

static const struct header_register fixed_registers[] = {
    {"ID", LSC_ID, LSC_ID_VALUE},
    {"CTRL", LSC_CTRL, LSC_CTRL_RESET},
    {"START_ROUND", LSC_START_ROUND, LSC_START_ROUND_RESET},
    {"DEADLINE", LSC_DEADLINE, LSC_DEADLINE_RESET},
    {"LINK_TIMEOUT", LSC_LINK_TIMEOUT, LSC_LINK_TIMEOUT_RESET},
    {"STATUS", LSC_STATUS, LSC_STATUS_RESET},
    {"INSTR_LO", LSC_INSTR_LO, LSC_INSTR_LO_RESET},
    {"INSTR_HI", LSC_INSTR_HI, LSC_INSTR_HI_RESET},
    {"QUEUE", LSC_QUEUE, LSC_QUEUE_RESET},
    {"MAP_CTRL", LSC_MAP_CTRL, LSC_MAP_CTRL_RESET},
    {"FRAME", LSC_FRAME, LSC_FRAME_RESET},
    {"XFORM", LSC_XFORM, LSC_XFORM_RESET},
    {"LOG_DATA", LSC_LOG_DATA, LSC_LOG_DATA_RESET},
    {"LOG_STATUS", LSC_LOG_STATUS, LSC_LOG_STATUS_RESET},
    {"IRQ_STATUS", LSC_IRQ_STATUS, LSC_IRQ_STATUS_RESET},
    {"IRQ_ENABLE", LSC_IRQ_ENABLE, LSC_IRQ_ENABLE_RESET},
    {"CNT_MASK_LATE", LSC_CNT_MASK_LATE, LSC_COUNTER_RESET},
    {"CNT_BEAT_LATE", LSC_CNT_BEAT_LATE, LSC_COUNTER_RESET},
    {"CNT_BEAT_DUP", LSC_CNT_BEAT_DUP, LSC_COUNTER_RESET},
    {"CNT_BEAT_TAG", LSC_CNT_BEAT_TAG, LSC_COUNTER_RESET},
    {"CNT_ROUND_LOST", LSC_CNT_ROUND_LOST, LSC_COUNTER_RESET},
    {"CNT_DECODER_ERR", LSC_CNT_DECODER_ERR, LSC_COUNTER_RESET},
    {"CNT_SYNC_ERR", LSC_CNT_SYNC_ERR, LSC_COUNTER_RESET},
    {"CNT_PUSH_REFUSED", LSC_CNT_PUSH_REFUSED, LSC_COUNTER_RESET},
    {"CNT_MAP_CONFLICT", LSC_CNT_MAP_CONFLICT, LSC_COUNTER_RESET},
    {"CNT_LINK_ERR", LSC_CNT_LINK_ERR, LSC_COUNTER_RESET},
    {"CNT_RECORD_TIMEOUT", LSC_CNT_RECORD_TIMEOUT, LSC_COUNTER_RESET},
    {"RECORD_TIMEOUT", LSC_RECORD_TIMEOUT, LSC_RECORD_TIMEOUT_RESET},
};

#define FIXED_REGISTERS (int)(sizeof fixed_registers / sizeof fixed_registers[0])
#define ALL_REGISTERS                                                              \
    (FIXED_REGISTERS + 2 * (int)LSC_NUM_PATCHES + (int)LSC_NUM_OP_IDS +            \
     (int)LSC_NUM_MAP_WORDS)

static const struct header_field fixed_fields[] = {
    {"CTRL", "RUN", LSC_CTRL_RUN_SHIFT, LSC_CTRL_RUN_MASK},
    {"CTRL", "SYNC_EN", LSC_CTRL_SYNC_EN_SHIFT, LSC_CTRL_SYNC_EN_MASK},
    {"CTRL", "SESSION", LSC_CTRL_SESSION_SHIFT, LSC_CTRL_SESSION_MASK},
    {"START_ROUND", "ROUND", LSC_START_ROUND_SHIFT, LSC_START_ROUND_MASK},
    {"DEADLINE", "D", LSC_DEADLINE_D_SHIFT, LSC_DEADLINE_D_MASK},
    {"LINK_TIMEOUT", "CYCLES", LSC_LINK_TIMEOUT_SHIFT, LSC_LINK_TIMEOUT_MASK},
    {"STATUS", "ROUND", LSC_STATUS_ROUND_SHIFT, LSC_STATUS_ROUND_MASK},
    {"STATUS", "PHASE", LSC_STATUS_PHASE_SHIFT, LSC_STATUS_PHASE_MASK},
    {"STATUS", "RUNNING", LSC_STATUS_RUNNING_SHIFT, LSC_STATUS_RUNNING_MASK},
    {"STATUS", "SWAP", LSC_STATUS_SWAP_SHIFT, LSC_STATUS_SWAP_MASK},
    {"QUEUE", "LEVEL", LSC_QUEUE_LEVEL_SHIFT, LSC_QUEUE_LEVEL_MASK},
    {"QUEUE", "COND", LSC_QUEUE_COND_SHIFT, LSC_QUEUE_COND_MASK},
    {"QUEUE", "REFUSE", LSC_QUEUE_REFUSE_SHIFT, LSC_QUEUE_REFUSE_MASK},
    {"MAP_CTRL", "SWAP", LSC_MAP_CTRL_SWAP_SHIFT, LSC_MAP_CTRL_SWAP_MASK},
    {"MAP_CTRL", "CONFLICT", LSC_MAP_CTRL_CONFLICT_SHIFT, LSC_MAP_CTRL_CONFLICT_MASK},
    {"FRAME", "X0", LSC_FRAME_X_SHIFT(0), LSC_FRAME_X_MASK(0)},
    {"FRAME", "X1", LSC_FRAME_X_SHIFT(1), LSC_FRAME_X_MASK(1)},
    {"FRAME", "X2", LSC_FRAME_X_SHIFT(2), LSC_FRAME_X_MASK(2)},
    {"FRAME", "X3", LSC_FRAME_X_SHIFT(3), LSC_FRAME_X_MASK(3)},
    {"FRAME", "X4", LSC_FRAME_X_SHIFT(4), LSC_FRAME_X_MASK(4)},
    {"FRAME", "X5", LSC_FRAME_X_SHIFT(5), LSC_FRAME_X_MASK(5)},
    {"FRAME", "X6", LSC_FRAME_X_SHIFT(6), LSC_FRAME_X_MASK(6)},
    {"FRAME", "X7", LSC_FRAME_X_SHIFT(7), LSC_FRAME_X_MASK(7)},
    {"FRAME", "Z0", LSC_FRAME_Z_SHIFT(0), LSC_FRAME_Z_MASK(0)},
    {"FRAME", "Z1", LSC_FRAME_Z_SHIFT(1), LSC_FRAME_Z_MASK(1)},
    {"FRAME", "Z2", LSC_FRAME_Z_SHIFT(2), LSC_FRAME_Z_MASK(2)},
    {"FRAME", "Z3", LSC_FRAME_Z_SHIFT(3), LSC_FRAME_Z_MASK(3)},
    {"FRAME", "Z4", LSC_FRAME_Z_SHIFT(4), LSC_FRAME_Z_MASK(4)},
    {"FRAME", "Z5", LSC_FRAME_Z_SHIFT(5), LSC_FRAME_Z_MASK(5)},
    {"FRAME", "Z6", LSC_FRAME_Z_SHIFT(6), LSC_FRAME_Z_MASK(6)},
    {"FRAME", "Z7", LSC_FRAME_Z_SHIFT(7), LSC_FRAME_Z_MASK(7)},
    {"XFORM", "T0", LSC_XFORM_SHIFT(0), LSC_XFORM_MASK(0)},
    {"XFORM", "T1", LSC_XFORM_SHIFT(1), LSC_XFORM_MASK(1)},
    {"XFORM", "T2", LSC_XFORM_SHIFT(2), LSC_XFORM_MASK(2)},
    {"XFORM", "T3", LSC_XFORM_SHIFT(3), LSC_XFORM_MASK(3)},
    {"XFORM", "T4", LSC_XFORM_SHIFT(4), LSC_XFORM_MASK(4)},
    {"XFORM", "T5", LSC_XFORM_SHIFT(5), LSC_XFORM_MASK(5)},
    {"XFORM", "T6", LSC_XFORM_SHIFT(6), LSC_XFORM_MASK(6)},
    {"XFORM", "T7", LSC_XFORM_SHIFT(7), LSC_XFORM_MASK(7)},
    {"LOG_DATA", "ID", LSC_LOG_DATA_ID_SHIFT, LSC_LOG_DATA_ID_MASK},
    {"LOG_DATA", "OUTCOME", LSC_LOG_DATA_OUTCOME_SHIFT, LSC_LOG_DATA_OUTCOME_MASK},
    {"LOG_DATA", "UNRELIABLE", LSC_LOG_DATA_UNRELIABLE_SHIFT, LSC_LOG_DATA_UNRELIABLE_MASK},
    {"LOG_DATA", "VALID", LSC_LOG_DATA_VALID_SHIFT, LSC_LOG_DATA_VALID_MASK},
    {"LOG_DATA", "ROUND", LSC_LOG_DATA_ROUND_SHIFT, LSC_LOG_DATA_ROUND_MASK},
    {"LOG_STATUS", "LEVEL", LSC_LOG_STATUS_LEVEL_SHIFT, LSC_LOG_STATUS_LEVEL_MASK},
    {"LOG_STATUS", "EMPTY", LSC_LOG_STATUS_EMPTY_SHIFT, LSC_LOG_STATUS_EMPTY_MASK},
    {"LOG_STATUS", "OVERFLOW", LSC_LOG_STATUS_OVERFLOW_SHIFT, LSC_LOG_STATUS_OVERFLOW_MASK},
    {"IRQ_STATUS", "LATE_ROUND", LSC_IRQ_LATE_ROUND_SHIFT, LSC_IRQ_LATE_ROUND},
    {"IRQ_STATUS", "MAP_CONFLICT", LSC_IRQ_MAP_CONFLICT_SHIFT, LSC_IRQ_MAP_CONFLICT},
    {"IRQ_STATUS", "QUEUE", LSC_IRQ_QUEUE_SHIFT, LSC_IRQ_QUEUE},
    {"IRQ_STATUS", "LOG_OVERFLOW", LSC_IRQ_LOG_OVERFLOW_SHIFT, LSC_IRQ_LOG_OVERFLOW},
    {"IRQ_STATUS", "DECODER", LSC_IRQ_DECODER_SHIFT, LSC_IRQ_DECODER},
    {"IRQ_STATUS", "LINK", LSC_IRQ_LINK_SHIFT, LSC_IRQ_LINK},
    {"IRQ_STATUS", "SYNC", LSC_IRQ_SYNC_SHIFT, LSC_IRQ_SYNC},
    {"IRQ_ENABLE", "LATE_ROUND", LSC_IRQ_LATE_ROUND_SHIFT, LSC_IRQ_LATE_ROUND},
    {"IRQ_ENABLE", "MAP_CONFLICT", LSC_IRQ_MAP_CONFLICT_SHIFT, LSC_IRQ_MAP_CONFLICT},
    {"IRQ_ENABLE", "QUEUE", LSC_IRQ_QUEUE_SHIFT, LSC_IRQ_QUEUE},
    {"IRQ_ENABLE", "LOG_OVERFLOW", LSC_IRQ_LOG_OVERFLOW_SHIFT, LSC_IRQ_LOG_OVERFLOW},
    {"IRQ_ENABLE", "DECODER", LSC_IRQ_DECODER_SHIFT, LSC_IRQ_DECODER},
    {"IRQ_ENABLE", "LINK", LSC_IRQ_LINK_SHIFT, LSC_IRQ_LINK},
    {"IRQ_ENABLE", "SYNC", LSC_IRQ_SYNC_SHIFT, LSC_IRQ_SYNC},
    {"CNT_MASK_LATE", "COUNT", LSC_COUNTER_SHIFT, LSC_COUNTER_MASK},
    {"CNT_BEAT_LATE", "COUNT", LSC_COUNTER_SHIFT, LSC_COUNTER_MASK},
    {"CNT_BEAT_DUP", "COUNT", LSC_COUNTER_SHIFT, LSC_COUNTER_MASK},
    {"CNT_BEAT_TAG", "COUNT", LSC_COUNTER_SHIFT, LSC_COUNTER_MASK},
    {"CNT_ROUND_LOST", "COUNT", LSC_COUNTER_SHIFT, LSC_COUNTER_MASK},
    {"CNT_DECODER_ERR", "COUNT", LSC_COUNTER_SHIFT, LSC_COUNTER_MASK},
    {"CNT_SYNC_ERR", "COUNT", LSC_COUNTER_SHIFT, LSC_COUNTER_MASK},
    {"CNT_PUSH_REFUSED", "COUNT", LSC_COUNTER_SHIFT, LSC_COUNTER_MASK},
    {"CNT_MAP_CONFLICT", "COUNT", LSC_COUNTER_SHIFT, LSC_COUNTER_MASK},
    {"CNT_LINK_ERR", "COUNT", LSC_COUNTER_SHIFT, LSC_COUNTER_MASK},
    {"CNT_RECORD_TIMEOUT", "COUNT", LSC_COUNTER_SHIFT, LSC_COUNTER_MASK},
    {"RECORD_TIMEOUT", "ROUNDS", LSC_RECORD_TIMEOUT_SHIFT, LSC_RECORD_TIMEOUT_MASK},
    {"RECORD_TIMEOUT", "CLEAR_OWED", LSC_RECORD_TIMEOUT_CLEAR_OWED_SHIFT,
     LSC_RECORD_TIMEOUT_CLEAR_OWED_MASK},
};

#define FIXED_FIELDS (int)(sizeof fixed_fields / sizeof fixed_fields[0])
#define PATCH_FIELDS 4
#define OUTCOME_FIELDS 5
#define MAP_FIELDS 16
#define ALL_FIELDS                                                                   \
    (FIXED_FIELDS + PATCH_FIELDS * (int)LSC_NUM_PATCHES +                            \
     OUTCOME_FIELDS * (int)LSC_NUM_OP_IDS + MAP_FIELDS * (int)LSC_NUM_MAP_WORDS)

static const struct header_constant constants[] = {
    {"NUM_PATCHES", LSC_NUM_PATCHES},
    {"NUM_SLOTS", LSC_NUM_SLOTS},
    {"NUM_CONTEXTS", LSC_NUM_CONTEXTS},
    {"NUM_OP_IDS", LSC_NUM_OP_IDS},
    {"NUM_MAP_WORDS", LSC_NUM_MAP_WORDS},
    {"QUEUE_DEPTH", LSC_QUEUE_DEPTH},
    {"COND_DEPTH", LSC_COND_DEPTH},
    {"LOG_DEPTH", LSC_LOG_DEPTH},
    {"DEADLINE_MIN", LSC_DEADLINE_MIN},
    {"DEADLINE_MAX", LSC_DEADLINE_MAX},
    {"LINK_TIMEOUT_MIN", LSC_LINK_TIMEOUT_MIN},
    {"RECORD_TIMEOUT_MIN", LSC_RECORD_TIMEOUT_MIN},
    {"RECORD_TIMEOUT_MAX", LSC_RECORD_TIMEOUT_MAX},
    {"DISTANCE_MIN", LSC_DISTANCE_MIN},
    {"DISTANCE_MAX", LSC_DISTANCE_MAX},
    {"COUNTER_MAX", LSC_COUNTER_MAX},
    {"XFORM_IDENTITY", LSC_XFORM_IDENTITY},
    {"XFORM_H", LSC_XFORM_H},
    {"XFORM_S", LSC_XFORM_S},
    {"REFUSE_NONE", LSC_REFUSE_NONE},
    {"REFUSE_QUEUE_FULL", LSC_REFUSE_QUEUE_FULL},
    {"REFUSE_COND_FULL", LSC_REFUSE_COND_FULL},
    {"REFUSE_ID_BUSY", LSC_REFUSE_ID_BUSY},
    {"REFUSE_ID_UNKNOWN", LSC_REFUSE_ID_UNKNOWN},
    {"REFUSE_BAD_FIELD", LSC_REFUSE_BAD_FIELD},
    {"REFUSE_SEQUENCE", LSC_REFUSE_SEQUENCE},
    {"REFUSE_NOT_BUILT", LSC_REFUSE_NOT_BUILT},
    {"IRQ_ALL", LSC_IRQ_ALL},
    {"OP_IDLE", LSC_OP_IDLE},
    {"OP_MERGE_ZZ", LSC_OP_MERGE_ZZ},
    {"OP_MERGE_XX", LSC_OP_MERGE_XX},
    {"OP_SPLIT", LSC_OP_SPLIT},
    {"OP_MEASURE", LSC_OP_MEASURE},
    {"OP_ROTATE", LSC_OP_ROTATE},
    {"OP_COND", LSC_OP_COND},
    {"PAULI_I", LSC_PAULI_I},
    {"PAULI_Z", LSC_PAULI_Z},
    {"PAULI_X", LSC_PAULI_X},
    {"PAULI_Y", LSC_PAULI_Y},
    {"ROLE_LOCAL", LSC_ROLE_LOCAL},
    {"ROLE_OWNER", LSC_ROLE_OWNER},
    {"ROLE_PARTNER", LSC_ROLE_PARTNER},
    {"LINK_EAST", LSC_LINK_EAST},
    {"LINK_WEST", LSC_LINK_WEST},
    {"BASIS_Z", LSC_BASIS_Z},
    {"BASIS_X", LSC_BASIS_X},
    {"COND_IF_ONE", LSC_COND_IF_ONE},
    {"COND_IF_ZERO", LSC_COND_IF_ZERO},
    {"COND_IF_XOR", LSC_COND_IF_XOR},
    {"COND_IF_XNOR", LSC_COND_IF_XNOR},
    {"COND_IF_AND", LSC_COND_IF_AND},
    {"COND_IF_OR", LSC_COND_IF_OR},
    {"COND_ALWAYS", LSC_COND_ALWAYS},
    {"COND_KIND_GATE", LSC_COND_KIND_GATE},
    {"COND_KIND_PAULI", LSC_COND_KIND_PAULI},
    {"GATE_S", LSC_GATE_S},
    {"GATE_SDG", LSC_GATE_SDG},
};

#define CONSTANTS (int)(sizeof constants / sizeof constants[0])

static char name_buffer[64];

/* Registers */

int regs_header_register_count(void)
{
    return ALL_REGISTERS;
}

/* Describe register number index; arrays follow the fixed registers */
const char *regs_header_register(int index, unsigned int *offset, unsigned int *reset)
{
    int rest = index - FIXED_REGISTERS;

    if (index < 0 || index >= ALL_REGISTERS) {
        *offset = 0;
        *reset = 0;
        return "";
    }
    if (rest < 0) {
        *offset = fixed_registers[index].offset;
        *reset = fixed_registers[index].reset;
        return fixed_registers[index].name;
    }
    if (rest < 2 * (int)LSC_NUM_PATCHES) {
        int patch = rest / 2;
        if (rest % 2 == 0) {
            *offset = LSC_PATCH_RANGE(patch);
            *reset = LSC_PATCH_RANGE_RESET;
            snprintf(name_buffer, sizeof name_buffer, "PATCH_RANGE[%d]", patch);
        } else {
            *offset = LSC_PATCH_CFG(patch);
            *reset = LSC_PATCH_CFG_RESET;
            snprintf(name_buffer, sizeof name_buffer, "PATCH_CFG[%d]", patch);
        }
        return name_buffer;
    }
    rest -= 2 * (int)LSC_NUM_PATCHES;
    if (rest < (int)LSC_NUM_OP_IDS) {
        *offset = LSC_OUTCOME(rest);
        *reset = LSC_OUTCOME_RESET;
        snprintf(name_buffer, sizeof name_buffer, "OUTCOME[%d]", rest);
        return name_buffer;
    }
    rest -= (int)LSC_NUM_OP_IDS;
    *offset = LSC_MAP(rest);
    *reset = LSC_MAP_RESET;
    snprintf(name_buffer, sizeof name_buffer, "MAP[%d]", rest);
    return name_buffer;
}

/* Fields */

int regs_header_field_count(void)
{
    return ALL_FIELDS;
}

/* Describe field number index as register, field name, shift and mask */
const char *regs_header_field(int index, unsigned int *offset, unsigned int *shift,
                              unsigned int *mask, const char **name)
{
    static const char *patch_names[PATCH_FIELDS] = {"BASE", "COUNT", "DISTANCE", "ENABLE"};
    static const char *outcome_names[OUTCOME_FIELDS] = {"IN_FLIGHT", "COMMITTED", "OUTCOME",
                                                        "UNRELIABLE", "OWED"};
    static char register_buffer[32];
    static char field_buffer[32];
    int rest = index - FIXED_FIELDS;

    if (index < 0 || index >= ALL_FIELDS) {
        *offset = 0;
        *shift = 0;
        *mask = 0;
        *name = "";
        return "";
    }

    if (rest < 0) {
        int r;
        for (r = 0; r < FIXED_REGISTERS; r++) {
            const char *a = fixed_registers[r].name;
            const char *b = fixed_fields[index].reg;
            while (*a && *a == *b) {
                a++;
                b++;
            }
            if (*a == *b) {
                *offset = fixed_registers[r].offset;
                break;
            }
        }
        *shift = fixed_fields[index].shift;
        *mask = fixed_fields[index].mask;
        *name = fixed_fields[index].name;
        return fixed_fields[index].reg;
    }

    if (rest < PATCH_FIELDS * (int)LSC_NUM_PATCHES) {
        int patch = rest / PATCH_FIELDS;
        int field = rest % PATCH_FIELDS;
        static const unsigned int shifts[PATCH_FIELDS] = {
            LSC_PATCH_RANGE_BASE_SHIFT, LSC_PATCH_RANGE_COUNT_SHIFT,
            LSC_PATCH_CFG_DISTANCE_SHIFT, LSC_PATCH_CFG_ENABLE_SHIFT};
        static const unsigned int masks[PATCH_FIELDS] = {
            LSC_PATCH_RANGE_BASE_MASK, LSC_PATCH_RANGE_COUNT_MASK,
            LSC_PATCH_CFG_DISTANCE_MASK, LSC_PATCH_CFG_ENABLE_MASK};
        *offset = field < 2 ? LSC_PATCH_RANGE(patch) : LSC_PATCH_CFG(patch);
        *shift = shifts[field];
        *mask = masks[field];
        *name = patch_names[field];
        snprintf(register_buffer, sizeof register_buffer, "%s[%d]",
                 field < 2 ? "PATCH_RANGE" : "PATCH_CFG", patch);
        return register_buffer;
    }
    rest -= PATCH_FIELDS * (int)LSC_NUM_PATCHES;

    if (rest < OUTCOME_FIELDS * (int)LSC_NUM_OP_IDS) {
        int id = rest / OUTCOME_FIELDS;
        int field = rest % OUTCOME_FIELDS;
        static const unsigned int shifts[OUTCOME_FIELDS] = {
            LSC_OUTCOME_IN_FLIGHT_SHIFT, LSC_OUTCOME_COMMITTED_SHIFT, LSC_OUTCOME_OUTCOME_SHIFT,
            LSC_OUTCOME_UNRELIABLE_SHIFT, LSC_OUTCOME_OWED_SHIFT};
        static const unsigned int masks[OUTCOME_FIELDS] = {
            LSC_OUTCOME_IN_FLIGHT_MASK, LSC_OUTCOME_COMMITTED_MASK, LSC_OUTCOME_OUTCOME_MASK,
            LSC_OUTCOME_UNRELIABLE_MASK, LSC_OUTCOME_OWED_MASK};
        *offset = LSC_OUTCOME(id);
        *shift = shifts[field];
        *mask = masks[field];
        *name = outcome_names[field];
        snprintf(register_buffer, sizeof register_buffer, "OUTCOME[%d]", id);
        return register_buffer;
    }
    rest -= OUTCOME_FIELDS * (int)LSC_NUM_OP_IDS;

    /* Map entries, context and valid of eight slots a word */
    {
        int word = rest / MAP_FIELDS;
        int slot = 8 * word + (rest % MAP_FIELDS) / 2;
        int valid = rest % 2;
        *offset = LSC_MAP(LSC_MAP_WORD(slot));
        if (valid) {
            *shift = LSC_MAP_SHIFT(slot) + LSC_MAP_ENTRY_VALID_SHIFT;
            *mask = LSC_MAP_ENTRY_VALID_MASK << LSC_MAP_SHIFT(slot);
        } else {
            *shift = LSC_MAP_SHIFT(slot) + LSC_MAP_ENTRY_CTX_SHIFT;
            *mask = LSC_MAP_ENTRY_CTX_MASK << LSC_MAP_SHIFT(slot);
        }
        snprintf(field_buffer, sizeof field_buffer, "%s%d", valid ? "VALID" : "CTX", slot % 8);
        *name = field_buffer;
        snprintf(register_buffer, sizeof register_buffer, "MAP[%d]", word);
        return register_buffer;
    }
}

/* Map entry of a slot as the header builds it */
unsigned int regs_header_map_entry(int slot, int ctx, unsigned int *offset)
{
    *offset = LSC_MAP(LSC_MAP_WORD(slot));
    return LSC_MAP_ENTRY(ctx) << LSC_MAP_SHIFT(slot);
}

/* Constants */

int regs_header_constant_count(void)
{
    return CONSTANTS;
}

const char *regs_header_constant(int index, unsigned int *value)
{
    if (index < 0 || index >= CONSTANTS) {
        *value = 0;
        return "";
    }
    *value = constants[index].value;
    return constants[index].name;
}

/* Instructions built by the header */

uint64_t regs_header_instr_merge(int op, int patch_a, int patch_b, int ctx, int id,
                                           int target, int pauli)
{
    return lsc_instr_merge(op, patch_a, patch_b, ctx, id, target, pauli);
}

uint64_t regs_header_instr_measure(int patch, int ctx, int id, int target, int pauli,
                                             int basis)
{
    return lsc_instr_measure(patch, ctx, id, target, pauli, basis);
}

uint64_t regs_header_instr_rotate(int patch)
{
    return lsc_instr_rotate(patch);
}

uint64_t regs_header_instr_idle(int patch, int rounds)
{
    return lsc_instr_idle(patch, rounds);
}

uint64_t regs_header_instr_cond(int patch, int id0, int id1, int cond, int kind,
                                          int gate, int tag)
{
    return lsc_instr_cond(patch, id0, id1, cond, kind, gate, tag);
}

/* Words written to INSTR_LO and INSTR_HI */
unsigned int regs_header_instr_word(uint64_t instr, int high)
{
    return high ? lsc_instr_hi(instr) : lsc_instr_lo(instr);
}

/* Instruction field positions */
int regs_header_instr_field(int index, unsigned int *shift, unsigned int *mask,
                            const char **name)
{
    static const struct header_field fields[] = {
        {"INSTR", "OP", LSC_INSTR_OP_SHIFT, LSC_INSTR_OP_MASK},
        {"INSTR", "PATCH_A", LSC_INSTR_PATCH_A_SHIFT, LSC_INSTR_PATCH_MASK},
        {"INSTR", "PATCH_B", LSC_INSTR_PATCH_B_SHIFT, LSC_INSTR_PATCH_MASK},
        {"INSTR", "CTX", LSC_INSTR_CTX_SHIFT, LSC_INSTR_CTX_MASK},
        {"INSTR", "OP_ID", LSC_INSTR_OP_ID_SHIFT, LSC_INSTR_OP_ID_MASK},
        {"INSTR", "TARGET", LSC_INSTR_TARGET_SHIFT, LSC_INSTR_TARGET_MASK},
        {"INSTR", "PAULI", LSC_INSTR_PAULI_SHIFT, LSC_INSTR_PAULI_MASK},
        {"INSTR", "ROLE", LSC_INSTR_ROLE_SHIFT, LSC_INSTR_ROLE_MASK},
        {"INSTR", "LINK", LSC_INSTR_LINK_SHIFT, LSC_INSTR_LINK_MASK},
        {"INSTR", "LINK_TAG", LSC_INSTR_LINK_TAG_SHIFT, LSC_INSTR_LINK_TAG_MASK},
        {"INSTR", "BASIS", LSC_INSTR_BASIS_SHIFT, LSC_INSTR_BASIS_MASK},
        {"INSTR", "COUNT", LSC_INSTR_COUNT_SHIFT, LSC_INSTR_COUNT_MASK},
        {"INSTR", "ID0", LSC_INSTR_ID0_SHIFT, LSC_INSTR_OP_ID_MASK},
        {"INSTR", "ID1", LSC_INSTR_ID1_SHIFT, LSC_INSTR_OP_ID_MASK},
        {"INSTR", "COND", LSC_INSTR_COND_SHIFT, LSC_INSTR_COND_MASK},
        {"INSTR", "KIND", LSC_INSTR_KIND_SHIFT, LSC_INSTR_KIND_MASK},
        {"INSTR", "GATE", LSC_INSTR_GATE_SHIFT, LSC_INSTR_GATE_MASK},
        {"INSTR", "TAG", LSC_INSTR_TAG_SHIFT, LSC_INSTR_TAG_MASK},
    };
    int count = (int)(sizeof fields / sizeof fields[0]);

    if (index < 0 || index >= count) {
        *shift = 0;
        *mask = 0;
        *name = "";
        return count;
    }
    *shift = fields[index].shift;
    *mask = fields[index].mask;
    *name = fields[index].name;
    return count;
}

#ifdef __cplusplus
}
#endif
