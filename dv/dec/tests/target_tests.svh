// Throughput, latency and agreement targets

// Cycles in which a beat was offered and ev_tready was low
longint event_held_cycles;
bit count_event_holds;
longint first_hold_cycle;
always @(posedge clk)
  if (count_event_holds && ev_tvalid === 1'b1 && ev_tready !== 1'b1) begin
    if (event_held_cycles == 0) first_hold_cycle = cycle;
    event_held_cycles++;
  end

task automatic add_target(string line);
  target_lines.push_back(line);
  note(line);
endtask

// Four distance-15 patches at 0.1% noise on C = B = 15, frames every 64 cycles
task automatic keeps_up_run();
  logic [31:0] worst;
  int rounds;
  int behind;
  rounds = 20000;
  if ($value$plusargs("rounds=%d", rounds)) note($sformatf("%0d rounds from +rounds", rounds));
  max_cycles = 64 * (rounds + 400) + 400_000;
  setup_tile('{15, 15, 15, 15}, no_seams, no_seams, no_kinds, 16'h0010, 15, 15);
  noise_rate = 0.001;
  note($sformatf("drawing %0d rounds", rounds));
  build_plan(16'h0010, rounds);
  note("streaming");
  count_event_holds = 1'b1;
  fork
    stream_plan(0, -1, 0);
    begin
      logic [31:0] early;
      longint start;
      start = cycle;
      for (int index = 0; index < 3; index++) begin
        int upto;
        upto = index == 0 ? 60 : (index == 1 ? 200 : 1000);
        while (cycle < start + 64 * upto) @(posedge clk);
        reg_read(RegMaxDecode, early);
        note($sformatf(
             "MAX_DECODE %0d cycles after %0d rounds, %0d event frames taken",
             early,
             upto,
             event_frames_seen
             ));
      end
    end
  join
  count_event_holds = 1'b0;
  if (event_held_cycles > 0)
    note($sformatf(
         "ev_tready first held a beat %0d cycles after the stream started",
         first_hold_cycle - plan_event_cycle[0]
         ));

  // A decoder that fell behind is not waited for: the rest of the frames
  // are dropped and the target is reported as missed
  behind = event_bfm.queued();
  if (behind > 0) begin
    note($sformatf(
         "%0d event beats still waiting when the last round ended, %0d event frames taken",
         behind,
         event_frames_seen
         ));
    event_bfm.abandon();
    reg_read(RegMaxDecode, worst);
    scoreboard_compare();
    note($sformatf(
         "%0d records and %0d frame beats predicted are left unchecked after the miss",
         expected_records.size(),
         expected_frames.size()
         ));
    expected_records.delete();
    expected_frames.delete();
    taken_records.delete();
    taken_frames.delete();
  end else begin
    mask_bfm.wait_idle();
    finish_run();
    reg_read(RegMaxDecode, worst);
    compare_truth(0);
  end
  add_target($sformatf(
             "target keeps up: worst window decode %0d cycles against C x 64 = 960 over %0d rounds, %s",
             worst,
             rounds,
             worst <= 960 ? "met" : "MISSED"
             ));
  add_target($sformatf(
             "target keeps up: ev_tready held low in %0d cycles with a beat offered, %0d of %0d event frames taken by the last round, %s",
             event_held_cycles,
             event_frames_seen,
             rounds,
             event_held_cycles == 0 ? "met" : "MISSED"
             ));
  if (behind == 0)
    add_target($sformatf(
               "target agreement: %0d of %0d records agree with the injected errors, frame flips %s, %0d of %0d beats equal to the model",
               truth_record_agree,
               truth_records,
               truth_frames_agree ? "agree" : "differ",
               records_compared + frames_compared - record_mismatches - frame_mismatches,
               records_compared + frames_compared
               ));
  if (worst > 960) fail("target keeps up missed: a window took longer than 960 cycles");
  if (event_held_cycles > 0) fail("target keeps up missed: ev_tready was held");
endtask

`LSC_DEC_TEST("keeps_up",
              begin
  keeps_up_run();
end)

// Every record by the end of round r + W + C + 1 with no backlog
task automatic latency_run(int commit, int buffer);
  longint deadline;
  longint worst_slack;
  int late;
  int checked;
  int rounds;
  logic [31:0] worst_window;
  rounds = 120;
  for (int round = 'h10; round < 'h10 + rounds; round++)
    listings.push_back('{round: round, ctx: round % 4, id: 1 + round % 250, seam: 1,
                       opens: 1'b0});
  setup_tile('{5, 5}, '{0}, '{1}, '{SeamZZ}, 16'h0010, commit, buffer);
  sparse_errors(16'h0010, rounds, 20, 1);
  build_plan(16'h0010, rounds);
  stream_plan();
  finish_run();
  worst_slack = 64'h7FFF_FFFF_FFFF_FFFF;
  late = 0;
  checked = 0;
  // Find each record's event frame by its operation, because the input drops
  // the first event frame after reset
  for (int index = 0; index < record_log.size(); index++) begin
    int frame;
    frame = -1;
    foreach (listings[listing])
    if (listings[listing].id == int'(record_log[index][7:0]))
      frame = listings[listing].round - 'h10;
    if (frame < 0 || frame >= plan_event_cycle.size()) begin
      fail($sformatf(
           "record %0d names op %0d, which no event frame listed", index, record_log[index][7:0]));
      continue;
    end
    deadline = plan_event_cycle[frame] + 64 * (commit + buffer + commit + 1);
    // Rounds in the last window wait for the flush, so they are left out
    if (frame + commit + buffer + 1 >= rounds) break;
    checked++;
    if (deadline - record_log_cycle[index] < worst_slack)
      worst_slack = deadline - record_log_cycle[index];
    if (record_log_cycle[index] > deadline) late++;
  end
  reg_read(RegMaxDecode, worst_window);
  note($sformatf("MAX_DECODE %0d cycles against C x 64 - 64 = %0d", worst_window, commit * 64 - 64
       ));

  // The rule holds with no backlog, which needs every window within
  // C x 64 - 64 cycles. Where a window took longer, the figures are printed
  // and the rule is not applied.
  if (worst_window > commit * 64 - 64)
    add_target($sformatf(
               "target record latency, C %0d B %0d: not applicable, a window took %0d cycles, more than C x 64 - 64 = %0d, so there was a backlog; %0d of %0d records late, least slack %0d cycles",
               commit,
               buffer,
               worst_window,
               commit * 64 - 64,
               late,
               checked,
               worst_slack
               ));
  else begin
    add_target($sformatf(
               "target record latency, C %0d B %0d: %0d of %0d records late, least slack %0d cycles before the end of round r + W + C + 1, %s",
               commit,
               buffer,
               late,
               checked,
               worst_slack,
               late == 0 ? "met" : "MISSED"
               ));
    if (late > 0) fail("target record latency missed");
  end
endtask

`LSC_DEC_TEST("record_latency",
              begin
  latency_run(4, 4);
end)

`LSC_DEC_TEST("record_latency_c15_b15",
              begin
  latency_run(15, 15);
end)

`LSC_DEC_TEST("record_latency_c16_b16",
              begin
  latency_run(16, 16);
end)

`LSC_DEC_TEST("record_latency_c1_b1",
              begin
  latency_run(1, 1);
end)
