// Event input edges and window size changes

//--------------------------------------------------------------------------
// Idle event input
//--------------------------------------------------------------------------

// Beats driven on the event input in every cycle with ev_tvalid low: 0 none,
// 1 random, 2 random beats that look like the next header. With
// idle_round_hint_on, some of them carry a round from idle_round_hint on.
int idle_beat_mode;
longint idle_beat_cycles;
bit idle_round_hint_on;
round_t idle_round_hint;

function automatic beat_t header_like_beat();
  beat_t  beat;
  round_t round;
  int     pick;
  beat  = {$urandom, $urandom};
  round = model.previous_round;
  pick  = $urandom_range(4);
  case (pick)
    0: round = round + 16'd1;
    1: round = round + 16'd2;
    2: round = round;
    3: round = round - 16'd1;
    default: round = round_t'($urandom);
  endcase
  if (idle_round_hint_on && $urandom_range(2) == 0)
    round = idle_round_hint + round_t'($urandom_range(3));
  beat[15:0] = round;
  if ($urandom_range(1)) beat[63:56] = model.previous_session;
  return beat;
endfunction

// Drive just after the bus model's falling-edge update
initial begin
  forever begin
    @(negedge clk);
    #1;
    if (idle_beat_mode != 0 && event_bfm.ev_tvalid !== 1'b1) begin
      event_bfm.ev_tdata = idle_beat_mode == 2 ? header_like_beat() : {$urandom, $urandom};
      event_bfm.ev_tlast = 1'($urandom);
      idle_beat_cycles++;
    end
  end
end

//--------------------------------------------------------------------------
// Sending rounds
//--------------------------------------------------------------------------

// Plan entries whose mask frame has been sent, entries whose next event
// frame follows at once, and CTRL.FLUSH writes placed in or after a frame
bit mask_sent[int];
bit join_next[int];
int flush_in_frame[int];
bit flush_after_frame[int];

function automatic bit joined(int index);
  return join_next.exists(index);
endfunction

task automatic send_mask_once(int index);
  if (index < plan.size() && !mask_sent.exists(index) && plan[index].send_mask) begin
    put_mask_frame(plan[index].mask);
    mask_sent[index] = 1'b1;
  end
endtask

// Send the mask frames that the event frames of step index and the ones
// joined to it need, ahead of their headers
task automatic send_masks_ahead(int index);
  send_mask_once(index);
  while (joined(
      index
  )) begin
    index++;
    send_mask_once(index);
  end
endtask

// Wait until the input has taken a number of beats more than before
task automatic wait_beats_taken(longint sent_before, int beats);
  do begin
    @(posedge clk);
    #1;
  end while (event_bfm.beats_sent < sent_before + longint'(beats));
endtask

task automatic write_flush();
  reg_write(RegCtrl, shadow_ctrl | 32'h0001_0000);
endtask

// Send the event frames of plan entries from to upto - 1, one step a round.
// Each step sends the mask frames of the next step first, so that every
// event frame finds its mask frame kept.
task automatic send_rounds(int from, int upto);
  int index;
  index = from;
  send_masks_ahead(from);
  while (index < upto) begin
    longint start;
    int first;
    start = cycle;
    first = index;
    while (joined(index) && index + 1 < upto) index++;
    send_masks_ahead(index + 1);
    for (int entry = first; entry <= index; entry++) begin
      longint sent_before;
      sent_before = event_bfm.beats_sent + longint'(event_bfm.queued());
      plan_event_cycle.push_back(cycle);
      if (plan[entry].send_event)
        put_event_frame(plan[entry].frame, plan[entry].event_beats, plan[entry].event_last);
      if (flush_in_frame.exists(entry)) begin
        wait_beats_taken(sent_before, flush_in_frame[entry]);
        note($sformatf("CTRL.FLUSH after %0d beats of event frame %0d", flush_in_frame[entry], entry
             ));
        write_flush();
      end
    end
    if (flush_after_frame.exists(index)) begin
      event_bfm.wait_idle();
      wait_cycles(3);
      note($sformatf("CTRL.FLUSH with the input idle after event frame %0d", index));
      write_flush();
    end
    index++;
    while (cycle < start + longint'(round_cycles)) @(posedge clk);
  end
  event_bfm.wait_idle();
  mask_bfm.wait_idle();
endtask

// Operations every third round, on the seam or, for one ID in five, on no
// seam
task automatic list_every_third(int first_round, int count);
  for (int round = first_round + 2; round < first_round + count - 1; round += 3)
    listings.push_back('{round: int'(round_t'(round)), ctx: round % 4, id: 64 + round % 16,
                       seam: (round % 16 % 5 == 0) ? 0 : 1, opens: 1'b0});
endtask

//--------------------------------------------------------------------------
// Idle beats, gaps and sessions
//--------------------------------------------------------------------------

// Header-like beats on the idle input between frames and in the cycle after
// every last beat, with round gaps, a repeated round, a round that goes back,
// session changes and flushes between frames
`LSC_DEC_TEST("input_idle_beats",
              begin
  max_cycles = 400_000;
  idle_beat_mode = 2;
  list_every_third('h40, 96);
  stream_setup(4, 4, 96);
  plan[12].send_mask  = 1'b0;
  plan[12].send_event = 1'b0;
  plan[22].frame.round = plan[21].frame.round;
  plan[22].mask.round = plan[21].mask.round;
  plan[34].frame.round = plan[33].frame.round - 16'd6;
  plan[34].mask.round = plan[33].mask.round - 16'd6;
  for (int index = 48; index < plan.size(); index++) plan[index].frame.session = 8'hA3;
  flush_after_frame[28] = 1'b1;
  flush_after_frame[60] = 1'b1;
  flush_after_frame[61] = 1'b1;
  send_rounds(0, 40);
  check_counters(1);
  note("random idle beats, and idle cycles inside frames too");
  idle_beat_mode = 1;
  event_bfm.set_gap(25);
  send_rounds(40, plan.size());
  finish_run();
  note($sformatf("%0d idle cycles with a beat driven", idle_beat_cycles));
end)

// Gaps and session changes, across the wrap of round numbers, with gap
// frames that follow the frame before at once and flushes written in and
// before them
`LSC_DEC_TEST("input_gaps_sessions",
              begin
  round_t first;
  max_cycles = 400_000;
  idle_beat_mode = 2;
  first = 16'hFFD0;
  list_every_third(int'(first), 96);
  setup_tile('{5, 5}, '{0}, '{1}, '{SeamZZ}, first, 3, 5);
  sparse_errors(first, 96, 16, 1);
  build_plan(first, 96);

  // Round 10 never sent, flush in the gap frame after it
  plan[10].send_mask = 1'b0;
  plan[10].send_event = 1'b0;
  flush_in_frame[11] = 5;

  // Round 19 sent twice, the second time at once after the first
  plan[20].frame.round = plan[19].frame.round;
  plan[20].mask.round = plan[19].mask.round;
  join_next[19] = 1'b1;

  // A round six back, after a flush with the input idle
  plan[30].frame.round = plan[29].frame.round - 16'd6;
  plan[30].mask.round = plan[29].mask.round - 16'd6;
  flush_after_frame[29] = 1'b1;

  // Session changes, one at once after the frame before and one with a gap
  for (int index = 55; index < plan.size(); index++) plan[index].frame.session = 8'h66;
  join_next[54] = 1'b1;
  plan[69].send_mask = 1'b0;
  plan[69].send_event = 1'b0;
  for (int index = 70; index < plan.size(); index++) plan[index].frame.session = 8'h67;
  flush_in_frame[70] = 1;
  note($sformatf(
       "rounds %04h to %04h, wrapping at entry %0d",
       plan[0].frame.round,
       plan[$].frame.round,
       'h30
       ));
  send_rounds(0, plan.size());
  finish_run();
end)

//--------------------------------------------------------------------------
// Header held while the layer store is full
//--------------------------------------------------------------------------

bit header_settle;

// Offer a header with ev_tvalid driven by the test, changing its data and
// dropping ev_tvalid now and then until header_settle is set, then offering
// header itself. Returns the beat taken.
task automatic offer_changing_header(beat_t header, output beat_t taken);
  bit done;
  int pick;
  done = 1'b0;
  while (!done) begin
    beat_t data;
    bit valid;
    @(negedge clk);
    #2;
    data  = header;
    valid = 1'b1;
    if (!header_settle) begin
      pick = $urandom_range(4);
      case (pick)
        0:
        if (idle_round_hint_on) data[15:0] = idle_round_hint + round_t'($urandom_range(3));
        else data[15:0] = header[15:0] + 16'($urandom_range(3, 1));
        1: data[63:56] = header[63:56] ^ 8'($urandom_range(255, 1));
        2: data[16] = !header[16];
        3: data[55:20] = {$urandom, 4'($urandom)};
        default: ;
      endcase
      valid = $urandom_range(3) != 0;
    end
    event_bfm.ev_tvalid = valid;
    event_bfm.ev_tdata  = data;
    event_bfm.ev_tlast  = 1'b0;
    @(posedge clk);
    if (valid && ev_tready === 1'b1) begin
      taken = data;
      done  = 1'b1;
    end
  end
endtask

// Queue the beats of a frame after its header
task automatic put_frame_tail(event_frame_t frame);
  beat_t data[$];
  bit last[$];
  event_frame_beats(frame, data, last);
  for (int index = 1; index < data.size(); index++) event_bfm.put_beat(data[index], last[index]);
endtask

// Stall both sinks and send rounds until the store holds 64 layers
task automatic fill_store(int from, output int next_index);
  logic [31:0] status;
  int index;
  rec_sink.stall(1'b1);
  frm_sink.stall(1'b1);
  index = from;
  send_mask_once(from);
  do begin
    longint start;
    start = cycle;
    send_mask_once(index + 1);
    put_event_frame(plan[index].frame, EventFrameBeats, EventFrameBeats - 1);
    index++;
    while (event_bfm.queued() > 0 && cycle < start + 200) @(posedge clk);
    if (event_bfm.queued() > 0) begin
      fail($sformatf("event frame %0d held at its header before STATUS showed 64 layers", index - 1
           ));
      break;
    end
    while (cycle < start + longint'(round_cycles)) @(posedge clk);
    wait_cycles(16);
    reg_read(RegStatus, status);
  end while (status[6:0] < 64 && index + 2 < plan.size());
  event_bfm.wait_idle();
  reg_read(RegStatus, status);
  note($sformatf("%0d layers stored after event frame %0d", status[6:0], index - 1));
  if (status[6:0] != 64) fail("the layer store did not fill");
  next_index = index;
endtask

// Offer the header of plan entry index while the store is full, changing it
// for hold cycles, then release the sinks. With settle set, the header
// settles to its planned value before the release, else it keeps changing.
task automatic held_header(int index, int hold, bit settle);
  beat_t taken;
  longint offered;
  int low_cycles;
  header_settle = 1'b0;
  offered = cycle;
  low_cycles = 0;
  fork
    offer_changing_header(event_header(plan[index].frame), taken);
    begin
      repeat (hold) begin
        @(posedge clk);
        if (ev_tready === 1'b0) low_cycles++;
      end
      if (settle) header_settle = 1'b1;
      wait_cycles(2);
      note($sformatf("ev_tready low in %0d of %0d cycles, releasing the sinks", low_cycles, hold));
      if (low_cycles != hold) fail("ev_tready rose while the store held 64 layers");
      rec_sink.stall(1'b0);
      frm_sink.stall(1'b0);
    end
  join
  header_settle = 1'b0;
  put_frame_tail(plan[index].frame);
  note($sformatf(
       "header %016h taken %0d cycles after it was first offered, planned %016h",
       taken,
       cycle - offered,
       event_header(
           plan[index].frame
       )
       ));
  if (settle && taken !== event_header(plan[index].frame))
    fail("the header taken is not the one offered once it settled");
endtask

`LSC_DEC_TEST("input_header_held",
              begin
  int next_index;
  max_cycles = 600_000;
  round_cycles = 24;
  list_every_third('h40, 300);
  stream_setup(1, 1, 300);
  send_rounds(0, 4);

  note("store filled, then a header that changes before it settles");
  fill_store(4, next_index);
  send_mask_once(next_index + 1);
  held_header(next_index, 40, 1'b1);
  event_bfm.wait_idle();
  round_cycles = 64;
  send_rounds(next_index + 1, next_index + 12);
  drain_outputs();
  check_counters(1);

  note("store filled again, then a header that changes until it is taken");
  round_cycles = 24;
  fill_store(next_index + 12, next_index);
  send_mask_once(next_index + 1);
  held_header(next_index, 30, 1'b0);
  event_bfm.wait_idle();
  round_cycles = 64;
  send_rounds(next_index + 1, next_index + 12);
  finish_run();
end)

//--------------------------------------------------------------------------
// Resets of the decoder alone
//--------------------------------------------------------------------------

// Configure again after a reset, with bank 0 taken from plan entry index on
task automatic configure_after_reset(int index);
  set_ctrl(4, 4);
  load_tile_slots(tile_slots(), plan[index].frame.round);
  wait_cycles(SwapCheckCycles + 80);
  load_op_table();
  mask_sent.delete();
endtask

// Reset in the cycle after the header of plan entry index is taken, for one
// cycle, and let the rest of the frame come after the reset. A register read
// and a mask frame start in the first cycle after it too.
task automatic reset_after_header_tail(int index);
  longint sent_before;
  logic [31:0] data;
  sent_before = event_bfm.beats_sent;
  put_event_frame(plan[index].frame, EventFrameBeats, EventFrameBeats - 1);
  wait_beats_taken(sent_before, 1);
  @(negedge clk);
  rst_n = 1'b0;
  model_reset();
  mask_bfm.clear();
  if (event_bfm.beats_sent != sent_before + 1)
    fail(
        $sformatf(
        "%0d beats taken before the reset, not the header alone", event_bfm.beats_sent - sent_before
        ));
  put_mask_frame(plan[index+1].mask);
  fork
    begin
      reg_read(RegId, data);
      if (data !== 32'h4C44_0001) fail($sformatf("ID reads %08h in the first access", data));
    end
    begin
      @(negedge clk);
      rst_n = 1'b1;
    end
  join
  event_bfm.wait_idle();
  note($sformatf(
       "%0d beats of the tail taken after the reset", event_bfm.beats_sent - sent_before - 1));
endtask

`LSC_DEC_TEST("input_reset_points",
              begin
  longint sent_before;
  max_cycles = 900_000;
  idle_beat_mode = 2;
  list_every_third('h40, 200);
  stream_setup(4, 4, 200);
  send_rounds(0, 20);

  note("reset with the input idle and header-like beats on ev_tdata");
  wait_cycles(5);
  reset_checked(2, plan[20].frame, plan[21].mask);
  configure_after_reset(22);
  send_rounds(22, 50);
  check_counters(1);

  note("reset after nine beats of an event frame");
  sent_before = event_bfm.beats_sent;
  put_event_frame(plan[50].frame, EventFrameBeats, EventFrameBeats - 1);
  wait_beats_taken(sent_before, 9);
  reset_checked(3, plan[51].frame, plan[52].mask);
  configure_after_reset(53);
  send_rounds(53, 80);
  check_counters(1);

  note("reset right after a header, and a new frame in the first cycle after it");
  sent_before = event_bfm.beats_sent;
  put_event_frame(plan[80].frame, EventFrameBeats, EventFrameBeats - 1);
  wait_beats_taken(sent_before, 1);
  reset_checked(1, plan[81].frame, plan[82].mask);
  configure_after_reset(83);
  send_rounds(83, 110);
  check_counters(1);

  note("reset right after a header, with the rest of the frame after it");
  reset_after_header_tail(110);
  configure_after_reset(112);
  send_rounds(112, 140);
  check_counters(1);

  note("reset with the input idle, layers stored and both outputs stalled");
  rec_sink.stall(1'b1);
  frm_sink.stall(1'b1);
  send_rounds(140, 150);
  reset_checked(4, plan[150].frame, plan[151].mask);
  configure_after_reset(152);
  send_rounds(152, plan.size());
  finish_run();
end)

//--------------------------------------------------------------------------
// Frames cut short
//--------------------------------------------------------------------------

`LSC_DEC_TEST("input_cut_frames",
              begin
  max_cycles = 400_000;
  idle_beat_mode = 2;
  list_every_third('h40, 90);
  stream_setup(4, 4, 90);

  // One-beat and two-beat frames with ev_tlast, each followed at once by a
  // whole frame
  plan[10].event_beats = 1;
  plan[10].event_last = 0;
  join_next[10] = 1'b1;
  plan[18].event_beats = 2;
  plan[18].event_last = 1;
  join_next[18] = 1'b1;

  // 18 beats with no ev_tlast, so the frame after it is dropped up to its
  // ev_tlast and the one after that is a gap
  plan[26].event_last = 99;
  join_next[26] = 1'b1;
  join_next[27] = 1'b1;

  // 17 beats with ev_tlast, then a whole frame at once
  plan[36].event_beats = 17;
  plan[36].event_last = 16;
  join_next[36] = 1'b1;

  // A one-beat frame with no mask frame
  plan[44].event_beats = 1;
  plan[44].event_last = 0;
  plan[44].send_mask = 1'b0;
  join_next[44] = 1'b1;

  // Two cut frames back to back, then a whole frame
  plan[52].event_beats = 2;
  plan[52].event_last = 1;
  plan[53].event_beats = 1;
  plan[53].event_last = 0;
  join_next[52] = 1'b1;
  join_next[53] = 1'b1;

  // Ten beats with no ev_tlast: the next frame's first eight beats complete
  // an 18-beat frame, and its tail is dropped
  plan[62].event_beats = 10;
  plan[62].event_last = 99;
  join_next[62] = 1'b1;

  // A one-beat frame with the lost bit, then a whole frame
  plan[70].frame.lost = 1'b1;
  plan[70].event_beats = 1;
  plan[70].event_last = 0;
  join_next[70] = 1'b1;

  send_rounds(0, 30);
  check_counters(1);
  send_rounds(30, plan.size());
  finish_run();
end)

//--------------------------------------------------------------------------
// Window sizes changed while layers are stored
//--------------------------------------------------------------------------

// Drain the outputs, so that the decoder has run every window that the model
// has, then write new window sizes with layers still stored
task automatic resize_stored(int commit, int buffer);
  logic [31:0] status;
  event_bfm.wait_idle();
  drain_outputs();
  reg_read(RegStatus, status);
  note($sformatf(
       "C %0d and B %0d with %0d layers stored (the model %0d), window running %b",
       commit,
       buffer,
       status[6:0],
       model.stored_layers(),
       status[8]
       ));
  if (status[6:0] == 0) fail("no layer stored when the window sizes change");
  if (status[6:0] != model.stored_layers())
    fail($sformatf(
         "STATUS shows %0d layers stored, the model %0d", status[6:0], model.stored_layers()));
  set_ctrl(commit, buffer);
  reg_check(RegCtrl, {19'h0, 5'(buffer), 3'h0, 5'(commit)});
endtask

// Refused CTRL writes with layers stored, each of which must change nothing
task automatic refused_ctrl_writes();
  logic [31:0] previous;
  reg_read(RegCtrl, previous);
  reg_write_expect(RegCtrl, 32'h0001_0003, 4'hF, 1);
  reg_write_expect(RegCtrl, 32'h0001_0500, 4'hF, 1);
  reg_write_expect(RegCtrl, 32'h0000_1111, 4'hF, 1);
  reg_write_expect(RegCtrl, 32'h0001_1F01, 4'hF, 1);
  reg_check(RegCtrl, previous);
endtask

// Next plan entry of the tests below
int step_index;

// Queue the event frame of the next plan entry alone, with the mask frame of
// the entry after it
task automatic queue_next_frame();
  send_mask_once(step_index + 1);
  put_event_frame(plan[step_index].frame, EventFrameBeats, EventFrameBeats - 1);
  step_index++;
endtask

// Send event frames one at a time, with no backlog, until the model runs a
// window, then write new window sizes once STATUS shows the decoder running
// that window. Both then take the new sizes from the next window on.
task automatic resize_in_window(int commit, int buffer);
  logic [31:0] status;
  int unsigned windows;
  longint last_beat;
  longint stored_seen;
  int unsigned stored_before;
  event_bfm.wait_idle();
  drain_outputs();
  windows = model.counters[CntWindows];
  while (model.counters[CntWindows] == windows && step_index + 2 < plan.size()) begin
    reg_read(RegStatus, status);
    stored_before = status[6:0];
    queue_next_frame();
    event_bfm.wait_idle();
    last_beat = cycle;
    if (model.counters[CntWindows] == windows) wait_cycles(40);
  end
  status = '0;
  stored_seen = -1;
  for (int tries = 0; tries < 200 && !status[8]; tries++) begin
    reg_read(RegStatus, status);
    if (stored_seen < 0 && status[6:0] != stored_before) stored_seen = cycle;
  end
  note($sformatf(
       "%0d cycles from the last beat to STATUS showing the layer stored, %0d to the window running",
       stored_seen - last_beat,
       cycle - last_beat
       ));
  if (!status[8]) fail("STATUS never showed the window running");
  set_ctrl(commit, buffer);
  note($sformatf("C %0d and B %0d written with a window running", commit, buffer));
endtask

// Send rounds until the model's store holds a layer above every window it
// has run, so that some layers stay stored
task automatic send_until_stored(int count);
  send_rounds(step_index, step_index + count);
  step_index += count;
  while (model.stored_layers() == 0 && step_index + 1 < plan.size()) begin
    send_rounds(step_index, step_index + 1);
    step_index++;
  end
endtask

`LSC_DEC_TEST("input_window_resize",
              begin
  max_cycles = 800_000;
  idle_beat_mode = 2;
  list_every_third('h40, 240);
  stream_setup(4, 4, 240);
  step_index = 0;

  note("smaller window than the layers stored");
  send_until_stored(14);
  resize_stored(2, 1);
  send_until_stored(20);

  note("larger window, then the largest");
  resize_stored(7, 9);
  send_until_stored(30);
  resize_stored(16, 16);
  send_until_stored(45);

  note("refused writes, then the smallest window with many layers stored");
  refused_ctrl_writes();
  resize_stored(1, 1);
  send_until_stored(12);

  note("C changed alone, then B alone, each as a window starts");
  resize_in_window(5, 1);
  send_until_stored(9);
  resize_in_window(5, 6);
  send_until_stored(20);

  note("CTRL.FLUSH right after a header, in mid-frame and with the input idle");
  flush_in_frame[step_index+2] = 1;
  flush_in_frame[step_index+9] = 11;
  flush_after_frame[step_index+15] = 1'b1;
  send_until_stored(20);
  resize_stored(3, 2);
  flush_in_frame[step_index+4] = 6;
  send_rounds(step_index, plan.size());
  finish_run();
end)

// CTRL.FLUSH and new window sizes in one write, and a flush that completes
// in the second cycle after a last beat, so that the frame is stored before
// the flush
`LSC_DEC_TEST("input_flush_resize",
              begin
  max_cycles = 400_000;
  idle_beat_mode = 2;
  list_every_third('h40, 120);
  stream_setup(4, 4, 120);
  step_index = 0;
  send_until_stored(13);
  event_bfm.wait_idle();
  drain_outputs();
  note($sformatf("CTRL.FLUSH with C 2 and B 3, %0d layers stored", model.stored_layers()));
  reg_write(RegCtrl, 32'h0001_0302);
  send_until_stored(30);

  note("CTRL.FLUSH as soon as a last beat is taken");
  for (int flush_index = 0; flush_index < 3; flush_index++) begin
    longint sent_before;
    send_mask_once(step_index);
    send_mask_once(step_index + 1);
    wait_cycles(24);
    sent_before = event_bfm.beats_sent;
    put_event_frame(plan[step_index].frame, EventFrameBeats, EventFrameBeats - 1);
    wait_beats_taken(sent_before, EventFrameBeats);
    write_flush();
    step_index++;
    send_rounds(step_index, step_index + 7);
    step_index += 7;
  end
  send_rounds(step_index, plan.size());
  finish_run();
end)

//--------------------------------------------------------------------------
// Headers that name a pending swap's round before it comes
//--------------------------------------------------------------------------

// Write every entry of a bank with VALID clear, so that layers that use it
// have no detector
task automatic load_empty_bank(bit bank);
  note($sformatf("writing bank %0d with no valid slot", bank));
  reg_write(RegGraphAddr, {21'h0, bank, 10'h0});
  for (int slot = 0; slot < NumSlots; slot++) begin
    reg_write(RegGraphData0, 32'h0);
    reg_write(RegGraphData1, 32'h0);
    reg_write(RegGraphData2, 32'h0);
  end
endtask

// Fail unless STATUS and GRAPH_SWAP show the swap still pending with bank 0
// active, or the swap to bank 1 done
task automatic check_swap_state(bit done, string where);
  logic [31:0] status;
  logic [31:0] swap;
  reg_read(RegStatus, status);
  reg_read(RegGraphSwap, swap);
  note($sformatf(
       "%s: active bank %0d, a bank active %0d, swap pending %0d (GRAPH_SWAP bit 31 %0d)",
       where,
       status[10],
       status[11],
       status[12],
       swap[31]
       ));
  if (status[11] !== 1'b1 || status[10] !== done || status[12] !== !done || swap[31] !== !done)
    fail($sformatf(
         "%s: STATUS %08h and GRAPH_SWAP %08h, expected the swap %s",
         where,
         status,
         swap,
         done ? "done" : "pending"
         ));
endtask

// A checked swap to an empty bank pending for a round ahead, while the idle
// input carries beats that name that round and the next ones. No layer may
// use the bank before the named round is stored.
`LSC_DEC_TEST("input_idle_swap_round",
              begin
  round_t swap_round;
  max_cycles = 600_000;
  idle_beat_mode = 2;
  list_every_third('h40, 190);
  stream_setup(4, 4, 190);
  load_empty_bank(1);
  swap_round = plan[130].frame.round;
  idle_round_hint = swap_round;
  idle_round_hint_on = 1'b1;
  note($sformatf("swap to bank 1 at round %04h, checked while rounds before it stream", swap_round));
  send_rounds(0, 4);
  swap_graph(1, swap_round, 0);
  send_rounds(4, 100);
  check_swap_state(0, "check ended, 30 rounds before the swap round");
  event_bfm.set_gap(20);
  send_rounds(100, 130);
  event_bfm.set_gap(0);
  wait_cycles(64);
  check_swap_state(0, "the round before the swap round stored");
  send_rounds(130, 134);
  check_swap_state(1, "four rounds from the swap round stored");
  send_rounds(134, plan.size());
  finish_run();
  note($sformatf("%0d idle cycles with a beat driven", idle_beat_cycles));
end)

// A header held while the store is full, changing through the swap round of
// a checked pending swap before it settles to an earlier round
`LSC_DEC_TEST("input_header_held_swap",
              begin
  int next_index;
  round_t swap_round;
  max_cycles = 600_000;
  round_cycles = 24;
  list_every_third('h40, 200);
  stream_setup(1, 1, 200);
  load_empty_bank(1);
  send_rounds(0, 4);
  fill_store(4, next_index);
  swap_round = plan[next_index+3].frame.round;
  idle_round_hint = swap_round;
  idle_round_hint_on = 1'b1;
  swap_graph(1, swap_round, 0);
  send_mask_once(next_index + 1);
  note($sformatf(
       "header of round %04h held through the swap check, changing through round %04h",
       plan[next_index].frame.round,
       swap_round
       ));
  held_header(next_index, SwapCheckCycles + 200, 1'b1);
  event_bfm.wait_idle();
  round_cycles = 64;
  send_rounds(next_index + 1, next_index + 3);
  check_swap_state(0, "the round before the swap round stored");
  send_rounds(next_index + 3, next_index + 6);
  check_swap_state(1, "three rounds from the swap round stored");
  send_rounds(next_index + 6, next_index + 30);
  finish_run();
end)

//--------------------------------------------------------------------------
// Flush while a header is held
//--------------------------------------------------------------------------

// Fail unless STATUS shows a flush pending
task automatic check_flush_pending(string where);
  logic [31:0] status;
  reg_read(RegStatus, status);
  note($sformatf("%s: %0d layers stored, flush pending %0d", where, status[6:0], status[9]));
  if (status[9] !== 1'b1) fail($sformatf("%s: STATUS %08h shows no flush pending", where, status));
endtask

// CTRL.FLUSH written while the store is full and a header is held. The
// frame of the held header is not being received, so the flush must decode
// only the 64 layers stored, and the frame starts the next first window.
`LSC_DEC_TEST("input_flush_header_held",
              begin
  int next_index;
  max_cycles = 600_000;
  round_cycles = 24;
  list_every_third('h40, 300);
  stream_setup(1, 1, 300);
  send_rounds(0, 4);

  note("store filled, a header held and stable, then CTRL.FLUSH");
  fill_store(4, next_index);
  send_mask_once(next_index + 1);
  put_event_frame(plan[next_index].frame, EventFrameBeats, EventFrameBeats - 1);
  wait_cycles(20);
  if (!(ev_tvalid === 1'b1 && ev_tready === 1'b0)) fail("the header is not held");
  write_flush();
  wait_cycles(20);
  check_flush_pending("header held");
  rec_sink.stall(1'b0);
  frm_sink.stall(1'b0);
  event_bfm.wait_idle();
  round_cycles = 64;
  send_rounds(next_index + 1, next_index + 12);
  drain_outputs();
  check_counters(1);

  note("store filled again, CTRL.FLUSH while a header changes before it settles");
  round_cycles = 24;
  fill_store(next_index + 12, next_index);
  send_mask_once(next_index + 1);
  fork
    held_header(next_index, 60, 1'b1);
    begin
      wait_cycles(20);
      write_flush();
      wait_cycles(10);
      check_flush_pending("header changing");
    end
  join
  event_bfm.wait_idle();
  round_cycles = 64;
  send_rounds(next_index + 1, next_index + 12);
  drain_outputs();
  check_counters(1);

  note("store filled again, CTRL.FLUSH with the input idle, then a header held");
  round_cycles = 24;
  fill_store(next_index + 12, next_index);
  write_flush();
  send_mask_once(next_index + 1);
  put_event_frame(plan[next_index].frame, EventFrameBeats, EventFrameBeats - 1);
  wait_cycles(30);
  check_flush_pending("flush before the header");
  rec_sink.stall(1'b0);
  frm_sink.stall(1'b0);
  event_bfm.wait_idle();
  round_cycles = 64;
  send_rounds(next_index + 1, next_index + 12);
  finish_run();
end)

// Cycles after the last beat of an event frame at which its layer counts as
// stored, with no earlier frame waiting
localparam int StoredAfterBeat = 21;

// Clock edges of the latest last event beat and the latest CTRL write
longint last_beat_edge = -1;
longint ctrl_write_edge = -1;

always @(posedge clk) begin
  if (rst_n === 1'b1 && ev_tvalid === 1'b1 && ev_tready === 1'b1 && ev_tlast === 1'b1)
    last_beat_edge = cycle;
  if (rst_n === 1'b1 && psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && pready === 1'b1
      && paddr == RegCtrl)
    ctrl_write_edge = cycle;
end

// Send event frames one at a time, with no backlog, up to the frame that
// completes a window's top layer, and write new window sizes so that the
// write completes a number of cycles after that frame's last beat. Inside
// the time before the layer counts as stored, the write may apply to that
// window or to the next, so the model takes the one that the outputs show.
// From then on, it must apply to the next.
task automatic resize_after_beat(int commit, int buffer, int delay);
  logic [31:0] status;
  dec_cfg_t sizes_before;
  longint beat_edge;
  longint frames_before;
  longint after;
  int waited;
  bit to_next;
  event_bfm.wait_idle();
  model.run_windows(0);
  pull_predictions();
  drain_outputs();

  // Frames below the top layer
  while (model.stored_layers() + 1 < model.cfg.commit + model.cfg.buffer
         && step_index + 2 < plan.size()) begin
    queue_next_frame();
    event_bfm.wait_idle();
    wait_cycles(40);
  end
  drain_outputs();
  reg_read(RegStatus, status);
  if (status[6:0] != model.stored_layers() || status[8])
    fail($sformatf(
         "before the top layer, STATUS shows %0d layers stored and window running %b, the model %0d and 0",
         status[6:0],
         status[8],
         model.stored_layers()
         ));

  // Top layer, with the model's windows held
  sizes_before = model.cfg;
  model.hold_windows = 1'b1;
  beat_edge = last_beat_edge;
  frames_before = frm_sink.taken;
  queue_next_frame();
  while (last_beat_edge == beat_edge) begin
    @(posedge clk);
    #1;
  end

  // The write takes a setup and an access cycle
  while (cycle < last_beat_edge + longint'(delay) - 1) begin
    @(posedge clk);
    #1;
  end
  set_ctrl(commit, buffer);
  #1;
  after = ctrl_write_edge - last_beat_edge;
  if (after != delay)
    fail($sformatf("the CTRL write completed %0d cycles after the last beat, not %0d", after, delay
         ));

  // A frame beat with no further frame means the old sizes ran the window
  waited = 0;
  while (frm_sink.taken == frames_before && waited < 4096) begin
    @(posedge clk);
    waited++;
  end
  to_next = frm_sink.taken != frames_before;
  if (to_next) begin
    model.cfg.commit = sizes_before.commit;
    model.cfg.buffer = sizes_before.buffer;
    model.run_windows(0);
    model.cfg.commit = commit;
    model.cfg.buffer = buffer;
  end else model.run_windows(0);
  model.hold_windows = 1'b0;
  pull_predictions();
  note($sformatf(
       "C %0d and B %0d written %0d cycles after the last beat of the top layer applied to the %s window",
       commit,
       buffer,
       after,
       to_next ? "next" : "same"
       ));
  if (after >= StoredAfterBeat && !to_next)
    fail($sformatf(
         "a CTRL write %0d cycles after the last beat, with no frame waiting, applied to the window of that layer",
         after
         ));
endtask

// New window sizes written after the last beat of the frame that completes a
// window's top layer, inside the time before the layer counts as stored and
// after it
`LSC_DEC_TEST("input_resize_after_last_beat",
              begin
  int delays[$];
  max_cycles = 400_000;
  list_every_third('h40, 120);
  stream_setup(4, 4, 120);
  step_index = 0;
  send_until_stored(14);
  delays = '{2, 10, StoredAfterBeat - 1, StoredAfterBeat, StoredAfterBeat + 4};
  foreach (delays[index]) begin
    resize_stored(1, 1);
    send_until_stored(6);
    resize_after_beat(5, 1, delays[index]);
    send_until_stored(6);
  end
  send_rounds(step_index, plan.size());
  finish_run(20000);
end)
