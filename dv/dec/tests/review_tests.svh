// Cases from the design review

// A lost round on a quiet memory of four distance-15 patches must flip nothing
`LSC_DEC_TEST("lost_round_quiet_memory",
              begin
  max_cycles = 600_000;
  setup_tile('{15, 15, 15, 15}, no_seams, no_seams, no_kinds, 16'h0010, 8, 8);
  injections.push_back('{round: 'h1C, kind: 3, index: 0});
  injections.push_back('{round: 'h2B, kind: 3, index: 0});
  build_plan(16'h0010, 48);
  stream_plan();
  finish_run();
  compare_truth(1);
end)

// A patch measured out and prepared again, with two data errors before its
// first measured round; the slots have FRESH clear
// Find two data errors on a patch that leave one defect: the boundary edge of
// a slot with an observable label, and a spatial edge from that slot to a
// neighbor, which is then the only slot flipped an odd number of times
function automatic bit boundary_chain(int patch, output int boundary, output int spatial);
  foreach (graph.mechanisms[first])
  if (graph.mechanisms[first].patch == patch && !graph.mechanisms[first].spatial
      && graph.mechanisms[first].seam < 0 && graph.mechanisms[first].label.present)
    foreach (graph.mechanisms[second])
    if (graph.mechanisms[second].patch == patch && graph.mechanisms[second].spatial
        && graph.mechanisms[second].seam < 0
        && (graph.mechanisms[second].slot_a == graph.mechanisms[first].slot_a
            || graph.mechanisms[second].slot_b == graph.mechanisms[first].slot_a)) begin
      boundary = first;
      spatial  = second;
      return 1'b1;
    end
  return 1'b0;
endfunction

task automatic prepared_again(int error_round_offset);
  int re_entry;
  int boundary;
  int spatial;
  int defects;
  re_entry = 'h30;
  patch_gaps.push_back('{patch: 0, first: 'h2A, last: re_entry - 1});
  setup_tile('{5, 5}, no_seams, no_seams, no_kinds, 16'h0010, 4, 4);
  if (!boundary_chain(0, boundary, spatial)) fail("no boundary chain of two errors on patch 0");
  note($sformatf(
       "data errors on mechanisms %0d and %0d in round %0h",
       boundary,
       spatial,
       re_entry + error_round_offset
       ));
  injections.push_back('{round: re_entry + error_round_offset, kind: 0, index: boundary});
  injections.push_back('{round: re_entry + error_round_offset, kind: 0, index: spatial});
  build_plan(16'h0010, 64);
  stream_plan();
  finish_run();
  compare_truth(1);
  defects = 0;
  foreach (model.windows[index]) defects += model.windows[index].defects;
  note($sformatf("%0d defects over %0d windows", defects, model.windows.size()));
  if (defects == 0) fail("the errors left no defect, so the case was not reached");
endtask

`LSC_DEC_TEST("patch_prepared_again",
              begin
  prepared_again(0);
end)

`LSC_DEC_TEST("patch_prepared_again_late_errors",
              begin
  prepared_again(1);
end)

// A merge that starts in the round after the split on the same seam
task automatic remerge(seam_kind_e kind, int weight);
  seam_kind_e kinds[$];
  kinds.push_back(kind);
  surgeries.push_back(make_surgery(0, 'h20, 'h24, 0, 40, 41));
  surgeries.push_back(make_surgery(0, 'h25, 'h29, 1, 42, 43));
  surgeries.push_back(make_surgery(0, 'h2A, 'h2B, 2, 44, 45));
  surgeries.push_back(make_surgery(0, 'h2C, 'h30, 3, 46, 47));
  setup_tile('{5, 5}, '{0}, '{1}, kinds, 16'h0010, 4, 4);
  if (weight > 0) sparse_errors(16'h0010, 64, 20, weight);
  build_plan(16'h0010, 64);
  stream_plan();
  finish_run();
  compare_truth(1);
endtask

`LSC_DEC_TEST("remerge_after_split_zz",
              begin
  remerge(SeamZZ, 0);
end)

`LSC_DEC_TEST("remerge_after_split_xx",
              begin
  remerge(SeamXX, 1);
end)

// One context moving between two seams every d + 1 rounds, with no graph
// change in between
`LSC_DEC_TEST("context_moves_between_seams",
              begin
  int round;
  round = 'h14;
  for (int step = 0; step < 8; step++) begin
    surgeries.push_back(make_surgery(step % 2, round, round + 4, 0, 2 * step + 1, 2 * step + 2));
    round += 6;
  end
  setup_tile('{5, 5, 5}, '{0, 1}, '{1, 2}, '{SeamZZ, SeamXX}, 16'h0010, 6, 6);
  sparse_errors(16'h0010, 80, 24, 1);
  build_plan(16'h0010, 80);
  stream_plan();
  finish_run();
  compare_truth(1);
  reg_check(RegCntGraphRefused, 0);
end)

// The mask stream runs on through a reset of the decoder alone and through a
// full layer store
`LSC_DEC_TEST("mask_stream_never_stalls",
              begin
  max_cycles = 600_000;
  stream_setup(4, 4, 300);
  rec_sink.set_backpressure(20);
  frm_sink.set_backpressure(20);
  fork
    stream_plan();
    begin
      wait_cycles(64 * 20 + 23);
      note("decoder reset for one round while both streams run");
      @(negedge clk);
      rst_n = 1'b0;
      model_reset();
      repeat (64) @(negedge clk);
      rst_n = 1'b1;
      set_ctrl(4, 4);
      load_graph(0);
      swap_graph(0, event_header_round[$] + 16'd100, 0);
      load_op_table();
      wait_cycles(64 * 30);
      note("outputs stalled until the layer store fills");
      rec_sink.stall(1'b1);
      frm_sink.stall(1'b1);
      wait_cycles(64 * 80);
      rec_sink.stall(1'b0);
      frm_sink.stall(1'b0);
      note("outputs released");
    end
  join
  finish_run();
end)

// Erased words next to measurement errors: only the edge up from an erased
// vertex has weight 0
`LSC_DEC_TEST("erased_word_edge_up",
              begin
  setup_tile('{5, 5}, no_seams, no_seams, no_kinds, 16'h0010, 4, 4);
  for (int round = 'h14; round < 'h40; round += 4) begin
    int slot;
    slot = pick_slot(round % 2);
    injections.push_back('{round: round, kind: 2, index: slot / ErasureWordBits});
    injections.push_back('{round: round - 1 + $urandom_range(2), kind: 1, index: slot});
  end
  build_plan(16'h0010, 64);
  stream_plan();
  finish_run();
  compare_truth(0);
end)

// Two repetition codes with B = 1 and C from 1 to 6, chosen by the seed
localparam int RepetitionBase[2] = '{0, 64};
localparam int RepetitionDistance[2] = '{7, 5};

// Write a repetition code of distance d from slot base: slots base to
// base + d - 2, a labelled boundary edge on the first slot and a plain one on
// the last. The slot seam_slot carries seam number code + 1.
task automatic add_repetition_code(int code, int distance, int base, int seam_slot);
  for (int qubit = 0; qubit < distance; qubit++) begin
    mechanism_t mechanism;
    mechanism.patch = code;
    mechanism.seam  = -1;
    mechanism.label = '0;
    if (qubit == 0) begin
      mechanism.slot_a  = base;
      mechanism.slot_b  = 0;
      mechanism.spatial = 1'b0;
      mechanism.label   = label_t'({1'b1, 4'(2 * code)});
    end else if (qubit == distance - 1) begin
      mechanism.slot_a  = base + distance - 2;
      mechanism.slot_b  = 0;
      mechanism.spatial = 1'b0;
    end else begin
      mechanism.slot_a  = base + qubit - 1;
      mechanism.slot_b  = base + qubit;
      mechanism.spatial = 1'b1;
    end
    graph.mechanisms.push_back(mechanism);
  end
  for (int slot = base; slot < base + distance - 1; slot++) graph.used[slot] = 1'b1;
  graph.slot_seam[seam_slot] = code + 1;
endtask

// Mechanisms of one code, the labelled end first
function automatic void code_mechanisms(int code, ref int found[$]);
  found.delete();
  foreach (graph.mechanisms[index])
  if (graph.mechanisms[index].patch == code) found.push_back(index);
endfunction

// Refuse B = 0 with the full word and with its byte alone, and keep CTRL
task automatic refuse_buffer_zero(int commit);
  logic [31:0] kept;
  kept = {19'h0, 5'd1, 3'h0, 5'(commit)};
  set_ctrl(commit, 1);
  note($sformatf("CTRL writes with B 0 and C %0d", commit));
  reg_write_expect(RegCtrl, {19'h0, 5'd0, 3'h0, 5'(commit)}, 4'hF, 1);
  reg_check(RegCtrl, kept);
  reg_write_expect(RegCtrl, 32'h0001_0000, 4'b0110, 1);
  reg_check(RegCtrl, kept);
endtask

task automatic repetition_run(int commit, int buffer, int rounds, int seam_slots[2]);
  round_t first_round;
  slot_vec_t mask;
  int next_error[2];
  int span;
  int edges;
  first_round = 16'h0200;
  graph = new();
  foreach (RepetitionBase[code])
    add_repetition_code(code, RepetitionDistance[code], RepetitionBase[code], seam_slots[code]);
  graph.build();
  errors = new(graph, seed);
  mask   = '0;
  foreach (RepetitionBase[code])
    for (int slot = 0; slot < RepetitionDistance[code] - 1; slot++)
      mask[RepetitionBase[code]+slot] = 1'b1;
  note($sformatf(
       "repetition codes of distance 7 and 5, C %0d, B %0d, %0d rounds", commit, buffer, rounds));
  set_ctrl(commit, buffer);
  load_graph(0);
  swap_graph(0, first_round);
  set_op(10, 1, 1'b0);
  set_op(11, 2, 1'b0);

  // Draw at most one error per code in any 2(C + B) rounds, half of them in
  // the last committed layer or the top layer of a window. The decoder drops
  // the first event frame after reset, so window k starts at step 1 + kC,
  // its last committed layer is step (k + 1)C and its top is B layers later.
  span  = 2 * (commit + buffer);
  edges = 0;
  foreach (next_error[code]) next_error[code] = 2 + $urandom_range(commit);
  for (int step = 0; step < rounds; step++) begin
    round_plan_t entry;
    errors.start_round(first_round + round_t'(step), session, mask);
    if (step > 0) begin
      errors.list_op(0, 8'd10, 1, 1'b0);
      errors.list_op(1, 8'd11, 2, 1'b0);
    end
    foreach (next_error[code]) begin
      if (step != next_error[code] || step >= rounds - span) continue;
      if (step % commit == 0 || (step - buffer) % commit == 0) edges++;
      if ($urandom_range(1)) begin
        int found[$];
        int pick;
        code_mechanisms(code, found);
        pick = $urandom_range(2) == 0 ? found[0] : found[$urandom_range(found.size()-1)];
        errors.data_error(pick);
      end else begin
        errors.measurement_error(RepetitionBase[code] + $urandom_range(RepetitionDistance[code] - 2
                                 ));
      end
      next_error[code] = step + span + $urandom_range(commit);
      if ($urandom_range(1)) begin
        next_error[code] += (commit - next_error[code] % commit) % commit;
        if ($urandom_range(1)) next_error[code] += buffer;
      end
    end
    errors.finish_round(entry.mask, entry.frame);
    entry.send_mask   = 1'b1;
    entry.send_event  = 1'b1;
    entry.event_beats = EventFrameBeats;
    entry.event_last  = EventFrameBeats - 1;
    entry.flush_after = 1'b0;
    plan.push_back(entry);
  end
  note($sformatf(
       "%0d errors placed, %0d of them in the last committed or the top layer of a window",
       errors.injected,
       edges
       ));
  stream_plan();
  finish_run();
  compare_truth(1);
endtask

`LSC_DEC_TEST("decoder_carry_b0",
              begin
  // Space the rounds so that the windows of C = 1 keep up, because a
  // backlog would drop mask frames and erase whole layers
  max_cycles = 1_000_000;
  round_cycles = 384;
  refuse_buffer_zero(1 + (seed - 1) % 6);
  repetition_run(1 + (seed - 1) % 6, 1, 160, '{2, 65});
end)

// The same with each operation on the slot of the labelled end
`LSC_DEC_TEST("decoder_b0_boundary_seam",
              begin
  max_cycles = 1_000_000;
  round_cycles = 384;
  refuse_buffer_zero(1 + (seed - 1) % 6);
  repetition_run(1 + (seed - 1) % 6, 1, 160, '{0, 64});
end)

// Check bit 12 of every record against the expected list and the model. The
// scoreboard has compared each record with the model's, bit 12 included.
task automatic check_not_decoded(bit expected[int]);
  int seen;
  seen = 0;
  foreach (record_log[index]) begin
    int id;
    id = int'(record_log[index][7:0]);
    if (!expected.exists(id)) begin
      fail($sformatf("record of op %0d, which was never listed", id));
      continue;
    end
    seen++;
    note(record_text(record_log[index]));
    if (record_log[index][RecNotDecodedBit] != expected[id])
      fail($sformatf(
           "record of op %0d has not-decoded bit %0d, expected %0d",
           id,
           record_log[index][RecNotDecodedBit],
           expected[id]
           ));
    if (record_log[index][RecNotDecodedBit] && record_log[index][RecFlipBit])
      fail($sformatf("record of op %0d is not decoded but flips", id));
  end
  if (seen != expected.size())
    fail($sformatf("%0d records for %0d listed operations", seen, expected.size()));
  if (records_compared != seen || record_mismatches != 0)
    fail($sformatf(
         "%0d records compared with the model and %0d mismatched",
         records_compared,
         record_mismatches
         ));
  note($sformatf("%0d records checked for the not-decoded bit", seen));
endtask

// Check that every record without bit 12 flips as the injected errors do
task automatic check_decoded_truth();
  int decoded;
  decoded = 0;
  if (record_log.size() != errors.op_truth.size())
    fail($sformatf(
         "%0d records sent for %0d operations listed", record_log.size(), errors.op_truth.size()));
  for (int index = 0; index < errors.op_truth.size() && index < record_log.size(); index++) begin
    if (record_log[index][RecNotDecodedBit]) continue;
    decoded++;
    if (record_log[index][RecFlipBit] != errors.op_truth[index].flip)
      fail($sformatf(
           "decoded record of op %0d of round %0h: flip %0d, the injected errors give %0d",
           errors.op_truth[index].id,
           errors.op_truth[index].round,
           record_log[index][RecFlipBit],
           errors.op_truth[index].flip
           ));
  end
  note($sformatf("%0d decoded records compared with the injected errors", decoded));
endtask

// Records of operations that were not decoded carry bit 12 and no flip: a
// layer stored before a bank is active, an operation with seam 0, and every
// operation of a window over capacity
`LSC_DEC_TEST("records_not_decoded",
              begin
  bit not_decoded[int];
  round_t mass_round;
  max_cycles = 400_000;
  build_tile('{15, 15, 15, 15}, no_seams, no_seams, no_kinds);
  set_ctrl(4, 4);
  load_graph(0);
  note("bank 0 active from round 0x108, so earlier layers record no bank");
  swap_graph(0, 16'h0108);

  // List the operations with the bit each record must carry. The first frame
  // after reset is dropped, so windows of 8 layers start at 0x101 + 4k, and
  // both windows that hold round 0x116 hold 0x117 too.
  listings.push_back('{round: 'h103, ctx: 0, id: 20, seam: 1, opens: 1'b0});
  listings.push_back('{round: 'h10A, ctx: 0, id: 21, seam: 0, opens: 1'b0});
  listings.push_back('{round: 'h10A, ctx: 1, id: 22, seam: 1, opens: 1'b0});
  listings.push_back('{round: 'h112, ctx: 2, id: 23, seam: 1, opens: 1'b0});
  listings.push_back('{round: 'h117, ctx: 3, id: 24, seam: 2, opens: 1'b0});
  listings.push_back('{round: 'h11E, ctx: 0, id: 25, seam: 1, opens: 1'b0});
  not_decoded[20] = 1'b1;
  not_decoded[21] = 1'b1;
  not_decoded[22] = 1'b0;
  not_decoded[23] = 1'b1;
  not_decoded[24] = 1'b1;
  not_decoded[25] = 1'b0;
  load_op_table();

  // Flip every result of round 0x116, which gives 1,792 defects in 0x116 and
  // 0x117 and puts both windows over capacity
  mass_round = 16'h0116;
  for (int slot = 0; slot < NumSlots; slot++)
  if (graph.used[slot]) injections.push_back('{round: mass_round, kind: 1, index: slot});
  build_plan(16'h0100, 40);
  stream_plan();
  finish_run();

  check_not_decoded(not_decoded);
  if (model.counters[CntOverflow] != 2)
    fail($sformatf("%0d windows over capacity, expected 2", model.counters[CntOverflow]));
end)

// Two distance-5 patches with a ZZ seam, merged from 0x50 to 0x54 (ops 9 and
// 10) and from 0x60 to 0x64 (ops 11 and 12), and measures on seam 1 in ctx 1
task automatic frame_fault_setup();
  surgeries.push_back(make_surgery(0, 'h50, 'h54, 0, 9, 10));
  surgeries.push_back(make_surgery(0, 'h60, 'h64, 2, 11, 12));
  listings.push_back('{round: 'h48, ctx: 1, id: 20, seam: 1, opens: 1'b0});
  listings.push_back('{round: 'h58, ctx: 1, id: 21, seam: 1, opens: 1'b0});
  listings.push_back('{round: 'h59, ctx: 1, id: 22, seam: 1, opens: 1'b0});
  listings.push_back('{round: 'h5C, ctx: 1, id: 23, seam: 1, opens: 1'b0});
  listings.push_back('{round: 'h5E, ctx: 1, id: 24, seam: 1, opens: 1'b0});
  setup_tile('{5, 5}, '{0}, '{1}, '{SeamZZ}, 16'h0040, 4, 4);
endtask

// Every operation of a layer whose event frame had no mask frame is marked,
// the merge that starts in such a layer included. A lost round whose mask
// frame came is not marked, because the controller marks it itself.
`LSC_DEC_TEST("records_no_mask_frame",
              begin
  bit not_decoded[int];
  frame_fault_setup();
  injections.push_back('{round: 'h5C, kind: 3, index: 0});
  injections.push_back('{round: 'h5E, kind: 3, index: 0});
  sparse_errors(16'h0040, 64, 16, 1);
  build_plan(16'h0040, 64);
  note("no mask frame for rounds 0x50, 0x58 and 0x5E, and rounds 0x5C and 0x5E lost");
  plan['h10].send_mask = 1'b0;
  plan['h18].send_mask = 1'b0;
  plan['h1E].send_mask = 1'b0;
  not_decoded[9]  = 1'b1;
  not_decoded[10] = 1'b0;
  not_decoded[11] = 1'b0;
  not_decoded[12] = 1'b0;
  not_decoded[20] = 1'b0;
  not_decoded[21] = 1'b1;
  not_decoded[22] = 1'b0;
  not_decoded[23] = 1'b0;
  not_decoded[24] = 1'b1;
  stream_plan();
  finish_run();
  check_not_decoded(not_decoded);
  check_decoded_truth();
  if (model.counters[CntNoMask] != 3)
    fail($sformatf("%0d event frames without a mask frame, expected 3", model.counters[CntNoMask]));
end)

// Every operation of a malformed layer is marked: short frames at 0x50 (the
// first merge round) and 0x60, and a frame cut at its 18th beat at 0x58
`LSC_DEC_TEST("records_malformed_frame",
              begin
  bit not_decoded[int];
  frame_fault_setup();
  sparse_errors(16'h0040, 64, 16, 1);
  build_plan(16'h0040, 64);
  note("short event frames for rounds 0x50 and 0x60, a long one for 0x58");
  plan['h10].event_beats = 9;
  plan['h10].event_last = 8;
  plan['h18].event_beats = 21;
  plan['h18].event_last = 20;
  plan['h20].event_beats = EventFrameBeats - 1;
  plan['h20].event_last = EventFrameBeats - 2;
  not_decoded[9]  = 1'b1;
  not_decoded[10] = 1'b0;
  not_decoded[11] = 1'b1;
  not_decoded[12] = 1'b0;
  not_decoded[20] = 1'b0;
  not_decoded[21] = 1'b1;
  not_decoded[22] = 1'b0;
  not_decoded[23] = 1'b0;
  not_decoded[24] = 1'b0;
  stream_plan();
  finish_run();
  check_not_decoded(not_decoded);
  check_decoded_truth();
  if (model.counters[CntMalformed] != 3)
    fail($sformatf("%0d malformed event frames, expected 3", model.counters[CntMalformed]));
end)

// The window after a window over capacity starts without the carried
// defects, so each of its operations is marked. A measurement error on a seam
// slot in the last committed layer of the second full window leaves a lone
// defect at the bottom of the window from 0x119, which matches it up and hands
// it on to the window from 0x11D, so both are marked. The split at 0x11E ends
// the chain, so the window from 0x121 is decoded, and so is the first window
// after a flush.
`LSC_DEC_TEST("records_after_over_capacity",
              begin
  bit not_decoded[int];
  slot_vec_t seam_slots;
  int seam_slot;
  max_cycles = 400_000;
  surgeries.push_back(make_surgery(0, 'h110, 'h11E, 0, 30, 31));
  listings.push_back('{round: 'h118, ctx: 1, id: 40, seam: 1, opens: 1'b0});
  listings.push_back('{round: 'h119, ctx: 1, id: 41, seam: 1, opens: 1'b0});
  listings.push_back('{round: 'h11C, ctx: 1, id: 42, seam: 1, opens: 1'b0});
  listings.push_back('{round: 'h11D, ctx: 1, id: 43, seam: 1, opens: 1'b0});
  listings.push_back('{round: 'h121, ctx: 1, id: 46, seam: 1, opens: 1'b0});
  listings.push_back('{round: 'h137, ctx: 1, id: 44, seam: 1, opens: 1'b0});
  listings.push_back('{round: 'h139, ctx: 1, id: 45, seam: 1, opens: 1'b0});
  setup_tile('{15, 15, 15, 15}, '{0}, '{1}, '{SeamZZ}, 16'h0100, 4, 4);

  // Windows of 8 layers start at 0x101 + 4k. Flipping every result of 0x116
  // puts the windows from 0x111 and 0x115 over capacity, and of 0x136 the
  // window that the flush after 0x137 closes.
  for (int slot = 0; slot < NumSlots; slot++)
  if (graph.used[slot]) begin
    injections.push_back('{round: 'h116, kind: 1, index: slot});
    injections.push_back('{round: 'h136, kind: 1, index: slot});
  end
  seam_slots = graph.seam_mask(0);
  seam_slot  = -1;
  for (int slot = 0; slot < NumSlots; slot++) if (seam_slots[slot] && seam_slot < 0) seam_slot = slot;
  seam_slot += 8;
  note($sformatf("measurement error on seam slot %0d in round 0x118", seam_slot));
  injections.push_back('{round: 'h118, kind: 1, index: seam_slot});
  build_plan(16'h0100, 80);
  plan['h37].flush_after = 1'b1;
  not_decoded[30] = 1'b0;
  not_decoded[31] = 1'b1;
  not_decoded[40] = 1'b1;
  not_decoded[41] = 1'b1;
  not_decoded[42] = 1'b1;
  not_decoded[43] = 1'b1;
  not_decoded[46] = 1'b0;
  not_decoded[44] = 1'b1;
  not_decoded[45] = 1'b0;
  stream_plan();
  finish_run();
  check_not_decoded(not_decoded);
  check_decoded_truth();
  if (model.counters[CntOverflow] != 3)
    fail($sformatf("%0d windows over capacity, expected 3", model.counters[CntOverflow]));
end)

// A malformed frame is decoded as a lost round, so the running results after
// it lack that round's results while the controller's later events still
// hold them. A lost round later in the same merge takes those running results
// as its events, and the decoded records must still equal the truth.
`LSC_DEC_TEST("malformed_then_lost_round",
              begin
  bit not_decoded[int];
  frame_fault_setup();
  injections.push_back('{round: 'h62, kind: 3, index: 0});
  listings.push_back('{round: 'h63, ctx: 1, id: 25, seam: 1, opens: 1'b0});
  set_op(25, 1, 1'b0);
  build_plan(16'h0040, 64);
  note("short event frame for round 0x60, the first of a merge, and round 0x62 lost");
  plan['h20].event_beats = 9;
  plan['h20].event_last = 8;
  not_decoded[9]  = 1'b0;
  not_decoded[10] = 1'b0;
  not_decoded[11] = 1'b1;
  not_decoded[12] = 1'b0;
  not_decoded[20] = 1'b0;
  not_decoded[21] = 1'b0;
  not_decoded[22] = 1'b0;
  not_decoded[23] = 1'b0;
  not_decoded[24] = 1'b0;
  not_decoded[25] = 1'b0;
  stream_plan();
  finish_run();
  check_not_decoded(not_decoded);
  check_decoded_truth();
end)
