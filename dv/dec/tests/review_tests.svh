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

// Records of operations that were not decoded carry bit 12 and no flip: a
// layer stored before a bank is active, an operation with seam 0, and every
// operation of a window over capacity
`LSC_DEC_TEST("records_not_decoded",
              begin
  bit not_decoded[int];
  round_t mass_round;
  int seen;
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

  // Check bit 12 of every record against the list
  seen = 0;
  foreach (record_log[index]) begin
    int id;
    id = int'(record_log[index][7:0]);
    if (!not_decoded.exists(id)) begin
      fail($sformatf("record of op %0d, which was never listed", id));
      continue;
    end
    seen++;
    if (record_log[index][RecNotDecodedBit] != not_decoded[id])
      fail($sformatf(
           "record of op %0d has not-decoded bit %0d, expected %0d",
           id,
           record_log[index][RecNotDecodedBit],
           not_decoded[id]
           ));
    if (record_log[index][RecNotDecodedBit] && record_log[index][RecFlipBit])
      fail($sformatf("record of op %0d is not decoded but flips", id));
  end
  if (seen != not_decoded.size())
    fail($sformatf("%0d records for %0d listed operations", seen, not_decoded.size()));
  if (model.counters[CntOverflow] != 2)
    fail($sformatf("%0d windows over capacity, expected 2", model.counters[CntOverflow]));
  note($sformatf("%0d records checked for the not-decoded bit", seen));
end)
