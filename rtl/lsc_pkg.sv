// Ferrite-LSC shared definitions

package lsc_pkg;

  // Tile sizes
  localparam int unsigned NumPatches = 8;
  localparam int unsigned NumSlots = 1024;
  localparam int unsigned WordBits = 16;
  localparam int unsigned NumWords = NumSlots / WordBits;
  localparam int unsigned NumCtx = 4;
  localparam int unsigned NumLanes = 4;
  localparam int unsigned QueueDepth = 64;
  localparam int unsigned CommitEntries = 16;
  localparam int unsigned CondEntries = 16;
  localparam int unsigned NumOpIds = 256;
  localparam int unsigned LogDepth = 32;
  localparam int unsigned NumBanks = 3;

  // Round cadence
  localparam int unsigned RoundCycles = 64;
  localparam int unsigned MaskBeats = 16;
  localparam int unsigned MaskFrameBeats = MaskBeats + 1;
  localparam int unsigned MaskLastPhase = 47;
  localparam int unsigned EventFrameBeats = MaskBeats + 2;
  localparam int unsigned DeadlineMin = 1;
  localparam int unsigned DeadlineMax = 60;
  localparam int unsigned DeadlineReset = 48;
  localparam int unsigned DrainCycles = 3;
  localparam int unsigned LinkTimeoutMin = 8;
  localparam int unsigned LinkTimeoutReset = 16;
  localparam int unsigned DistanceMin = 3;
  localparam int unsigned RecordTimeoutW = 12;
  localparam int unsigned RecordTimeoutMin = 1;
  localparam int unsigned RecordTimeoutReset = 256;
  localparam int unsigned ClearOwedBit = 31;

  // Widths
  localparam int unsigned PatchW = $clog2(NumPatches);
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned WordW = $clog2(NumWords);
  localparam int unsigned CtxW = $clog2(NumCtx);
  localparam int unsigned QueueW = $clog2(QueueDepth);
  localparam int unsigned EntryW = $clog2(CommitEntries);
  localparam int unsigned CondW = $clog2(CondEntries);
  localparam int unsigned OpIdW = 8;
  localparam int unsigned RoundW = 16;
  localparam int unsigned PhaseW = 6;
  localparam int unsigned BankW = 2;
  localparam int unsigned DistW = 4;
  localparam int unsigned TagW = 8;
  localparam int unsigned SessionW = 8;
  localparam int unsigned GateW = 4;
  localparam int unsigned ActionW = 4;
  localparam int unsigned XformW = 4;

  typedef logic [PatchW-1:0] patch_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [WordW-1:0] word_idx_t;
  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [QueueW-1:0] qidx_t;
  typedef logic [EntryW-1:0] entry_t;
  typedef logic [CondW-1:0] cond_idx_t;
  typedef logic [OpIdW-1:0] op_id_t;
  typedef logic [RoundW-1:0] round_t;
  typedef logic [PhaseW-1:0] phase_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [DistW-1:0] dist_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [SessionW-1:0] session_t;
  typedef logic [GateW-1:0] gate_t;
  typedef logic [ActionW-1:0] action_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [RecordTimeoutW-1:0] timeout_t;
  typedef logic [NumWords-1:0] word_vec_t;

  // Pauli as {x, z}
  typedef logic [1:0] pauli_t;
  localparam pauli_t PauliI = 2'b00;

  // Clifford frame transform, a 2x2 matrix over GF(2)
  // bit 0: image of X has x, bit 1: image of X has z,
  // bit 2: image of Z has x, bit 3: image of Z has z
  typedef logic [XformW-1:0] xform_t;
  localparam xform_t XformIdentity = 4'b1001;
  localparam xform_t XformH = 4'b0110;
  localparam xform_t XformS = 4'b1011;

  // Instruction opcodes
  typedef enum logic [3:0] {
    OpIdle    = 4'd0,
    OpMergeZz = 4'd1,
    OpMergeXx = 4'd2,
    OpSplit   = 4'd3,
    OpMeasure = 4'd4,
    OpRotate  = 4'd5,
    OpCond    = 4'd6
  } opcode_e;

  // Cross-instance role of a merge or split
  typedef enum logic [1:0] {
    RoleLocal   = 2'd0,
    RoleOwner   = 2'd1,
    RolePartner = 2'd2
  } role_e;

  // Conditions over the awaited outcomes o0 and o1
  typedef enum logic [2:0] {
    CondIfOne  = 3'd0,
    CondIfZero = 3'd1,
    CondIfXor  = 3'd2,
    CondIfXnor = 3'd3,
    CondIfAnd  = 3'd4,
    CondIfOr   = 3'd5,
    CondAlways = 3'd6
  } cond_e;

  // Gate codes on the issue port
  localparam gate_t GateS = 4'd1;
  localparam gate_t GateSdg = 4'd2;

  // Action codes in the mask frame header
  typedef enum logic [ActionW-1:0] {
    ActOff      = 4'd0,
    ActIdle     = 4'd1,
    ActMergeZz  = 4'd2,
    ActMergeXx  = 4'd3,
    ActSplit    = 4'd4,
    ActMeasureZ = 4'd5,
    ActMeasureX = 4'd6,
    ActRotate   = 4'd7
  } action_e;

  // Instruction word fields
  localparam int unsigned InstrOpLsb = 60;
  localparam int unsigned InstrPatchALsb = 57;
  localparam int unsigned InstrPatchBLsb = 54;
  localparam int unsigned InstrCtxLsb = 52;
  localparam int unsigned InstrOpIdLsb = 44;
  localparam int unsigned InstrTargetLsb = 41;
  localparam int unsigned InstrPauliLsb = 39;
  localparam int unsigned InstrRoleLsb = 37;
  localparam int unsigned InstrLinkWestBit = 36;
  localparam int unsigned InstrLinkTagLsb = 34;
  localparam int unsigned InstrBasisXBit = 33;
  localparam int unsigned InstrCountLsb = 0;
  localparam int unsigned InstrCondCodeLsb = 33;
  localparam int unsigned InstrCondPauliBit = 32;
  localparam int unsigned InstrCondGateLsb = 28;

  typedef struct packed {
    opcode_e opcode;
    patch_t  patch_a;
    patch_t  patch_b;
    ctx_t    ctx;
    op_id_t  op_id;
    patch_t  target;
    pauli_t  pauli;
    role_e   role;
    logic    link_west;
    logic [1:0] link_tag;
    logic [33:0] rest;
  } instr_ops_t;

  typedef struct packed {
    opcode_e opcode;
    patch_t  patch_a;
    logic [2:0] pad_b;
    logic [1:0] pad_ctx;
    op_id_t  id0;
    op_id_t  id1;
    cond_e   code;
    logic    is_pauli;
    gate_t   gate;
    logic [19:0] pad;
    tag_t    tag;
  } instr_cond_t;

  typedef logic [63:0] instr_t;

  // Push refusal reasons
  typedef enum logic [2:0] {
    RefuseNone      = 3'd0,
    RefuseQueueFull = 3'd1,
    RefuseCondFull  = 3'd2,
    RefuseIdBusy    = 3'd3,
    RefuseIdUnknown = 3'd4,
    RefuseBadField  = 3'd5,
    RefuseSequence  = 3'd6,
    RefuseNotBuilt  = 3'd7
  } refuse_e;

  // Readout lane beat
  localparam int unsigned LaneTagLsb = 24;
  localparam int unsigned LaneWordLsb = 16;

  // Correction record
  localparam int unsigned RecIdLsb = 0;
  localparam int unsigned RecFinalBit = 8;
  localparam int unsigned RecTimeBit = 9;
  localparam int unsigned RecFrameXBit = 10;
  localparam int unsigned RecFrameZBit = 11;
  localparam int unsigned RecNotDecodedBit = 12;
  localparam int unsigned RecSessionLsb = 16;

  // Event frame header
  localparam int unsigned EvLostBit = 16;
  localparam int unsigned EvErasedBit = 17;
  localparam int unsigned EvParityLsb = 20;
  localparam int unsigned EvOpIdLsb = 24;
  localparam int unsigned EvSessionLsb = 56;

  // Issue beat
  localparam int unsigned IssueUnreliableBit = 16;

  // Neighbor links, index 0 east and 1 west
  localparam int unsigned NumLinks = 2;
  localparam int unsigned NumLinkTags = 4;
  localparam int unsigned LinkTagW = $clog2(NumLinkTags);
  localparam int unsigned LinkQueueDepth = 4;
  localparam int unsigned LinkQuietCycles = 16;
  localparam int unsigned LinkEast = 0;
  localparam int unsigned LinkWest = 1;
  // Link errors that the parity unit finds in a cycle: one per report beat,
  // so one per link, and one per owner context that times out
  localparam int unsigned ParityLinkErrW = $clog2(NumLinks + NumCtx + 1);

  typedef logic [ParityLinkErrW-1:0] link_err_t;

  // Link beat fields
  localparam int unsigned LinkControlBit = 31;
  localparam int unsigned LinkKindLsb = 28;
  localparam int unsigned LinkCtlTagLsb = 26;
  localparam int unsigned LinkEpochBit = 25;
  localparam int unsigned LinkValueLsb = 0;
  localparam int unsigned LinkReportW = 6;

  typedef logic [LinkTagW-1:0] link_tag_t;

  typedef enum logic [2:0] {
    LinkReady   = 3'd0,
    LinkGo      = 3'd1,
    LinkSplitGo = 3'd2,
    LinkHello   = 3'd3
  } link_kind_e;

  // Control beat without its tag, which is given by position
  typedef struct packed {
    link_kind_e kind;
    logic       epoch;
    dist_t      value;
  } link_ctl_t;

  // Report field of one tag, bit 0 first on the link
  typedef struct packed {
    logic erased;
    logic parity;
    logic partial;
    logic split;
    logic epoch;
    logic valid;
  } link_report_t;

  // Cross-instance role of a context in one round
  typedef struct packed {
    role_e     role;
    logic      link_west;
    link_tag_t tag;
    logic      epoch;
    logic      split_round;
  } ctx_link_t;

  // Error causes, also the interrupt bit order
  typedef enum int unsigned {
    CauseLateRound   = 0,
    CauseMapConflict = 1,
    CauseQueue       = 2,
    CauseLogOverflow = 3,
    CauseDecoder     = 4,
    CauseLink        = 5,
    CauseSync        = 6
  } cause_e;
  localparam int unsigned NumCauses = 7;

  // Per-context plan of one round, fixed at its phase-0 decision
  typedef struct packed {
    logic   active;
    logic   entry_valid;
    entry_t entry;
    op_id_t op_id;
    logic   parity_round;
    logic   last_round;
  } ctx_plan_t;

  // Boundary map entry
  typedef struct packed {
    logic valid;
    ctx_t ctx;
  } map_entry_t;

  // Outcome table row
  typedef struct packed {
    logic owed;
    logic in_flight;
    logic committed;
    logic outcome;
    logic unreliable;
  } otab_row_t;

  // Patch table row
  typedef struct packed {
    slot_t          base;
    logic [SlotW:0] count;
    dist_t          distance;
    logic           enable;
  } patch_cfg_t;

  // Commit broadcast
  typedef struct packed {
    op_id_t op_id;
    logic   outcome;
    logic   unreliable;
    round_t round;
  } commit_t;

  // Frame update in the basis of a recorded transform
  typedef struct packed {
    patch_t patch;
    pauli_t pauli;
    xform_t xform;
  } frame_upd_t;

  // Pauli p = (x, z) as a row vector times the transform matrix
  function automatic pauli_t pauli_apply(pauli_t p, xform_t m);
    logic x;
    logic z;
    x = (p[1] & m[0]) ^ (p[0] & m[2]);
    z = (p[1] & m[1]) ^ (p[0] & m[3]);
    return {x, z};
  endfunction

  // Product a then b
  function automatic xform_t xform_mul(xform_t a, xform_t b);
    pauli_t x_img;
    pauli_t z_img;
    x_img = pauli_apply({a[0], a[1]}, b);
    z_img = pauli_apply({a[2], a[3]}, b);
    return {z_img[0], z_img[1], x_img[0], x_img[1]};
  endfunction

  // Inverse in GL(2,2): swap the diagonal
  function automatic xform_t xform_inv(xform_t m);
    return {m[0], m[2], m[1], m[3]};
  endfunction

  // Move an update taken under transform from to the transform now
  function automatic pauli_t pauli_adjust(pauli_t p, xform_t from, xform_t now);
    return pauli_apply(pauli_apply(p, xform_inv(from)), now);
  endfunction

endpackage
