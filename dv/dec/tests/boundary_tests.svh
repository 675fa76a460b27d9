// Clusters at the boundary

// Hand-placed slots in bank 0, written whole before the swap
localparam round_t EdgeFirstRound = 16'h0300;

typedef struct {
  int layer;
  int id;
  int seam;
  bit opens;
  int flip;   // -1 when only the model decides
} edge_op_t;

slot_vec_t edge_mask[$];
slot_vec_t edge_events[$];
logic [ErasureWords-1:0] edge_erased[$];
bit edge_lost[$];
edge_op_t edge_ops[$];
int edge_flush_layers[$];
obs_vec_t edge_beat_flips[int];
bit edge_check_beats;

function automatic label_t obs_label(int obs);
  if (obs < 0) return label_t'(0);
  return label_t'({1'b1, 4'(obs)});
endfunction

// Start an empty tile and layer plan
task automatic edge_tile(int layers);
  graph = new();
  edge_mask.delete();
  edge_events.delete();
  edge_erased.delete();
  edge_lost.delete();
  edge_ops.delete();
  edge_flush_layers.delete();
  edge_beat_flips.delete();
  edge_check_beats = 1'b0;
  for (int layer = 0; layer < layers; layer++) begin
    edge_mask.push_back('0);
    edge_events.push_back('0);
    edge_erased.push_back('0);
    edge_lost.push_back(1'b0);
  end
endtask

// Add a valid slot: bnd_obs -2 for no boundary edge, -1 for one without a
// label, else the observable that it flips. A slot in the mask of no layer
// leaves every spatial edge to it at the boundary.
task automatic edge_slot(int slot, int seam = 0, int bnd_obs = -2, bit fresh = 1'b0,
                         bit in_mask = 1'b1);
  graph.used[slot] = 1'b1;
  graph.entry[slot].valid = 1'b1;
  graph.entry[slot].fresh = fresh;
  graph.entry[slot].seam = seam_t'(seam);
  graph.entry[slot].bnd = bnd_obs > -2;
  graph.entry[slot].bnd_label = obs_label(bnd_obs);
  if (in_mask) foreach (edge_mask[layer]) edge_mask[layer][slot] = 1'b1;
endtask

task automatic edge_link(int a, int b, int obs = -1);
  graph.add_listing(a, b, obs_label(obs));
  graph.add_listing(b, a, obs_label(obs));
endtask

// Line of slots first to last, each listing the lower neighbor first
task automatic edge_line(int first, int last, int first_bnd_obs = -2, int last_bnd_obs = -2);
  for (int slot = first; slot <= last; slot++)
    edge_slot(slot, 0, slot == first ? first_bnd_obs : slot == last ? last_bnd_obs : -2);
  for (int slot = first; slot < last; slot++) edge_link(slot, slot + 1);
endtask

task automatic edge_defect(int slot, int layer);
  edge_events[layer][slot] = !edge_events[layer][slot];
endtask

// List an operation on a seam in a layer, with the flip that the test
// requires (-1 leaves it to the model)
task automatic edge_op(int layer, int seam, int flip = -1, bit opens = 1'b0);
  edge_op_t op;
  op.layer = layer;
  op.id = edge_ops.size() + 1;
  op.seam = seam;
  op.opens = opens;
  op.flip = flip;
  edge_ops.push_back(op);
endtask

// Require the flips of the frame beat of the step whose last layer is given;
// every other beat must then have none
task automatic edge_beat(int layer, int obs[$]);
  obs_vec_t flips;
  flips = edge_beat_flips.exists(layer) ? edge_beat_flips[layer] : '0;
  foreach (obs[index]) flips[obs[index]] ^= 1'b1;
  edge_beat_flips[layer] = flips;
  edge_check_beats = 1'b1;
endtask

// Frames of the plan: a round dropped by the event input after reset, then
// one round per layer
task automatic edge_build_plan();
  plan.delete();
  for (int step = -1; step < edge_mask.size(); step++) begin
    round_plan_t entry;
    event_frame_t frame;
    int layer;
    int ctx;
    layer = step < 0 ? 0 : step;
    frame = '{default: 0};
    frame.round = EdgeFirstRound + round_t'(step);
    frame.session = session;
    if (step >= 0) begin
      frame.events = edge_events[layer];
      frame.erased = edge_erased[layer];
      frame.erasure_flag = edge_erased[layer] != '0;
      frame.lost = edge_lost[layer];
      ctx = 0;
      foreach (edge_ops[index])
      if (edge_ops[index].layer == layer) begin
        if (ctx == NumCtx) fail($sformatf("more than %0d operations in layer %0d", NumCtx, layer));
        else begin
          frame.parity[ctx] = 1'b1;
          frame.op[ctx] = op_id_t'(edge_ops[index].id);
          ctx++;
        end
      end
    end
    entry.mask = make_mask_frame(frame.round, edge_mask[layer]);
    entry.frame = frame;
    entry.send_mask = 1'b1;
    entry.send_event = 1'b1;
    entry.event_beats = EventFrameBeats;
    entry.event_last = EventFrameBeats - 1;
    entry.flush_after = 1'b0;
    foreach (edge_flush_layers[index])
    if (edge_flush_layers[index] == step) entry.flush_after = 1'b1;
    plan.push_back(entry);
  end
endtask

// Check the operations and frame beats that the test ruled itself
task automatic edge_check_rules();
  int checked;
  int flipped_records;
  int flipped_beats;
  checked = 0;
  foreach (edge_ops[index]) begin
    int seen;
    if (edge_ops[index].flip < 0) continue;
    seen = 0;
    foreach (record_log[position])
    if (int'(record_log[position][7:0]) == edge_ops[index].id) begin
      seen++;
      checked++;
      if (record_log[position][RecFlipBit] !== 1'(edge_ops[index].flip)
          || record_log[position][RecNotDecodedBit] !== 1'b0)
        fail($sformatf(
             "op %0d (seam %0d, layer %0d): %s, the rule gives flip %0d",
             edge_ops[index].id,
             edge_ops[index].seam,
             edge_ops[index].layer,
             record_text(
                 record_log[position]
             ),
             edge_ops[index].flip
             ));
    end
    if (seen != 1) fail($sformatf("%0d records of op %0d, expected 1", seen, edge_ops[index].id));
  end
  if (edge_check_beats)
    foreach (frame_log[position]) begin
      int layer;
      obs_vec_t wanted;
      obs_vec_t seen;
      layer  = int'(round_t'(frame_log[position][15:0] - EdgeFirstRound));
      wanted = edge_beat_flips.exists(layer) ? edge_beat_flips[layer] : '0;
      for (int obs = 0; obs < NumObs; obs++) seen[obs] = frame_log[position][16+obs];
      checked++;
      if (seen !== wanted)
        fail($sformatf(
             "frame beat of layer %0d: %s, the rule gives flips %04h",
             layer,
             frame_text(
                 frame_log[position]
             ),
             wanted
             ));
    end
  note($sformatf("%0d records and frame beats checked against the rules", checked));
  flipped_records = 0;
  flipped_beats   = 0;
  foreach (record_log[position]) flipped_records += record_log[position][RecFlipBit];
  foreach (frame_log[position]) flipped_beats += frame_log[position][31:16] != '0;
  note($sformatf(
       "%0d of %0d records and %0d of %0d frame beats carry a flip",
       flipped_records,
       record_log.size(),
       flipped_beats,
       frame_log.size()
       ));
endtask

// Write the tile into bank 0 and the operations
task automatic edge_setup(int commit, int buffer);
  note($sformatf(
       "%0d slots, %0d layers from round %04h, C %0d, B %0d",
       tile_slots(),
       edge_mask.size(),
       EdgeFirstRound,
       commit,
       buffer
       ));
  set_ctrl(commit, buffer);
  load_graph(0);
  swap_graph(0, EdgeFirstRound - 16'd1);
  foreach (edge_ops[index]) set_op(edge_ops[index].id, edge_ops[index].seam, edge_ops[index].opens);
endtask

// Send the layers, flush and check
task automatic edge_send();
  edge_build_plan();
  note("streaming the layers");
  stream_plan();
  finish_run();
  edge_check_rules();
endtask

task automatic edge_run(int commit, int buffer);
  edge_setup(commit, buffer);
  edge_send();
endtask

//--------------------------------------------------------------------------
// Order among the boundary edges of one vertex
//--------------------------------------------------------------------------

// C = B = 2 on nine layers: windows at layers 0, 2 and 4, and a flush window
// of layers 6 to 8. Each group of slots holds one lone defect.
`LSC_DEC_TEST("boundary_edge_order",
              begin
  edge_tile(9);

  // Spatial edge to a slot out of the mask before the boundary edge
  edge_slot(0, 1, 0);
  edge_slot(1);
  edge_slot(2, 11, -2, 1'b0, 1'b0);
  edge_link(0, 1);
  edge_link(0, 2, 1);
  edge_defect(0, 1);
  edge_op(1, 1, 1);
  edge_op(1, 11);
  edge_op(2, 1, 0);
  edge_beat(1, '{1});

  // Time edge down to a fresh slot before the boundary edge. The slot
  // enters the mask in layer 3, which is no detector because FRESH is set.
  edge_slot(8, 3, 2, 1'b1);
  for (int layer = 0; layer < 3; layer++) edge_mask[layer][8] = 1'b0;
  edge_defect(8, 4);
  edge_op(3, 3, 1);
  edge_op(4, 3, 0);

  // Boundary edge before the time edge up in the top layer of a flush
  edge_slot(16, 4, 3);
  edge_slot(17);
  edge_link(16, 17);
  edge_defect(16, 8);
  edge_op(8, 4, 1);

  // Spatial edge to the boundary before both in the top layer
  edge_slot(24, 5, 4);
  edge_slot(25, 0, -2, 1'b0, 1'b0);
  edge_link(24, 25, 5);
  edge_defect(24, 8);
  edge_op(8, 5, 1);

  // Time edge up as the only boundary edge of the top layer
  edge_slot(32, 6);
  edge_slot(33);
  edge_link(32, 33);
  edge_defect(32, 8);
  edge_op(8, 6, 1);

  // Erased word 3 in layer 7: the weight-0 edge up joins layer 8 at once,
  // and the boundary edge of layer 7 is the first that becomes full
  edge_slot(48, 9, 9);
  edge_slot(49);
  edge_link(48, 49);
  edge_erased[7][3] = 1'b1;
  edge_defect(48, 7);
  edge_op(7, 9, 1);
  edge_beat(8, '{3, 5, 9});

  // Time edge down to the boundary before the boundary edge in the top layer
  edge_slot(64, 10, 10, 1'b1);
  for (int layer = 0; layer < 7; layer++) edge_mask[layer][64] = 1'b0;
  edge_defect(64, 8);
  edge_op(7, 10, 1);
  edge_op(8, 10, 0);

  edge_run(2, 2);
end)

//--------------------------------------------------------------------------
// Boundary reached in the top layer of a window
//--------------------------------------------------------------------------

// C = B = 1, so every window is two layers. A defect in layer 3 reaches the
// time edge up from the top layer after two steps, in the same step as the
// boundary edge of a neighbor where there is one.
`LSC_DEC_TEST("boundary_window_top",
              begin
  edge_tile(8);

  // No boundary edge: time edges carried up to the flush
  edge_line(0, 4);
  graph.entry[2].seam = 1;
  edge_defect(2, 3);
  for (int layer = 2; layer < 8; layer++) edge_op(layer, 1);

  // Boundary edge on the lower neighbor, which has the smaller index
  edge_line(8, 12);
  graph.entry[9].bnd = 1'b1;
  graph.entry[9].bnd_label = obs_label(0);
  graph.entry[9].seam = 2;
  graph.entry[10].seam = 3;
  edge_defect(10, 3);
  edge_op(3, 2, 0);
  edge_op(3, 3, 1);

  // Boundary edge on the upper neighbor, still below the top layer
  edge_line(16, 20);
  graph.entry[19].bnd = 1'b1;
  graph.entry[19].bnd_label = obs_label(1);
  edge_defect(18, 3);
  edge_beat(3, '{0, 1});

  // Erased word 3 in layers 3 and 4: the defect reaches the top with no
  // growth, then its carry meets its own boundary edge at the bottom
  edge_line(48, 50);
  graph.entry[49].bnd = 1'b1;
  graph.entry[49].bnd_label = obs_label(2);
  graph.entry[49].seam = 4;
  edge_erased[3][3] = 1'b1;
  edge_erased[4][3] = 1'b1;
  edge_defect(49, 3);
  edge_op(3, 4, 1);
  edge_op(4, 4, 1);
  edge_beat(4, '{2});

  edge_run(1, 1);
end)

//--------------------------------------------------------------------------
// Merges with clusters that reached the boundary
//--------------------------------------------------------------------------

// C = B = 4 on twelve layers. Lines with boundary edges at both ends hold
// pairs and a triple of defects, beside a ring with none. Only the model
// rules the outcome.
`LSC_DEC_TEST("boundary_merges",
              begin
  int defect_slots[$];
  edge_tile(12);

  // Left cluster reaches the boundary first
  edge_line(0, 7, 0, 1);
  edge_defect(1, 2);
  edge_defect(5, 2);

  // Right cluster reaches the boundary first
  edge_line(8, 15, 2, 3);
  edge_defect(10, 2);
  edge_defect(14, 2);

  // Three clusters merge, then reach the boundary
  edge_line(16, 23, 4, 5);
  edge_defect(17, 2);
  edge_defect(19, 2);
  edge_defect(21, 2);

  // Ring with no boundary edge, growing at the same time
  for (int slot = 24; slot < 32; slot++) edge_slot(slot);
  for (int slot = 24; slot < 31; slot++) edge_link(slot, slot + 1);
  edge_link(24, 31);
  edge_defect(25, 2);
  edge_defect(28, 2);

  // Clusters apart in time, one beside the boundary
  edge_line(32, 36, 6);
  edge_defect(33, 1);
  edge_defect(34, 5);

  // Defects on either side of the last committed layer
  edge_line(40, 44, -2, 7);
  edge_defect(42, 3);
  edge_defect(42, 4);

  // Boundary beside a defect two layers below the top
  edge_line(48, 52, 8, 9);
  edge_defect(51, 6);

  // Defects in the flush window, one merging with a cluster at the top
  edge_defect(2, 9);
  edge_defect(6, 11);
  edge_defect(13, 10);
  edge_defect(26, 11);

  // Seams on the defect slots, four of them listed in every layer
  defect_slots = '{1, 5, 10, 14, 17, 19, 21, 25, 28, 33, 34, 42, 51, 2, 6, 13, 26};
  foreach (defect_slots[index]) graph.entry[defect_slots[index]].seam = 5'(index + 1);
  for (int layer = 0; layer < 12; layer++)
    for (int ctx = 0; ctx < NumCtx; ctx++)
      edge_op(layer, 1 + (layer * NumCtx + ctx) % defect_slots.size());
  edge_run(4, 4);
end)

//--------------------------------------------------------------------------
// Random defects on boundary-heavy tiles
//--------------------------------------------------------------------------

// Lines, a grid and a ring with random boundary edges and labels, slots out
// of the mask beside them, FRESH slots that enter and leave the mask, erased
// words, lost layers, random C and B, and flushes at random layers. Only the
// model rules the outcome.
`LSC_DEC_TEST("boundary_random",
              begin
  int layers;
  int slot;
  int commit;
  int buffer;
  int seams;
  real rate;
  max_cycles = 1_000_000;
  layers = 48;
  edge_tile(layers);
  slot = 0;
  seams = 0;

  // Lines of 2 to 8 checks with random boundary edges
  repeat (6) begin
    int length;
    length = $urandom_range(8, 2);
    for (int index = 0; index < length; index++) begin
      int bnd;
      bnd = -2;
      if (index == 0 || index == length - 1 || $urandom_range(4) == 0)
        bnd = $urandom_range(2) == 0 ? -2 : $urandom_range(1) != 0 ? -1 : int'($urandom_range(15));
      edge_slot(slot + index, 0, bnd);
    end
    for (int index = 0; index + 1 < length; index++)
      edge_link(slot + index, slot + index + 1, $urandom_range(3) == 0 ? int'($urandom_range(15)) :
                -1);
    slot += length;
  end

  // Grid of 3 x 4 checks, boundary edges on its rim
  for (int row = 0; row < 3; row++)
    for (int column = 0; column < 4; column++)
      edge_slot(slot + 4 * row + column, 0,
                (row == 0 || row == 2 || column == 0 || column == 3) && $urandom_range(1) != 0 ?
                    int'($urandom_range(15)) : -2);
  for (int row = 0; row < 3; row++)
    for (int column = 0; column < 4; column++) begin
      if (column < 3) edge_link(slot + 4 * row + column, slot + 4 * row + column + 1);
      if (row < 2) edge_link(slot + 4 * row + column, slot + 4 * row + column + 4);
    end
  slot += 12;

  // Ring of six checks with no boundary edge
  for (int index = 0; index < 6; index++) edge_slot(slot + index);
  for (int index = 0; index < 6; index++) edge_link(slot + index, slot + (index + 1) % 6);
  slot += 6;

  // Slots out of the mask, listed by a random check
  repeat (4) begin
    int other;
    other = $urandom_range(slot - 1);
    if (!graph.entry[other].neighbor[NumNeighbors-1].present) begin
      edge_slot(slot, 0, -2, 1'b0, 1'b0);
      edge_link(other, slot, $urandom_range(1) != 0 ? int'($urandom_range(15)) : -1);
      slot++;
    end
  end

  // Slots that enter and leave the mask, FRESH set or not, on a check
  repeat (4) begin
    int other;
    int enter;
    int leave;
    other = $urandom_range(slot - 1);
    if (graph.entry[other].neighbor[NumNeighbors-1].present || !edge_mask[0][other]) continue;
    enter = $urandom_range(layers / 2);
    leave = $urandom_range(layers - 1, enter + 2);
    edge_slot(slot, 0, $urandom_range(1) != 0 ? int'($urandom_range(15)) : -2, 1'($urandom_range(1)),
              1'b0);
    for (int layer = enter; layer < leave; layer++) edge_mask[layer][slot] = 1'b1;
    edge_link(other, slot);
    slot++;
  end

  // Seams on every third check, and four operations a layer
  for (int index = 0; index < slot && seams < 31; index += 3) begin
    seams++;
    graph.entry[index].seam = 5'(seams);
  end
  for (int layer = 0; layer < layers; layer++)
    for (int ctx = 0; ctx < NumCtx; ctx++) edge_op(layer, $urandom_range(seams, 1));

  // Sparse defects, erased words and flushes
  rate = 0.01 * $urandom_range(4, 1);
  for (int layer = 1; layer < layers; layer++) begin
    for (int index = 0; index < slot; index++)
      if (edge_mask[layer][index] && $urandom_range(9999) < int'(rate * 10000.0))
        edge_defect(index, layer);
    if ($urandom_range(9) == 0) edge_erased[layer][$urandom_range((slot - 1) / 16)] = 1'b1;
  end

  // Lost layers carry no events, and the results that they hid show up as
  // events of the layer after them
  for (int layer = 2; layer < layers - 1; layer++)
    if ($urandom_range(15) == 0) begin
      slot_vec_t results;
      results = '0;
      for (int below = 0; below < layer; below++) results ^= edge_events[below];
      edge_lost[layer] = 1'b1;
      edge_events[layer] = '0;
      edge_events[layer+1] ^= results & edge_mask[layer+1];
    end
  repeat ($urandom_range(2)) edge_flush_layers.push_back($urandom_range(layers - 2, 4));
  commit = $urandom_range(6, 1);
  buffer = $urandom_range(4, 1);
  rec_sink.set_backpressure($urandom_range(40));
  frm_sink.set_backpressure($urandom_range(40));
  note($sformatf("%0d checks, defect rate %0.2f, %0d flushes", slot, rate, edge_flush_layers.size()));
  edge_run(commit, buffer);
end)

//--------------------------------------------------------------------------
// Boundary edges that change with the graph bank
//--------------------------------------------------------------------------

// Bank 1 takes over from layer 5 on, C = B = 3: windows at layers 0, 3 and
// 6, and a flush window of layers 9 to 11. Each layer is decoded with the
// boundary edges and labels of its own bank.
`LSC_DEC_TEST("boundary_bank_swap",
              begin
  max_cycles = 400_000;
  edge_tile(12);

  // Boundary edge whose label changes with the bank
  edge_slot(48, 1, 10);
  edge_slot(49);
  edge_link(48, 49);
  edge_defect(48, 2);
  edge_defect(48, 7);
  edge_op(2, 1, 1);
  edge_op(7, 1, 1);
  edge_beat(2, '{10});
  edge_beat(8, '{11});

  // Slot valid in bank 1 alone: the time edge down from its first layer of
  // bank 1 leads to the boundary and comes before its boundary edge
  edge_slot(40, 0, 12);
  graph.entry[40].valid = 1'b0;
  graph.entry[40].bnd = 1'b0;
  edge_defect(40, 5);

  // Boundary edge without a label in bank 1 alone, in a line
  edge_line(56, 58);
  edge_defect(56, 4);
  edge_defect(58, 6);
  edge_op(4, 2);
  edge_op(6, 2);
  graph.entry[57].seam = 2;

  // Store layers 0 to 2 first, because the swap to bank 0 stays pending,
  // and a second request would replace it, until a layer takes it
  edge_setup(3, 3);
  edge_build_plan();
  note("streaming layers 0 to 2 on bank 0");
  stream_plan(0, 4);
  graph.entry[48].bnd_label = obs_label(11);
  graph.entry[40].valid = 1'b1;
  graph.entry[40].bnd = 1'b1;
  graph.entry[57].bnd = 1'b1;
  load_graph(1);
  swap_graph(1, EdgeFirstRound + 16'd5);
  note("streaming layers 3 to 11, bank 1 from layer 5 on");
  stream_plan(4);
  finish_run();
  edge_check_rules();
end)

//--------------------------------------------------------------------------
// Boundary reached at the growth step limit
//--------------------------------------------------------------------------

// C = B = 16 on 40 layers. A defect in the bottom layer of a ring with no
// boundary edge reaches the time edge up from the top layer in exactly 64
// steps, so the window is not over capacity. Its carry then climbs the
// flush window of layers 16 to 39. Every layer's result of the ring slot
// flips, while a lone defect on a boundary slot and a pair of defects end
// after two steps.
`LSC_DEC_TEST("boundary_step_limit",
              begin
  max_cycles = 1_000_000;
  edge_tile(40);
  for (int slot = 0; slot < 8; slot++) edge_slot(slot);
  for (int slot = 0; slot < 8; slot++) edge_link(slot, (slot + 1) % 8);
  graph.entry[3].seam = 1;
  edge_defect(3, 0);
  for (int layer = 0; layer < 40; layer++) edge_op(layer, 1, 1);

  edge_line(16, 20, 0);
  edge_defect(16, 5);
  edge_defect(18, 9);
  edge_defect(20, 9);
  edge_beat(15, '{0});

  edge_run(16, 16);
  foreach (model.windows[index])
    note($sformatf(
         "model window of %0d layers to round %04h: %0d defects, %0d steps, %0d corrections",
         model.windows[index].layers,
         model.windows[index].top_round,
         model.windows[index].defects,
         model.windows[index].steps,
         model.windows[index].corrections
         ));
end)

//--------------------------------------------------------------------------
// Boundary reached at the first and the last vertex of a window
//--------------------------------------------------------------------------

// C = B = 16 on 48 layers: windows at layers 0 and 16, and a flush window of
// layers 32 to 47. Slot 1023 in layer 31 of a window has index 32,767, the
// largest there is. A defect in the last committed layer on slot 1023 of a
// line with no boundary edge reaches the boundary there alone, so the carry
// climbs to a defect in the top layer of the second window and then through
// the flush window. A defect beside slot 0 reaches the boundary edge of the
// vertex of index 0.
`LSC_DEC_TEST("boundary_last_vertex",
              begin
  max_cycles = 1_500_000;
  edge_tile(48);
  edge_line(1020, 1023);
  graph.entry[1022].neighbor[1].label = obs_label(0);
  graph.entry[1023].neighbor[0].label = obs_label(0);
  graph.entry[1023].seam = 1;
  graph.entry[1022].seam = 2;
  edge_defect(1023, 15);
  edge_defect(1023, 47);
  for (int layer = 0; layer < 48; layer++) edge_op(layer, 1, layer >= 15 && layer <= 46);
  edge_op(15, 2, 0);

  edge_line(0, 2, 1);
  graph.entry[0].seam = 3;
  graph.entry[1].seam = 4;
  edge_defect(1, 0);
  edge_op(0, 3, 0);
  edge_op(0, 4, 1);
  edge_beat(15, '{1});

  edge_run(16, 16);
end)

//--------------------------------------------------------------------------
// Boundary touched through erased edges before any growth
//--------------------------------------------------------------------------

// C = B = 3 on 12 layers. An erased word makes the time edge between two
// layers weight 0, so a defect whose other end there is no detector touches
// the boundary when its window is loaded, and that edge is chosen before
// its own boundary edge, which has not grown.
`LSC_DEC_TEST("boundary_zero_weight",
              begin
  edge_tile(12);

  // Down to a FRESH slot in its first layer, erased
  edge_slot(100, 1, 2, 1'b1);
  for (int layer = 0; layer < 4; layer++) edge_mask[layer][100] = 1'b0;
  edge_erased[4][6] = 1'b1;
  edge_defect(100, 5);
  edge_op(4, 1, 1);
  edge_op(5, 1, 0);

  // Up to a layer in which the slot has left the mask
  edge_slot(116, 2, 3);
  for (int layer = 7; layer < 12; layer++) edge_mask[layer][116] = 1'b0;
  edge_erased[6][7] = 1'b1;
  edge_defect(116, 6);
  edge_op(6, 2, 1);

  // Up to a FRESH slot whose seam an operation opens
  edge_slot(132, 3, 4, 1'b1);
  edge_erased[7][8] = 1'b1;
  edge_defect(132, 7);
  edge_op(7, 3, 1);
  edge_op(8, 3, 0, 1'b1);

  // A line whose end touches the boundary so, and a defect that grows into it
  edge_line(144, 147, -2, -1);
  for (int slot = 144; slot < 148; slot++) graph.entry[slot].seam = 5'(slot - 140);
  edge_mask[5][144] = 1'b0;
  edge_erased[4][9] = 1'b1;
  edge_defect(144, 4);
  edge_defect(146, 3);
  edge_op(3, 6);
  edge_op(4, 4);
  edge_op(4, 6);
  edge_check_beats = 1'b1;

  edge_run(3, 3);
end)
