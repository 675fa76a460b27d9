// Testbench constants, encodings and helpers

package lsc_tb_pkg;

  // Sizes
  localparam int NumPatches = 8;
  localparam int NumSlots = 1024;
  localparam int NumWords = 64;
  localparam int NumContexts = 4;
  localparam int NumReadoutLanes = 4;
  localparam int NumEntries = 16;
  localparam int NumConds = 16;
  localparam int NumIds = 256;
  localparam int QueueDepth = 64;
  localparam int LogDepth = 32;
  localparam int RoundCycles = 64;
  localparam int MaskBeats = 17;
  localparam int EventBeats = 18;

  // Register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStartRound = 12'h008;
  localparam logic [11:0] RegDeadline = 12'h00C;
  localparam logic [11:0] RegLinkTimeout = 12'h010;
  localparam logic [11:0] RegStatus = 12'h014;
  localparam logic [11:0] RegInstrLo = 12'h018;
  localparam logic [11:0] RegInstrHi = 12'h01C;
  localparam logic [11:0] RegQueue = 12'h020;
  localparam logic [11:0] RegMapCtrl = 12'h024;
  localparam logic [11:0] RegFrame = 12'h028;
  localparam logic [11:0] RegXform = 12'h02C;
  localparam logic [11:0] RegLogData = 12'h030;
  localparam logic [11:0] RegLogStatus = 12'h034;
  localparam logic [11:0] RegIrqStatus = 12'h038;
  localparam logic [11:0] RegIrqEnable = 12'h03C;
  localparam logic [11:0] RegCntMaskLate = 12'h040;
  localparam logic [11:0] RegCntBeatLate = 12'h044;
  localparam logic [11:0] RegCntBeatDup = 12'h048;
  localparam logic [11:0] RegCntBeatTag = 12'h04C;
  localparam logic [11:0] RegCntRoundLost = 12'h050;
  localparam logic [11:0] RegCntDecoderErr = 12'h054;
  localparam logic [11:0] RegCntSyncErr = 12'h058;
  localparam logic [11:0] RegCntPushRefused = 12'h05C;
  localparam logic [11:0] RegCntMapConflict = 12'h060;
  localparam logic [11:0] RegCntLinkErr = 12'h064;
  localparam logic [11:0] RegCntRecordTimeout = 12'h068;
  localparam logic [11:0] RegRecordTimeout = 12'h06C;
  localparam logic [11:0] RegPatchRange = 12'h080;
  localparam logic [11:0] RegPatchCfg = 12'h084;
  localparam logic [11:0] RegOutcome = 12'h400;
  localparam logic [11:0] RegMap = 12'h800;

  // Counters in register order from CNT_MASK_LATE
  localparam int CntMaskLate = 0;
  localparam int CntBeatLate = 1;
  localparam int CntBeatDup = 2;
  localparam int CntBeatTag = 3;
  localparam int CntRoundLost = 4;
  localparam int CntDecoderErr = 5;
  localparam int CntSyncErr = 6;
  localparam int CntPushRefused = 7;
  localparam int CntMapConflict = 8;
  localparam int CntLinkErr = 9;
  localparam int CntRecordTimeout = 10;
  localparam int NumCounters = 11;

  // Record timeout in rounds
  localparam int RecordTimeoutReset = 256;
  localparam int RecordTimeoutMax = 4095;

  // Records of an ID that the decoder model withholds or marks not decoded
  localparam int RecordsAll = 0;
  localparam int RecordsFinal = 1;
  localparam int RecordsNotFinal = 2;

  // Interrupt causes
  localparam int IrqLate = 0;
  localparam int IrqMapConflict = 1;
  localparam int IrqQueue = 2;
  localparam int IrqLogOverflow = 3;
  localparam int IrqDecoder = 4;
  localparam int IrqLink = 5;
  localparam int IrqSync = 6;

  // Opcodes
  localparam int OpIdle = 0;
  localparam int OpMergeZz = 1;
  localparam int OpMergeXx = 2;
  localparam int OpSplit = 3;
  localparam int OpMeasure = 4;
  localparam int OpRotate = 5;
  localparam int OpCond = 6;

  // Action codes
  localparam int ActOff = 0;
  localparam int ActIdle = 1;
  localparam int ActMergeZz = 2;
  localparam int ActMergeXx = 3;
  localparam int ActSplit = 4;
  localparam int ActMeasureZ = 5;
  localparam int ActMeasureX = 6;
  localparam int ActRotate = 7;

  // Push refusal reasons
  localparam int RefuseQueueFull = 1;
  localparam int RefuseCondsFull = 2;
  localparam int RefuseIdBusy = 3;
  localparam int RefuseIdUnknown = 4;
  localparam int RefuseBadField = 5;
  localparam int RefuseSequence = 6;
  localparam int RefuseNotBuilt = 7;

  // Cross-instance roles and links
  localparam int RoleLocal = 0;
  localparam int RoleOwner = 1;
  localparam int RolePartner = 2;
  localparam int NumLinks = 2;
  localparam int LinkEast = 0;
  localparam int LinkWest = 1;
  localparam int NumLinkTags = 4;

  // Conditions
  localparam int CondIf1 = 0;
  localparam int CondIf0 = 1;
  localparam int CondXor1 = 2;
  localparam int CondXor0 = 3;
  localparam int CondAnd = 4;
  localparam int CondOr = 5;
  localparam int CondAlways = 6;

  // Gate codes
  localparam int GateS = 1;
  localparam int GateSdg = 2;

  // Paulis as {x, z}
  localparam logic [1:0] PauliI = 2'd0;
  localparam logic [1:0] PauliZ = 2'd1;
  localparam logic [1:0] PauliX = 2'd2;
  localparam logic [1:0] PauliY = 2'd3;

  // Transforms, bit 0 and 1 the image of X, bit 2 and 3 the image of Z
  localparam logic [3:0] XformIdentity = 4'b1001;
  localparam logic [3:0] XformH = 4'b0110;
  localparam logic [3:0] XformS = 4'b1011;

  // Pauli times matrix, {x, z} to {x m0 ^ z m2, x m1 ^ z m3}
  function automatic logic [1:0] pauli_times(logic [1:0] pauli, logic [3:0] m);
    logic x, z;
    x = pauli[1];
    z = pauli[0];
    return {(x & m[0]) ^ (z & m[2]), (x & m[1]) ^ (z & m[3])};
  endfunction

  // Matrix product, first a then b
  function automatic logic [3:0] xform_times(logic [3:0] a, logic [3:0] b);
    logic [1:0] image_x, image_z;
    image_x = pauli_times({a[0], a[1]}, b);
    image_z = pauli_times({a[2], a[3]}, b);
    return {image_z[0], image_z[1], image_x[0], image_x[1]};
  endfunction

  // Inverse over GF(2), valid for the invertible matrices only
  function automatic logic [3:0] xform_inverse(logic [3:0] m);
    return {m[0], m[2], m[1], m[3]};
  endfunction

  // Instruction words
  function automatic logic [63:0] instr_merge(int kind, int patch_a, int patch_b, int ctx, int id,
                                              int target, logic [1:0] pauli);
    logic [63:0] word;
    word = '0;
    word[63:60] = 4'(kind);
    word[59:57] = 3'(patch_a);
    word[56:54] = 3'(patch_b);
    word[53:52] = 2'(ctx);
    word[51:44] = 8'(id);
    word[43:41] = 3'(target);
    word[40:39] = pauli;
    return word;
  endfunction

  function automatic logic [63:0] instr_split(int patch_a, int patch_b, int ctx, int id, int target,
                                              logic [1:0] pauli);
    return instr_merge(OpSplit, patch_a, patch_b, ctx, id, target, pauli);
  endfunction

  // Merge or split across a link. It names one local patch, and patch B is
  // set to another patch so that the two fields never name the same one.
  function automatic logic [63:0] instr_cross(int opcode, int patch, int ctx, int id, int role,
                                              int link, int tag, logic [1:0] pauli);
    logic [63:0] word;
    word = instr_merge(opcode, patch, (patch + 1) % NumPatches, ctx, id, patch, pauli);
    word[38:37] = 2'(role);
    word[36] = 1'(link);
    word[35:34] = 2'(tag);
    return word;
  endfunction

  function automatic logic [63:0] instr_measure(int patch, int basis, int ctx, int id, int target,
                                                logic [1:0] pauli);
    logic [63:0] word;
    word = '0;
    word[63:60] = 4'(OpMeasure);
    word[59:57] = 3'(patch);
    word[53:52] = 2'(ctx);
    word[51:44] = 8'(id);
    word[43:41] = 3'(target);
    word[40:39] = pauli;
    word[33] = 1'(basis);
    return word;
  endfunction

  function automatic logic [63:0] instr_rotate(int patch);
    logic [63:0] word;
    word = '0;
    word[63:60] = 4'(OpRotate);
    word[59:57] = 3'(patch);
    return word;
  endfunction

  function automatic logic [63:0] instr_idle(int patch, int count);
    logic [63:0] word;
    word = '0;
    word[63:60] = 4'(OpIdle);
    word[59:57] = 3'(patch);
    word[15:0] = 16'(count);
    return word;
  endfunction

  // Conditional with a non-Pauli gate code
  function automatic logic [63:0] instr_cond_gate(int patch, int id0, int id1, int condition,
                                                  int gate, int tag);
    logic [63:0] word;
    word = '0;
    word[63:60] = 4'(OpCond);
    word[59:57] = 3'(patch);
    word[51:44] = 8'(id0);
    word[43:36] = 8'(id1);
    word[35:33] = 3'(condition);
    word[32] = 1'b0;
    word[31:28] = 4'(gate);
    word[7:0] = 8'(tag);
    return word;
  endfunction

  // Conditional with a Pauli for the frame
  function automatic logic [63:0] instr_cond_pauli(int patch, int id0, int id1, int condition,
                                                   logic [1:0] pauli, int tag);
    logic [63:0] word;
    word = instr_cond_gate(patch, id0, id1, condition, 0, tag);
    word[32] = 1'b1;
    word[29:28] = pauli;
    return word;
  endfunction

  // Correction record
  function automatic logic [31:0] correction(int id, bit final_record, bit flip, bit frame_x,
                                             bit frame_z, int session, bit not_decoded = 1'b0);
    logic [31:0] word;
    word = '0;
    word[7:0] = 8'(id);
    word[8] = final_record;
    word[9] = flip;
    word[10] = frame_x;
    word[11] = frame_z;
    word[12] = not_decoded;
    word[23:16] = 8'(session);
    return word;
  endfunction

  // Readout beat
  function automatic logic [31:0] readout_beat(int tag, int word_index, logic [15:0] results);
    return {8'(tag), 2'b00, 6'(word_index), results};
  endfunction

  // Condition outcome
  function automatic bit condition_taken(int condition, bit outcome0, bit outcome1);
    case (condition)
      CondIf1:  return outcome0;
      CondIf0:  return !outcome0;
      CondXor1: return outcome0 ^ outcome1;
      CondXor0: return !(outcome0 ^ outcome1);
      CondAnd:  return outcome0 & outcome1;
      CondOr:   return outcome0 | outcome1;
      default:  return 1'b1;
    endcase
  endfunction

  function automatic bit condition_awaits(int condition, int which);
    if (condition == CondAlways) return 1'b0;
    if (which == 0) return 1'b1;
    return condition >= CondXor1;
  endfunction

  // Slot range as a vector
  function automatic logic [NumSlots-1:0] slot_range(int base, int count);
    logic [NumSlots-1:0] ones;
    if (count <= 0) return '0;
    ones = '1;
    ones = ones >> (NumSlots - count);
    return ones << base;
  endfunction

  // Words that hold at least one slot
  function automatic logic [NumWords-1:0] slot_words(logic [NumSlots-1:0] slots);
    logic [NumWords-1:0] words;
    for (int w = 0; w < NumWords; w++) words[w] = |slots[16*w+:16];
    return words;
  endfunction

  // Splitmix64 generator, the same draws in every simulator
  function automatic logic [31:0] rng_next(ref logic [63:0] state);
    logic [63:0] z;
    state = state + 64'h9E3779B97F4A7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    z = z ^ (z >> 31);
    return z[63:32];
  endfunction

  function automatic int rng_below(ref logic [63:0] state, input int limit);
    if (limit <= 1) return 0;
    return int'(rng_next(state) % 32'(limit));
  endfunction

  function automatic bit rng_percent(ref logic [63:0] state, input int percent);
    return rng_below(state, 100) < percent;
  endfunction

  // Partner halves of cross-boundary parity rounds, handed from the seam
  // monitor of the partner to that of the owner. Wire w + 1 joins the blocks
  // at chain positions w and w + 1, so the outer wires face neighbor models.
  localparam int NumChainWires = 3;

  typedef struct {
    longint window;
    longint accepted;
    bit timed;
  } partial_half_t;

  partial_half_t partial_halves[NumChainWires][NumLinkTags][$];

  function automatic int chain_wire(int position, int link);
    return link == LinkEast ? position + 1 : position;
  endfunction

endpackage
