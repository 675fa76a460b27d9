// Stimulus by construction, decoder model and block helpers
//
//   apb_write(side, addr, data, err)  apb_read(side, addr, data, err)
//   write_reg(side, addr, data)       read_reg(side, addr, data)      fail on pslverr
//   configure(side, start_round, deadline, session)
//   set_patch(side, patch, base, count, distance, enable)
//   set_map(side, first_slot, slots, ctx)   clear_map(side, first_slot, slots)
//   swap_map(side)
//   start_blocks()                     both blocks start on the same timebase pulse
//   push(side, word, expect_ok)        waits for phases 8 to 48 while running
//   intend(side, id, outcome, flips, frame_x, frame_z, records, active_rounds, delay_frames)
//   intend_random(side, id, active_rounds)
//   intend_cross(side, id, outcome, records, active_rounds, peer_side, peer_ctx)
//   start_traffic(side)                readout driver, decoder model, record sender
//   set_pressure(side, percent)        backpressure on every output, idle on every lane
//   wait_round(side, index)            rounds counted from 0 at START_ROUND
//   wait_quiet(side)                   phases 10 to 40, no record in flight
//   drain_log(side)                    every log entry, checked against the intents
//   check_state(side)                  quiet point: FRAME, XFORM, log, outcome table
//   wait_settled(side, rounds)         queue empty, every operation committed
//   final_checks(side)
//
// An intent fixes the logical outcome of an operation. The readout driver draws
// seam results in its parity round that realize it, then flips the given number
// of seam results, and the decoder model returns time-like flips that undo them
// once the operation's last active round has come through the event stream.
// A cross-instance owner's outcome also takes the partner's half: the
// partner's driver draws its half and flips, and the owner's driver realizes
// the outcome against them.

typedef struct {
  bit valid;
  bit outcome;
  int flips;
  bit frame_x;
  bit frame_z;
  int records;
  int active_rounds;
  int delay_frames;
  bit realized;
  bit parity_seen;
  int frames_left;
  int delay_left;
  bit released;
  bit committed;
  bit unreliable;
  bit expect_unreliable;
  bit unreliable_free;
} intent_t;

typedef struct {
  logic [63:0] skip;
  logic [63:0] late;
  logic [63:0] at_edge;
  int late_phase;
} readout_hook_t;

typedef struct {
  int id;
  logic [31:0] record;
} pending_record_t;

typedef struct {
  bit valid;
  int side;
  int ctx;
} cross_peer_t;

typedef struct {
  bit valid[NumContexts];
  bit clean[NumContexts];
  int flips[NumContexts];
} cross_half_t;

intent_t intents[NumBlocks][NumIds];
readout_hook_t hooks[NumBlocks][longint];
pending_record_t pending_records[NumBlocks][$];
logic [63:0] rng[NumBlocks];
int session_of[NumBlocks];
int dist_of[NumBlocks][NumPatches];
int deadline_of[NumBlocks];
logic [3:0] map_copy[NumBlocks][NumSlots];
bit shuffle_records[NumBlocks];
bit final_guard[NumBlocks];
int log_entries[NumBlocks];
bit log_outcome[NumBlocks][int];
int log_round[NumBlocks][int];
cross_peer_t cross_peer[NumBlocks][NumIds];
cross_half_t cross_halves[NumBlocks][longint];
int partial_phase[NumBlocks];

task automatic init_stimulus();
  for (int side = 0; side < NumBlocks; side++) begin
    rng[side] = 64'(seed) * 64'h1_0000_0001 + 64'(side) * 64'h5A5A_0000 + 64'h1234;
    session_of[side] = 0;
    deadline_of[side] = 48;
    final_guard[side] = 1'b1;
    shuffle_records[side] = 1'b0;
    partial_phase[side] = 0;
    for (int id = 0; id < NumIds; id++) cross_peer[side][id].valid = 1'b0;
    for (int p = 0; p < NumPatches; p++) dist_of[side][p] = 3;
    for (int i = 0; i < NumSlots; i++) map_copy[side][i] = '0;
  end
  lanes_a.set_seed(rng_draw64(0));
  lanes_b.set_seed(rng_draw64(1));
  seq_a.set_seed(rng_draw64(0));
  seq_b.set_seed(rng_draw64(1));
  dec_a.set_seed(rng_draw64(0));
  dec_b.set_seed(rng_draw64(1));
endtask

function automatic logic [63:0] rng_draw64(int side);
  return {rng_next(rng[side]), rng_next(rng[side])};
endfunction

function automatic int draw(int side, int limit);
  return rng_below(rng[side], limit);
endfunction

//--------------------------------------------------------------------------
// Per-side access to the models
//--------------------------------------------------------------------------

task automatic apb_write(input int side, input logic [11:0] addr, input logic [31:0] data,
                         output logic err);
  if (side == 0) apb_a.write(addr, data, 4'hF, err);
  else apb_b.write(addr, data, 4'hF, err);
endtask

task automatic apb_read(input int side, input logic [11:0] addr, output logic [31:0] data,
                        output logic err);
  if (side == 0) apb_a.read(addr, data, err);
  else apb_b.read(addr, data, err);
endtask

task automatic write_reg(input int side, input logic [11:0] addr, input logic [31:0] data);
  logic err;
  apb_write(side, addr, data, err);
  if (err !== 1'b0) fail($sformatf("block %0d: write of %08h to %03h failed", side, data, addr));
endtask

task automatic read_reg(input int side, input logic [11:0] addr, output logic [31:0] data);
  logic err;
  apb_read(side, addr, data, err);
  if (err !== 1'b0) fail($sformatf("block %0d: read of %03h failed", side, addr));
endtask

task automatic set_pressure(input int side, input int percent);
  if (side == 0) begin
    seq_a.set_mask_backpressure(percent);
    seq_a.set_issue_backpressure(percent);
    dec_a.set_event_backpressure(percent);
    lanes_a.set_idle(percent);
  end else begin
    seq_b.set_mask_backpressure(percent);
    seq_b.set_issue_backpressure(percent);
    dec_b.set_event_backpressure(percent);
    lanes_b.set_idle(percent);
  end
endtask

task automatic send_words(input int side, input int tag, input logic [63:0] words,
                          input logic [15:0] results[NumWords]);
  if (side == 0) lanes_a.send_words(tag, words, results);
  else lanes_b.send_words(tag, words, results);
endtask

task automatic queue_beat_at(input int side, input int lane, input logic [31:0] beat,
                             input longint at_cycle);
  if (side == 0) lanes_a.queue_beat_at(lane, beat, at_cycle);
  else lanes_b.queue_beat_at(lane, beat, at_cycle);
endtask

task automatic wait_lanes(input int side);
  if (side == 0) lanes_a.wait_idle();
  else lanes_b.wait_idle();
endtask

task automatic send_beat_at(input int side, input int lane, input logic [31:0] beat,
                            input longint at_cycle);
  if (side == 0) lanes_a.send_beat_at(lane, beat, at_cycle);
  else lanes_b.send_beat_at(lane, beat, at_cycle);
endtask

function automatic int event_frame_count(int side);
  return side == 0 ? dec_a.event_frames.size() : dec_b.event_frames.size();
endfunction

function automatic logic [63:0] event_header(int side, int index);
  return side == 0 ? dec_a.event_frames[index][0] : dec_b.event_frames[index][0];
endfunction

function automatic int records_outgoing(int side);
  return side == 0 ? dec_a.outgoing.size() : dec_b.outgoing.size();
endfunction

task automatic queue_record(input int side, input logic [31:0] record);
  if (side == 0) dec_a.send_record(record);
  else dec_b.send_record(record);
endtask

function automatic int issue_count(int side);
  return side == 0 ? seq_a.issues.size() : seq_b.issues.size();
endfunction

function automatic logic [31:0] issue_beat(int side, int index);
  return side == 0 ? seq_a.issues[index] : seq_b.issues[index];
endfunction

function automatic longint issue_valid_cycle(int side, int index);
  return side == 0 ? seq_a.issue_valid_cycle[index] : seq_b.issue_valid_cycle[index];
endfunction

function automatic int mask_frame_count(int side);
  return side == 0 ? seq_a.mask_frames.size() : seq_b.mask_frames.size();
endfunction

function automatic logic [63:0] mask_frame_beat(int side, int index, int beat);
  return side == 0 ? seq_a.mask_frames[index][beat] : seq_b.mask_frames[index][beat];
endfunction

// Index of the mask frame of a round number, or -1
function automatic int mask_frame_of(int side, int round);
  for (int i = mask_frame_count(side) - 1; i >= 0; i--)
  if (int'(mask_frame_beat(side, i, 0) [15:0]) == round) return i;
  return -1;
endfunction

function automatic int action_in(int side, int index, int patch);
  return int'(mask_frame_beat(side, index, 0) [16+4*patch+:4]);
endfunction

function automatic logic [NumSlots-1:0] mask_slots(int side, int index);
  logic [NumSlots-1:0] slots;
  for (int b = 0; b < 16; b++) slots[64*b+:64] = mask_frame_beat(side, index, b + 1);
  return slots;
endfunction

function automatic int record_count(int side);
  return side == 0 ? dec_a.records_sent.size() : dec_b.records_sent.size();
endfunction

function automatic logic [31:0] record_sent(int side, int index);
  return side == 0 ? dec_a.records_sent[index] : dec_b.records_sent[index];
endfunction

function automatic longint record_cycle(int side, int index);
  return side == 0 ? dec_a.record_cycle[index] : dec_b.record_cycle[index];
endfunction

//--------------------------------------------------------------------------
// Configuration
//--------------------------------------------------------------------------

task automatic configure(input int side, input int start_round, input int deadline,
                         input int session);
  session_of[side]  = session;
  deadline_of[side] = deadline;
  write_reg(side, RegStartRound, 32'(start_round));
  write_reg(side, RegDeadline, 32'(deadline));
  write_reg(side, RegCtrl, {16'h0, 8'(session), 8'h02});
endtask

task automatic set_patch(input int side, input int patch, input int base, input int count,
                         input int distance, input bit enable);
  dist_of[side][patch] = distance;
  write_reg(side, RegPatchRange + 12'(8 * patch), {5'h0, 11'(count), 6'h0, 10'(base)});
  write_reg(side, RegPatchCfg + 12'(8 * patch), {23'h0, enable, 4'h0, 4'(distance)});
endtask

task automatic write_map_words(input int side, input int first_slot, input int slots);
  for (int k = first_slot / 8; k <= (first_slot + slots - 1) / 8; k++) begin
    logic [31:0] word;
    for (int i = 0; i < 8; i++) word[4*i+:4] = map_copy[side][8*k+i];
    write_reg(side, RegMap + 12'(4 * k), word);
  end
endtask

task automatic set_map(input int side, input int first_slot, input int slots, input int ctx);
  for (int i = first_slot; i < first_slot + slots; i++) map_copy[side][i] = {2'b01, 2'(ctx)};
  write_map_words(side, first_slot, slots);
endtask

task automatic clear_map(input int side, input int first_slot, input int slots);
  for (int i = first_slot; i < first_slot + slots; i++) map_copy[side][i] = '0;
  write_map_words(side, first_slot, slots);
endtask

task automatic swap_map(input int side);
  write_reg(side, RegMapCtrl, 32'h1);
endtask

// Arm both blocks well before the next pulse, so that they share its phase
task automatic start_blocks();
  while (!(timebase.phase >= 4 && timebase.phase <= 40)) @(negedge clk);
  fork
    write_reg(0, RegCtrl, {16'h0, 8'(session_of[0]), 8'h03});
    write_reg(1, RegCtrl, {16'h0, 8'(session_of[1]), 8'h03});
  join
  while (!(model[0].started && model[1].started)) @(posedge clk);
  while (cycle < model[0].phase0_cycle) @(posedge clk);
  $display("%s: both blocks started in cycle %0d", test_name, model[0].phase0_cycle);
endtask

task automatic wait_phase_window(input int side, input int first, input int last);
  while (model[side].is_running_at(
      cycle
  ) && !(model[side].phase_of(
      cycle
  ) >= first && model[side].phase_of(
      cycle
  ) <= last))
    @(negedge clk);
endtask

// Push in phases 8 to 48, so that the decision it joins is defined
task automatic push(input int side, input logic [63:0] word, input bit expect_ok = 1'b1);
  logic err;
  wait_phase_window(side, 8, 48);
  apb_write(side, RegInstrLo, word[31:0], err);
  apb_write(side, RegInstrHi, word[63:32], err);
  if (expect_ok && err !== 1'b0) fail($sformatf("block %0d: push of %016h refused", side, word));
  if (!expect_ok && err !== 1'b1)
    fail($sformatf("block %0d: push of %016h accepted, expected a refusal", side, word));
endtask

function automatic int merge_rounds(int side, int patch_a, int patch_b);
  return dist_of[side][patch_a] > dist_of[side][patch_b] ? dist_of[side][patch_a] :
        dist_of[side][patch_b];
endfunction

//--------------------------------------------------------------------------
// Intents
//--------------------------------------------------------------------------

task automatic intend(input int side, input int id, input bit outcome, input int flips,
                      input bit frame_x, input bit frame_z, input int records,
                      input int active_rounds, input int delay_frames = 0);
  intent_t intent;
  intent.valid = 1'b1;
  intent.outcome = outcome;
  intent.flips = flips;
  intent.frame_x = frame_x;
  intent.frame_z = frame_z;
  intent.records = records < 1 ? 1 : records;
  intent.active_rounds = active_rounds;
  intent.delay_frames = delay_frames;
  intent.realized = 1'b0;
  intent.parity_seen = 1'b0;
  intent.frames_left = 0;
  intent.delay_left = 0;
  intent.released = 1'b0;
  intent.committed = 1'b0;
  intent.unreliable = 1'b0;
  intent.expect_unreliable = 1'b0;
  intent.unreliable_free = 1'b0;
  intents[side][id] = intent;
endtask

task automatic intend_cross(input int side, input int id, input bit outcome, input int records,
                            input int active_rounds, input int peer_side, input int peer_ctx);
  intend(side, id, outcome, 0, 1'(draw(side, 2)), 1'(draw(side, 2)), records, active_rounds);
  cross_peer[side][id] = '{valid: 1'b1, side: peer_side, ctx: peer_ctx};
endtask

task automatic intend_random(input int side, input int id, input int active_rounds);
  intend(side, id, 1'(draw(side, 2)), draw(side, 3), 1'(draw(side, 2)), 1'(draw(side, 2)), 1 + draw(
         side, 3), active_rounds);
endtask

//--------------------------------------------------------------------------
// Readout driver
//--------------------------------------------------------------------------

// Flip one random slot of a set
function automatic logic [NumSlots-1:0] flip_one(int side, logic [NumSlots-1:0] data,
                                                 logic [NumSlots-1:0] slots);
  int candidates[$];
  for (int i = 0; i < NumSlots; i++) if (slots[i]) candidates.push_back(i);
  if (candidates.size() == 0) return data;
  data[candidates[draw(side, candidates.size())]] ^= 1'b1;
  return data;
endfunction

task automatic send_readout(input int side, input longint index);
  round_plan_t plan;
  logic [NumSlots-1:0] data;
  logic [15:0] results[NumWords];
  readout_hook_t hook;
  logic [63:0] bulk;
  int tag;
  longint first_cycle;
  longint key;
  model[side].plan_of(index, plan);
  if (!plan.planned || plan.expected == 0) return;
  for (int w = 0; w < NumWords; w++) data[16*w+:16] = 16'(rng_next(rng[side]));
  key = model[side].phase0_cycle + index * RoundCycles;

  // Draw the partner's half of every cross-instance parity round, then flip some of it
  for (int c = 0; c < NumContexts; c++) begin
    if (!plan.partial[c]) continue;
    if (!cross_halves[side].exists(key))
      for (int i = 0; i < NumContexts; i++) cross_halves[side][key].valid[i] = 1'b0;
    cross_halves[side][key].clean[c] = ^(data & plan.context_mask[c]);
    cross_halves[side][key].flips[c] = draw(side, 3);
    for (int f = 0; f < cross_halves[side][key].flips[c]; f++)
    data = flip_one(side, data, plan.context_mask[c]);
    cross_halves[side][key].valid[c] = 1'b1;
  end

  // Realize the outcome of every operation whose parity round this is
  for (int c = 0; c < NumContexts; c++) begin
    int id;
    bit target;
    id = plan.parity_id[c];
    if (id < 0 || !intents[side][id].valid || intents[side][id].realized) continue;
    target = intents[side][id].outcome;
    if (cross_peer[side][id].valid) begin
      int peer, peer_ctx;
      peer = cross_peer[side][id].side;
      peer_ctx = cross_peer[side][id].ctx;
      // Wait for the partner's driver of the same round, which starts in the same cycle
      for (
          int wait_count = 0;
          !(cross_halves[peer].exists(key) && cross_halves[peer][key].valid[peer_ctx]);
          wait_count++
      ) begin
        if (wait_count == RoundCycles) begin
          fail($sformatf(
               "block %0d: ID %0d has its parity round in round index %0d, the partner has none",
               side,
               id,
               index
               ));
          break;
        end
        @(posedge clk);
      end
      if (!(cross_halves[peer].exists(key) && cross_halves[peer][key].valid[peer_ctx])) continue;
      target ^= cross_halves[peer][key].clean[peer_ctx];
      intents[side][id].flips = draw(side, 3);
      if ((^(data & plan.context_mask[c])) != target)
        data = flip_one(side, data, plan.context_mask[c]);
      for (int f = 0; f < intents[side][id].flips; f++)
      data = flip_one(side, data, plan.context_mask[c]);
      intents[side][id].flips += cross_halves[peer][key].flips[peer_ctx];
    end else begin
      if ((^(data & plan.context_mask[c])) != target)
        data = flip_one(side, data, plan.context_mask[c]);
      for (int f = 0; f < intents[side][id].flips; f++)
      data = flip_one(side, data, plan.context_mask[c]);
    end
    intents[side][id].realized = 1'b1;
  end
  for (int w = 0; w < NumWords; w++) results[w] = data[16*w+:16];

  hook = '{skip: '0, late: '0, at_edge: '0, late_phase: 0};
  if (hooks[side].exists(index)) hook = hooks[side][index];

  // Partner seam words of parity rounds go last, at a chosen phase
  if (partial_phase[side] > 0)
    for (int c = 0; c < NumContexts; c++)
      if (plan.partial[c]) begin
        hook.late |= slot_words(plan.context_mask[c]) & plan.expected;
        hook.late_phase = partial_phase[side] - model[side].deadline_active;
      end
  tag  = model[side].round_number(index) & 255;
  bulk = plan.expected & ~hook.skip & ~hook.late & ~hook.at_edge;
  send_words(side, tag, bulk, results);

  // Words placed at the deadline edge or after it
  first_cycle = model[side].phase0_cycle + (index + 1) * RoundCycles;
  for (int w = 0, lane = 0; w < NumWords; w++)
    if (hook.at_edge[w] || hook.late[w]) begin
      queue_beat_at(
          side, lane, readout_beat(tag, w, results[w]),
          first_cycle + model[side].deadline_active + (hook.at_edge[w] ? -1 : hook.late_phase));
      lane = (lane + 1) % NumReadoutLanes;
    end
  wait_lanes(side);
endtask

task automatic readout_driver(input int side);
  longint sent;
  sent = 0;
  forever begin
    longint k;
    @(negedge clk);
    k = model[side].round_index_of(cycle);
    if (k < 2 || k - 1 <= sent || model[side].phase_of(cycle) != 1) continue;
    sent = k - 1;
    send_readout(side, k - 1);
  end
endtask

//--------------------------------------------------------------------------
// Decoder model
//--------------------------------------------------------------------------

task automatic release_records(input int side, input int id);
  intent_t intent;
  bit flip_left, x_left, z_left;
  intent = intents[side][id];
  flip_left = 1'(intent.flips & 1);
  x_left = intent.frame_x;
  z_left = intent.frame_z;
  for (int r = 0; r < intent.records; r++) begin
    pending_record_t pending;
    bit flip, x, z, last;
    last = r == intent.records - 1;
    flip = last ? flip_left : 1'(draw(side, 2));
    x = last ? x_left : 1'(draw(side, 2));
    z = last ? z_left : 1'(draw(side, 2));
    flip_left ^= flip;
    x_left ^= x;
    z_left ^= z;
    pending.id = id;
    pending.record = correction(id, last, flip, x, z, session_of[side]);
    pending_records[side].push_back(pending);
  end
  intents[side][id].released = 1'b1;
endtask

task automatic take_event_frame(input int side, input logic [63:0] header);
  int ready[$];

  // Operations already through their active rounds wait out their delay
  for (int id = 0; id < NumIds; id++)
    if (intents[side][id].valid && intents[side][id].parity_seen && intents[side][id].frames_left == 0
          && !intents[side][id].released) begin
      if (intents[side][id].delay_left > 0) intents[side][id].delay_left--;
      if (intents[side][id].delay_left == 0) ready.push_back(id);
    end

  // Parity rounds named in this header
  for (int c = 0; c < NumContexts; c++)
    if (header[20+c]) begin
      int id;
      id = int'(header[24+8*c+:8]);
      if (intents[side][id].valid && !intents[side][id].parity_seen) begin
        intents[side][id].parity_seen = 1'b1;
        intents[side][id].frames_left = intents[side][id].active_rounds;
      end
    end

  // Count this frame against every open operation
  for (int id = 0; id < NumIds; id++)
    if (intents[side][id].valid && intents[side][id].parity_seen
          && intents[side][id].frames_left > 0) begin
      intents[side][id].frames_left--;
      if (intents[side][id].frames_left == 0) begin
        intents[side][id].delay_left = intents[side][id].delay_frames;
        if (intents[side][id].delay_left == 0) ready.push_back(id);
      end
    end

  foreach (ready[i]) release_records(side, ready[i]);
endtask

task automatic decoder_model(input int side);
  int taken;
  taken = 0;
  forever begin
    @(posedge clk);
    while (event_frame_count(
        side
    ) > taken) begin
      take_event_frame(side, event_header(side, taken));
      taken++;
    end
  end
endtask

// Send pending records one at a time. Final records keep out of phases 56
// to 1, because the specification leaves open on which side of a phase-0
// edge a commit in those cycles frees its entry or its patch.
task automatic record_sender(input int side);
  forever begin
    int pick, id, index;
    @(negedge clk);
    if (pending_records[side].size() == 0) continue;
    pick = shuffle_records[side] ? draw(side, pending_records[side].size()) : 0;
    id = pending_records[side][pick].id;
    index = -1;
    for (int i = 0; i < pending_records[side].size(); i++)
    if (index < 0 && pending_records[side][i].id == id) index = i;
    if (pending_records[side][index].record[8] && final_guard[side]) begin
      int phase;
      phase = model[side].phase_of(cycle);
      if (phase >= 56 || (phase >= 0 && phase <= 1)) continue;
    end
    queue_record(side, pending_records[side][index].record);
    pending_records[side].delete(index);
    while (records_outgoing(side) > 0) @(posedge clk);
  end
endtask

task automatic start_traffic(input int side);
  fork
    readout_driver(side);
    decoder_model(side);
    record_sender(side);
  join_none
endtask

//--------------------------------------------------------------------------
// Waiting and checking
//--------------------------------------------------------------------------

task automatic wait_round(input int side, input longint index);
  while (model[side].round_index_of(cycle) < index) @(posedge clk);
endtask

task automatic wait_quiet(input int side);
  do begin
    wait_phase_window(side, 10, 40);
    if (pending_records[side].size() > 0 || records_outgoing(side) > 0) @(posedge clk);
  end while (pending_records[side].size() > 0 || records_outgoing(
      side
  ) > 0 || (model[side].is_running_at(
      cycle
  ) && !(model[side].phase_of(
      cycle
  ) >= 10 && model[side].phase_of(
      cycle
  ) <= 40)));
endtask

task automatic drain_log(input int side);
  logic [31:0] data;
  logic err;
  forever begin
    int id;
    apb_read(side, RegLogData, data, err);
    if (data[15] !== 1'b1) break;
    id = int'(data[7:0]);
    log_entries[side]++;
    log_outcome[side][id] = data[8];
    log_round[side][id]   = int'(data[31:16]);
    if (!intents[side][id].valid) continue;
    intents[side][id].committed  = 1'b1;
    intents[side][id].unreliable = data[9];
    if (!intents[side][id].unreliable_free && data[9] !== intents[side][id].expect_unreliable)
      fail($sformatf(
           "block %0d: ID %0d committed with unreliable %0d, the stimulus expects %0d",
           side,
           id,
           data[9],
           intents[side][id].expect_unreliable
           ));
    if (!data[9] && data[8] !== intents[side][id].outcome)
      fail($sformatf(
           "block %0d: ID %0d committed outcome %0d, the stimulus built %0d",
           side,
           id,
           data[8],
           intents[side][id].outcome
           ));
  end
endtask

task automatic check_state(input int side);
  logic [31:0] data;
  wait_quiet(side);
  read_reg(side, RegFrame, data);
  read_reg(side, RegXform, data);
  drain_log(side);
endtask

task automatic wait_settled(input int side, input int rounds);
  longint limit;
  limit = cycle + longint'(rounds) * RoundCycles;
  while (model[side].queued_instructions() > 0 || model[side].operations_open() > 0
           || model[side].conditionals_open() > 0 || pending_records[side].size() > 0
           || records_outgoing(
      side
  ) > 0) begin
    @(posedge clk);
    if (cycle > limit) begin
      fail($sformatf(
           "block %0d: %0d instructions, %0d operations and %0d conditionals still open after %0d rounds",
           side,
           model[side].queued_instructions(),
           model[side].operations_open(),
           model[side].conditionals_open(),
           rounds
           ));
      break;
    end
  end
endtask

task automatic final_checks(input int side);
  logic [31:0] data;
  check_state(side);
  for (int id = 0; id < NumIds; id++) begin
    if (!intents[side][id].valid) continue;
    read_reg(side, RegOutcome + 12'(4 * id), data);
    if (!intents[side][id].committed)
      fail($sformatf("block %0d: ID %0d never reached the outcome log", side, id));
  end
  for (int which = 0; which < NumCounters; which++)
    read_reg(side, RegCntMaskLate + 12'(4 * which), data);
  read_reg(side, RegIrqStatus, data);
  read_reg(side, RegLogStatus, data);
  $display("%s: block %0d checked, %0d log entries", test_name, side, log_entries[side]);
endtask
