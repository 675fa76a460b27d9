// Scheduler internal types

package lsc_sched_pkg;
  import lsc_pkg::*;

  // Idle instruction round count
  localparam int unsigned CountW = 16;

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

  // Decoded instruction as kept in the queue
  typedef struct packed {
    opcode_e           opcode;
    patch_t            patch_a;
    patch_t            patch_b;
    ctx_t              ctx;
    op_id_t            op_id;
    patch_t            target;
    pauli_t            pauli;
    logic              basis_x;
    logic [CountW-1:0] count;
    logic              cond_pauli;
    cond_idx_t         cond_idx;
  } queued_t;

  // Head register of one patch queue
  typedef struct packed {
    logic    valid;
    qidx_t   entry;
    queued_t instr;
  } head_t;

  function automatic logic two_patch(opcode_e opcode);
    return opcode == OpMergeZz || opcode == OpMergeXx || opcode == OpSplit;
  endfunction

endpackage
