// Scheduler internal types

package lsc_sched_pkg;
  import lsc_pkg::*;

  // Idle instruction round count
  localparam int unsigned CountW = 16;

  // Push-order counters of the context-order rule, wide enough for a full queue
  localparam int unsigned OrderW = QueueW + 1;
  typedef logic [OrderW-1:0] order_t;

  // Order stamps in the aux field of a taker: the context counter that it
  // waits for, and the link tag counter of a cross-instance merge
  localparam int unsigned OrderCtxLsb = 0;
  localparam int unsigned OrderTagLsb = OrderW;

  // Link tags of both links, indexed by {link, tag}
  localparam int unsigned NumPairs = NumLinks * NumLinkTags;
  localparam int unsigned PairW = $clog2(NumPairs);
  typedef logic [PairW-1:0] pair_t;

  // Round state of one patch
  typedef enum logic [2:0] {
    PatchIdle    = 3'd0,
    PatchMerge   = 3'd1,
    PatchMerged  = 3'd2,
    PatchSplit   = 3'd3,
    PatchMeasure = 3'd4,
    PatchRotate  = 3'd5,
    PatchWait    = 3'd6,
    PatchHeld    = 3'd7
  } patch_state_e;

  // Round state of one context
  typedef enum logic [2:0] {
    CtxNone    = 3'd0,
    CtxMerge   = 3'd1,
    CtxMerged  = 3'd2,
    CtxSplit   = 3'd3,
    CtxMeasure = 3'd4
  } ctx_mode_e;

  // Step of the pairing on one link tag
  typedef enum logic [2:0] {
    PairIdle      = 3'd0,
    PairHeld      = 3'd1,
    PairGoDecoded = 3'd2,
    PairGoSent    = 3'd3,
    PairRunning   = 3'd4,
    PairSplitGo   = 3'd5,
    PairSplit     = 3'd6
  } pair_step_e;

  // Decoded instruction as kept in the queue. The aux field holds the round
  // count of an idle instruction and the order stamps of a merge or measure.
  typedef struct packed {
    opcode_e           opcode;
    patch_t            patch_a;
    patch_t            patch_b;
    ctx_t              ctx;
    op_id_t            op_id;
    patch_t            target;
    pauli_t            pauli;
    role_e             role;
    logic              link_west;
    link_tag_t         tag;
    logic              basis_x;
    logic [CountW-1:0] aux;
    logic              cond_pauli;
    cond_idx_t         cond_idx;
  } queued_t;

  // Head register of one patch queue
  typedef struct packed {
    logic    valid;
    qidx_t   entry;
    queued_t instr;
  } head_t;

  // Pairing on one link tag
  typedef struct packed {
    pair_step_e step;
    role_e      role;
    logic       broken;
    patch_t     patch;
    ctx_t       ctx;
    logic       merge_xx;
    logic       epoch;
    dist_t      length;
    op_id_t     merge_id;
    entry_t     merge_entry;
    op_id_t     split_id;
    entry_t     split_entry;
  } pairing_t;

  function automatic logic two_patch(opcode_e opcode);
    return opcode == OpMergeZz || opcode == OpMergeXx || opcode == OpSplit;
  endfunction

  function automatic logic is_cross(opcode_e opcode, role_e role);
    return two_patch(opcode) && role != RoleLocal;
  endfunction

  // Merges and measures take a context, splits use their merge's
  function automatic logic takes_ctx(opcode_e opcode);
    return opcode == OpMergeZz || opcode == OpMergeXx || opcode == OpMeasure;
  endfunction

  function automatic pair_t pair_of(logic link_west, link_tag_t tag);
    return {link_west, tag};
  endfunction

endpackage
