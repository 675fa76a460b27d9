// Interrupt and outcome log tests

// Check the interrupt line once it has settled
task automatic regs_irq_line(int inst, bit expected, string what);
  wait_cycles(2);
  if (irq[inst] !== expected)
    regs_fail($sformatf(
              "%s: irq of %s is %b, expected %b", what, regs_inst_name(inst), irq[inst], expected));
endtask

// Expect exactly the given causes, then clear them
task automatic regs_irq_expect_clear(int inst, bit [31:0] causes, string what);
  regs_expect(inst, RegAddrIrqStatus, causes, 32'hFFFF_FFFF, what);
  regs_set(inst, RegAddrIrqStatus, causes);
  regs_expect(inst, RegAddrIrqStatus, 32'h0, 32'hFFFF_FFFF, {what, ", after its clear"});
endtask

// Present a lane beat in a given cycle and wait for it to be taken
task automatic regs_beat_at(int inst, int lane, logic [31:0] beat, longint at_cycle);
  if (cycle > at_cycle)
    regs_fail($sformatf(
              "the test fell behind, a beat for cycle %0d is sent in cycle %0d", at_cycle, cycle));
  if (inst == 0) lanes_a.send_beat_at(lane, beat, at_cycle);
  else lanes_b.send_beat_at(lane, beat, at_cycle);
endtask

task automatic regs_irq_test();
  int inst = 0;
  bit err;
  longint accepted;
  bit [31:0] status;
  bit [31:0] value;
  logic [63:0] header;
  logic [63:0] frame[$];
  int tag;
  int events_before;

  regs_note("resetting instance a");
  reset_a(4);
  wait_cycles(2);
  regs_expect(inst, RegAddrIrqStatus, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS after reset");
  regs_irq_line(inst, 0, "after reset");

  // Raise the queue cause and try the enables
  regs_note("queue cause from a refused push, then the enables");
  push_raw(inst, 64'hF000_0000_0000_0000, err);
  if (!err) regs_fail("a push with opcode 15 was accepted");
  regs_expect(inst, RegAddrIrqStatus, 32'(1 << IrqQueue), 32'hFFFF_FFFF, "queue cause");
  regs_irq_line(inst, 0, "queue cause with no enable");
  regs_set(inst, RegAddrIrqEnable, 32'(1 << IrqQueue));
  regs_irq_line(inst, 1, "queue cause enabled");
  regs_set(inst, RegAddrIrqEnable, RegIrqMask & ~32'(1 << IrqQueue));
  regs_irq_line(inst, 0, "every enable but the queue cause");
  regs_set(inst, RegAddrIrqEnable, RegIrqMask);
  regs_irq_line(inst, 1, "every enable");
  regs_set(inst, RegAddrIrqStatus, RegIrqMask & ~32'(1 << IrqQueue));
  regs_expect(inst, RegAddrIrqStatus, 32'(1 << IrqQueue), 32'hFFFF_FFFF,
              "queue cause after clearing the other causes");
  regs_write_check(inst, RegAddrIrqStatus, 32'hFFFF_FFFF, 4'b1110, 0, "clear without byte 0");
  regs_expect(inst, RegAddrIrqStatus, 32'(1 << IrqQueue), 32'hFFFF_FFFF,
              "queue cause after a clear without byte 0");
  regs_irq_line(inst, 1, "queue cause still set");
  regs_set(inst, RegAddrIrqStatus, 32'(1 << IrqQueue));
  regs_expect(inst, RegAddrIrqStatus, 32'h0, 32'hFFFF_FFFF, "queue cause cleared");
  regs_irq_line(inst, 0, "queue cause cleared");

  // Raise the decoder cause
  regs_note("decoder cause from a record with no commit entry");
  regs_send_record(inst, correction(77, 1'b1, 1'b1, 1'b0, 1'b0, 0), accepted);
  wait_cycles(4);
  regs_irq_line(inst, 1, "decoder cause");
  regs_expect(inst, RegAddrCntDecoderErr, 32'd1, 32'hFFFF_FFFF, "CNT_DECODER_ERR");
  regs_irq_expect_clear(inst, 32'(1 << IrqDecoder), "decoder cause");
  regs_irq_line(inst, 0, "decoder cause cleared");

  // Clear the cause beside new records
  regs_note("clears of the decoder cause beside dropped records");
  foreach (regs_clear_offsets[k])
    regs_clear_beside_record(inst, RegAddrIrqStatus, 32'(1 << IrqDecoder), 32'(1 << IrqDecoder),
                             regs_clear_offsets[k], "decoder cause");
  regs_set(inst, RegAddrCntDecoderErr, 0);

  // Start with one measure on context 1
  regs_note("starting the cadence with a measure on context 1");
  regs_patch(inst, 0, 0, 0, 3, 1);
  regs_map_entry(inst, 16, 1, 1);
  regs_swap_stopped(inst);
  regs_push(inst, instr_measure(0, 0, 1, 5, 0, PauliI), "measure id 5 on context 1");
  regs_start(inst, 100, 8'h3C, 10);
  regs_expect(inst, RegAddrIrqStatus, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS after the start");

  // Defer a swap on the open context
  regs_note("map conflict on the open context 1");
  regs_wait_phase(inst, 0, 20);
  regs_map_entry(inst, 17, 1, 1);
  regs_set(inst, RegAddrMapCtrl, 32'h1);
  regs_wait_phase(inst, 1, 20);
  regs_expect(inst, RegAddrMapCtrl, 32'h3, 32'hFFFF_FFFF, "MAP_CTRL after a deferred swap");
  regs_expect(inst, RegAddrStatus, 32'h0300_0000, 32'h0300_0000, "STATUS with a swap pending");
  regs_expect(inst, RegAddrCntMapConflict, 32'd1, 32'hFFFF_FFFF,
              "CNT_MAP_CONFLICT after one conflict");
  regs_irq_line(inst, 1, "map conflict cause");
  regs_irq_expect_clear(inst, 32'(1 << IrqMapConflict), "map conflict cause");
  regs_wait_phase(inst, 3, 20);
  regs_expect(inst, RegAddrMapCtrl, 32'h0, 32'h1, "MAP_CTRL once context 1 has closed");
  regs_expect(inst, RegAddrStatus, 32'h0100_0000, 32'h0300_0000, "STATUS after the swap");
  regs_expect(inst, RegAddrCntMapConflict, 32'd1, 32'hFFFF_FFFF,
              "CNT_MAP_CONFLICT counts a request once");
  regs_expect(inst, RegAddrIrqStatus, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS after the swap");

  // Send late, duplicate and wrong-tag beats
  regs_note("late, duplicate and wrong-tag readout beats");
  tag = regs_round_number(inst, 3) & 8'hFF;
  regs_beat_at(inst, 0, readout_beat(tag, 5, 16'h1234), regs_cycle_at(inst, 4, 15));
  wait_cycles(4);
  regs_expect(inst, RegAddrCntBeatLate, 32'd1, 32'hFFFF_FFFF, "CNT_BEAT_LATE after a beat at D+5");
  regs_irq_expect_clear(inst, 32'(1 << IrqLate), "late round cause from a beat at D+5");
  regs_beat_at(inst, 1, readout_beat(tag, 6, 16'h1234), regs_cycle_at(inst, 5, 3));
  wait_cycles(4);
  regs_expect(inst, RegAddrCntBeatLate, 32'd2, 32'hFFFF_FFFF,
              "CNT_BEAT_LATE after a beat of two rounds back");
  regs_irq_expect_clear(inst, 32'(1 << IrqLate), "late round cause from an old beat");

  tag = regs_round_number(inst, 6) & 8'hFF;
  events_before = dec_a.event_frames.size();
  fork
    regs_beat_at(inst, 2, readout_beat(tag, 9, 16'h00F0), regs_cycle_at(inst, 7, 4));
    regs_beat_at(inst, 3, readout_beat(tag + 3, 9, 16'h00F0), regs_cycle_at(inst, 7, 4));
  join
  regs_beat_at(inst, 0, readout_beat(tag, 9, 16'h0F00), regs_cycle_at(inst, 7, 6));
  fork
    regs_beat_at(inst, 1, readout_beat(tag, 20, 16'hA5A5), regs_cycle_at(inst, 7, 8));
    regs_beat_at(inst, 2, readout_beat(tag, 20, 16'h5A5A), regs_cycle_at(inst, 7, 8));
  join
  wait_cycles(4);
  regs_expect(inst, RegAddrCntBeatDup, 32'd2, 32'hFFFF_FFFF, "CNT_BEAT_DUP");
  regs_expect(inst, RegAddrCntBeatTag, 32'd1, 32'hFFFF_FFFF, "CNT_BEAT_TAG");
  regs_expect(inst, RegAddrCntBeatLate, 32'd2, 32'hFFFF_FFFF, "CNT_BEAT_LATE unchanged");
  regs_expect(inst, RegAddrIrqStatus, 32'h0, 32'hFFFF_FFFF,
              "IRQ_STATUS after duplicate and wrong-tag beats");

  // Check the written words in the events of round index 6
  regs_wait_phase(inst, 8, 40);
  if (!regs_event_header(inst, regs_round_number(inst, 6), header)) begin
    regs_fail("no event frame for round index 6");
  end else begin
    for (int index = dec_a.event_frames.size() - 1; index >= events_before; index--)
    if (dec_a.event_frames[index][0][15:0] == 16'(regs_round_number(inst, 6)))
      frame = dec_a.event_frames[index];
    if (frame.size() != EventBeats)
      regs_fail($sformatf("event frame of round index 6 has %0d beats", frame.size()));
    else begin
      if (frame[2+9/4][16*(9%4)+:16] !== 16'h00F0)
        regs_fail($sformatf(
                  "word 9 events 0x%04h, expected the first beat 0x00f0", frame[2+9/4][16*(9%4)+:16]
                  ));
      if (frame[2+20/4][16*(20%4)+:16] !== 16'hA5A5)
        regs_fail(
            $sformatf(
            "word 20 events 0x%04h, expected lane 1's beat 0xa5a5", frame[2+20/4][16*(20%4)+:16]));
    end
  end

  // Raise the sync cause
  regs_note("sync cause from a pulse in phase 20");
  regs_wait_phase(inst, 9, 5);
  timebase.pulse_at_phase(20);
  regs_wait_phase(inst, 9, 30);
  regs_expect(inst, RegAddrCntSyncErr, 32'd1, 32'hFFFF_FFFF, "CNT_SYNC_ERR");
  regs_irq_line(inst, 1, "sync cause");
  regs_irq_expect_clear(inst, 32'(1 << IrqSync), "sync cause");
  regs_get(inst, RegAddrStatus, status);
  regs_check_status(inst, status, "STATUS after a misplaced pulse");

  // Try each enable alone against three causes
  regs_note("each enable alone with three causes set");
  push_raw(inst, 64'hF000_0000_0000_0000, err);
  regs_send_record(inst, correction(78, 1'b1, 1'b0, 1'b0, 1'b0, 8'h3C), accepted);
  regs_wait_phase(inst, 10, 5);
  timebase.pulse_at_phase(30);
  regs_wait_phase(inst, 10, 40);
  value = 32'(1 << IrqQueue) | 32'(1 << IrqDecoder) | 32'(1 << IrqSync);
  regs_expect(inst, RegAddrIrqStatus, value, 32'hFFFF_FFFF, "three causes");
  for (int cause = 0; cause < 7; cause++) begin
    regs_set(inst, RegAddrIrqEnable, 32'(1 << cause));
    regs_irq_line(inst, value[cause], $sformatf("only enable %0d", cause));
  end
  regs_set(inst, RegAddrIrqEnable, 32'h0);
  regs_irq_line(inst, 0, "no enable");
  regs_irq_expect_clear(inst, value, "three causes");

  // Close the open measure
  regs_send_record(inst, correction(5, 1'b1, 1'b0, 1'b0, 1'b0, 8'h3C), accepted);
  wait_cycles(4);
  regs_expect(inst, RegAddrOutcome + 12'(4 * 5), 32'hA, 32'hFFFF_FFFF,
              "OUTCOME of the erased measure");
  regs_expect(inst, RegAddrIrqStatus, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS at the end");
endtask

// Compare a STATUS value with the cadence, allowing for the register delay
task automatic regs_check_status(int inst, bit [31:0] status, string what);
  longint at_cycle = regs_bus_cycle[inst];
  bit matched = 0;
  for (longint back = 0; back < 2; back++) begin
    longint seen = at_cycle - back;
    bit [31:0] expected = {
      6'b0,
      status[25],
      1'b1,
      2'b0,
      6'(regs_phase(inst, seen)),
      16'(regs_round_number(inst, regs_round_index(inst, seen)))
    };
    if (status == expected) matched = 1;
  end
  if (!matched)
    regs_fail($sformatf(
              "%s: 0x%08h read in cycle %0d, expected round %0d phase %0d running",
              what,
              status,
              at_cycle,
              regs_round_number(
                  inst, regs_round_index(inst, at_cycle)
              ),
              regs_phase(
                  inst, at_cycle
              )
              ));
endtask

// Outcome log

typedef struct {
  int id;
  bit outcome;
  bit unreliable;
  int round_number;
} regs_log_entry_t;

function automatic bit [31:0] regs_log_word(regs_log_entry_t entry);
  return {16'(entry.round_number), 1'b1, 5'b0, entry.unreliable, entry.outcome, 8'(entry.id)};
endfunction

task automatic regs_log_pop(int inst, regs_log_entry_t expected, string what);
  regs_expect(inst, RegAddrLogData, regs_log_word(expected), 32'hFFFF_FFFF, $sformatf(
              "%s, id %0d", what, expected.id));
endtask

task automatic regs_log_test();
  int inst = 0;
  int id = 1;
  longint accepted;
  regs_log_entry_t committed[$];
  regs_log_entry_t logged[$];
  int order[4];
  int ids[4][$];
  bit parity[4][$];
  bit flips[4][$];

  regs_note("resetting instance a");
  reset_a(4);

  // Give four patches a context each
  regs_note("four patches, each with one map slot on its own context");
  for (int patch = 0; patch < 4; patch++) begin
    regs_patch(inst, patch, 0, 0, 3, 1);
    regs_map_entry(inst, 64 * patch + 5, patch, 1);
  end
  regs_swap_stopped(inst);
  regs_start(inst, 500, 8'h5A, 20);

  // Commit batches of four measures granted at one boundary
  for (int batch = 0; batch < 14; batch++) begin
    longint parity_index;
    int tag;
    logic [15:0] results[NumWords];
    logic [63:0] words;

    // Push in phases 8 to 55, so that the next boundary grants the batch
    if (regs_phase(inst, cycle) > 20) regs_wait_phase(inst, regs_now_index(inst) + 1, 8);
    else regs_wait_phase(inst, regs_now_index(inst), 8);
    for (int patch = 0; patch < 4; patch++) begin
      ids[patch].push_back(id);
      flips[patch].push_back($urandom_range(1, 0));
      parity[patch].push_back($urandom_range(1, 0));
      regs_push(inst, instr_measure(patch, 0, patch, id, patch, PauliI), "batch measure");
      id++;
    end
    if (regs_phase(inst, cycle) > 55) regs_fail("batch push ran past phase 55");
    parity_index = regs_now_index(inst) + 2;
    tag = regs_round_number(inst, parity_index) & 8'hFF;

    // Read out contexts 2 and 3, leave 0 and 1 erased
    words = '0;
    foreach (results[w]) results[w] = '0;
    for (int patch = 2; patch < 4; patch++) begin
      int slot = 64 * patch + 5;
      words[slot/16] = 1'b1;
      results[slot/16] = 16'($urandom);
      results[slot/16][slot%16] = parity[patch][batch];
    end
    regs_wait_phase(inst, parity_index + 1, 1);
    lanes_a.send_words(tag, words, results);

    // Send the final records once the parities have closed
    regs_wait_phase(inst, parity_index + 1, 20 + 3 + 6);
    foreach (order[k]) order[k] = k;
    order.shuffle();
    foreach (order[k]) begin
      int patch = order[k];
      regs_log_entry_t entry;
      logic [31:0] record;
      logic [31:0] popped;
      bit bus_err;
      longint pop_cycle;
      int offset;

      entry.id = ids[patch][batch];
      entry.outcome = flips[patch][batch] ^ (patch >= 2 ? parity[patch][batch] : 1'b0);
      entry.unreliable = patch < 2;
      entry.round_number = regs_round_number(inst, parity_index);
      record = correction(entry.id, 1'b1, flips[patch][batch], 1'b0, 1'b0, 8'h5A);
      committed.push_back(entry);

      // Pop in the cycle of a commit into a full log, then at other offsets
      if ((batch == 8 && k == 0) || batch >= 12) begin
        offset = batch == 8 ? 0 : k + 4 * (batch - 12) - 3;
        regs_access_beside_record(inst, 0, RegAddrLogData, 0, record, offset - 1, popped, bus_err,
                                  pop_cycle, accepted);
        regs_note($sformatf(
                  "commit of id %0d in cycle %0d, pop in cycle %0d, log of %0d",
                  entry.id,
                  accepted + 1,
                  pop_cycle,
                  logged.size()
                  ));
        if (bus_err || popped !== regs_log_word(logged[0]))
          regs_fail($sformatf(
                    "timed pop returned 0x%08h, expected 0x%08h", popped, regs_log_word(logged[0])
                    ));
        void'(logged.pop_front());
        logged.push_back(entry);
      end else begin
        regs_send_record(inst, record, accepted);
        if (logged.size() < LogDepth) logged.push_back(entry);
      end
      wait_cycles(4);
    end

    // Check the full log and its overflow
    if (batch < 8) begin
      regs_expect(inst, RegAddrLogStatus, 32'(4 * (batch + 1)), 32'hFFFF_FFFF,
                  "LOG_STATUS as the log fills");
    end else if (batch == 8) begin
      regs_note("the ninth batch overflows the log");
      regs_expect(inst, RegAddrLogStatus, 32'h0000_0220, 32'hFFFF_FFFF,
                  "LOG_STATUS after overflow");
      regs_expect(inst, RegAddrIrqStatus, 32'(1 << IrqLogOverflow), 32'hFFFF_FFFF,
                  "log overflow cause");
      foreach (committed[k])
      regs_expect(inst, RegAddrOutcome + 12'(4 * committed[k].id), {
                  28'b0, committed[k].unreliable, committed[k].outcome, 2'b10}, 32'hFFFF_FFFF,
                  "OUTCOME after commit");
      while (logged.size() > 0) regs_log_pop(inst, logged.pop_front(), "full log entry");
      regs_expect(inst, RegAddrLogData, 32'h0, 32'hFFFF_FFFF, "LOG_DATA when empty");
      regs_expect(inst, RegAddrLogStatus, 32'h0000_0300, 32'hFFFF_FFFF,
                  "LOG_STATUS empty with overflow");
      regs_set(inst, RegAddrLogStatus, 32'h0000_0200);
      regs_expect(inst, RegAddrLogStatus, 32'h0000_0100, 32'hFFFF_FFFF,
                  "LOG_STATUS after clearing overflow");
      regs_set(inst, RegAddrIrqStatus, 32'(1 << IrqLogOverflow));
    end else if (batch == 9) begin
      regs_expect(inst, RegAddrLogStatus, 32'd4, 32'hFFFF_FFFF, "LOG_STATUS after batch 9");
      for (int k = 0; k < 2; k++) regs_log_pop(inst, logged.pop_front(), "entry popped early");
    end
  end

  // Drain what is left
  regs_note("draining the log");
  regs_expect(inst, RegAddrLogStatus, 32'(logged.size()), 32'hFFFF_FFFF, "LOG_STATUS before drain");
  while (logged.size() > 0) regs_log_pop(inst, logged.pop_front(), "remaining entry");
  regs_expect(inst, RegAddrLogStatus, 32'h0000_0100, 32'hFFFF_FFFF, "LOG_STATUS at the end");
  regs_expect(inst, RegAddrIrqStatus, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS at the end");
endtask
