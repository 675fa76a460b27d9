// Register reset, access and push tests

task automatic regs_reset_values_test();
  regs_note("resetting both instances");
  fork
    reset_a(8);
    reset_b(8);
  join

  for (int inst = 0; inst < 2; inst++) begin
    regs_note($sformatf("reading all %0d registers of instance %s", RegCount, regs_inst_name(inst)
              ));
    regs_check_reset_values(inst, "reset value of");
  end
endtask

// Write legal values to a read-write register and read them back
task automatic regs_check_read_write(int inst, reg_info_t info);
  bit [31:0] value;
  bit [31:0] data;
  bit [31:0] next;
  bit [ 3:0] strobes[6] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0000, 4'b0000};

  // Check whole-word writes
  for (int round = 0; round < 4; round++) begin
    value = reg_legal_value(info.range);
    if (round == 1)
      value = (~value & info.write_mask) | (info.range == RangeNone ? ~info.write_mask : 32'h0);
    if (round == 1 && !reg_range_ok(info.range, value)) value = reg_legal_value(info.range);
    regs_write_check(inst, info.addr, value, 4'hF, 0, {info.name, " legal write"});
    regs_expect(inst, info.addr, value & info.write_mask, 32'hFFFF_FFFF, {info.name, " read back"});
  end

  // Check byte strobes
  value = reg_legal_value(info.range);
  regs_write_check(inst, info.addr, value, 4'hF, 0, {info.name, " strobe base"});
  value &= info.write_mask;
  strobes[4] = 4'($urandom_range(15, 1));
  strobes[5] = 4'($urandom_range(15, 1));
  foreach (strobes[s]) begin
    data = reg_legal_value(info.range);
    next = reg_merge_strobes(value, data, strobes[s]) & info.write_mask;
    if (reg_range_ok(info.range, next)) begin
      regs_write_check(inst, info.addr, data, strobes[s], 0, {info.name, " strobe write"});
      value = next;
    end else begin
      regs_write_check(inst, info.addr, data, strobes[s], 1, {
                       info.name, " strobe write out of range"});
    end
    regs_expect(inst, info.addr, value, 32'hFFFF_FFFF, $sformatf(
                "%s after strobes %b", info.name, strobes[s]));
  end
endtask

// Write a value and expect acceptance by the range rule
task automatic regs_check_range(int inst, bit [11:0] addr, reg_range_e range, bit [31:0] mask,
                                bit [31:0] data, bit [3:0] strb, string what,
                                inout bit [31:0] value);
  bit [31:0] next = reg_merge_strobes(value, data, strb) & mask;
  bit legal = reg_range_ok(range, next);
  regs_write_check(inst, addr, data, strb, !legal, what);
  if (legal) value = next;
  regs_expect(inst, addr, value, 32'hFFFF_FFFF, {what, " read back"});
endtask

task automatic regs_access_test();
  bit [31:0] first_dump[RegCount];
  bit [31:0] second_dump[RegCount];
  bit [31:0] value;
  bit [31:0] data;
  bit err;
  logic [31:0] raw;
  int inst = 0;
  int unlisted = 0;

  regs_note("resetting instance a");
  reset_a(4);

  // Write every read-write field
  regs_note("writing and reading back every read-write field");
  for (int index = 0; index < RegCount; index++) begin
    reg_info_t info = reg_info(index);
    if (info.kind == RegKindPlain) regs_check_read_write(inst, info);
  end

  // Write CTRL without starting the cadence
  regs_note("checking CTRL without the run bit");
  for (int round = 0; round < 4; round++) begin
    data = $urandom & ~32'h1;
    regs_set(inst, RegAddrCtrl, data);
    regs_expect(inst, RegAddrCtrl, data & 32'h0000_FF02, 32'hFFFF_FFFF, "CTRL read back");
  end
  value = data & 32'h0000_FF02;
  data  = $urandom & ~32'h1;
  regs_write_check(inst, RegAddrCtrl, data, 4'b0010, 0, "CTRL session byte");
  value = reg_merge_strobes(value, data, 4'b0010) & 32'h0000_FF02;
  regs_expect(inst, RegAddrCtrl, value, 32'hFFFF_FFFF, "CTRL after a session byte write");
  regs_set(inst, RegAddrCtrl, 0);

  // Push one instruction through the pair
  regs_note("pushing one instruction and reading the pair back");
  value = 32'(instr_idle(5, 7));
  data  = 32'(instr_idle(5, 7) >> 32);
  regs_write_check(inst, RegAddrInstrLo, value, 4'hF, 0, "INSTR_LO");
  regs_write_check(inst, RegAddrInstrHi, data, 4'hF, 0, "INSTR_HI push of an idle instruction");
  regs_expect(inst, RegAddrInstrLo, value, 32'hFFFF_FFFF, "INSTR_LO after the push");
  regs_expect(inst, RegAddrInstrHi, data, 32'hFFFF_FFFF, "INSTR_HI after the push");
  regs_expect(inst, RegAddrQueue, 32'd1, 32'hFFFF_FFFF, "QUEUE after one push");
  value = 32'(instr_measure(6, 0, 2, 8'h5A, 6, PauliI));
  data  = 32'(instr_measure(6, 0, 2, 8'h5A, 6, PauliI) >> 32);
  regs_write_check(inst, RegAddrInstrLo, value, 4'hF, 0, "INSTR_LO");
  regs_write_check(inst, RegAddrInstrHi, data, 4'hF, 0, "INSTR_HI push of a measure");
  regs_expect(inst, RegAddrOutcome + 12'(4 * 8'h5A), 32'h1, 32'hFFFF_FFFF,
              "OUTCOME of the pushed measure");

  // Check every range rule
  regs_note("checking every range rule");
  value = 0;
  regs_get(inst, RegAddrDeadline, value);
  for (int d = 0; d < 64; d++)
    regs_check_range(inst, RegAddrDeadline, RangeDeadline, 32'h3F, 32'(d), 4'hF, $sformatf(
                     "DEADLINE %0d", d), value);
  regs_check_range(inst, RegAddrDeadline, RangeDeadline, 32'h3F, 32'hFFFF_FF05, 4'hF,
                   "DEADLINE 5 with reserved bits set", value);
  regs_check_range(inst, RegAddrDeadline, RangeDeadline, 32'h3F, 32'h0000_0000, 4'b1110,
                   "DEADLINE zero in unused bytes", value);
  regs_check_range(inst, RegAddrDeadline, RangeDeadline, 32'h3F, 32'h0000_0000, 4'b0001,
                   "DEADLINE zero in the low byte", value);

  regs_get(inst, RegAddrLinkTimeout, value);
  for (int t = 0; t < 20; t++)
    regs_check_range(inst, RegAddrLinkTimeout, RangeLinkTimeout, 32'hFF, 32'(t), 4'hF, $sformatf(
                     "LINK_TIMEOUT %0d", t), value);
  regs_check_range(inst, RegAddrLinkTimeout, RangeLinkTimeout, 32'hFF, 32'hFF, 4'hF,
                   "LINK_TIMEOUT 255", value);

  for (int patch = 0; patch < RegPatches; patch++) begin
    bit [11:0] cfg_addr = RegAddrPatchCfg + 12'(8 * patch);
    bit [11:0] range_addr = RegAddrPatchRange + 12'(8 * patch);
    int pairs[12][2] = '{
        '{1023, 1},
        '{1023, 2},
        '{0, 1024},
        '{0, 1025},
        '{0, 2047},
        '{1, 1023},
        '{1, 1024},
        '{512, 512},
        '{512, 513},
        '{1023, 0},
        '{1000, 24},
        '{1000, 25}
    };
    regs_get(inst, cfg_addr, value);
    for (int d = 0; d < 16; d++)
    regs_check_range(inst, cfg_addr, RangePatchCfg, 32'h10F, {23'b0, patch[0], 4'b0, 4'(d)}, 4'hF,
                     $sformatf("PATCH_CFG[%0d] distance %0d", patch, d), value);
    regs_check_range(inst, cfg_addr, RangePatchCfg, 32'h10F, 32'h0000_0002, 4'b0001, $sformatf(
                     "PATCH_CFG[%0d] distance 2 by strobe", patch), value);
    regs_check_range(inst, cfg_addr, RangePatchCfg, 32'h10F, 32'h0000_0100, 4'b0010, $sformatf(
                     "PATCH_CFG[%0d] enable by strobe", patch), value);
    regs_set(inst, cfg_addr, 32'h0000_0003);
    value = 32'h0000_0003;
    regs_check_range(inst, cfg_addr, RangePatchCfg, 32'h10F, 32'h0000_0000, 4'b0000, $sformatf(
                     "PATCH_CFG[%0d] with no strobe", patch), value);

    regs_get(inst, range_addr, value);
    foreach (pairs[k])
    regs_check_range(inst, range_addr, RangePatchRange, 32'h07FF_03FF, {
                     5'b0, 11'(pairs[k][1]), 6'b0, 10'(pairs[k][0])}, 4'hF, $sformatf(
                     "PATCH_RANGE[%0d] base %0d count %0d", patch, pairs[k][0], pairs[k][1]),
                     value);
    regs_set(inst, range_addr, {5'b0, 11'd24, 6'b0, 10'd1000});
    value = {5'b0, 11'd24, 6'b0, 10'd1000};
    regs_check_range(inst, range_addr, RangePatchRange, 32'h07FF_03FF, {5'b0, 11'd25, 16'h0},
                     4'b1100, $sformatf("PATCH_RANGE[%0d] count 25 by strobe", patch), value);
    regs_check_range(inst, range_addr, RangePatchRange, 32'h07FF_03FF, {16'h0, 6'b0, 10'd1001},
                     4'b0011, $sformatf("PATCH_RANGE[%0d] base 1001 by strobe", patch), value);
    regs_check_range(inst, range_addr, RangePatchRange, 32'h07FF_03FF, {5'b0, 11'd0, 16'h0},
                     4'b0100, $sformatf("PATCH_RANGE[%0d] count low byte 0 by strobe", patch),
                     value);
    regs_check_range(inst, range_addr, RangePatchRange, 32'h07FF_03FF, {16'h0, 6'b0, 10'd1001},
                     4'b0011, $sformatf("PATCH_RANGE[%0d] base 1001 by strobe", patch), value);
  end

  // Write every read-only register
  regs_note("writing every read-only register");
  for (int index = 0; index < RegCount; index++) begin
    reg_info_t info = reg_info(index);
    if (info.kind == RegKindReadOnly || info.kind == RegKindLogData) begin
      regs_get(inst, info.addr, value);
      regs_write_check(inst, info.addr, ~value, 4'hF, 1, {info.name, " is read-only"});
      regs_write_check(inst, info.addr, $urandom, 4'($urandom_range(15, 1)), 1, {
                       info.name, " is read-only"});
      regs_expect(inst, info.addr, value, 32'hFFFF_FFFF, {info.name, " after refused writes"});
    end
  end

  // Write status and control bits
  regs_note("checking LOG_STATUS, IRQ_STATUS and MAP_CTRL writes");
  regs_set(inst, RegAddrLogStatus, 32'hFFFF_FFFF);
  regs_expect(inst, RegAddrLogStatus, 32'h0000_0100, 32'hFFFF_FFFF, "LOG_STATUS after ones");
  regs_set(inst, RegAddrIrqStatus, 32'hFFFF_FFFF);
  regs_expect(inst, RegAddrIrqStatus, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS after ones");
  regs_set(inst, RegAddrMapCtrl, 32'hFFFF_FFFE);
  regs_expect(inst, RegAddrMapCtrl, 32'h0, 32'hFFFF_FFFF, "MAP_CTRL after ones without swap");
  regs_set(inst, RegAddrMapCtrl, 32'h1);
  wait_cycles(8);
  regs_expect(inst, RegAddrMapCtrl, 32'h0, 32'hFFFF_FFFF, "MAP_CTRL 8 cycles after a stopped swap");
  regs_expect(inst, RegAddrStatus, 32'h0, 32'hFFFF_FFFF, "STATUS after a stopped swap");

  // Clear the counters
  regs_note("checking that any write clears a counter");
  for (int push = 0; push < 3; push++) begin
    push_raw(inst, 64'hF000_0000_0000_0000, err);
    if (!err) regs_fail("a push with opcode 15 was accepted");
  end
  regs_expect(inst, RegAddrCntPushRefused, 32'd3, 32'hFFFF_FFFF,
              "CNT_PUSH_REFUSED after 3 refusals");
  regs_write_check(inst, RegAddrCntPushRefused, 32'h0000_0000, 4'b1000, 0,
                   "CNT_PUSH_REFUSED write of the top byte");
  regs_expect(inst, RegAddrCntPushRefused, 32'd0, 32'hFFFF_FFFF,
              "CNT_PUSH_REFUSED after a write of the top byte");
  for (int index = 0; index < RegCount; index++) begin
    reg_info_t info = reg_info(index);
    if (info.kind == RegKindCounter) begin
      regs_write_check(inst, info.addr, $urandom | 32'h1, 4'hF, 0, {info.name, " write"});
      regs_expect(inst, info.addr, 32'h0, 32'hFFFF_FFFF, {info.name, " after a write"});
    end
  end
  regs_set(inst, RegAddrIrqStatus, RegIrqMask);

  // Sweep the unlisted addresses
  regs_note("sweeping every unlisted address");
  regs_dump(inst, first_dump);
  for (int word = 0; word < 1024; word++) begin
    bit [11:0] addr = 12'(4 * word);
    if (!reg_listed(addr)) begin
      unlisted++;
      regs_read(inst, addr, raw, err);
      if (!err) regs_fail($sformatf("read of unlisted address 0x%03h gave no pslverr", addr));
      regs_write_check(inst, addr, $urandom, 4'hF, 1, "unlisted address");
    end
  end
  regs_dump(inst, second_dump);
  foreach (first_dump[index])
    if (first_dump[index] != second_dump[index])
      regs_fail($sformatf(
                "%s changed from 0x%08h to 0x%08h across the unlisted sweep",
                reg_info(
                    index
                ).name,
                first_dump[index],
                second_dump[index]
                ));
  regs_note($sformatf("%0d unlisted word addresses refused", unlisted));

  // Ignore address bits 1 and 0
  regs_note("checking that address bits 1 and 0 are ignored");
  for (int low = 1; low < 4; low++)
    regs_expect(inst, RegAddrId | 12'(low), 32'h4C53_0001, 32'hFFFF_FFFF,
                "ID at an unaligned address");
  data = $urandom & 32'hFFFF;
  regs_write_check(inst, RegAddrStartRound | 12'h3, data, 4'hF, 0, "START_ROUND at offset 3");
  regs_expect(inst, RegAddrStartRound, data, 32'hFFFF_FFFF, "START_ROUND after an unaligned write");
endtask

// Push refusals

task automatic regs_push_refusal_test();
  int inst = 0;

  regs_note("resetting instance a, cadence stopped and every patch disabled");
  reset_a(4);
  push_model_clear();

  // Refuse bad fields
  regs_note("bad field");
  for (int opcode = 7; opcode < 16; opcode++)
    push_step({4'(opcode), 60'h0}, RefuseBadField, $sformatf("opcode %0d", opcode));
  push_step(instr_merge(OpMergeZz, 2, 2, 0, 1, 2, PauliX), RefuseBadField,
            "merge ZZ naming patch 2 twice");
  push_step(instr_merge(OpMergeXx, 3, 3, 0, 1, 3, PauliX), RefuseBadField,
            "merge XX naming patch 3 twice");
  push_step(instr_split(4, 4, 0, 1, 4, PauliX), RefuseBadField, "split naming patch 4 twice");
  push_step(instr_merge(OpMergeZz, 0, 1, 0, 1, 2, PauliX), RefuseBadField,
            "merge with a byproduct on another patch");
  push_step(instr_split(0, 1, 0, 1, 7, PauliZ), RefuseBadField,
            "split with a byproduct on another patch");
  push_step(instr_measure(0, 0, 0, 1, 1, PauliX), RefuseBadField,
            "measure with a byproduct on another patch");
  push_step(instr_idle(0, 0), RefuseBadField, "idle with count 0");
  push_step(instr_cond_gate(0, 0, 0, CondAlways, 0, 1), RefuseBadField,
            "non-Pauli conditional with gate code 0");
  push_step(regs_with_role(instr_merge(OpMergeZz, 5, 6, 0, 1, 5, PauliX), 3), RefuseBadField,
            "merge with role 3");
  push_step(instr_cond_gate(5, 0, 0, 7, 3, 1), RefuseBadField, "conditional with condition 7");
  push_step(instr_cond_pauli(5, 0, 0, 7, PauliX, 1), RefuseBadField,
            "Pauli conditional with condition 7");
  push_run_plan(inst);

  // Refuse the unused role
  regs_note("role 3");
  push_step(regs_with_role(instr_merge(OpMergeZz, 0, 1, 0, 1, 0, PauliX), 3), RefuseBadField,
            "merge ZZ with role 3");
  push_step(regs_with_role(instr_merge(OpMergeXx, 0, 1, 0, 1, 0, PauliZ), 3), RefuseBadField,
            "merge XX with role 3");
  push_step(regs_with_role(instr_split(0, 1, 0, 1, 0, PauliI), 3), RefuseBadField,
            "split with role 3");
  push_run_plan(inst);

  // Refuse pushes out of sequence
  regs_note("sequence");
  push_step(instr_measure(7, 0, 3, 40, 7, PauliI), 0, "measure id 40 on patch 7");
  push_step(instr_split(0, 1, 0, 11, 0, PauliX), RefuseSequence, "split with no merge");
  push_step(instr_merge(OpMergeZz, 0, 1, 0, 10, 0, PauliX), 0,
            "merge ZZ of patches 0 and 1 on context 0");
  push_step(instr_merge(OpMergeXx, 1, 2, 1, 12, 1, PauliX), RefuseSequence,
            "merge on patch 1 while merged");
  push_step(instr_merge(OpMergeZz, 2, 0, 1, 12, 2, PauliX), RefuseSequence,
            "merge on patch 0 while merged");
  push_step(regs_with_role(instr_merge(OpMergeZz, 0, 2, 1, 12, 0, PauliX), 1), RefuseSequence,
            "owner merge on patch 0 while merged");
  push_step(instr_measure(0, 0, 2, 12, 0, PauliI), RefuseSequence, "measure on a merged patch");
  push_step(instr_rotate(1), RefuseSequence, "rotate on a merged patch");
  push_step(instr_idle(0, 3), RefuseSequence, "idle on a merged patch");
  push_step(instr_cond_gate(1, 40, 40, CondIf1, 3, 1), RefuseSequence,
            "conditional on a merged patch");
  push_step(instr_cond_gate(1, 99, 98, CondAnd, 3, 1), RefuseSequence,
            "conditional with unknown IDs on a merged patch");
  push_step(instr_split(0, 1, 1, 11, 0, PauliX), RefuseSequence, "split naming the wrong context");
  push_step(instr_split(0, 2, 0, 11, 0, PauliX), RefuseSequence, "split naming the wrong patch B");
  push_step(instr_split(2, 3, 0, 11, 2, PauliX), RefuseSequence,
            "split whose patch A has no merge");
  push_step(instr_split(2, 3, 0, 10, 2, PauliX), RefuseSequence,
            "split with a busy ID and no merge");
  push_step(instr_split(0, 1, 0, 10, 0, PauliX), RefuseIdBusy, "split reusing its merge's ID");
  push_step(instr_split(0, 1, 0, 11, 1, PauliZ), 0, "split of the merge");
  push_step(instr_measure(0, 0, 2, 13, 0, PauliI), 0, "measure on patch 0 after the split");
  push_step(instr_merge(OpMergeXx, 1, 2, 1, 14, 2, PauliZ), 0,
            "merge XX of patches 1 and 2 after the split");
  push_step(instr_split(2, 1, 1, 15, 1, PauliZ), 0, "split of patches 1 and 2 named in reverse");
  push_run_plan(inst);

  // Refuse busy IDs
  regs_note("ID busy");
  push_step(instr_measure(3, 0, 0, 40, 3, PauliI), RefuseIdBusy, "measure reusing in-flight id 40");
  push_step(instr_merge(OpMergeZz, 3, 4, 0, 13, 3, PauliX), RefuseIdBusy,
            "merge reusing in-flight id 13");
  push_step(instr_merge(OpMergeZz, 3, 4, 2, 16, 3, PauliX), 0, "merge of 3 and 4");
  push_step(instr_split(3, 4, 2, 14, 4, PauliX), RefuseIdBusy, "split reusing in-flight id 14");
  push_step(instr_split(3, 4, 2, 17, 4, PauliX), 0, "split of 3 and 4");
  push_run_plan(inst);

  // Refuse unknown IDs
  regs_note("ID unknown");
  push_step(instr_cond_gate(5, 200, 40, CondIf1, 3, 1), RefuseIdUnknown,
            "conditional on o0 with unknown id0");
  push_step(instr_cond_pauli(5, 200, 40, CondIf0, PauliX, 1), RefuseIdUnknown,
            "Pauli conditional on not o0 with unknown id0");
  for (int condition = CondXor1; condition <= CondOr; condition++) begin
    push_step(instr_cond_gate(5, 40, 201, condition, 4, 2), RefuseIdUnknown, $sformatf(
              "conditional %0d with unknown id1", condition));
    push_step(instr_cond_pauli(5, 202, 13, condition, PauliZ, 2), RefuseIdUnknown, $sformatf(
              "Pauli conditional %0d with unknown id0", condition));
  end
  push_step(instr_cond_gate(5, 40, 203, CondIf1, 5, 3), 0,
            "conditional on o0 with an unknown id1 that it does not await");
  push_step(instr_cond_gate(5, 204, 205, CondAlways, 6, 4), 0,
            "unconditional conditional with unknown IDs");
  push_step(instr_cond_gate(6, 13, 16, CondXor1, 7, 5), 0,
            "conditional awaiting two in-flight IDs");
  push_run_plan(inst);

  // Fill the conditionals
  regs_note("conditionals full");
  for (int cond = 3; cond < 16; cond++)
    push_step(instr_cond_gate(6, 40, 40, CondIf1, 3 + cond % 13, cond), 0, $sformatf(
              "conditional %0d", cond));
  push_step(instr_cond_gate(6, 40, 40, CondIf1, 3, 99), RefuseCondsFull, "seventeenth conditional");
  push_step(instr_cond_pauli(6, 40, 40, CondIf1, PauliX, 99), RefuseCondsFull,
            "seventeenth conditional, Pauli");
  push_step(instr_cond_gate(6, 210, 211, CondXor1, 3, 99), RefuseCondsFull,
            "seventeenth conditional with unknown IDs");
  push_step(instr_cond_gate(1, 40, 40, CondIf1, 0, 99), RefuseBadField,
            "seventeenth conditional with gate code 0");
  push_run_plan(inst);

  // Fill the queue
  regs_note($sformatf("queue full at 64, %0d queued so far", push_level));
  for (int level = push_level; level < 64; level++) begin
    if (level % 8 == 0)
      push_step(instr_measure(7, 0, 1, 100 + level / 8, 7, PauliI), 0, $sformatf(
                "measure id %0d", 100 + level / 8));
    else push_step(instr_idle(level % 8, 1 + level), 0, $sformatf("idle number %0d", level));
  end
  push_step(instr_idle(0, 1), RefuseQueueFull, "idle into a full queue");
  push_step(instr_rotate(2), RefuseQueueFull, "rotate into a full queue");
  push_step(instr_measure(7, 0, 1, 250, 7, PauliI), RefuseQueueFull, "measure into a full queue");
  push_step(instr_measure(7, 0, 1, 40, 7, PauliI), RefuseQueueFull,
            "measure with a busy ID into a full queue");
  push_step(instr_cond_gate(5, 210, 211, CondXor1, 3, 99), RefuseQueueFull,
            "conditional into a full queue");
  push_step(instr_idle(0, 0), RefuseBadField, "bad idle into a full queue");
  push_step(regs_with_role(instr_merge(OpMergeZz, 0, 1, 0, 251, 0, PauliX), 2), RefuseQueueFull,
            "partner merge into a full queue");
  push_step(instr_merge(OpMergeZz, 0, 1, 0, 251, 0, PauliX), RefuseQueueFull,
            "merge into a full queue");
  push_run_plan(inst);

  // Empty the queue by reset
  regs_note("resetting and checking that the queue is empty");
  reset_a(4);
  regs_expect(inst, RegAddrQueue, 32'h0, 32'hFFFF_FFFF, "QUEUE after reset");
  regs_expect(inst, RegAddrOutcome + 12'(4 * 40), 32'h0, 32'hFFFF_FFFF, "OUTCOME[40] after reset");
endtask
