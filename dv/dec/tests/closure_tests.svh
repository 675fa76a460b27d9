// Closure tests for mutants and coverage

// Drive random data on the event and mask inputs in every cycle without a
// transfer, which the decoder must ignore
bit idle_junk;

initial begin
  forever begin
    @(negedge clk);
    #1;
    if (idle_junk && event_bfm.ev_tvalid !== 1'b1) begin
      event_bfm.ev_tdata = {$urandom, $urandom};
      event_bfm.ev_tlast = 1'($urandom);
    end
    if (idle_junk && mask_bfm.mask_valid !== 1'b1) begin
      mask_bfm.mask_data = {$urandom, $urandom};
      mask_bfm.mask_last = 1'($urandom);
    end
  end
end

// Send the plan as stream_plan does, and write CTRL.FLUSH while the event
// frame of each round listed in flush_rounds is still coming in
task automatic stream_plan_flush_in_frame(int flush_rounds[$]);
  for (int slot = 0; slot <= plan.size(); slot++) begin
    longint slot_start;
    slot_start = cycle;
    if (slot < plan.size() && plan[slot].send_mask) put_mask_frame(plan[slot].mask);
    if (slot > 0 && plan[slot-1].send_event) begin
      plan_event_cycle.push_back(cycle);
      put_event_frame(plan[slot-1].frame, plan[slot-1].event_beats, plan[slot-1].event_last);
      foreach (flush_rounds[index])
      if (flush_rounds[index] == slot - 1) begin
        wait_cycles(3);
        note($sformatf(
             "CTRL.FLUSH while event frame %0d is coming in, %0d beats left",
             slot - 1,
             event_bfm.queued()
             ));
        if (event_bfm.queued() == 0) fail("the event frame ended before the flush was written");
        reg_write(RegCtrl, shadow_ctrl | 32'h0001_0000);
      end
    end
    while (cycle < slot_start + longint'(round_cycles)) @(posedge clk);
  end
  event_bfm.wait_idle();
  mask_bfm.wait_idle();
endtask

`LSC_DEC_TEST("closure_flush_in_frame",
              begin
  int flush_rounds[$];
  flush_rounds = '{9, 10, 23, 37};
  event_bfm.set_gap(30);
  stream_setup(3, 3, 56);
  stream_plan_flush_in_frame(flush_rounds);
  finish_run();
end)

`LSC_DEC_TEST("closure_idle_inputs",
              begin
  idle_junk = 1'b1;
  event_bfm.set_gap(20);
  stream_setup(4, 4, 64);
  plan[12].send_mask = 1'b0;
  plan[30].flush_after = 1'b1;
  stream_finish();
  compare_truth(0);
end)

// Small tiles at high noise with erased words and lost rounds, so that many
// clusters merge, touch the boundary and grow for several steps
`LSC_DEC_TEST("closure_noise",
              begin
  int distances[$];
  int commit;
  int buffer;
  max_cycles = 3_000_000;
  distances = '{3, 5, 7};
  commit = 1 + $urandom_range(5);
  buffer = $urandom_range(5, 1);
  for (int round = 'h104; round < 'h100 + 90; round += 7)
    injections.push_back('{round: round, kind: 2, index: $urandom_range(7)});
  injections.push_back('{round: 'h100 + 41, kind: 3, index: 0});
  rec_sink.set_backpressure(20);
  frm_sink.set_backpressure(20);
  memory_run(distances, commit, buffer, 96, 0, 0.01, 0);
end)

// Write GRAPH_SWAP at a different offset from each event frame, so that a
// write meets the cycle in which a header is taken. The named round lies far
// ahead, so no swap applies and each request replaces the last. The writes
// start after the second event frame, because the input drops the first one
// after reset and the second takes the swap to bank 0.
`LSC_DEC_TEST("closure_swap_at_header",
              begin
  round_t far_round;
  max_cycles = 400_000;
  stream_setup(4, 4, 40);
  load_graph(1);
  far_round = 16'h0040 + 16'h4000;
  for (int slot = 0; slot <= plan.size(); slot++) begin
    longint slot_start;
    slot_start = cycle;
    if (slot < plan.size()) put_mask_frame(plan[slot].mask);
    if (slot > 0)
      fork
        if (slot > 2 && slot < plan.size()) reg_write(RegGraphSwap, {15'h0, 1'b1, far_round});
        begin
          if (slot > 2) wait_cycles((slot - 3) % 6);
          plan_event_cycle.push_back(cycle);
          put_event_frame(plan[slot-1].frame, plan[slot-1].event_beats, plan[slot-1].event_last);
        end
      join
    while (cycle < slot_start + longint'(round_cycles)) @(posedge clk);
  end
  event_bfm.wait_idle();
  mask_bfm.wait_idle();
  finish_run();
end)

// List an operation on every context in every round and stall the record
// sink for several rounds at a time, so that the record queue fills
`LSC_DEC_TEST("closure_record_queue_full",
              begin
  for (int round = 'h42; round < 'h40 + 44; round++)
    for (int ctx = 0; ctx < 4; ctx++)
      listings.push_back('{round: round, ctx: ctx, id: 40 + ctx, seam: 1, opens: 1'b0});
  stream_setup(2, 2, 48);
  fork
    stream_plan();
    begin
      for (int burst = 0; burst < 4; burst++) begin
        wait_cycles(400);
        rec_sink.stall(1);
        wait_cycles(5 * 64);
        rec_sink.stall(0);
      end
    end
  join
  finish_run();
end)

// Hold an APB access over a reset, driven on the bus without the bus model so
// that it ends before reset does, and check that it changed nothing
`LSC_DEC_TEST("closure_access_in_reset",
              begin
  stream_setup(3, 5, 24);
  stream_plan(0, 12);
  fork
    reset_dut(6);
    begin
      @(negedge clk);
      apb.paddr  = RegIrqEnable;
      apb.pwrite = 1'b1;
      apb.pwdata = 32'h0000_001F;
      apb.pstrb  = 4'hF;
      apb.psel   = 1'b1;
      @(negedge clk);
      apb.penable = 1'b1;
      repeat (3) @(negedge clk);
      if (pready !== 1'b0) fail("pready is not low in reset");
      apb.psel    = 1'b0;
      apb.penable = 1'b0;
    end
  join
  wait_cycles(2);
  reg_check(RegIrqEnable, 32'h0);
  reg_check(RegCtrl, 32'h0000_0404);
end)

// Write every register with each byte strobe alone. Expected values follow
// the register table: a read-only register refuses the write and keeps its
// value, the others merge the strobed byte. Both banks are written whole
// first, and each swap check is let end, so that the counters stand still.
task automatic strobe_lanes();
  build_tile('{5, 3}, no_seams, no_seams, no_kinds);
  load_graph(0);
  load_graph(1);
  foreach (reg_table[index])
    for (int lane = 0; lane < 4; lane++) begin
      reg_info_t info;
      logic [31:0] data;
      logic [31:0] previous;
      logic [3:0] strb;
      info = reg_table[index];
      data = $urandom;
      strb = 4'(1 << lane);
      if (info.read_only) begin
        reg_read(info.offset, previous);
        reg_write_expect(info.offset, data, strb, 1);
        reg_check(info.offset, previous);
      end else
        case (info.offset)
          RegCtrl: begin
            reg_read(info.offset, previous);
            data[4:0]  = 5'(1 + $urandom_range(15));
            data[12:8] = 5'($urandom_range(16, 1));
            reg_write_expect(info.offset, data, strb, 0);
            reg_check(info.offset, strobe_merge(previous, data, strb) & info.readable);
          end
          RegGraphAddr, RegGraphData0, RegGraphData1, RegIrqEnable, RegOpAddr: begin
            reg_read(info.offset, previous);
            reg_write_expect(info.offset, data, strb, 0);
            reg_check(info.offset, strobe_merge(previous, data, strb) & info.readable);
          end
          RegGraphSwap: begin
            reg_write_expect(info.offset, data, strb, 0);
            wait_cycles(SwapCheckCycles + 80);
          end
          default: reg_write_expect(info.offset, data, strb, 0);
        endcase
    end
  check_counters();
endtask

`LSC_DEC_TEST("closure_strobe_lanes",
              begin
  strobe_lanes();
end)

// Write IRQ_STATUS back to back while events raise causes, so that writes
// meet events in the same cycle
bit hammer_irq;

// Leave a cycle after each write, because the bus model would otherwise
// never let another access in
task automatic hammer_irq_status();
  while (hammer_irq) begin
    reg_write(RegIrqStatus, 32'h0000_001F);
    wait_cycles(1);
  end
endtask

// Enable each cause alone while every raised cause is held
task automatic enable_each_cause();
  for (int cause = 0; cause < NumCauses; cause++) begin
    reg_write(RegIrqEnable, 32'(1 << cause));
    wait_cycles(3);
  end
  reg_write(RegIrqEnable, 32'h0);
endtask

// Flush, drain and clear the causes, then compare the counters
task automatic finish_cleared();
  event_bfm.wait_idle();
  wait_cycles(4);
  reg_write(RegCtrl, shadow_ctrl | 32'h0001_0000);
  drain_outputs();
  reg_write(RegIrqStatus, 32'h0000_001F);
  check_counters();
endtask

// Write a chain of entries into bank 1 in which each slot lists the next
// and none lists back, for a check that counts a listing every few cycles
task automatic load_asymmetric_bank(int first, int count);
  reg_write(RegGraphAddr, {21'h0, 1'b1, 10'(first)});
  for (int slot = first; slot < first + count; slot++) begin
    reg_write(RegGraphData0, 32'h1);
    reg_write(RegGraphData1, {21'h0, 1'b1, 10'(slot + 1)});
    reg_write(RegGraphData2, 32'h0);
  end
endtask

// Raise every cause, enable each alone, then clear IRQ_STATUS back to back
// while causes are raised. Bank 1 holds a chain of listings that are not
// edges, written over the tile when the bank is loaded whole first.
task automatic irq_causes(bit load_whole);
  max_cycles = 400_000;
  for (int round = 'h44; round < 'h40 + 60; round += 5)
    listings.push_back('{round: round, ctx: 1, id: 9, seam: 0, opens: 1'b0});
  stream_setup(4, 4, 64);
  plan[6].send_mask   = 1'b0;
  plan[12].send_mask  = 1'b0;
  plan[12].send_event = 1'b0;
  plan[40].send_mask  = 1'b0;
  foreach (plan[index])
    if (index >= 34 && index % 4 == 2) begin
      plan[index].send_mask  = 1'b0;
      plan[index].send_event = 1'b0;
    end
  if (load_whole) load_graph(1);
  load_asymmetric_bank(900, 60);
  swap_graph(1, 16'h0040 + 16'h4000);

  note("causes raised and held, each enabled alone");
  stream_plan(0, 30, 0);
  event_bfm.wait_idle();
  drain_outputs();
  enable_each_cause();

  note("IRQ_STATUS cleared back to back while causes are raised");
  hammer_irq = 1'b1;
  fork
    hammer_irq_status();
    begin
      longint check_end;
      swap_graph(1, 16'h0040 + 16'h4000, 0);
      check_end = cycle + SwapCheckCycles + 80;
      stream_plan(30, -1);
      while (cycle < check_end) @(posedge clk);
      hammer_irq = 1'b0;
    end
  join
  finish_cleared();
endtask

// Bank 1 holds only the chain, and its other entries are not written since
// reset
`LSC_DEC_TEST("closure_irq_causes",
              begin
  irq_causes(0);
end)

`LSC_DEC_TEST("closure_irq_causes_loaded",
              begin
  irq_causes(1);
end)

// Windows over capacity with the capacity cause enabled alone, IRQ_STATUS
// cleared back to back, and a swap check that shares the graph port with a
// busy engine
`LSC_DEC_TEST("closure_capacity_irq",
              begin
  max_cycles = 1_500_000;
  setup_tile('{15, 15, 15, 15}, no_seams, no_seams, no_kinds, 16'h0010, 8, 8);
  load_graph(1);
  noise_rate = 0.03;
  build_plan(16'h0010, 96);
  reg_write(RegIrqEnable, 32'h4);
  reg_write(RegGraphSwap, {15'h0, 1'b1, 16'h0010 + 16'h4000});
  hammer_irq = 1'b1;
  fork
    hammer_irq_status();
    begin
      stream_plan();
      hammer_irq = 1'b0;
    end
  join
  finish_cleared();
  report_max_decode();
  note($sformatf("%0d windows over capacity", model.counters[CntOverflow]));
end)

// Send the event and mask frames back to back, faster than the store takes
// them, so that the event input holds off headers before the store is full
`LSC_DEC_TEST("closure_frames_back_to_back",
              begin
  stream_setup(4, 4, 48);
  round_cycles = 18;
  stream_finish();
end)

`ifdef VERILATOR
// Write a second coverage file in which every instance and generate index
// keeps its own count, for the cover points. Guard the C++, because builds
// without coverage lack the counter class.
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
