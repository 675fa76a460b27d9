// System stimulus, truth and checks

// Group g holds patches 2g and 2g + 1 and the seam between them, ZZ for group
// 0 and XX for group 1, on context g. Readout line l takes the result of a
// measure on context 2 + l. A resource is a seam (0 and 1) or a line (2 and 3),
// and its index is its context and one less than its seam number.
localparam int NumGroups = 2;
localparam int NumLines = 2;
localparam int NumResources = NumGroups + NumLines;
localparam int LineSlots = 2;
localparam int MaxTilePatches = 2 * NumGroups;

// Controller and decoder register offsets
localparam logic [11:0] DecCtrl = 12'h004;
localparam logic [11:0] DecGraphAddr = 12'h014;
localparam logic [11:0] DecGraphData0 = 12'h018;
localparam logic [11:0] DecGraphData1 = 12'h01C;
localparam logic [11:0] DecGraphData2 = 12'h020;
localparam logic [11:0] DecGraphSwap = 12'h024;
localparam logic [11:0] DecOpAddr = 12'h028;
localparam logic [11:0] DecOpData = 12'h02C;
localparam logic [11:0] DecCounters = 12'h040;
localparam logic [11:0] DecMaxDecode = 12'h068;
localparam logic [11:0] CtlCntRecordTimeout = 12'h068;
localparam logic [11:0] CtlRecordTimeout = 12'h06C;
localparam int NotDecodedBit = 12;

// One merge, split or measure of the program
typedef struct {
  int kind;
  int id;
  int resource;
  int patch_a;
  int patch_b;
  int basis;
  int target;
  logic [1:0] pauli;
  bit chosen;
  int partner;
  bit pushed;
  bit formed;
  int parity_round;
  bit truth;
  bit truth_flip;
  int records;
  bit record_flip;
  int commits;
  bit committed_outcome;
  bit expect_unreliable;
  int cond_tag;
  int session;
  int run;
  bit abandoned;
  bit record_dropped;
  bit expect_not_decoded;
} op_t;

// One instruction and the operation that it starts, -1 for a conditional
typedef struct {
  logic [63:0] word;
  int op;
} instruction_t;

// Tile
lsc_dec_graph_builder tile;
lsc_dec_errors errors;
int distance;
int groups;
int used_slots;
int graph_slots;  // 0 for every entry, -1 for the tile's own
slot_vec_t resource_mask[NumResources];
slot_vec_t patch_slots[MaxTilePatches];
int commit_layers;
int buffer_layers;
int record_timeout;
int start_round;
int session;
int deadline;

// Program and truth
op_t ops[$];
int resource_queue[NumResources][$];
int open_op[NumResources];
instruction_t instructions[$];
int instructions_pushed;
int next_id;
int id_pool;
bit measured_patch[MaxTilePatches];
logic [7:0] frame_x;
logic [7:0] frame_z;

// Error plan: per group, at most error_budget errors in any error_span rounds
int error_permille;
int seam_error_percent;
bit data_errors;
int error_first;
int error_last;
int error_budget;
int error_span;
int error_rounds[NumGroups][$];
int errors_injected;

// Cadence as the controller runs it
bit armed;
bit running;
bit sync_seen;
int phase_now;
int round_now;

// Erasures: the seam's words in one merge round (0 for none, 1 for the
// second round), and one word of patch slots alone in some rounds
int erase_merge_round;
int erase_patch_percent;
int erasures;

// Rounds formed by the readout driver
slot_vec_t mask_of_round[int];
slot_vec_t events_of_round[int];
logic [NumCtx-1:0] listed_of_round[int];
logic [ControllerWords-1:0] erased_of_round[int];
logic [31:0] ids_of_round[int];
slot_vec_t previous_mask;
int rounds_formed;
int last_formed;

// Stream monitors
logic [63:0] mask_beats[$];
logic [63:0] event_beats[$];
int mask_frames_seen;
int last_mask_round;
int event_frames_seen;
int last_event_round;
int records_seen;
int commits_seen;
int frame_beats_seen;
obs_vec_t frame_flips;
int issues_seen;
int issue_tags[int];
int log_reads;

// A restart of the controller alone under traffic
int run_index;
int old_records;
int expected_no_mask;
int expected_mask_drop;
int expected_flush;
int expected_no_seam;
bit check_frames;
bit check_latency;
int worst_latency;
bit flushed;

task automatic init_stimulus();
  distance = 3;
  groups = 1;
  commit_layers = 2;
  buffer_layers = 2;
  record_timeout = 200;
  start_round = 'h100;
  session = 'h3C;
  deadline = 48;
  next_id = 1;
  expected_no_mask = 1;
  check_frames = 1'b1;
  id_pool = 0;
  graph_slots = 0;
  check_latency = 1'b0;
  worst_latency = 0;
  erase_merge_round = 0;
  erase_patch_percent = 0;
  error_permille = 0;
  seam_error_percent = 0;
  data_errors = 1'b0;
  error_first = 0;
  error_last = 0;
  errors_injected = 0;
  frame_x = '0;
  frame_z = '0;
  previous_mask = '0;
  last_mask_round = -1;
  last_event_round = -1;
  last_formed = -1;
  frame_flips = '0;
  for (int r = 0; r < NumResources; r++) open_op[r] = -1;
  for (int p = 0; p < MaxTilePatches; p++) measured_patch[p] = 1'b0;
  lanes.set_seed(64'(seed) * 64'h9E37_79B9 + 64'h51);
  sequencer.set_seed(64'(seed) * 64'h85EB_CA6B + 64'h73);
endtask

//--------------------------------------------------------------------------
// Register access
//--------------------------------------------------------------------------

task automatic ctl_write(input logic [11:0] addr, input logic [31:0] data);
  logic err;
  ctl_apb.write(addr, data, 4'hF, err);
  if (err !== 1'b0) fail($sformatf("controller write of %08h to %03h failed", data, addr));
endtask

task automatic ctl_read(input logic [11:0] addr, output logic [31:0] data);
  logic err;
  ctl_apb.read(addr, data, err);
  if (err !== 1'b0) fail($sformatf("controller read of %03h failed", addr));
endtask

task automatic dec_write(input logic [11:0] addr, input logic [31:0] data);
  logic err;
  dec_apb.write(addr, data, 4'hF, err);
  if (err !== 1'b0) fail($sformatf("decoder write of %08h to %03h failed", data, addr));
  else model_write(addr, data);
endtask

task automatic dec_read(input logic [11:0] addr, output logic [31:0] data);
  logic err;
  dec_apb.read(addr, data, err);
  if (err !== 1'b0) fail($sformatf("decoder read of %03h failed", addr));
endtask

//--------------------------------------------------------------------------
// Tile and configuration
//--------------------------------------------------------------------------

// Patches from slot 0, then the seams, then the readout lines
task automatic build_tile();
  int base;
  tile = new();
  base = 0;
  for (int p = 0; p < 2 * groups; p++) begin
    void'(tile.add_patch(distance, base));
    base += distance * distance - 1;
  end
  for (int g = 0; g < groups; g++) begin
    void'(tile.add_seam(2 * g, 2 * g + 1, g == 0 ? SeamZZ : SeamXX, g + 1, base));
    base += tile.seams[g].size;
  end
  tile.build();
  for (int p = 0; p < 2 * groups; p++) patch_slots[p] = tile.patch_mask(p);
  for (int r = 0; r < NumResources; r++) resource_mask[r] = '0;
  for (int g = 0; g < groups; g++) resource_mask[g] = tile.seam_mask(g);

  // Add the lines as valid slots on no edge, so that no detector reads them
  for (int l = 0; l < NumLines; l++)
    for (int i = 0; i < LineSlots; i++) begin
      tile.entry[base].valid = 1'b1;
      tile.entry[base].fresh = 1'b1;
      tile.entry[base].seam = seam_t'(NumGroups + l + 1);
      tile.slot_seam[base] = NumGroups + l + 1;
      resource_mask[NumGroups+l][base] = 1'b1;
      base++;
    end
  used_slots = base;
  errors = new(tile, 32'(seed) * 32'h2545_F491 + 32'h11);
  note($sformatf(
       "tile of %0d distance-%0d patches, %0d seams and %0d lines on slots 0 to %0d",
       2 * groups,
       distance,
       groups,
       NumLines,
       used_slots - 1
       ));
endtask

task automatic configure_controller();
  logic [ 3:0] entry[NumSlots];
  logic [31:0] data;
  ctl_write(lsc_tb_pkg::RegStartRound, 32'(start_round));
  ctl_write(lsc_tb_pkg::RegDeadline, 32'(deadline));
  ctl_write(CtlRecordTimeout, 32'(record_timeout));
  for (int p = 0; p < 2 * groups; p++) begin
    ctl_write(lsc_tb_pkg::RegPatchRange + 12'(8 * p), {
              5'h0, 11'(distance * distance - 1), 6'h0, 10'(tile.patches[p].base)});
    ctl_write(lsc_tb_pkg::RegPatchCfg + 12'(8 * p), {23'h0, 1'b1, 4'h0, 4'(distance)});
  end

  // Map every seam and line slot to its context
  for (int s = 0; s < NumSlots; s++) entry[s] = '0;
  for (int r = 0; r < NumResources; r++)
    for (int s = 0; s < NumSlots; s++) if (resource_mask[r][s]) entry[s] = {2'b01, 2'(r)};
  for (int k = 0; k < (used_slots + 7) / 8; k++) begin
    for (int i = 0; i < 8; i++) data[4*i+:4] = entry[8*k+i];
    ctl_write(lsc_tb_pkg::RegMap + 12'(4 * k), data);
  end
  ctl_write(lsc_tb_pkg::RegMapCtrl, 32'h1);
  do ctl_read(lsc_tb_pkg::RegMapCtrl, data); while (data[0] === 1'b1);
endtask

// Write the first entries of a bank, every entry when count is 0
task automatic write_graph(input int count, input bit bank = 1'b0);
  if (count == 0) count = NumSlots;
  note($sformatf("writing %0d graph entries into bank %0d", count, bank));
  dec_write(DecGraphAddr, {21'h0, bank, 10'h0});
  for (int s = 0; s < count; s++) begin
    dec_write(DecGraphData0, graph_word(tile.entry[s], 0));
    dec_write(DecGraphData1, graph_word(tile.entry[s], 1));
    dec_write(DecGraphData2, graph_word(tile.entry[s], 2));
  end
endtask

task automatic configure_decoder();
  dec_write(DecCtrl, {19'h0, 5'(buffer_layers), 3'h0, 5'(commit_layers)});
  write_graph(graph_slots < 0 ? used_slots : graph_slots);
  dec_write(DecGraphSwap, {15'h0, 1'b0, 16'(start_round)});
endtask

// Build the tile, configure both blocks, wait out the swap check and start
// the cadence on the timebase
task automatic prepare();
  build_tile();
  fork
    configure_controller();
    configure_decoder();
  join
  note("waiting for the graph check");
  wait_cycles(SwapCheckCycles + 80);
  while (!(timebase.phase >= 4 && timebase.phase <= 40)) @(negedge clk);
  ctl_write(lsc_tb_pkg::RegCtrl, {16'h0, 8'(session), 8'h03});
  armed = 1'b1;
  wait (running);
  note($sformatf(
       "cadence started at round %04h, session %02h, deadline %0d, C %0d, B %0d",
       start_round,
       session,
       deadline,
       commit_layers,
       buffer_layers
       ));
endtask

//--------------------------------------------------------------------------
// Program
//--------------------------------------------------------------------------

function automatic int new_op(int kind, int resource, int patch_a, int patch_b, bit chosen,
                              logic [1:0] pauli);
  op_t op;
  op = '{default: 0};
  op.kind = kind;
  op.id = next_id;
  next_id = id_pool > 0 && next_id == id_pool ? 1 : next_id + 1;
  op.resource = resource;
  op.patch_a = patch_a;
  op.patch_b = patch_b;
  op.target = patch_a;
  op.pauli = pauli;
  op.chosen = chosen;
  op.partner = -1;
  op.parity_round = -1;
  op.cond_tag = -1;
  op.session = session;
  op.run = run_index;
  ops.push_back(op);
  return ops.size() - 1;
endfunction

// Merge of group g and its split, with a conditional on the merge outcome
task automatic add_merge(input int g, input bit outcome, input bit with_cond = 1'b0);
  int merge, split, kind;
  logic [1:0] pauli;
  kind = g == 0 ? lsc_tb_pkg::OpMergeZz : lsc_tb_pkg::OpMergeXx;
  pauli = 2'(draw(4));
  merge = new_op(kind, g, 2 * g, 2 * g + 1, outcome, pauli);
  split = new_op(lsc_tb_pkg::OpSplit, g, 2 * g, 2 * g + 1, 1'b0, 2'(draw(4)));
  ops[split].target = 2 * g + 1;
  ops[merge].partner = split;
  ops[split].partner = merge;
  resource_queue[g].push_back(merge);
  instructions.push_back('{
                         lsc_tb_pkg::instr_merge
                         (
                             kind,
                             2 *
                             g,
                             2 *
                             g
                             + 1,
                             g,
                             ops[merge].id,
                             ops[merge].target,
                             ops[merge].pauli
                         ),
                         merge});
  instructions.push_back('{
                         lsc_tb_pkg::instr_split
                         (
                             2 * g, 2 * g + 1, g, ops[split].id, ops[split].target, ops[split].pauli
                         ),
                         split});

  // Use gate code 3, which goes to the sequencer and leaves the frame alone
  if (with_cond) begin
    ops[merge].cond_tag = merge & 255;
    instructions.push_back(
        '{lsc_tb_pkg::instr_cond_gate(2 * g, ops[merge].id, 0, lsc_tb_pkg::CondIf1, 3, merge & 255),
        -1});
  end
endtask

task automatic add_measure(input int patch, input int line, input bit outcome);
  int measure;
  measure = new_op(lsc_tb_pkg::OpMeasure, NumGroups + line, patch, patch, outcome, 2'(draw(4)));
  ops[measure].basis = draw(2);
  resource_queue[NumGroups+line].push_back(measure);
  instructions.push_back('{
                         lsc_tb_pkg::instr_measure
                         (
                             patch,
                             ops[measure].basis,
                             NumGroups
                             +
                             line,
                             ops[measure].id,
                             patch,
                             ops[measure].pauli
                         ),
                         measure});
endtask

// Push in phases 8 to 48, so that the decision it joins is defined
task automatic push(input logic [63:0] word);
  logic err;
  logic [31:0] queue;

  // Keep the queue below its 64 instructions, with room for one more
  forever begin
    ctl_read(lsc_tb_pkg::RegQueue, queue);
    if (queue[6:0] < 7'(lsc_tb_pkg::QueueDepth - 2)) break;
    wait_cycles(RoundCycles);
  end
  while (running && !(phase_now >= 8 && phase_now <= 48)) @(negedge clk);
  ctl_apb.write(lsc_tb_pkg::RegInstrLo, word[31:0], 4'hF, err);
  ctl_apb.write(lsc_tb_pkg::RegInstrHi, word[63:32], 4'hF, err);
  if (err !== 1'b0) fail($sformatf("push of %016h refused", word));
endtask

// Write the decoder's operation table entry of an ID before its push, once
// the ID's last operation has committed
task automatic push_op(input int index);
  bit opens;
  for (int i = 0; i < index; i++)
    if (ops[i].id == ops[index].id) while (ops[i].commits == 0) @(posedge clk);
  opens = ops[index].kind == lsc_tb_pkg::OpMergeZz || ops[index].kind == lsc_tb_pkg::OpMergeXx;
  dec_write(DecOpAddr, 32'(ops[index].id));
  dec_write(DecOpData, {23'h0, opens, 3'h0, 5'(ops[index].resource + 1)});
  ops[index].pushed = 1'b1;
  if (ops[index].kind != lsc_tb_pkg::OpSplit)
    note($sformatf(
         "pushing ID %0d, opcode %0d on context %0d for outcome %0d",
         ops[index].id,
         ops[index].kind,
         ops[index].resource,
         ops[index].chosen
         ));
endtask

task automatic push_program();
  note($sformatf("pushing %0d instructions", instructions.size() - instructions_pushed));
  for (int i = instructions_pushed; i < instructions.size(); i++) begin
    if (instructions[i].op >= 0) push_op(instructions[i].op);
    push(instructions[i].word);
  end
  instructions_pushed = instructions.size();
  note("every instruction pushed");
endtask

// Operation that a record or a commit of an ID belongs to: the oldest pushed
// one that has none yet
function automatic int op_awaiting(int id, bit commit);
  foreach (ops[i])
  if (ops[i].pushed && ops[i].id == id && (commit ? ops[i].commits : ops[i].records) == 0
      && (commit || !ops[i].record_dropped))
    return i;
  return -1;
endfunction

//--------------------------------------------------------------------------
// Cadence, mask, event, record, frame and issue monitors
//--------------------------------------------------------------------------

function automatic slot_vec_t beats_to_slots(logic [63:0] beats[$], int first);
  slot_vec_t slots;
  for (int k = 0; k < NumWords; k++) slots[64*k+:64] = beats[first+k];
  return slots;
endfunction

task automatic take_mask_frame(input int cycle_round, input int cycle_phase);
  int round;
  if (mask_beats.size() != MaskFrameBeats) begin
    fail($sformatf("a mask frame of %0d beats", mask_beats.size()));
    return;
  end
  round = int'(mask_beats[0][15:0]);
  mask_of_round[round] = beats_to_slots(mask_beats, 1);
  mask_frames_seen++;

  // Check that every round from the second on has a frame, whole by phase 47 of the round before
  if (last_mask_round < 0 && round != ((start_round + 1) & 'hFFFF))
    fail($sformatf("the first mask frame is of round %04h", round));
  if (last_mask_round >= 0 && round != ((last_mask_round + 1) & 'hFFFF))
    fail($sformatf("mask frame of round %04h follows round %04h", round, last_mask_round));
  if (((cycle_round + 1) & 'hFFFF) != round || cycle_phase > 47)
    fail($sformatf(
         "mask frame of round %04h complete in phase %0d of round %04h",
         round,
         cycle_phase,
         cycle_round
         ));
  last_mask_round = round;
endtask

task automatic take_event_frame();
  int round;
  slot_vec_t events;
  round = int'(event_beats[0][15:0]);
  event_frames_seen++;
  if (event_beats.size() != EventFrameBeats) begin
    fail($sformatf("an event frame of %0d beats", event_beats.size()));
    return;
  end
  if (last_event_round >= 0 && round != ((last_event_round + 1) & 'hFFFF))
    fail($sformatf("event frame of round %04h follows round %04h", round, last_event_round));
  last_event_round = round;
  if (int'(event_beats[0][63:56]) != session)
    fail($sformatf("event frame of round %04h carries session %02h", round, event_beats[0][63:56]));
  if (!events_of_round.exists(round)) return;

  // Compare the rounds that the readout driver formed with the truth
  events = beats_to_slots(event_beats, 2);
  if (event_beats[0][16] !== 1'b0 || event_beats[0][17] !== (erased_of_round[round] != '0)
      || event_beats[1] !== erased_of_round[round])
    fail($sformatf(
         "event frame of round %04h is lost %0d with erasures %016h, the readout left out %016h",
         round,
         event_beats[0][16],
         event_beats[1],
         erased_of_round[round]
         ));
  if (events !== events_of_round[round])
    fail($sformatf(
         "event frame of round %04h differs from the results driven in %0d slots",
         round,
         $countones(
             events ^ events_of_round[round]
         )
         ));
  if (event_beats[0][23:20] !== listed_of_round[round] || (event_beats[0][55:24] & ids_mask(
          listed_of_round[round]
      )) !== (ids_of_round[round] & ids_mask(
          listed_of_round[round]
      )))
    fail($sformatf(
         "event frame of round %04h lists contexts %b with IDs %08h, the truth %b with %08h",
         round,
         event_beats[0][23:20],
         event_beats[0][55:24],
         listed_of_round[round],
         ids_of_round[round]
         ));
endtask

function automatic logic [31:0] ids_mask(logic [NumCtx-1:0] listed);
  logic [31:0] mask;
  for (int c = 0; c < NumCtx; c++) mask[8*c+:8] = {8{listed[c]}};
  return mask;
endfunction

task automatic take_record(input logic [31:0] record, input int cycle_round);
  int index;
  int latency;
  records_seen++;
  index = op_awaiting(int'(record[7:0]), 1'b0);
  if (index < 0) begin
    fail($sformatf("record %08h of an ID with no operation awaiting one", record));
    return;
  end
  if (record[8] !== 1'b1 || record[11:10] !== 2'b00 || int'(record[23:16]) != ops[index].session)
    fail($sformatf("record %08h: final, frame flips or session wrong", record));

  // A record that was not decoded makes its operation unreliable
  if (record[NotDecodedBit] !== ops[index].expect_not_decoded)
    fail($sformatf(
         "record %08h of ID %0d: not decoded %b, expected %0d",
         record,
         ops[index].id,
         record[NotDecodedBit],
         ops[index].expect_not_decoded
         ));
  if (record[NotDecodedBit] === 1'b1) ops[index].expect_unreliable = 1'b1;

  // Count the records of a run before a restart, which the controller drops
  if (ops[index].run != run_index) old_records++;
  ops[index].records++;
  ops[index].record_flip = record[9];
  if (!ops[index].formed) begin
    fail($sformatf("record of ID %0d before its parity round", ops[index].id));
    return;
  end

  // Check that a record leaves by the end of round r + W + C + 1
  latency = cycle_round - ops[index].parity_round;
  if (latency > worst_latency) worst_latency = latency;
  if (check_latency && !flushed && latency > 2 * commit_layers + buffer_layers + 1)
    fail($sformatf(
         "the record of ID %0d of round %04h left in round %04h, later than round r + W + C + 1",
         ops[index].id,
         ops[index].parity_round,
         cycle_round
         ));
  if (record[9] !== ops[index].truth_flip && record[NotDecodedBit] !== 1'b1)
    fail($sformatf(
         "ID %0d of round %04h: the decoder flips %0d, the injected errors give %0d",
         ops[index].id,
         ops[index].parity_round,
         record[9],
         ops[index].truth_flip
         ));
endtask

always @(posedge clk) begin
  int cycle_phase, cycle_round;
  cycle_phase = phase_now;
  cycle_round = round_now;
  if (ctl_rst_n === 1'b1 && dec_rst_n === 1'b1) begin
    if (mask_tvalid === 1'b1 && mask_tready === 1'b1) begin
      mask_beats.push_back(mask_tdata);
      if (mask_tlast === 1'b1) begin
        take_mask_frame(cycle_round, cycle_phase);
        mask_beats.delete();
      end
    end
    if (ev_tvalid === 1'b1 && ev_tready === 1'b1) begin
      event_beats.push_back(ev_tdata);
      if (ev_tlast === 1'b1) begin
        take_event_frame();
        event_beats.delete();
      end
    end
    if (rec_tvalid === 1'b1 && rec_tready === 1'b1) take_record(rec_tdata, cycle_round);
    if (frm_tvalid === 1'b1 && frm_tready === 1'b1) begin
      frame_beats_seen++;
      for (int o = 0; o < NumObs; o++) frame_flips[o] ^= frm_tdata[16+o];
    end
    if (iss_tvalid === 1'b1 && iss_tready === 1'b1) begin
      issues_seen++;
      if (!issue_tags.exists(int'(iss_tdata[15:8]))) issue_tags[int'(iss_tdata[15:8])] = 0;
      issue_tags[int'(iss_tdata[15:8])]++;
      if (iss_tdata[16] !== 1'b0) fail($sformatf("issue %08h is unreliable", iss_tdata));
    end
  end

  // Step the cadence, which starts in the cycle after a round_sync pulse
  if (running) begin
    phase_now = (phase_now + 1) % RoundCycles;
    if (phase_now == 0) round_now = (round_now + 1) & 'hFFFF;
  end else if (sync_seen && ctl_rst_n === 1'b1) begin
    running   = 1'b1;
    phase_now = 0;
    round_now = start_round;
  end
  sync_seen = armed && round_sync === 1'b1;
end

// Check the decoder's handshake and interrupt outputs in every cycle with its
// rst_n low and in the cycle in which it returns high, from the first edge on
logic dec_rst_n_last;

always @(posedge clk) begin
  if (cycle > 0 && (dec_rst_n !== 1'b1 || dec_rst_n_last !== 1'b1)
      && {ev_tready, rec_tvalid, frm_tvalid, dec_pready, dec_pslverr, dec_irq} !== '0)
    fail($sformatf(
         "decoder outputs in reset: ev_tready %b rec_tvalid %b frm_tvalid %b pready %b pslverr %b irq %b",
         ev_tready,
         rec_tvalid,
         frm_tvalid,
         dec_pready,
         dec_pslverr,
         dec_irq
         ));
  dec_rst_n_last <= dec_rst_n;
end

//--------------------------------------------------------------------------
// Truth: results of every round, outcomes and errors
//--------------------------------------------------------------------------

function automatic slot_vec_t flip_one(slot_vec_t data, slot_vec_t slots);
  int candidates[$];
  for (int s = 0; s < NumSlots; s++) if (slots[s]) candidates.push_back(s);
  if (candidates.size() == 0) return data;
  data[candidates[draw(candidates.size())]] ^= 1'b1;
  return data;
endfunction

// Give a seam or line values whose product is the chosen outcome
task automatic realize(input int resource, input bit outcome);
  if ((^(errors.value & resource_mask[resource])) != outcome)
    errors.value = flip_one(errors.value, resource_mask[resource]);
endtask

task automatic list_op(input int index, input int round, ref int listed[$]);
  bit opens;
  opens = ops[index].kind == lsc_tb_pkg::OpMergeZz || ops[index].kind == lsc_tb_pkg::OpMergeXx;
  errors.list_op(ops[index].resource, op_id_t'(ops[index].id), ops[index].resource + 1, opens);
  ops[index].formed = 1'b1;
  ops[index].parity_round = round;
  listed.push_back(index);
endtask

// A seam or line enters the mask: the oldest merge of the seam, or the oldest
// measure of the line whose patch left the mask
task automatic open_resource(input int resource, input int round, input slot_vec_t mask,
                             ref int listed[$]);
  int pick;
  pick = -1;
  for (int i = 0; i < resource_queue[resource].size(); i++) begin
    int index;
    index = resource_queue[resource][i];
    if (resource < NumGroups || (mask & patch_slots[ops[index].patch_a]) == '0) begin
      pick = i;
      break;
    end
  end
  if (pick < 0) begin
    fail($sformatf(
         "context %0d entered the mask in round %04h with no operation waiting", resource, round));
    return;
  end
  open_op[resource] = resource_queue[resource][pick];
  resource_queue[resource].delete(pick);
  if (resource >= NumGroups)
    for (int s = 0; s < NumSlots; s++)
      if (resource_mask[resource][s]) errors.value[s] = 1'(draw(2));
  list_op(open_op[resource], round, listed);
  realize(resource, ops[open_op[resource]].chosen);
endtask

// A seam leaves the mask after its split round
task automatic close_resource(input int resource, input int round, ref int listed[$]);
  int merge;
  merge = open_op[resource];
  open_op[resource] = -1;
  if (resource >= NumGroups) return;
  if (round - ops[merge].parity_round < distance)
    fail($sformatf(
         "the seam of ID %0d left the mask after %0d rounds",
         ops[merge].id,
         round - ops[merge].parity_round + 1
         ));
  list_op(ops[merge].partner, round, listed);
endtask

function automatic bit error_allowed(int g, int round);
  int count;
  count = 0;
  for (int i = 0; i < error_rounds[g].size(); i++)
  if (round - error_rounds[g][i] < error_span) count++;
  return count < error_budget;
endfunction

function automatic int pick_slot(slot_vec_t slots);
  int candidates[$];
  for (int s = 0; s < NumSlots; s++) if (slots[s]) candidates.push_back(s);
  if (candidates.size() == 0) return -1;
  return candidates[draw(candidates.size())];
endfunction

// Inject at most one error per group and round, within the budget
task automatic inject_errors(input int round, input slot_vec_t mask, input int listed[$]);
  if (round < error_first || round > error_last) return;
  for (int g = 0; g < groups; g++) begin
    slot_vec_t group_patches, seam_now;
    bit seam_opens;
    int kind;
    int slot;
    if (!error_allowed(g, round)) continue;
    group_patches = (patch_slots[2*g] | patch_slots[2*g+1]) & mask;
    seam_now = resource_mask[g] & mask;
    seam_opens = 1'b0;
    foreach (listed[i])
    if (ops[listed[i]].resource == g && ops[listed[i]].kind != lsc_tb_pkg::OpSplit)
      seam_opens = 1'b1;

    // Flip a seam result of the merge's first round, which only the next round shows
    if (seam_opens && draw(100) < seam_error_percent) kind = 1;
    else if (draw(1000) < error_permille) kind = draw(data_errors ? 3 : 2);
    else continue;

    if (kind == 1 && seam_now == '0) kind = 0;
    if (kind == 2) begin
      int candidates[$];
      foreach (tile.mechanisms[m])
      if (tile.mechanisms[m].patch >= 0 && tile.mechanisms[m].patch / 2 == g
          && tile.mechanisms[m].seam < 0 && (mask & patch_slots[tile.mechanisms[m].patch]) != '0)
        candidates.push_back(m);
      if (candidates.size() == 0) continue;
      slot = candidates[draw(candidates.size())];
      errors.data_error(slot);
      note($sformatf(
           "data error on qubit %0d of patch %0d in round %04h",
           slot,
           tile.mechanisms[slot].patch,
           round
           ));
    end else begin
      slot = pick_slot(kind == 1 ? seam_now : group_patches);
      if (slot < 0) continue;
      errors.measurement_error(slot);
      note($sformatf("measurement error on slot %0d in round %04h", slot, round));
    end
    error_rounds[g].push_back(round);
    errors_injected++;
  end
endtask

// Words to leave out of a round: the seam's words in the chosen merge round,
// or a word of patch slots alone. Either takes the error budget of the group.
function automatic logic [ControllerWords-1:0] pick_erasures(int round, slot_vec_t mask,
                                                             int listed[$]);
  logic [ControllerWords-1:0] erased;
  logic [ControllerWords-1:0] shared;
  erased = '0;
  shared = '0;
  for (int r = 0; r < NumResources; r++) shared |= slot_words(resource_mask[r]);
  for (int g = 0; g < groups; g++) begin
    logic [ControllerWords-1:0] words;
    words = '0;
    if (round < error_first || round > error_last || !error_allowed(g, round)) continue;
    if (erase_merge_round > 0 && open_op[g] >= 0
        && round - ops[open_op[g]].parity_round == erase_merge_round)
      words = slot_words(resource_mask[g] & mask);
    else if (draw(100) < erase_patch_percent) begin
      int candidates[$];
      logic [ControllerWords-1:0] patch_words;
      patch_words = slot_words((patch_slots[2*g] | patch_slots[2*g+1]) & mask) & ~shared;
      for (int w = 0; w < ControllerWords; w++) if (patch_words[w]) candidates.push_back(w);
      if (candidates.size() > 0) words[candidates[draw(candidates.size())]] = 1'b1;
    end
    if (words == '0) continue;
    erased |= words;
    error_rounds[g].push_back(round);
    erasures++;
  end
  return erased;
endfunction

function automatic logic [ControllerWords-1:0] slot_words(slot_vec_t slots);
  logic [ControllerWords-1:0] words;
  for (int w = 0; w < ControllerWords; w++) words[w] = slots[16*w+:16] != '0;
  return words;
endfunction

// An erased word of a context's slots makes the operation in its active
// rounds unreliable: the d merge rounds, or the round of a split or measure
task automatic mark_unreliable(input int round, input slot_vec_t erased_slots, input int listed[$]);
  if (erased_slots == '0) return;
  foreach (listed[i])
    if ((erased_slots & resource_mask[ops[listed[i]].resource]) != '0)
      ops[listed[i]].expect_unreliable = 1'b1;
  for (int r = 0; r < NumGroups; r++)
    if (open_op[r] >= 0 && round - ops[open_op[r]].parity_round < distance
      && (erased_slots & resource_mask[r]) != '0)
      ops[open_op[r]].expect_unreliable = 1'b1;
  note($sformatf(
       "erased slots %0d to %0d in round %04h",
       pick_slot_first(
           erased_slots
       ),
       pick_slot_last(
           erased_slots
       ),
       round
       ));
endtask

function automatic int pick_slot_first(slot_vec_t slots);
  for (int s = 0; s < NumSlots; s++) if (slots[s]) return s;
  return -1;
endfunction

function automatic int pick_slot_last(slot_vec_t slots);
  for (int s = NumSlots - 1; s >= 0; s--) if (slots[s]) return s;
  return -1;
endfunction

// Form round k from its mask and the next one, and return its results
task automatic form_round(input int round, input slot_vec_t mask, input slot_vec_t next_mask,
                          output slot_vec_t results, output logic [ControllerWords-1:0] erased);
  int listed[$];
  int truth_before;
  slot_vec_t erased_slots;
  slot_vec_t erased_ones;
  mask_frame_t mask_out;
  event_frame_t frame_out;
  truth_before = errors.op_truth.size();
  errors.start_round(round_t'(round), session_t'(session), mask);

  // Open and close seams and lines
  for (int r = 0; r < NumResources; r++) begin
    bit now_in, was_in, next_in;
    now_in  = (mask & resource_mask[r]) != '0;
    was_in  = (previous_mask & resource_mask[r]) != '0;
    next_in = (next_mask & resource_mask[r]) != '0;
    if (now_in && !was_in) open_resource(r, round, mask, listed);
    if (now_in && !next_in && open_op[r] >= 0) close_resource(r, round, listed);
    if (!now_in && open_op[r] >= 0) begin
      fail($sformatf(
           "context %0d left the mask in round %04h with ID %0d open", r, round, ops[open_op[r]].id
           ));
      open_op[r] = -1;
    end
  end

  // Prepare a measured patch again, with every stabilizer at 0
  for (int p = 0; p < 2 * groups; p++)
    if ((mask & patch_slots[p]) == '0) begin
      errors.value &= ~patch_slots[p];
      measured_patch[p] = 1'b1;
    end

  // Take the outcomes of the operations listed here, before this round's errors
  listed_of_round[round] = '0;
  ids_of_round[round] = '0;
  foreach (listed[i]) begin
    int index;
    index = listed[i];
    ops[index].truth = ^(errors.value & resource_mask[ops[index].resource]);
    if (ops[index].kind != lsc_tb_pkg::OpSplit && ops[index].truth != ops[index].chosen)
      fail(
          $sformatf(
          "ID %0d: outcome %0d realized for %0d", ops[index].id, ops[index].truth, ops[index].chosen
          ));
    listed_of_round[round][ops[index].resource]   = 1'b1;
    ids_of_round[round][8*ops[index].resource+:8] = 8'(ops[index].id);
  end

  erased = pick_erasures(round, mask, listed);
  erased_slots = '0;
  for (int w = 0; w < ControllerWords; w++) if (erased[w]) erased_slots[16*w+:16] = '1;
  mark_unreliable(round, erased_slots, listed);

  inject_errors(round, mask, listed);
  errors.finish_round(mask_out, frame_out);
  for (int i = truth_before; i < errors.op_truth.size(); i++)
    foreach (listed[j])
      if (ops[listed[j]].id == int'(errors.op_truth[i].id))
        ops[listed[j]].truth_flip = errors.op_truth[i].flip;

  // Read erased words as 0, as the controller does, and let the flips undo them
  erased_ones = errors.previous_result & erased_slots;
  foreach (listed[j])
    ops[listed[j]].truth_flip ^= ^(erased_ones & resource_mask[ops[listed[j]].resource]);
  errors.previous_result &= ~erased_slots;
  events_of_round[round] = frame_out.events ^ erased_ones;
  erased_of_round[round] = erased;
  results = errors.previous_result;
  previous_mask = mask;
  rounds_formed++;
  last_formed = round;
endtask

// At phase 1 of every round, drive the results of the round before
task automatic readout_driver();
  forever begin
    int round;
    slot_vec_t results;
    logic [15:0] words[ControllerWords];
    logic [63:0] expected;
    logic [ControllerWords-1:0] erased;
    @(negedge clk);
    if (!running || phase_now != 1) continue;
    round = (round_now - 1) & 'hFFFF;
    if (!mask_of_round.exists(round)) continue;
    if (!mask_of_round.exists((round + 1) & 'hFFFF)) begin
      fail($sformatf("no mask frame of round %04h by phase 1 of round %04h", round + 1, round_now));
      continue;
    end
    form_round(round, mask_of_round[round], mask_of_round[(round+1)&'hFFFF], results, erased);
    expected = '0;
    for (int w = 0; w < ControllerWords; w++) begin
      words[w] = results[16*w+:16];
      expected[w] = mask_of_round[round][16*w+:16] != '0 && !erased[w];
    end
    lanes.send_words(round & 255, expected, words);
  end
endtask

//--------------------------------------------------------------------------
// Commits
//--------------------------------------------------------------------------

task automatic take_log_entry(input logic [31:0] entry);
  int index;
  commits_seen++;
  index = op_awaiting(int'(entry[7:0]), 1'b1);
  if (index < 0) begin
    fail($sformatf("log entry %08h of an ID with no operation awaiting a commit", entry));
    return;
  end
  ops[index].commits++;
  ops[index].committed_outcome = entry[8];
  if (!ops[index].formed) begin
    fail($sformatf("ID %0d committed before its parity round was driven", ops[index].id));
    return;
  end
  if (ops[index].record_dropped) check_timeout_commit(index);
  if (entry[9] !== ops[index].expect_unreliable)
    fail($sformatf(
         "ID %0d committed with unreliable %0d, its erasures give %0d",
         ops[index].id,
         entry[9],
         ops[index].expect_unreliable
         ));
  if (int'(entry[31:16]) != ops[index].parity_round)
    fail($sformatf(
         "ID %0d logged with round %04h, its parity round is %04h",
         ops[index].id,
         entry[31:16],
         ops[index].parity_round
         ));
  if (entry[8] !== ops[index].truth && ops[index].expect_unreliable)
    note($sformatf(
         "unreliable ID %0d committed outcome %0d, the truth is %0d",
         ops[index].id,
         entry[8],
         ops[index].truth
         ));
  else if (entry[8] !== ops[index].truth)
    fail($sformatf(
         "ID %0d of round %04h committed outcome %0d, the truth is %0d (decoder flip %0d, truth flip %0d)",
         ops[index].id,
         ops[index].parity_round,
         entry[8],
         ops[index].truth,
         ops[index].record_flip,
         ops[index].truth_flip
         ));
  else if (!ops[index].truth)
    note($sformatf("ID %0d committed outcome 0 as the truth", ops[index].id));
  else note($sformatf("ID %0d committed outcome 1 as the truth", ops[index].id));

  // Apply the byproduct of the true outcome, on transforms that stay the
  // identity. An unreliable outcome is taken as committed.
  if (ops[index].expect_unreliable ? entry[8] : ops[index].truth) begin
    frame_x[ops[index].target] ^= ops[index].pauli[1];
    frame_z[ops[index].target] ^= ops[index].pauli[0];
  end
endtask

task automatic drain_log();
  logic [31:0] entry;
  forever begin
    ctl_read(lsc_tb_pkg::RegLogData, entry);
    log_reads++;
    if (entry[15] !== 1'b1) break;
    take_log_entry(entry);
  end
endtask

// Read the outcome log once a round
task automatic log_reader();
  forever begin
    @(negedge clk);
    if (running && phase_now == 20) drain_log();
  end
endtask

task automatic start_traffic();
  fork
    readout_driver();
    log_reader();
  join_none
endtask

//--------------------------------------------------------------------------
// Run and checks
//--------------------------------------------------------------------------

function automatic int last_parity_round();
  int last;
  last = start_round;
  foreach (ops[i]) if (ops[i].formed && ops[i].parity_round > last) last = ops[i].parity_round;
  return last;
endfunction

function automatic bit all_formed();
  foreach (ops[i]) if (!ops[i].formed && !ops[i].abandoned) return 1'b0;
  return 1'b1;
endfunction

function automatic bit all_committed();
  foreach (ops[i]) if (ops[i].commits == 0 && !ops[i].abandoned) return 1'b0;
  return 1'b1;
endfunction

// Wait for every parity round, stop the errors, let the clean layers through,
// flush the decoder and wait for every commit
task automatic finish_run(input int limit_rounds = 400);
  int flush_round;
  longint limit;
  limit = cycle + longint'(limit_rounds) * RoundCycles;
  while (!all_formed() && cycle < limit) @(posedge clk);
  if (!all_formed()) begin
    foreach (ops[i])
    if (!ops[i].formed) fail($sformatf("ID %0d never reached its parity round", ops[i].id));
    return;
  end
  error_last  = last_parity_round() + 1;
  flush_round = error_last + commit_layers + buffer_layers + 2;
  note($sformatf(
       "every parity round driven, the last in %04h; flushing after round %04h",
       last_parity_round(),
       flush_round
       ));
  while (!(last_event_round >= flush_round) && cycle < limit) @(posedge clk);
  flushed = 1'b1;
  dec_write(DecCtrl, {15'h0, 1'b1, 3'h0, 5'(buffer_layers), 3'h0, 5'(commit_layers)});
  while (!all_committed() && cycle < limit) wait_cycles(RoundCycles);
  wait_cycles(2 * RoundCycles);
  drain_log();
endtask

task automatic check_counters();
  logic [31:0] data;

  // Check that the controller counted nothing late, lost, duplicated,
  // refused or dropped, apart from the records of a run before a restart
  for (int i = 0; i < lsc_tb_pkg::NumCounters; i++) begin
    int expected;
    if (i == lsc_tb_pkg::CntLinkErr || i == lsc_tb_pkg::CntSyncErr ||
        i == lsc_tb_pkg::CntRecordTimeout)
      continue;
    expected = i == lsc_tb_pkg::CntDecoderErr ? old_records : 0;
    ctl_read(lsc_tb_pkg::RegCntMaskLate + 12'(4 * i), data);
    if (data != expected)
      fail($sformatf(
           "controller counter %0d at %03h reads %0d, expected %0d",
           i,
           lsc_tb_pkg::RegCntMaskLate + 12'(4 * i),
           data,
           expected
           ));
  end
  ctl_read(CtlCntRecordTimeout, data);
  if (data != timed_out_ops())
    fail($sformatf("controller CNT_RECORD_TIMEOUT reads %0d, expected %0d", data, timed_out_ops()));
  ctl_read(lsc_tb_pkg::RegLogStatus, data);
  if (data[9] !== 1'b0) fail("the outcome log overflowed");
  ctl_read(lsc_tb_pkg::RegFrame, data);
  if (data[15:0] !== {frame_z, frame_x})
    fail($sformatf("FRAME reads %04h, the truth composes %04h", data[15:0], {frame_z, frame_x}));

  // Check the decoder's counters. The event input drops the frame of the
  // first round uncounted, and the second round finds no mask because the
  // mask monitor takes its frame to align.
  for (int i = 0; i < NumCounters; i++) begin
    int expected;
    dec_read(DecCounters + 12'(4 * i), data);
    if (i == CntLayers || i == CntWindows) continue;
    expected = i == CntNoMask ? expected_no_mask : i == CntMaskDrop ? expected_mask_drop :
        i == CntFlush ? expected_flush : i == CntNoSeam ? expected_no_seam : 0;
    if (data != expected)
      fail($sformatf("decoder %s reads %0d, expected %0d", counter_name(i), data, expected));
  end
  dec_read(DecMaxDecode, data);
  note($sformatf("decoder MAX_DECODE %0d cycles", data));
endtask

task automatic check_outcome_table();
  logic [31:0] data;
  foreach (ops[i]) begin
    bit outcome;
    bit last_use;
    if (ops[i].run != run_index) continue;
    last_use = 1'b1;
    for (int j = i + 1; j < ops.size(); j++) if (ops[j].id == ops[i].id) last_use = 1'b0;
    if (!last_use) continue;
    outcome = ops[i].expect_unreliable ? ops[i].committed_outcome : ops[i].truth;
    ctl_read(lsc_tb_pkg::RegOutcome + 12'(4 * ops[i].id), data);

    // Expect an operation whose record a decoder reset dropped to stay in flight
    if (ops[i].abandoned) begin
      if (data[1:0] !== 2'b01)
        fail($sformatf(
             "OUTCOME[%0d] reads %h, the operation should still be in flight", ops[i].id, data[3:0]
             ));
      continue;
    end
    if (data[3:0] !== {ops[i].expect_unreliable, outcome, 1'b1, 1'b0})
      fail($sformatf(
           "OUTCOME[%0d] reads %h, the truth gives committed, outcome %0d",
           ops[i].id,
           data[3:0],
           ops[i].truth
           ));

    // An ID that timed out stays owed its record, which never comes here
    if (data[4] !== ops[i].record_dropped)
      fail($sformatf(
           "OUTCOME[%0d] reads owed %b, expected %0d", ops[i].id, data[4], ops[i].record_dropped));
  end
endtask

task automatic final_checks();
  obs_vec_t care;
  foreach (ops[i]) begin
    if (ops[i].abandoned) begin
      if (ops[i].commits != 0)
        fail($sformatf("ID %0d committed after a reset dropped it", ops[i].id));
      continue;
    end
    if (ops[i].commits != 1)
      fail($sformatf("ID %0d committed %0d times", ops[i].id, ops[i].commits));
    if (ops[i].records != (ops[i].record_dropped ? 0 : 1))
      fail($sformatf("ID %0d has %0d records from the decoder", ops[i].id, ops[i].records));
    if (ops[i].cond_tag >= 0 && ops[i].run == run_index) begin
      int seen;
      seen = issue_tags.exists(ops[i].cond_tag) ? issue_tags[ops[i].cond_tag] : 0;
      if (seen != int'(ops[i].truth))
        fail($sformatf(
             "conditional tag %0d issued %0d times, the truth outcome of ID %0d is %0d",
             ops[i].cond_tag,
             seen,
             ops[i].id,
             ops[i].truth
             ));
    end
  end
  check_outcome_table();
  check_counters();
  model_final();
  if (run_index > 0)
    note($sformatf(
         "%0d records of the run before the restart, dropped by the controller", old_records));

  // Compare the frame flips of the patches that were never measured
  if (!check_frames) return;
  care = '0;
  for (int p = 0; p < 2 * groups; p++) if (!measured_patch[p]) care[2*p+:2] = 2'b11;
  if ((frame_flips & care) !== (errors.obs_truth & care))
    fail($sformatf(
         "the decoder's frame beats flip %04h, the injected errors %04h (observables %04h)",
         frame_flips & care,
         errors.obs_truth & care,
         care
         ));
endtask

task automatic report_summary();
  int ones;
  ones = 0;
  foreach (ops[i]) if (ops[i].truth) ones++;
  note($sformatf(
       "%0d operations (%0d with outcome 1), %0d rounds driven, %0d errors and %0d erasures injected, %0d mask frames, %0d event frames, %0d records, %0d commits, %0d issues, %0d frame beats",
       ops.size(),
       ones,
       rounds_formed,
       errors_injected,
       erasures,
       mask_frames_seen,
       event_frames_seen,
       records_seen,
       commits_seen,
       issues_seen,
       frame_beats_seen
       ));
  note($sformatf("records left at most %0d rounds after their parity round", worst_latency));
endtask

function automatic int abandoned_ops();
  int count;
  count = 0;
  foreach (ops[i]) if (ops[i].abandoned) count++;
  return count;
endfunction

// Operations that form_round will list in a round, from the masks around it
function automatic int listings_due(int round);
  int count;
  slot_vec_t earlier, mask, later;
  if (!mask_of_round.exists(round) || !mask_of_round.exists((round + 1) & 'hFFFF)) return -1;
  earlier = mask_of_round.exists((round - 1) & 'hFFFF) ? mask_of_round[(round-1)&'hFFFF] : '0;
  mask = mask_of_round[round];
  later = mask_of_round[(round+1)&'hFFFF];
  count = 0;
  for (int r = 0; r < NumResources; r++) begin
    bit now_in;
    now_in = (mask & resource_mask[r]) != '0;
    if (now_in && (earlier & resource_mask[r]) == '0) count++;
    if (now_in && (later & resource_mask[r]) == '0 && r < NumGroups) count++;
  end
  return count;
endfunction

function automatic int unformed_ops();
  int count;
  count = 0;
  foreach (ops[i]) if (!ops[i].formed && !ops[i].abandoned) count++;
  return count;
endfunction

// Reset the decoder alone in phase 50 of the last round that lists
// operations, then sort the operations by what the reset leaves them. The
// event frame of the round before starts after the reset, so the decoder
// drops it whole, and the frame of the last round is the first it takes.
// An operation whose record the reset dropped commits unreliable by the
// controller's record timeout. One listed in the last round gets a record
// marked not decoded, because the reset cleared its operation table entry
// and left no bank active, and commits unreliable.
task automatic reset_decoder_in_last_round();
  int dropped_round;
  forever begin
    @(negedge clk);
    if (running && phase_now == 50 && unformed_ops() > 0 && unformed_ops() == listings_due(
            round_now
        ))
      break;
  end
  dropped_round = (round_now - 1) & 'hFFFF;
  note($sformatf("resetting the decoder in round %04h", round_now));
  dec_rst_n = 1'b0;
  repeat (4) @(negedge clk);
  dec_rst_n = 1'b1;

  // Wait for the last round's operations
  while (!all_formed()) @(posedge clk);

  // An operation loses its record when the decoder had not sent it, and its
  // event frame came before the reset or is the dropped one
  foreach (ops[i])
    if (ops[i].records == 0 && ops[i].parity_round <= dropped_round) begin
      ops[i].record_dropped = 1'b1;
      ops[i].expect_unreliable = 1'b1;
      note($sformatf("ID %0d of round %04h loses its record", ops[i].id, ops[i].parity_round));
    end else if (ops[i].records == 0) begin
      ops[i].expect_not_decoded = 1'b1;
      expected_no_seam++;
    end
  note($sformatf(
       "%0d operations lost their records, %0d will get a record marked not decoded",
       timed_out_ops(),
       expected_no_seam
       ));
endtask

// Reset the controller alone in phase 50, after the mask frame of the next
// round and before the event frame of the round before, then configure it
// again and start a run with a new session and first round
task automatic restart_controller(input int first_round, input int new_session);
  while (!(running && phase_now == 50)) @(negedge clk);
  note($sformatf("resetting the controller in round %04h", round_now));
  ctl_rst_n = 1'b0;
  running = 1'b0;
  armed = 1'b0;
  repeat (4) @(negedge clk);
  ctl_rst_n = 1'b1;

  // Drop the operations in flight, and start the frame, the outcome table
  // and the stabilizers again
  foreach (ops[i]) if (ops[i].pushed && ops[i].commits == 0) ops[i].abandoned = 1'b1;
  note($sformatf("%0d operations were in flight", abandoned_ops()));
  for (int r = 0; r < NumResources; r++) begin
    resource_queue[r].delete();
    open_op[r] = -1;
  end
  errors.restart();
  previous_mask = '0;
  last_mask_round = -1;
  last_event_round = -1;
  frame_x = '0;
  frame_z = '0;
  run_index++;
  start_round = first_round;
  session = new_session;

  configure_controller();
  while (!(timebase.phase >= 4 && timebase.phase <= 40)) @(negedge clk);
  ctl_write(lsc_tb_pkg::RegCtrl, {16'h0, 8'(session), 8'h03});
  armed = 1'b1;
  wait (running);
  error_first = start_round + 4;
  error_last  = 32'h7FFF_FFFF;
  note($sformatf("cadence started again at round %04h, session %02h", start_round, session));
endtask

// Configure both blocks and run the cadence up to its third round
task automatic start_run();
  error_span   = commit_layers + buffer_layers + 2;
  error_budget = (distance - 1) / 2;
  error_first  = start_round + 4;
  error_last   = 32'h7FFF_FFFF;
  prepare();
  start_traffic();
  while (round_now < start_round + 2) @(posedge clk);
endtask

// Run a program from the start of the cadence to the last commit
task automatic run_program();
  start_run();
  push_program();
  finish_run();
  final_checks();
endtask
