// Graph table, swaps and the in-use rule

// Find a slot of the tile with a free listing position
function automatic bit free_listing(int from_slot, output int slot, output int position);
  for (slot = from_slot; slot < NumSlots; slot++)
  if (graph.entry[slot].valid)
    for (position = 0; position < NumNeighbors; position++)
    if (!graph.entry[slot].neighbor[position].present) return 1'b1;
  return 1'b0;
endfunction

task automatic add_listing(int slot, int position, int target);
  graph.entry[slot].neighbor[position].present = 1'b1;
  graph.entry[slot].neighbor[position].slot = slot_t'(target);
  graph.entry[slot].neighbor[position].label = '0;
endtask

// A tile in bank 0, swapped to bank 1 at a named round under traffic, where
// bank 1 holds the same tile with patch 1 taken out of the graph
`LSC_DEC_TEST("graph_write_swap",
              begin
  slot_vec_t removed;
  logic [31:0] status;
  max_cycles = 600_000;
  stream_setup(4, 4, 260);
  removed = graph.patch_mask(1);
  fork
    stream_plan();
    begin
      wait_cycles(64 * 10);
      note("writing bank 1 with patch 1 taken out, under traffic");
      for (int slot = 0; slot < NumSlots; slot++) if (removed[slot]) graph.entry[slot].valid = 1'b0;
      load_graph(1);
      note($sformatf("swap to bank 1 at round %0h", event_header_round[$] + 16'd100));
      swap_graph(1, event_header_round[$] + 16'd100, 0);
      reg_read(RegStatus, status);
      if (status[12] !== 1'b1 || status[11] !== 1'b1 || status[10] !== 1'b0)
        fail($sformatf("STATUS %08h while the swap to bank 1 is pending", status));
      wait_cycles(64 * 120);
      reg_read(RegStatus, status);
      if (status[12] !== 1'b0 || status[11] !== 1'b1 || status[10] !== 1'b1)
        fail($sformatf("STATUS %08h after the swap to bank 1", status));
    end
  join
  finish_run();
end)

// Wait between two event frames until the decoder holds as many layers as the
// model, so that both answer the in-use rule from the same layers
task automatic wait_store_caught_up();
  logic [31:0] status;
  for (int tries = 0; tries < 2000; tries++) begin
    reg_read(RegStatus, status);
    if (status[6:0] == model.stored_layers()) return;
    wait_cycles(16);
  end
  fail("the decoder never caught up with the model's stored layers");
endtask

// A second swap while stored layers still use the first bank: writes to a
// bank in use are refused until its last layer is released
`LSC_DEC_TEST("graph_second_swap_refused",
              begin
  round_t swap_round;
  max_cycles = 600_000;
  stream_setup(4, 8, 400);
  fork
    stream_plan();
    begin
      wait_cycles(64 * 6);
      load_graph(1);
      swap_round = event_header_round[$] + 16'd90;
      note($sformatf("swap to bank 1 at round %0h, then a replacing request", swap_round));
      swap_graph(1, swap_round - 16'd2, 0);
      wait_cycles(64 * 3);
      swap_graph(1, swap_round, 0);
      reg_write(RegGraphAddr, 32'h0000_0400);
      reg_write_expect(RegGraphData2, 32'h0, 4'hF, 1);
      reg_write(RegGraphAddr, 32'h0000_0000);
      reg_write_expect(RegGraphData2, 32'h0, 4'hF, 1);
      while (event_header_round[$] != swap_round + 16'd2) @(posedge clk);
      note("swap applied, old layers still stored: a second swap back to bank 0");
      swap_graph(0, swap_round + 16'd90, 0);
      reg_write(RegGraphAddr, 32'h0000_0010);
      reg_write_expect(RegGraphData2, 32'h0, 4'hF, 1);
      reg_write(RegGraphAddr, 32'h0000_0410);
      reg_write_expect(RegGraphData2, 32'h0, 4'hF, 1);
      while (event_header_round[$] != swap_round + 16'd100) @(posedge clk);
      note("bank 0 active again, bank 1 left by every stored layer");
      wait_cycles(64 * 30);
      wait_store_caught_up();
      reg_write(RegGraphAddr, 32'h0000_0410);
      reg_write_expect(RegGraphData2, graph_word(graph.entry[16], 2), 4'hF, 0);
    end
  join
  finish_run();
end)

// Listings that are not edges: asymmetric, to itself, to a slot without
// VALID and repeated, counted by the check and left out of decoding
`LSC_DEC_TEST("graph_asymmetric_listings",
              begin
  int slot;
  int position;
  int next;
  build_tile('{5, 3}, no_seams, no_seams, no_kinds);
  next = 0;
  if (free_listing(next, slot, position)) begin
    add_listing(slot, position, slot);
    next = slot + 1;
  end
  if (free_listing(next, slot, position)) begin
    add_listing(slot, position, (slot + 3) % 24);
    next = slot + 1;
  end
  if (free_listing(next, slot, position)) begin
    add_listing(slot, position, 1000);
    next = slot + 1;
  end
  if (free_listing(next, slot, position)) begin
    add_listing(slot, position, position > 0 ? graph.entry[slot].neighbor[0].slot : slot + 1);
    next = slot + 1;
  end
  graph.entry[1000].neighbor[0].present = 1'b1;
  graph.entry[1000].neighbor[0].slot = 10'd0;
  set_ctrl(4, 4);
  load_graph(0);
  swap_graph(0, 16'h0010);
  note($sformatf("CNT_ASYM after the check, %0d expected", model.counters[CntAsym]));
  check_counters();
  noise_rate = 0.01;
  build_plan(16'h0010, 48);
  stream_plan();
  finish_run();
end)

// A swap named only 10 rounds ahead: its check ends 80 rounds after the
// request, so the first layer stored after the check takes the new bank
`LSC_DEC_TEST("graph_swap_late",
              begin
  slot_vec_t removed;
  max_cycles = 600_000;
  stream_setup(4, 4, 300);
  removed = graph.patch_mask(0);
  fork
    stream_plan();
    begin
      for (int slot = 0; slot < NumSlots; slot++) if (removed[slot]) graph.entry[slot].valid = 1'b0;
      load_graph(1);
      wait (event_header_cycle.size() > 0);
      begin
        longint last_header;
        last_header = event_header_cycle[$];
        while (event_header_cycle[$] == last_header) @(posedge clk);
      end
      wait_cycles(30);
      note($sformatf("swap to bank 1 named at round %0h, 10 rounds ahead",
                     event_header_round[$] + 16'd10));
      swap_graph(1, event_header_round[$] + 16'd10, 0);
      wait_cycles(64 * 100);
      reg_check(RegStatus, 32'h0000_0C00, 32'h0000_1C00);
    end
  join
  finish_run();
end)
