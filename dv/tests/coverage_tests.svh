// Coverage closing tests

// Read-write registers, with write data that stays in range under any strobe
typedef struct {
  string name;
  bit [11:0] addr;
  bit [31:0] data;
  bit refused;
} strobe_target_t;

strobe_target_t strobe_targets[15] = '{
    '{"CTRL", RegAddrCtrl, 32'h0000_5A00, 1'b0},
    '{"START_ROUND", RegAddrStartRound, 32'h1234_5678, 1'b0},
    '{"DEADLINE", RegAddrDeadline, 32'h0000_0014, 1'b0},
    '{"LINK_TIMEOUT", RegAddrLinkTimeout, 32'h0000_0010, 1'b0},
    '{"INSTR_LO", RegAddrInstrLo, 32'h0000_0000, 1'b0},
    '{"INSTR_HI", RegAddrInstrHi, 32'h0000_0000, 1'b1},
    '{"MAP_CTRL", RegAddrMapCtrl, 32'h0000_0000, 1'b0},
    '{"LOG_STATUS", RegAddrLogStatus, 32'h0000_0000, 1'b0},
    '{"IRQ_STATUS", RegAddrIrqStatus, 32'h0000_0000, 1'b0},
    '{"IRQ_ENABLE", RegAddrIrqEnable, 32'h0000_0000, 1'b0},
    '{"CNT_MASK_LATE", RegAddrCntMaskLate, 32'h0000_0000, 1'b0},
    '{"RECORD_TIMEOUT", RegAddrRecordTimeout, 32'h0000_0100, 1'b0},
    '{"PATCH_RANGE[1]", RegAddrPatchRange + 12'h008, 32'h0010_0020, 1'b0},
    '{"PATCH_CFG[1]", RegAddrPatchCfg + 12'h008, 32'h0000_0005, 1'b0},
    '{"MAP[3]", RegAddrMap + 12'h00C, 32'h0000_0000, 1'b0}
};

// Every read-write register written through each byte strobe alone, and the
// range checks at and beside their limits
task automatic strobe_writes_test();
  int inst = 0;
  logic [31:0] unused;
  bit err;

  regs_note("resetting instance a");
  reset_a(4);

  // Write each byte alone. INSTR_HI pushes an idle with count 0, which is
  // refused for a bad field whatever the strobes.
  regs_note("each byte strobe alone on every read-write register");
  regs_set(inst, RegAddrInstrLo, 32'h0);
  foreach (strobe_targets[t])
    for (int b = 0; b < 4; b++)
      regs_write_check(inst, strobe_targets[t].addr, strobe_targets[t].data, 4'(1 << b),
                       strobe_targets[t].refused, $sformatf(
                       "%s, byte %0d alone", strobe_targets[t].name, b));

  // Step the range-checked fields through byte 0
  regs_note("DEADLINE 0 to 63, LINK_TIMEOUT 0 to 19 and 255, distance 0 to 15");
  for (int d = 0; d < 64; d++)
    regs_write_check(inst, RegAddrDeadline, 32'(d), 4'b0001, d < 1 || d > 60, "DEADLINE");
  for (int t = 0; t < 21; t++)
    regs_write_check(inst, RegAddrLinkTimeout, t < 20 ? 32'(t) : 32'hFF, 4'b0001, t < 8,
                     "LINK_TIMEOUT");
  for (int d = 0; d < 16; d++)
    regs_write_check(inst, RegAddrPatchCfg + 12'h010, 32'(d), 4'b0001, d < 3, "PATCH_CFG[2]");

  regs_note("PATCH_RANGE ending at slot 1,024 and at 1,025");
  regs_write_check(inst, RegAddrPatchRange + 12'h010, {5'h0, 11'd24, 6'h0, 10'd1000}, 4'hF, 0,
                   "PATCH_RANGE[2] ending at 1,024");
  regs_write_check(inst, RegAddrPatchRange + 12'h010, {5'h0, 11'd25, 6'h0, 10'd1000}, 4'hF, 1,
                   "PATCH_RANGE[2] ending at 1,025");

  regs_note("unlisted addresses");
  regs_read(inst, 12'h070, unused, err);
  if (!err) regs_fail("read of unlisted 0x070 completed without pslverr");
  regs_write_check(inst, 12'hA00, 32'hFFFF_FFFF, 4'hF, 1, "unlisted 0xA00");

  // Leave the block as the reset left it
  regs_note("resetting instance a again");
  reset_a(4);
endtask

// Run a register access beside a correction record taken offset cycles after
// the access. The access starts 12 cycles ahead, so that the record can come
// up to 10 cycles before it.
task automatic access_beside_record(int inst, bit write, bit [11:0] addr, bit [31:0] wdata,
                                    logic [31:0] record, int offset, output logic [31:0] rdata,
                                    output bit err, output longint access_cycle,
                                    output longint record_cycle);
  longint start = cycle + 12;
  fork
    begin
      regs_wait_until(start);
      regs_bus(inst, write, addr, wdata, 4'hF, rdata, err);
    end
    begin
      regs_wait_until(start + 1 + offset);
      @(posedge clk);
      regs_send_record(inst, record, record_cycle);
    end
  join
  access_cycle = regs_bus_cycle[inst];
endtask

// Clear a cause or a counter beside a dropped record. A record taken one or
// two cycles before the clearing write is not compared, because the
// specification gives no delay from the port to the register, and a second
// clear puts the register back to a known value before it is read.
task automatic clear_beside_record(int inst, bit [11:0] addr, bit [31:0] data, bit [31:0] mask,
                                   int offset, string what);
  logic [31:0] unused;
  bit err;
  longint write_cycle;
  longint record_cycle;
  bit [31:0] value;

  regs_set(inst, addr, data);
  wait_cycles(8);
  access_beside_record(inst, 1, addr, data, correction(9, 1'b1, 1'b0, 1'b0, 1'b0, 0), offset,
                       unused, err, write_cycle, record_cycle);
  wait_cycles(8);
  if (write_cycle - record_cycle == 1 || write_cycle - record_cycle == 2) begin
    regs_note(
        $sformatf(
        "%s: record in cycle %0d, clear in cycle %0d, not compared", what, record_cycle, write_cycle
        ));
  end else begin
    regs_get(inst, addr, value);
    value &= mask;
    regs_note($sformatf(
              "%s: record in cycle %0d, clear in cycle %0d, then 0x%0h",
              what,
              record_cycle,
              write_cycle,
              value
              ));
    if (record_cycle >= write_cycle && value == 0)
      regs_fail($sformatf(
                "%s lost a record taken in cycle %0d, with the clear in cycle %0d",
                what,
                record_cycle,
                write_cycle
                ));
    if (record_cycle + 3 <= write_cycle && value != 0)
      regs_fail($sformatf(
                "%s kept a record taken in cycle %0d, before the clear in cycle %0d",
                what,
                record_cycle,
                write_cycle
                ));
  end
  regs_set(inst, addr, data);
  wait_cycles(8);
endtask

// Clears of the decoder cause and of CNT_DECODER_ERR from 10 cycles before to
// 8 cycles after a dropped record
task automatic clear_beside_events_test();
  int inst = 0;

  regs_note("resetting instance a");
  reset_a(4);
  for (int offset = -10; offset <= 8; offset++) begin
    clear_beside_record(inst, RegAddrIrqStatus, 32'(1 << IrqDecoder), 32'(1 << IrqDecoder), offset,
                        "decoder cause");
    clear_beside_record(inst, RegAddrCntDecoderErr, 32'h0, 32'hFFFF, offset, "CNT_DECODER_ERR");
  end
endtask

// Saturate CNT_BEAT_TAG and CNT_DECODER_ERR, clear them, and count again
task automatic counter_resaturation_test();
  int inst = 0;
  logic [15:0] results[NumWords];
  longint accepted;

  regs_note("resetting instance a");
  reset_a(4);
  max_cycles = cycle + 300_000;
  foreach (results[w]) results[w] = 16'(w);

  regs_note("65,600 wrong-tag beats and 65,540 records with no entry");
  fork
    for (int k = 0; k < 1025; k++) lanes_a.send_words(8'h22, '1, results);
    begin
      for (int k = 0; k < 65_540; k++)
      dec_a.send_record(correction(k % 256, 1'b1, 1'b0, 1'b0, 1'b0, 0));
      dec_a.wait_records();
    end
  join
  lanes_a.wait_idle();
  wait_cycles(4);
  regs_expect(inst, RegAddrCntBeatTag, 32'hFFFF, 32'hFFFF_FFFF, "CNT_BEAT_TAG saturated");
  regs_expect(inst, RegAddrCntDecoderErr, 32'hFFFF, 32'hFFFF_FFFF, "CNT_DECODER_ERR saturated");

  regs_note("clearing both and counting three more of each");
  regs_set(inst, RegAddrCntBeatTag, 32'h0);
  regs_set(inst, RegAddrCntDecoderErr, 32'h0);
  for (int k = 0; k < 3; k++) begin
    lanes_a.send_beat(k, readout_beat(3, k, 16'h3));
    regs_send_record(inst, correction(k, 1'b1, 1'b0, 1'b0, 1'b0, 0), accepted);
    wait_cycles(2);
  end
  lanes_a.wait_idle();
  wait_cycles(4);
  regs_expect(inst, RegAddrCntBeatTag, 32'd3, 32'hFFFF_FFFF, "CNT_BEAT_TAG after the clear");
  regs_expect(inst, RegAddrCntDecoderErr, 32'd3, 32'hFFFF_FFFF, "CNT_DECODER_ERR after the clear");
endtask

// Resets of 1 to 12 cycles on each instance alone, with lane beats and a
// record offered inside the reset and in the cycle in which it ends
task automatic reset_lengths_test();
  longint low_cycle;
  longint release_cycle;

  for (int hold = 1; hold <= 12; hold++) begin
    for (int inst = 0; inst < 2; inst++) begin
      bit early = (hold + inst) % 2 == 0;

      regs_note($sformatf(
                "instance %s: reset for %0d cycles, transfers offered %s",
                regs_inst_name(
                    inst
                ),
                hold,
                early ? "inside it" : "as it ends"
                ));
      @(negedge clk);
      low_cycle = cycle;
      if (inst == 0) rst_n_a = 1'b0;
      else rst_n_b = 1'b0;
      fork
        begin
          repeat (hold) @(negedge clk);
          release_cycle = cycle;
          if (inst == 0) rst_n_a = 1'b1;
          else rst_n_b = 1'b1;
        end
        for (int lane = 0; lane < NumReadoutLanes; lane++)
        fork
          automatic int side = inst;
          automatic int lane_index = lane;
          regs_beat_at(side, lane_index, readout_beat(lane_index, lane_index, 16'h5AA5),
                       early ? low_cycle + 1 : low_cycle + hold);
        join_none
        begin
          regs_wait_until(early ? low_cycle + 1 : low_cycle + hold - 1);
          @(posedge clk);
          if (inst == 0) dec_a.send_record(correction(201, 1'b1, 1'b0, 1'b0, 1'b0, 0));
          else dec_b.send_record(correction(201, 1'b1, 1'b0, 1'b0, 1'b0, 0));
        end
      join
      if (inst == 0) begin
        dec_a.wait_records();
        lanes_a.wait_idle();
      end else begin
        dec_b.wait_records();
        lanes_b.wait_idle();
      end

      // Let the HELLO quiet time pass before the next reset
      wait_cycles(24);
      regs_expect(inst, RegAddrCntBeatTag, 32'd4, 32'hFFFF_FFFF, "beats offered around the reset");
      regs_expect(inst, RegAddrCntDecoderErr, 32'd1, 32'hFFFF_FFFF,
                  "record offered around the reset");
    end
  end
endtask

// Push a measure that reuses the ID of a measure about to commit, from 6
// cycles before to 4 cycles after the final record that commits it
task automatic measure_reuse_timing_test();
  int inst = 0;
  longint accepted;
  longint access_cycle;
  logic [31:0] unused;
  bit err;

  regs_note("resetting instance a, patch 0 measuring on context 0 with no map entry");
  reset_a(4);
  regs_patch(inst, 0, 0, 0, 3, 1);
  regs_start(inst, 5000, 8'h67, 20);

  for (int offset = -6; offset <= 4; offset++) begin
    int id = 8'hA0 + offset + 6;
    bit [63:0] instr = instr_measure(0, 0, 0, id, 0, PauliI);
    longint parity_index;

    // Let the first measure close its parity, then push the second beside
    // the final record of the first
    if (regs_phase(inst, cycle) > 20) regs_wait_phase(inst, regs_now_index(inst) + 1, 8);
    else regs_wait_phase(inst, regs_now_index(inst), 8);
    regs_push(inst, instr, "measure");
    parity_index = regs_now_index(inst) + 2;
    regs_wait_phase(inst, parity_index + 1, 32);
    regs_set(inst, RegAddrInstrLo, instr[31:0]);
    access_beside_record(inst, 1, RegAddrInstrHi, instr[63:32], correction(
                         id, 1'b1, 1'b0, 1'b0, 1'b0, 8'h67), offset, unused, err, access_cycle,
                         accepted);
    regs_note($sformatf(
              "measure reusing id 0x%02h pushed in cycle %0d, final record taken in cycle %0d, %s",
              id,
              access_cycle,
              accepted,
              err ? "refused" : "accepted"
              ));

    // Commit the second measure too, so that the ID is free again
    if (!err) begin
      regs_wait_phase(inst, regs_now_index(inst) + 3, 32);
      regs_send_record(inst, correction(id, 1'b1, 1'b0, 1'b0, 1'b0, 8'h67), accepted);
    end
    wait_cycles(8);
  end
endtask

// Wait for the commit of an ID, a round at a time
task automatic wait_committed(int inst, int id, int rounds);
  bit [31:0] outcome;
  for (int k = 0; k < rounds; k++) begin
    regs_get(inst, RegAddrOutcome + 12'(4 * id), outcome);
    if (outcome[1]) return;
    wait_cycles(RoundCycles);
  end
  regs_fail($sformatf("ID %0d did not commit within %0d rounds", id, rounds));
endtask

// Commit measures without reading the log until it holds 32 entries, then
// read it beside further commits, from 6 cycles before to 6 after
task automatic log_read_at_commit_test();
  int inst = 0;
  int id = 1;
  longint accepted;
  longint access_cycle;
  logic [31:0] unused;
  bit err;

  bit [31:0] status;

  regs_note("resetting instance a, four patches measuring on contexts with no map entry");
  reset_a(4);
  for (int patch = 0; patch < 4; patch++) regs_patch(inst, patch, 0, 0, 3, 1);
  regs_traffic_on[inst] = 1;
  regs_traffic_records_on[inst] = 1;
  regs_start(inst, 6000, 8'h68, 20);

  // Fill the log, four measures a round
  regs_note("filling the log");
  for (int batch = 0; batch < 8; batch++) begin
    if (regs_phase(inst, cycle) > 20) regs_wait_phase(inst, regs_now_index(inst) + 1, 8);
    else regs_wait_phase(inst, regs_now_index(inst), 8);
    for (int patch = 0; patch < 4; patch++) begin
      regs_push(inst, instr_measure(patch, 0, patch, id, patch, PauliI), "measure");
      id++;
    end
  end
  wait_committed(inst, id - 1, 40);
  regs_expect(inst, RegAddrLogStatus, 32'd32, 32'hFFFF_FFFF, "LOG_STATUS full");

  // Read beside the commit of one more measure each time
  regs_traffic_records_on[inst] = 0;
  for (int offset = -6; offset <= 6; offset++) begin
    longint parity_index;
    if (regs_phase(inst, cycle) > 20) regs_wait_phase(inst, regs_now_index(inst) + 1, 8);
    else regs_wait_phase(inst, regs_now_index(inst), 8);
    regs_push(inst, instr_measure(0, 0, 0, id, 0, PauliI), "measure");
    parity_index = regs_now_index(inst) + 2;
    regs_wait_phase(inst, parity_index + 1, 32);
    access_beside_record(inst, 0, RegAddrLogData, 0, correction(id, 1'b1, 1'b0, 1'b0, 1'b0, 8'h68),
                         offset, unused, err, access_cycle, accepted);
    regs_note($sformatf(
              "log read in cycle %0d, final record of id %0d taken in cycle %0d",
              access_cycle,
              id,
              accepted
              ));
    id++;
    wait_cycles(8);

    // Top the log up again after a read that left a free entry
    regs_get(inst, RegAddrLogStatus, status);
    if (status[5:0] < 32) begin
      if (regs_phase(inst, cycle) > 20) regs_wait_phase(inst, regs_now_index(inst) + 1, 8);
      else regs_wait_phase(inst, regs_now_index(inst), 8);
      regs_push(inst, instr_measure(1, 0, 1, id, 1, PauliI), "measure");
      parity_index = regs_now_index(inst) + 2;
      regs_wait_phase(inst, parity_index + 1, 32);
      regs_send_record(inst, correction(id, 1'b1, 1'b0, 1'b0, 1'b0, 8'h68), accepted);
      id++;
      wait_cycles(8);
    end
  end
  regs_traffic_on[inst] = 0;
endtask

// Raise late round, map conflict and log overflow, and drive irq through
// each of their enables alone
task automatic irq_enable_alone_test();
  int inst = 0;
  int id = 1;
  int tag;
  longint parity_index;
  bit [31:0] status;

  regs_note("resetting instance a, four patches measuring on contexts with no map entry");
  reset_a(4);
  for (int patch = 0; patch < 4; patch++) regs_patch(inst, patch, 0, 0, 3, 1);
  regs_traffic_on[inst] = 1;
  regs_traffic_records_on[inst] = 1;
  regs_start(inst, 7000, 8'h69, 20);

  // Overflow the log
  regs_note("33 commits into the log");
  for (int batch = 0; batch < 9; batch++) begin
    if (regs_phase(inst, cycle) > 20) regs_wait_phase(inst, regs_now_index(inst) + 1, 8);
    else regs_wait_phase(inst, regs_now_index(inst), 8);
    for (int patch = 0; patch < 4; patch++) begin
      regs_push(inst, instr_measure(patch, 0, patch, id, patch, PauliI), "measure");
      id++;
    end
  end
  wait_committed(inst, id - 1, 50);
  regs_expect(inst, RegAddrIrqStatus, 32'(1 << IrqLogOverflow), 32'hFFFF_FFFF,
              "log overflow cause");
  regs_set(inst, RegAddrIrqEnable, 32'(1 << IrqLogOverflow));
  regs_irq_line(inst, 1, "log overflow enable alone");
  regs_set(inst, RegAddrIrqEnable, 32'h0);
  regs_set(inst, RegAddrIrqStatus, RegIrqMask);

  // Send a beat of the previous round after the deadline
  regs_note("late beat at phase D+5");
  tag = regs_round_number(inst, regs_now_index(inst)) & 8'hFF;
  regs_beat_at(inst, 0, readout_beat(tag, 7, 16'h0001), regs_cycle_at(
               inst, regs_now_index(inst) + 1, 25));
  regs_wait_phase(inst, regs_now_index(inst) + 1, 30);
  regs_expect(inst, RegAddrIrqStatus, 32'(1 << IrqLate), 32'(1 << IrqLate), "late round cause");
  regs_set(inst, RegAddrIrqEnable, 32'(1 << IrqLate));
  regs_irq_line(inst, 1, "late round enable alone");
  regs_set(inst, RegAddrIrqEnable, 32'h0);
  regs_set(inst, RegAddrIrqStatus, RegIrqMask);

  // Change a map entry of context 1 while a measure holds it open
  regs_note("map swap deferred by the open context 1");
  regs_wait_phase(inst, regs_now_index(inst) + 1, 8);
  regs_push(inst, instr_measure(1, 0, 1, id, 1, PauliI), "measure on context 1");
  parity_index = regs_now_index(inst) + 2;
  regs_wait_phase(inst, parity_index - 1, 10);
  regs_map_entry(inst, 900, 1, 1);
  regs_set(inst, RegAddrMapCtrl, 32'h1);
  regs_wait_phase(inst, parity_index, 10);
  regs_get(inst, RegAddrIrqStatus, status);
  if (!status[IrqMapConflict]) regs_fail("the swap met no conflict on the open context 1");
  regs_set(inst, RegAddrIrqEnable, 32'(1 << IrqMapConflict));
  regs_irq_line(inst, 1, "map conflict enable alone");
  regs_set(inst, RegAddrIrqEnable, 32'h0);
  regs_set(inst, RegAddrIrqStatus, RegIrqMask);
  regs_wait_phase(inst, parity_index + 3, 10);
  regs_expect(inst, RegAddrMapCtrl, 32'h0, 32'h1, "MAP_CTRL once context 1 has closed");
  regs_traffic_on[inst] = 0;
endtask

// Dispatch
`LSC_TEST("strobe_writes", begin regs_begin("strobe_writes"); strobe_writes_test(); end)
`LSC_TEST("clear_beside_events",
          begin regs_begin("clear_beside_events"); clear_beside_events_test(); end)
`LSC_TEST("counter_resaturation",
          begin regs_begin("counter_resaturation"); counter_resaturation_test(); end)
`LSC_TEST("reset_lengths", begin regs_begin("reset_lengths"); reset_lengths_test(); end)
`LSC_TEST("measure_reuse_timing",
          begin regs_begin("measure_reuse_timing"); measure_reuse_timing_test(); end)
`LSC_TEST("log_read_at_commit",
          begin regs_begin("log_read_at_commit"); log_read_at_commit_test(); end)
`LSC_TEST("irq_enable_alone", begin regs_begin("irq_enable_alone"); irq_enable_alone_test(); end)

`ifdef VERILATOR
// Write a second coverage file in which every instance and generate index
// keeps its own count. The default file sums them per source location, so a
// cover property in a generate loop would count as reached once any index is.
// Guard the C++, because builds without coverage lack the counter class.
string coverage_instances_file;

final begin
  if ($value$plusargs("coverage_instances=%s", coverage_instances_file))
    $c(
        "\n#if VM_COVERAGE\n",
        "{ VerilatedCovContext* const coverage = Verilated::threadContextp()->coveragep();",
        " coverage->forcePerInstance(true); coverage->write(",
        coverage_instances_file,
        ");",
        " coverage->forcePerInstance(false); }",
        "\n#endif\n"
    );
end
`endif
