// Frame, feed-forward and session tests

// Issue beat from the encoding
function automatic logic [31:0] regs_issue_beat(int patch, int gate, int tag, bit unreliable);
  return {15'b0, unreliable, 8'(tag), 4'(gate), 1'b0, 3'(patch)};
endfunction

// Find an issue by tag, with the cycle of its transfer and its first valid cycle
function automatic bit regs_find_issue(int inst, int tag, output logic [31:0] beat,
                                       output longint taken, output longint valid);
  int count = inst == 0 ? seq_a.issues.size() : seq_b.issues.size();
  for (int k = 0; k < count; k++) begin
    logic [31:0] seen = inst == 0 ? seq_a.issues[k] : seq_b.issues[k];
    if (seen[15:8] == 8'(tag)) begin
      beat  = seen;
      taken = inst == 0 ? seq_a.issue_cycle[k] : seq_b.issue_cycle[k];
      valid = inst == 0 ? seq_a.issue_valid_cycle[k] : seq_b.issue_valid_cycle[k];
      return 1;
    end
  end
  beat  = '0;
  taken = -1;
  valid = -1;
  return 0;
endfunction

// Frame bits of a patch as a Pauli {x, z}
task automatic regs_frame_of(int inst, int patch, output logic [1:0] pauli);
  bit [31:0] frame;
  regs_get(inst, RegAddrFrame, frame);
  pauli = {frame[patch], frame[8+patch]};
endtask

task automatic regs_expect_frame(int inst, int patch, logic [1:0] expected, string what);
  logic [1:0] pauli;
  regs_frame_of(inst, patch, pauli);
  if (pauli !== expected)
    regs_fail($sformatf(
              "%s: frame of patch %0d is {x, z} = %b, expected %b", what, patch, pauli, expected));
endtask

task automatic regs_expect_xform(int inst, int patch, logic [3:0] expected, string what);
  bit [31:0] xform;
  regs_get(inst, RegAddrXform, xform);
  if (xform[4*patch+:4] !== expected)
    regs_fail(
        $sformatf(
        "%s: transform of patch %0d is %b, expected %b", what, patch, xform[4*patch+:4], expected));
endtask

// An issued S acts on the frame, and a later byproduct is adjusted by it
task automatic frame_s_gate_test();
  int inst = 0;
  int patches[2] = '{2, 3};
  int gates[2] = '{GateS, GateSdg};
  logic [1:0] byproducts[2] = '{PauliX, PauliY};
  int ids[2] = '{8'h44, 8'h45};
  logic [1:0] frame[2];
  logic [3:0] xform[2];
  longint accepted;
  logic [31:0] beat;
  longint taken[2];
  longint valid;

  regs_note("patches 2 and 3 get frame X, then a measure, then S and S dagger");
  reset_a(4);
  for (int k = 0; k < 2; k++) begin
    regs_patch(inst, patches[k], 0, 0, 3, 1);
    regs_map_entry(inst, 300 + 100 * k, 1 + k, 1);
  end
  regs_swap_stopped(inst);
  for (int k = 0; k < 2; k++) begin
    regs_push(inst, instr_cond_pauli(patches[k], 0, 0, CondAlways, PauliX, 1 + k), "Pauli X");
    regs_push(inst, instr_measure(patches[k], 0, 1 + k, ids[k], patches[k], byproducts[k]),
              "measure");
    regs_push(inst, instr_cond_gate(patches[k], 0, 0, CondAlways, gates[k], 8'h55 + k),
              "S conditional");
  end
  regs_start(inst, 1000, 8'h61, 16);

  // Check the gates, which issue once the measure round is over
  regs_wait_phase(inst, 2, 24);
  for (int k = 0; k < 2; k++) begin
    frame[k] = PauliX;
    xform[k] = XformIdentity;
    if (!regs_find_issue(inst, 8'h55 + k, beat, taken[k], valid)) begin
      regs_fail($sformatf("no issue of the gate on patch %0d", patches[k]));
      continue;
    end
    if (beat !== regs_issue_beat(patches[k], gates[k], 8'h55 + k, 1'b0))
      regs_fail($sformatf(
                "issue beat 0x%08h, expected 0x%08h",
                beat,
                regs_issue_beat(
                    patches[k], gates[k], 8'h55 + k, 1'b0
                )
                ));
    if (valid < regs_cycle_at(inst, 2, 0) || valid > regs_cycle_at(inst, 2, 0) + 6)
      regs_fail($sformatf(
                "gate on patch %0d valid in cycle %0d, expected phase 0 to 6 of round index 2 (cycle %0d)",
                patches[k],
                valid,
                regs_cycle_at(
                    inst, 2, 0
                )
                ));
    frame[k] = pauli_times(frame[k], XformS);
    xform[k] = xform_times(xform[k], XformS);
    regs_expect_frame(inst, patches[k], frame[k], "after the issued gate");
    regs_expect_xform(inst, patches[k], xform[k], "after the issued gate");
  end
  if (taken[1] <= taken[0]) regs_fail("the younger gate issued first");

  // Commit the measures with outcome 1 after the gates
  regs_wait_phase(inst, 2, 16 + 3 + 8);
  for (int k = 0; k < 2; k++) begin
    logic [1:0] adjusted;
    regs_send_record(inst, correction(ids[k], 1'b1, 1'b1, 1'b0, 1'b0, 8'h61), accepted);
    wait_cycles(4);
    adjusted = pauli_times(pauli_times(byproducts[k], xform_inverse(XformIdentity)), xform[k]);
    frame[k] ^= adjusted;
    regs_expect_frame(inst, patches[k], frame[k], $sformatf(
                      "after a byproduct %b committed behind the gate (unadjusted would give %b)",
                      byproducts[k],
                      pauli_times(
                          PauliX, XformS
                      ) ^ byproducts[k]
                      ));
    regs_expect(inst, RegAddrOutcome + 12'(4 * ids[k]), 32'hE, 32'hFFFF_FFFF,
                "OUTCOME of the measure");
  end
endtask

// A non-Pauli conditional arms when its patch has no operation in the round
task automatic ffwd_arm_timing_test();
  int inst = 0;
  int deadline = 10;
  longint accepted;
  logic [31:0] beat;
  longint taken;
  longint valid;
  logic [63:0] mask[17];

  regs_note(
      "an S on idle patch 1 waits for a measure on patch 0, an S on patch 4 waits behind a rotation");
  reset_a(4);
  regs_patch(inst, 0, 0, 0, 3, 1);
  regs_patch(inst, 1, 0, 0, 3, 1);
  regs_patch(inst, 4, 0, 0, 5, 1);
  regs_map_entry(inst, 50, 0, 1);
  regs_map_entry(inst, 70, 1, 1);
  regs_swap_stopped(inst);
  regs_push(inst, instr_measure(0, 0, 0, 8'h20, 0, PauliI), "measure 0x20");
  regs_push(inst, instr_cond_gate(1, 8'h20, 0, CondIf1, GateS, 8'h21), "S if 0x20 is 1");
  regs_push(inst, instr_cond_gate(1, 8'h20, 0, CondIf0, 3, 8'h22), "gate 3 if 0x20 is 0");
  regs_push(inst, instr_measure(1, 0, 1, 8'h23, 1, PauliI), "measure 0x23 behind them");
  regs_push(inst, instr_rotate(4), "rotation of patch 4");
  regs_push(inst, instr_cond_gate(4, 0, 0, CondAlways, GateS, 8'h41), "S behind the rotation");
  regs_start(inst, 2000, 8'h62, deadline);

  // Commit the awaited measure in the middle of round index 2
  regs_wait_phase(inst, 2, 30);
  regs_send_record(inst, correction(8'h20, 1'b1, 1'b1, 1'b0, 1'b0, 8'h62), accepted);
  regs_wait_phase(inst, 2, 50);
  if (!regs_find_issue(inst, 8'h21, beat, taken, valid)) begin
    regs_fail("no issue of the S decided in the middle of the round");
  end else begin
    regs_note($sformatf(
              "record taken in cycle %0d, S valid in cycle %0d (phase %0d)",
              accepted,
              valid,
              regs_phase(
                  inst, valid
              )
              ));
    if (valid > accepted + 3 || valid <= accepted)
      regs_fail($sformatf(
                "S valid in cycle %0d, expected by cycle %0d, the cycle after edge 2 of the record taken in cycle %0d",
                valid,
                accepted + 3,
                accepted
                ));
    if (beat !== regs_issue_beat(1, GateS, 8'h21, 1'b1))
      regs_fail($sformatf(
                "issue beat 0x%08h, expected 0x%08h", beat, regs_issue_beat(1, GateS, 8'h21, 1'b1)
                ));
  end
  if (regs_find_issue(inst, 8'h22, beat, taken, valid))
    regs_fail("the conditional that was not taken issued");

  // Check that the measure behind the conditionals runs
  regs_wait_phase(inst, 5, 30);
  if (!regs_mask_frame(inst, regs_round_number(inst, 4), mask))
    regs_fail("no mask frame for round index 4");
  else if (mask[0][16+4*1+:4] != ActMeasureZ)
    regs_fail($sformatf(
              "patch 1 has action %0d in round index 4, expected the measure behind %s",
              mask[0][16+4*1+:4],
              "the not-taken conditional"
              ));
  regs_send_record(inst, correction(8'h23, 1'b1, 1'b0, 1'b0, 1'b0, 8'h62), accepted);
  wait_cycles(4);
  regs_expect(inst, RegAddrOutcome + 12'(4 * 8'h23), 32'h2, 32'h3,
              "measure behind a not-taken conditional committed");

  // Check that the S behind the rotation waits for its last round
  regs_wait_phase(inst, 6, 30);
  if (!regs_find_issue(inst, 8'h41, beat, taken, valid)) begin
    regs_fail("no issue of the S behind the rotation");
  end else begin
    regs_note($sformatf(
              "S behind the rotation valid in round index %0d phase %0d",
              regs_round_index(
                  inst, valid
              ),
              regs_phase(
                  inst, valid
              )
              ));
    if (valid < regs_cycle_at(inst, 6, 0))
      regs_fail($sformatf(
                "S behind the rotation valid in cycle %0d, before its last round ended in cycle %0d",
                valid,
                regs_cycle_at(
                    inst, 6, 0
                )
                ));
    if (valid > regs_cycle_at(inst, 6, 0) + 6)
      regs_fail($sformatf(
                "S behind the rotation valid in cycle %0d, more than 6 cycles after arming in cycle %0d",
                valid,
                regs_cycle_at(
                    inst, 6, 0
                )
                ));
    if (beat !== regs_issue_beat(4, GateS, 8'h41, 1'b0))
      regs_fail($sformatf(
                "issue beat 0x%08h, expected 0x%08h", beat, regs_issue_beat(4, GateS, 8'h41, 1'b0)
                ));
  end
  for (int index = 1; index <= 6; index++) begin
    if (!regs_mask_frame(inst, regs_round_number(inst, index), mask))
      regs_fail($sformatf("no mask frame for round index %0d", index));
    else if (mask[0][16+4*4+:4] != (index <= 5 ? ActRotate : ActIdle))
      regs_fail($sformatf("patch 4 has action %0d in round index %0d", mask[0][16+4*4+:4], index));
  end
  regs_expect_xform(inst, 4, xform_times(XformH, XformS), "rotation then S");
  regs_expect_xform(inst, 1, XformS, "S");
endtask

// A record with another session number is dropped
task automatic session_stale_record_test();
  int inst = 0;
  longint accepted;
  logic [63:0] header;

  regs_note("first run, session 0x11, measure 7 left uncommitted");
  reset_a(4);
  regs_patch(inst, 0, 0, 0, 3, 1);
  regs_map_entry(inst, 20, 0, 1);
  regs_swap_stopped(inst);
  regs_push(inst, instr_measure(0, 0, 0, 7, 0, PauliI), "measure 7");
  regs_start(inst, 300, 8'h11, 12);
  regs_wait_phase(inst, 3, 10);
  regs_expect(inst, RegAddrOutcome + 12'(4 * 7), 32'h1, 32'hFFFF_FFFF, "measure 7 in flight");
  if (!regs_event_header(inst, regs_round_number(inst, 1), header) || header[63:56] != 8'h11)
    regs_fail($sformatf("event header 0x%016h of the first run, expected session 0x11", header));

  regs_note("reset, second run with session 0x22 and measure 7 again");
  reset_a(4);
  regs_patch(inst, 0, 0, 0, 3, 1);
  regs_map_entry(inst, 20, 0, 1);
  regs_swap_stopped(inst);
  regs_push(inst, instr_measure(0, 0, 0, 7, 0, PauliI), "measure 7");
  regs_start(inst, 400, 8'h22, 12);
  regs_wait_phase(inst, 3, 10);
  if (!regs_event_header(inst, regs_round_number(inst, 1), header) || header[63:56] != 8'h22)
    regs_fail($sformatf("event header 0x%016h of the second run, expected session 0x22", header));

  regs_note("records of the first session");
  regs_send_record(inst, correction(7, 1'b1, 1'b1, 1'b0, 1'b0, 8'h11), accepted);
  regs_send_record(inst, correction(7, 1'b0, 1'b1, 1'b1, 1'b0, 8'h11), accepted);
  wait_cycles(4);
  regs_expect(inst, RegAddrCntDecoderErr, 32'd2, 32'hFFFF_FFFF, "stale records counted");
  regs_expect(inst, RegAddrIrqStatus, 32'(1 << IrqDecoder), 32'hFFFF_FFFF, "decoder cause");
  regs_expect(inst, RegAddrOutcome + 12'(4 * 7), 32'h1, 32'hFFFF_FFFF,
              "measure 7 still in flight after stale records");
  regs_expect(inst, RegAddrLogStatus, 32'h100, 32'hFFFF_FFFF, "log empty after stale records");
  regs_expect_frame(inst, 0, PauliI, "frame after stale records");

  regs_note("final record of the running session");
  regs_send_record(inst, correction(7, 1'b1, 1'b0, 1'b0, 1'b0, 8'h22), accepted);
  wait_cycles(4);
  regs_expect(inst, RegAddrOutcome + 12'(4 * 7), 32'hA, 32'hFFFF_FFFF, "measure 7 committed");
  regs_expect(inst, RegAddrLogData, {16'(regs_round_number(inst, 1)), 16'h8207}, 32'hFFFF_FFFF,
              "log entry of measure 7");
  regs_expect(inst, RegAddrCntDecoderErr, 32'd2, 32'hFFFF_FFFF, "no further decoder error");

  // Push the ID again, which clears committed and keeps the rest
  regs_push(inst, instr_measure(0, 0, 0, 7, 0, PauliI), "measure 7 once more");
  regs_expect(inst, RegAddrOutcome + 12'(4 * 7), 32'h9, 32'hFFFF_FFFF, "measure 7 pushed again");
endtask

// Shadowed configuration takes effect at the next boundary
task automatic regs_shadow_test();
  int inst = 0;
  logic [63:0] mask[17];
  int tag;

  regs_note("deadline 40, then 10 written in the middle of a round");
  reset_a(4);
  regs_start(inst, 50, 8'h63, 40);
  regs_wait_phase(inst, 2, 20);
  regs_set(inst, RegAddrDeadline, 32'd10);
  regs_patch(inst, 5, 512, 32, 3, 1);
  tag = regs_round_number(inst, 1) & 8'hFF;
  regs_beat_at(inst, 0, readout_beat(tag, 3, 16'h1), regs_cycle_at(inst, 2, 38));
  wait_cycles(4);
  regs_expect(inst, RegAddrCntBeatLate, 32'd0, 32'hFFFF_FFFF,
              "beat at phase 38 under the old deadline");
  tag = regs_round_number(inst, 2) & 8'hFF;
  regs_beat_at(inst, 0, readout_beat(tag, 3, 16'h1), regs_cycle_at(inst, 3, 20));
  wait_cycles(4);
  regs_expect(inst, RegAddrCntBeatLate, 32'd1, 32'hFFFF_FFFF,
              "beat at phase 20 under the new deadline");
  regs_expect(inst, RegAddrDeadline, 32'd10, 32'hFFFF_FFFF, "DEADLINE in the next round");

  // Find the new patch in the masks from round index 4
  regs_wait_phase(inst, 4, 30);
  for (int index = 3; index <= 4; index++) begin
    logic [63:0] expected = index == 4 ? 64'h0000_0000_FFFF_FFFF : 64'h0;
    if (!regs_mask_frame(inst, regs_round_number(inst, index), mask)) begin
      regs_fail($sformatf("no mask frame for round index %0d", index));
      continue;
    end
    if (mask[0][16+4*5+:4] != (index == 4 ? ActIdle : ActOff))
      regs_fail($sformatf("patch 5 has action %0d in round index %0d", mask[0][16+4*5+:4], index));
    if (mask[1+512/64] !== expected)
      regs_fail($sformatf(
                "mask beat 8 of round index %0d is 0x%016h, expected 0x%016h",
                index,
                mask[1+512/64],
                expected
                ));
  end
endtask

// Map window nibbles land on their slots

bit [31:0] mapped[RegMapWords];

task automatic regs_map_window_test();
  int inst = 0;
  logic [63:0] mask[17];
  bit [31:0] word;

  regs_note("random map words, then a measure on each context in turn");
  reset_a(4);
  for (int ctx = 0; ctx < NumContexts; ctx++) regs_patch(inst, ctx, 0, 0, 3, 1);
  for (int k = 0; k < RegMapWords; k++) begin
    word = $urandom & 32'h7777_7777;
    regs_set(inst, RegAddrMap + 12'(4 * k), word);
    mapped[k] = word;
  end
  regs_swap_stopped(inst);
  for (int ctx = 0; ctx < NumContexts; ctx++)
    regs_push(inst, instr_measure(ctx, 0, ctx, 8'h70 + ctx, ctx, PauliI), "measure");
  regs_start(inst, 60, 8'h64, 30);

  // Compare round index 1, where all four contexts are active
  regs_wait_phase(inst, 1, 10);
  regs_push(inst, instr_measure(2, 0, 2, 8'h74, 2, PauliI), "second measure on context 2");
  regs_wait_phase(inst, 3, 0);
  regs_map_window_compare(inst, 1, -1);

  // Compare the round of the second measure, where context 2 is alone
  regs_wait_phase(inst, 6, 0);
  for (int index = 2; index < 6; index++)
    if (regs_mask_frame(
            inst, regs_round_number(inst, index), mask
        ) && mask[0][16+4*2+:4] == ActMeasureZ) begin
      regs_map_window_compare(inst, index, 2);
      return;
    end
  regs_fail("no round with the second measure on patch 2");
endtask

// Compare a mask frame with the valid map entries of a context, or of all
task automatic regs_map_window_compare(int inst, longint index, int ctx);
  logic [63:0] expected[16];
  logic [63:0] mask[17];
  foreach (expected[k]) expected[k] = '0;
  for (int slot = 0; slot < NumSlots; slot++) begin
    bit [3:0] entry = mapped[slot/8][4*(slot%8)+:4];
    if (entry[2] && (ctx < 0 || entry[1:0] == 2'(ctx))) expected[slot/64][slot%64] = 1'b1;
  end
  if (!regs_mask_frame(inst, regs_round_number(inst, index), mask)) begin
    regs_fail($sformatf("no mask frame for round index %0d", index));
    return;
  end
  for (int k = 0; k < 16; k++)
    if (mask[1+k] !== expected[k])
      regs_fail($sformatf(
                "round index %0d mask beat %0d is 0x%016h, the map window gives 0x%016h",
                index,
                k,
                mask[1+k],
                expected[k]
                ));
endtask

// Counters saturate at 65,535
task automatic regs_counters_test();
  int inst = 0;
  logic [15:0] results[NumWords];
  longint accepted;

  regs_note("66,048 wrong-tag beats and 65,600 records with no entry");
  reset_a(4);
  max_cycles = cycle + 200_000;
  foreach (results[w]) results[w] = 16'(w);
  fork
    for (int k = 0; k < 1032; k++) lanes_a.send_words(8'h11, '1, results);
    begin
      for (int k = 0; k < 65_600; k++)
      dec_a.send_record(correction(k % 256, 1'b1, 1'b0, 1'b0, 1'b0, 0));
      dec_a.wait_records();
    end
  join
  wait_cycles(4);
  regs_expect(inst, RegAddrCntBeatTag, 32'hFFFF, 32'hFFFF_FFFF, "CNT_BEAT_TAG saturated");
  regs_expect(inst, RegAddrCntDecoderErr, 32'hFFFF, 32'hFFFF_FFFF, "CNT_DECODER_ERR saturated");
  regs_set(inst, RegAddrCntBeatTag, 32'h0);
  regs_set(inst, RegAddrCntDecoderErr, 32'hFFFF);
  lanes_a.send_beat(2, readout_beat(3, 3, 16'h3));
  regs_send_record(inst, correction(1, 1'b1, 1'b0, 1'b0, 1'b0, 0), accepted);
  wait_cycles(4);
  regs_expect(inst, RegAddrCntBeatTag, 32'd1, 32'hFFFF_FFFF, "CNT_BEAT_TAG counts again");
  regs_expect(inst, RegAddrCntDecoderErr, 32'd1, 32'hFFFF_FFFF, "CNT_DECODER_ERR counts again");

  // Clear beside decoder errors
  regs_note("clearing writes beside decoder errors");
  foreach (regs_clear_offsets[k])
    regs_clear_beside_record(inst, RegAddrCntDecoderErr, 32'h0, 32'hFFFF, regs_clear_offsets[k],
                             "CNT_DECODER_ERR");
endtask

// Clear a counter or a cause beside a dropped record, and check that a record
// taken in the cycle of the write or later is kept. Records taken one or two
// cycles before the write are left out, because the specification gives no
// delay from the port to the register.
int regs_clear_offsets[6] = '{-4, -3, 0, 1, 2, 3};

task automatic regs_clear_beside_record(int inst, bit [11:0] addr, bit [31:0] data, bit [31:0] mask,
                                        int offset, string what);
  logic [31:0] unused;
  bit err;
  longint write_cycle;
  longint record_cycle;
  bit [31:0] value;
  regs_set(inst, addr, data);
  regs_access_beside_record(inst, 1, addr, data, correction(9, 1'b1, 1'b0, 1'b0, 1'b0, 0), offset,
                            unused, err, write_cycle, record_cycle);
  wait_cycles(4);
  regs_get(inst, addr, value);
  value &= mask;
  regs_note($sformatf(
            "%s: record taken in cycle %0d, clearing write in cycle %0d, then 0x%0h",
            what,
            record_cycle,
            write_cycle,
            value
            ));
  if (record_cycle >= write_cycle && value == 0)
    regs_fail($sformatf(
              "%s lost a record taken in cycle %0d, with the clearing write in cycle %0d",
              what,
              record_cycle,
              write_cycle
              ));
  if (record_cycle + 3 <= write_cycle && value != 0)
    regs_fail($sformatf(
              "%s kept a record taken in cycle %0d, before the clearing write in cycle %0d",
              what,
              record_cycle,
              write_cycle
              ));
  regs_set(inst, addr, data);
endtask

// An erasure in a later round of a merge makes the merge unreliable
task automatic erasure_late_round_test();
  int inst = 0;
  longint accepted;
  longint merge_index;
  logic [63:0] mask[17];

  regs_note("two merges of distance 5, the first with a seam word missing in its third round");
  reset_a(4);
  regs_patch(inst, 0, 0, 16, 5, 1);
  regs_patch(inst, 1, 16, 16, 5, 1);
  for (int slot = 40; slot < 48; slot++) regs_map_entry(inst, slot, 0, 1);
  regs_swap_stopped(inst);
  regs_push(inst, instr_merge(OpMergeZz, 0, 1, 0, 8'h10, 0, PauliI), "first merge");
  regs_push(inst, instr_split(0, 1, 0, 8'h11, 0, PauliI), "first split");
  regs_push(inst, instr_merge(OpMergeZz, 0, 1, 0, 8'h12, 0, PauliI), "second merge");
  regs_push(inst, instr_split(0, 1, 0, 8'h13, 0, PauliI), "second split");
  regs_traffic_records_on[inst] = 0;
  regs_traffic_on[inst] = 1;
  regs_start(inst, 3000, 8'h65, 20);

  // Find the first merge round and drop the seam word in its third round
  regs_wait_phase(inst, 1, 20);
  merge_index = -1;
  for (int index = 1; index < 3; index++)
    if (regs_mask_frame(
            inst, regs_round_number(inst, index), mask
        ) && mask[0][19:16] == ActMergeZz) begin
      merge_index = index;
      break;
    end
  if (merge_index < 0) begin
    regs_fail("the first merge did not start");
    return;
  end
  regs_traffic_drop_word[inst]  = 2;
  regs_traffic_drop_round[inst] = regs_round_number(inst, merge_index + 2);
  regs_note($sformatf(
            "first merge from round %0d, seam word 2 missing in round %0d",
            regs_round_number(
                inst, merge_index
            ),
            regs_traffic_drop_round[inst]
            ));

  // Send the records once every round of both merges has closed
  regs_wait_phase(inst, merge_index + 16, 0);
  foreach (regs_erasure_ids[k])
    regs_send_record(inst, correction(regs_erasure_ids[k], 1'b1, 1'b0, 1'b0, 1'b0, 8'h65),
                     accepted);
  wait_cycles(4);
  regs_expect(inst, RegAddrOutcome + 12'(4 * 8'h10), 32'hA, 32'hB,
              "first merge, erased in its third round");
  regs_expect(inst, RegAddrOutcome + 12'(4 * 8'h11), 32'h2, 32'hB, "first split");
  regs_expect(inst, RegAddrOutcome + 12'(4 * 8'h12), 32'h2, 32'hB, "second merge");
  regs_expect(inst, RegAddrOutcome + 12'(4 * 8'h13), 32'h2, 32'hB, "second split");
  regs_traffic_on[inst] = 0;
  regs_traffic_records_on[inst] = 1;
  regs_traffic_drop_round[inst] = -1;
endtask

int regs_erasure_ids[4] = '{8'h10, 8'h11, 8'h12, 8'h13};

// A push in the cycle of a commit
task automatic push_at_commit_test();
  int inst = 0;
  longint accepted;
  longint access_cycle;
  logic [31:0] unused;
  bit err;
  logic [31:0] beat;
  longint taken;
  longint valid;

  regs_note("measures on patch 0, conditionals and pushes timed against their commits");
  reset_a(4);
  regs_patch(inst, 0, 0, 0, 3, 1);
  regs_patch(inst, 1, 0, 0, 3, 1);
  regs_map_entry(inst, 5, 0, 1);
  regs_swap_stopped(inst);
  regs_start(inst, 4000, 8'h66, 20);

  for (int trial = 0; trial < 8; trial++) begin
    int id = 8'h80 + trial;
    int offset = trial < 5 ? trial - 3 : trial - 8;
    bit [63:0] instr;
    longint parity_index;

    // Commit one measure with outcome 1 beside a push
    if (regs_phase(inst, cycle) > 20) regs_wait_phase(inst, regs_now_index(inst) + 1, 8);
    else regs_wait_phase(inst, regs_now_index(inst), 8);
    regs_push(inst, instr_measure(0, 0, 0, id, 0, PauliI), "measure");
    parity_index = regs_now_index(inst) + 2;
    regs_wait_phase(inst, parity_index + 1, 30);
    instr = trial < 5 ? instr_cond_gate(1, id, 0, CondIf1, 3, id) :
        instr_measure(0, 0, 0, id, 0, PauliI);
    regs_set(inst, RegAddrInstrLo, instr[31:0]);
    regs_access_beside_record(inst, 1, RegAddrInstrHi, instr[63:32], correction(
                              id, 1'b1, 1'b1, 1'b0, 1'b0, 8'h66), offset, unused, err, access_cycle,
                              accepted);
    regs_note($sformatf(
              "%s pushed in cycle %0d, commit of id 0x%02h in cycle %0d",
              trial < 5 ? "conditional" : "measure",
              access_cycle,
              id,
              accepted + 1
              ));
    wait_cycles(8);
    if (trial < 5) begin
      if (err) regs_fail($sformatf("conditional on id 0x%02h was refused", id));
      else if (!regs_find_issue(inst, id, beat, taken, valid))
        regs_fail($sformatf(
                  "conditional pushed in cycle %0d, beside the commit in cycle %0d, never issued",
                  access_cycle,
                  accepted + 1
                  ));
    end else begin
      bit refused = accepted + 1 >= access_cycle;
      if (err != refused)
        regs_fail($sformatf(
                  "measure reusing id 0x%02h pushed in cycle %0d, commit in cycle %0d: pslverr %0b, expected %0b",
                  id,
                  access_cycle,
                  accepted + 1,
                  err,
                  refused
                  ));
      if (refused)
        regs_expect(inst, RegAddrQueue, 32'(RefuseIdBusy) << 16, 32'h0007_0000, "ID busy");
      else begin
        regs_wait_phase(inst, regs_now_index(inst) + 3, 30);
        regs_send_record(inst, correction(id, 1'b1, 1'b0, 1'b0, 1'b0, 8'h66), accepted);
      end
    end
  end
endtask
