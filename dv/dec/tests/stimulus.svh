// Register access and stimulus helpers

// Register offsets
localparam logic [11:0] RegId = 12'h000;
localparam logic [11:0] RegCtrl = 12'h004;
localparam logic [11:0] RegStatus = 12'h008;
localparam logic [11:0] RegIrqStatus = 12'h00C;
localparam logic [11:0] RegIrqEnable = 12'h010;
localparam logic [11:0] RegGraphAddr = 12'h014;
localparam logic [11:0] RegGraphData0 = 12'h018;
localparam logic [11:0] RegGraphData1 = 12'h01C;
localparam logic [11:0] RegGraphData2 = 12'h020;
localparam logic [11:0] RegGraphSwap = 12'h024;
localparam logic [11:0] RegOpAddr = 12'h028;
localparam logic [11:0] RegOpData = 12'h02C;
localparam logic [11:0] RegCntLayers = 12'h040;
localparam logic [11:0] RegCntWindows = 12'h044;
localparam logic [11:0] RegCntMaskDrop = 12'h048;
localparam logic [11:0] RegCntNoMask = 12'h04C;
localparam logic [11:0] RegCntMalformed = 12'h050;
localparam logic [11:0] RegCntFlush = 12'h054;
localparam logic [11:0] RegCntOverflow = 12'h058;
localparam logic [11:0] RegCntGraphRefused = 12'h05C;
localparam logic [11:0] RegCntNoSeam = 12'h060;
localparam logic [11:0] RegCntAsym = 12'h064;
localparam logic [11:0] RegMaxDecode = 12'h068;

// Register table of the specification: offset, name, read-only, reset value
// and the bits that a read can return
typedef struct {
  logic [11:0] offset;
  string name;
  bit read_only;
  logic [31:0] reset;
  logic [31:0] readable;
} reg_info_t;

reg_info_t reg_table[$];

task automatic add_reg(logic [11:0] offset, string name, bit read_only, logic [31:0] reset,
                       logic [31:0] readable);
  reg_info_t info;
  info.offset = offset;
  info.name = name;
  info.read_only = read_only;
  info.reset = reset;
  info.readable = readable;
  reg_table.push_back(info);
endtask

task automatic init_reg_table();
  add_reg(RegId, "ID", 1, 32'h4C44_0001, 32'hFFFF_FFFF);
  add_reg(RegCtrl, "CTRL", 0, 32'h0000_0404, 32'h0000_1F1F);
  add_reg(RegStatus, "STATUS", 1, 0, 32'h0000_1F7F);
  add_reg(RegIrqStatus, "IRQ_STATUS", 0, 0, 32'h0000_001F);
  add_reg(RegIrqEnable, "IRQ_ENABLE", 0, 0, 32'h0000_001F);
  add_reg(RegGraphAddr, "GRAPH_ADDR", 0, 0, 32'h0000_07FF);
  add_reg(RegGraphData0, "GRAPH_DATA0", 0, 0, 32'h0000_1FFF);
  add_reg(RegGraphData1, "GRAPH_DATA1", 0, 0, 32'hFFFF_FFFF);
  add_reg(RegGraphData2, "GRAPH_DATA2", 0, 0, 32'hFFFF_FFFF);
  add_reg(RegGraphSwap, "GRAPH_SWAP", 0, 0, 32'h8001_FFFF);
  add_reg(RegOpAddr, "OP_ADDR", 0, 0, 32'h0000_00FF);
  add_reg(RegOpData, "OP_DATA", 0, 0, 32'h0000_011F);
  add_reg(RegCntLayers, "CNT_LAYERS", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntWindows, "CNT_WINDOWS", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntMaskDrop, "CNT_MASK_DROP", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntNoMask, "CNT_NO_MASK", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntMalformed, "CNT_MALFORMED", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntFlush, "CNT_FLUSH", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntOverflow, "CNT_OVERFLOW", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntGraphRefused, "CNT_GRAPH_REFUSED", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntNoSeam, "CNT_NO_SEAM", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegCntAsym, "CNT_ASYM", 1, 0, 32'hFFFF_FFFF);
  add_reg(RegMaxDecode, "MAX_DECODE", 1, 0, 32'hFFFF_FFFF);
endtask

function automatic string reg_name(logic [11:0] offset);
  foreach (reg_table[index]) if (reg_table[index].offset == offset) return reg_table[index].name;
  return $sformatf("0x%03h", offset);
endfunction

// Bus access timing, from the first access cycle to the one with pready
int apb_worst_wait;
int apb_worst_graph_wait;
int apb_cycle_in_access;

always @(posedge clk) begin
  if (rst_n !== 1'b1) apb_cycle_in_access <= 0;
  else if (psel && penable) begin
    if (pready === 1'b1) begin
      if (!pwrite && paddr inside {RegGraphData0, RegGraphData1, RegGraphData2}) begin
        if (apb_cycle_in_access + 1 > apb_worst_graph_wait)
          apb_worst_graph_wait = apb_cycle_in_access + 1;
        if (apb_cycle_in_access + 1 > 4)
          fail($sformatf(
               "a read of %s took %0d access cycles, more than 4",
               reg_name(
                   paddr
               ),
               apb_cycle_in_access + 1
               ));
      end else begin
        if (apb_cycle_in_access > apb_worst_wait) apb_worst_wait = apb_cycle_in_access;
        if (apb_cycle_in_access > 0)
          fail($sformatf(
               "an access to %s took %0d wait states", reg_name(paddr), apb_cycle_in_access));
      end
      apb_cycle_in_access <= 0;
    end else apb_cycle_in_access <= apb_cycle_in_access + 1;
  end
end

task automatic report_streams();
  $display(
      "%s: %0d mask and %0d event beats sent, at most %0d wait states, GRAPH_DATA reads in at most %0d access cycles",
      test_name, mask_bfm.beats_sent, event_bfm.beats_sent, apb_worst_wait, apb_worst_graph_wait);
endtask

// Register access

task automatic reg_write_status(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                                output bit err);
  logic error;
  apb.write(addr, data, strb, error);
  err = error === 1'b1;
  if (error === 1'bx) fail($sformatf("pslverr is unknown on a write of %s", reg_name(addr)));
  model_apb_write(addr, data, strb, err);
endtask

task automatic reg_write(logic [11:0] addr, logic [31:0] data);
  bit err;
  reg_write_status(addr, data, 4'hF, err);
  if (err) fail($sformatf("write of %08h to %s completed with pslverr", data, reg_name(addr)));
endtask

task automatic reg_write_expect(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                                bit expect_err);
  bit err;
  reg_write_status(addr, data, strb, err);
  if (err != expect_err)
    fail($sformatf(
         "write of %08h with strobes %b to %s: pslverr %0d, expected %0d",
         data,
         strb,
         reg_name(
             addr
         ),
         err,
         expect_err
         ));
endtask

task automatic reg_read_status(logic [11:0] addr, output logic [31:0] data, output bit err);
  logic error;
  apb.read(addr, data, error);
  err = error === 1'b1;
  if (error === 1'bx) fail($sformatf("pslverr is unknown on a read of %s", reg_name(addr)));
endtask

task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
  bit err;
  reg_read_status(addr, data, err);
  if (err) fail($sformatf("read of %s completed with pslverr", reg_name(addr)));
endtask

task automatic reg_check(logic [11:0] addr, logic [31:0] expected, logic [31:0] care = '1);
  logic [31:0] data;
  reg_read(addr, data);
  if ((data & care) !== (expected & care))
    fail($sformatf("%s reads %08h, expected %08h (bits %08h)", reg_name(addr), data, expected, care
         ));
endtask

task automatic reg_check_err(logic [11:0] addr, bit expect_err);
  logic [31:0] data;
  bit err;
  reg_read_status(addr, data, err);
  if (err != expect_err)
    fail($sformatf("read of %s: pslverr %0d, expected %0d", reg_name(addr), err, expect_err));
endtask

task automatic set_ctrl(int commit, int buffer);
  reg_write(RegCtrl, {19'h0, 5'(buffer), 3'h0, 5'(commit)});
endtask

task automatic set_op(int id, int seam, bit opens);
  reg_write(RegOpAddr, 32'(id));
  reg_write(RegOpData, {23'h0, opens, 3'h0, 5'(seam)});
endtask

// Reset the decoder alone for a number of cycles, leaving reset at a
// falling edge
task automatic reset_dut(input int cycles);
  @(negedge clk);
  rst_n = 1'b0;
  model_reset();
  repeat (cycles) @(negedge clk);
  rst_n = 1'b1;
endtask

task automatic wait_irq_settle();
  repeat (2) @(posedge clk);
endtask


// Tile, operations and errors of a run

int no_seams[$];
seam_kind_e no_kinds[$];
lsc_dec_graph_builder graph;
lsc_dec_errors errors;
int patch_distance[$];

// A merge of two patches over seam index seam_index, open from first to last
typedef struct {
  int seam_index;
  int first;
  int last;
  int ctx;
  int merge_id;
  int split_id;
} surgery_t;

// A directed error in a round: kind 0 data, 1 measurement, 2 erased 16-slot
// word, 3 lost round
typedef struct {
  int round;
  int kind;
  int index;
} injection_t;

// An operation listed in a round with no seam change (a measure or a probe)
typedef struct {
  int round;
  int ctx;
  int id;
  int seam;
  bit opens;
} listing_t;

surgery_t surgeries[$];

// Rounds in which a patch is out of the mask, as after a measure
typedef struct {
  int patch;
  int first;
  int last;
} patch_gap_t;
patch_gap_t patch_gaps[$];
injection_t injections[$];
listing_t listings[$];
real noise_rate;
session_t session;

// Frames of each round and how they are sent
typedef struct {
  mask_frame_t mask;
  bit send_mask;
  event_frame_t frame;
  bit send_event;
  int event_beats;
  int event_last;
  bit flush_after;
} round_plan_t;

round_plan_t plan[$];
int round_cycles;
longint plan_event_cycle[$];

task automatic init_stimulus();
  init_reg_table();
  round_cycles = 64;
  noise_rate = 0.0;
  session = 8'h5A;
endtask

// Place patches one after the other from slot 0, then seams after them
task automatic build_tile(int distances[$], int seam_lower[$], int seam_upper[$],
                          seam_kind_e seam_kind[$]);
  int base;
  graph = new();
  patch_distance.delete();
  base = 0;
  foreach (distances[index]) begin
    void'(graph.add_patch(distances[index], base));
    patch_distance.push_back(distances[index]);
    base += distances[index] * distances[index] - 1;
  end
  foreach (seam_lower[index]) begin
    void'(graph.add_seam(seam_lower[index], seam_upper[index], seam_kind[index], index + 1, base));
    base += distances[seam_lower[index]] + 1;
  end
  if (base > NumSlots) fail($sformatf("the tile needs %0d slots", base));
  graph.build();
  errors = new(graph, seed);
endtask

// Write every entry of a bank through the graph window
task automatic load_graph(bit bank);
  note($sformatf("writing the tile into bank %0d", bank));
  reg_write(RegGraphAddr, {21'h0, bank, 10'h0});
  for (int slot = 0; slot < NumSlots; slot++) begin
    reg_write(RegGraphData0, graph_word(graph.entry[slot], 0));
    reg_write(RegGraphData1, graph_word(graph.entry[slot], 1));
    reg_write(RegGraphData2, graph_word(graph.entry[slot], 2));
  end
endtask

// Request a swap and wait out its check
task automatic swap_graph(bit bank, round_t round, bit wait_check = 1);
  reg_write(RegGraphSwap, {15'h0, bank, round});
  if (wait_check) wait_cycles(SwapCheckCycles + 80);
endtask

// Write the operation table for the surgeries and listings
task automatic load_op_table();
  foreach (surgeries[index]) begin
    set_op(surgeries[index].merge_id, surgeries[index].seam_index + 1, 1'b1);
    set_op(surgeries[index].split_id, surgeries[index].seam_index + 1, 1'b0);
  end
  foreach (listings[index]) set_op(listings[index].id, listings[index].seam, listings[index].opens);
endtask

// Set up a tile in bank 0, active from round first_round
task automatic setup_tile(int distances[$], int seam_lower[$], int seam_upper[$],
                          seam_kind_e seam_kind[$], round_t first_round, int commit, int buffer);
  build_tile(distances, seam_lower, seam_upper, seam_kind);
  set_ctrl(commit, buffer);
  load_graph(0);
  swap_graph(0, first_round);
  load_op_table();
endtask

function automatic int pick_mechanism(int patch);
  int candidates[$];
  foreach (graph.mechanisms[index])
  if (graph.mechanisms[index].patch == patch && graph.mechanisms[index].seam < 0)
    candidates.push_back(index);
  if (candidates.size() == 0) return -1;
  return candidates[$urandom_range(candidates.size()-1)];
endfunction

function automatic int pick_slot(int patch);
  slot_vec_t slots;
  int candidates[$];
  slots = graph.patch_mask(patch);
  for (int slot = 0; slot < NumSlots; slot++) if (slots[slot]) candidates.push_back(slot);
  return candidates[$urandom_range(candidates.size()-1)];
endfunction

// Draw the frames of count rounds from first_round on
task automatic build_plan(round_t first_round, int count);
  for (int step = 0; step < count; step++) begin
    round_t round;
    slot_vec_t mask;
    round_plan_t entry;
    round = first_round + round_t'(step);
    mask  = graph.all_patches_mask();
    foreach (patch_gaps[index])
    if (int'(round) >= patch_gaps[index].first && int'(round) <= patch_gaps[index].last)
      mask &= ~graph.patch_mask(patch_gaps[index].patch);
    foreach (surgeries[index])
    if (int'(round) >= surgeries[index].first && int'(round) <= surgeries[index].last)
      mask |= graph.seam_mask(surgeries[index].seam_index);
    errors.start_round(round, session, mask);
    foreach (surgeries[index]) begin
      if (int'(round) == surgeries[index].first)
        errors.list_op(surgeries[index].ctx, op_id_t'(surgeries[index].merge_id),
                       surgeries[index].seam_index + 1, 1'b1);
      if (int'(round) == surgeries[index].last)
        errors.list_op(surgeries[index].ctx, op_id_t'(surgeries[index].split_id),
                       surgeries[index].seam_index + 1, 1'b0);
    end
    foreach (listings[index])
    if (int'(round) == listings[index].round)
      errors.list_op(listings[index].ctx, op_id_t'(listings[index].id), listings[index].seam,
                     listings[index].opens);
    foreach (injections[index])
    if (int'(round) == injections[index].round)
      case (injections[index].kind)
        0: errors.data_error(injections[index].index);
        1: errors.measurement_error(injections[index].index);
        2: errors.erase_word(injections[index].index);
        default: errors.lose_round();
      endcase
    if (noise_rate > 0.0) errors.noise(noise_rate);
    errors.finish_round(entry.mask, entry.frame);
    entry.send_mask   = 1'b1;
    entry.send_event  = 1'b1;
    entry.event_beats = EventFrameBeats;
    entry.event_last  = EventFrameBeats - 1;
    entry.flush_after = 1'b0;
    plan.push_back(entry);
  end
endtask

task automatic put_mask_frame(mask_frame_t frame);
  beat_t data[$];
  bit last[$];
  mask_frame_beats(frame, data, last);
  foreach (data[index]) mask_bfm.put_beat(data[index], last[index]);
endtask

// Send an event frame cut or stretched to a number of beats, with tlast on
// beat last_index (none if it lies past the end)
task automatic put_event_frame(event_frame_t frame, int beats, int last_index);
  beat_t data[$];
  bit last[$];
  event_frame_t plain;
  plain = frame;
  plain.raw_beats = 0;
  event_frame_beats(plain, data, last);
  while (data.size() < beats) data.push_back(beat_t'({$urandom, $urandom}));
  while (data.size() > beats) void'(data.pop_back());
  foreach (data[index]) event_bfm.put_beat(data[index], index == last_index);
endtask

// Send the plan, one round every round_cycles: the mask frame of a round one
// round ahead of its event frame
task automatic stream_plan(int from = 0, int upto = -1, bit wait_end = 1);
  if (upto < 0 || upto > plan.size()) upto = plan.size();
  for (int slot = from; slot <= upto; slot++) begin
    longint slot_start;
    slot_start = cycle;
    if (slot < upto && plan[slot].send_mask) put_mask_frame(plan[slot].mask);
    if (slot > from && plan[slot-1].send_event) begin
      plan_event_cycle.push_back(cycle);
      put_event_frame(plan[slot-1].frame, plan[slot-1].event_beats, plan[slot-1].event_last);
    end
    if (slot > from && plan[slot-1].flush_after) begin
      event_bfm.wait_idle();
      reg_write(RegCtrl, shadow_ctrl | 32'h0001_0000);
    end
    while (cycle < slot_start + longint'(round_cycles)) @(posedge clk);
  end
  if (wait_end) begin
    event_bfm.wait_idle();
    mask_bfm.wait_idle();
  end
endtask

// Flush what is stored, wait for every predicted beat and check the counters
task automatic finish_run(int limit_cycles = 600000);
  event_bfm.wait_idle();
  wait_cycles(4);
  reg_write(RegCtrl, shadow_ctrl | 32'h0001_0000);
  void'($value$plusargs("drain_idle=%d", limit_cycles));
  drain_outputs(limit_cycles);
  check_counters();
  report_max_decode();

  // Check that the flush left no layer, window or flush behind
  reg_check(RegStatus, 32'h0, 32'h0000_037F);
endtask

task automatic report_max_decode();
  logic [31:0] worst;
  reg_read(RegMaxDecode, worst);
  note($sformatf(
       "MAX_DECODE %0d cycles, CNT_WINDOWS %0d, %0d layers stored as lost without a mask",
       worst,
       model.counters[CntWindows],
       model.counters[CntNoMask]
       ));
endtask

// Compare the records and frame flips with the truth of the error injection
int truth_records;
int truth_record_agree;
bit truth_frames_agree;

task automatic compare_truth(bit must_agree);
  obs_vec_t seen_flips;
  obs_vec_t model_flips;
  truth_records = 0;
  truth_record_agree = 0;
  for (int index = 0; index < errors.op_truth.size() && index < record_log.size(); index++) begin
    truth_records++;
    if (record_log[index][RecFlipBit] == errors.op_truth[index].flip
        && record_log[index][7:0] == errors.op_truth[index].id)
      truth_record_agree++;
    else if (must_agree)
      fail($sformatf(
           "record %0d, op %0d of round %0d: flip %0d, the injected errors give %0d",
           index,
           errors.op_truth[index].id,
           errors.op_truth[index].round,
           record_log[index][RecFlipBit],
           errors.op_truth[index].flip
           ));
  end
  if (must_agree && record_log.size() != errors.op_truth.size())
    fail($sformatf(
         "%0d records sent for %0d operations listed", record_log.size(), errors.op_truth.size()));
  seen_flips = '0;
  foreach (frame_log[index])
    for (int obs = 0; obs < NumObs; obs++) seen_flips[obs] ^= frame_log[index][16+obs];
  truth_frames_agree = seen_flips == errors.obs_truth;
  note($sformatf(
       "truth: %0d of %0d records agree, frame flips %04h against %04h injected",
       truth_record_agree,
       truth_records,
       seen_flips,
       errors.obs_truth
       ));
  if (must_agree && seen_flips != errors.obs_truth)
    fail($sformatf(
         "the frame beats flip %04h, the injected errors %04h", seen_flips, errors.obs_truth));
endtask
