// Decoder reference model

package lsc_dec_model_pkg;
  import lsc_dec_pkg::*;
  import lsc_dec_tb_pkg::*;

  // Edge kinds, by the layer whose results they change
  typedef enum int {
    EdgeSpatial = 0,
    EdgeTime = 1,
    EdgeBoundary = 2
  } edge_kind_e;

  // One stored layer as the ingest unit forms it
  typedef struct {
    round_t                  round;
    session_t                session;
    bit                      lost;
    bit                      no_mask;
    bit                      malformed;
    bit                      bank_valid;
    bit                      bank;
    logic [ErasureWords-1:0] erased;
    logic [NumCtx-1:0]       listed;
    op_id_t [NumCtx-1:0]     op;
    slot_vec_t               mask;
    slot_vec_t               detector;
    slot_vec_t               defect;
  } stored_layer_t;

  // One correction edge: a spatial edge of layer between slot and other, the
  // time edge from (slot, layer) up, or the boundary edge of (slot, layer)
  typedef struct {
    int unsigned layer;
    edge_kind_e  kind;
    int unsigned slot;
    int unsigned other;
  } correction_t;

  class lsc_dec_model;

    // Predicted output streams, in order
    record_t       records          [       $];
    frame_beat_t   frames           [       $];
    window_stats_t windows          [       $];
    correction_t   last_corrections [       $];
    bit            verbose;

    // Predicted counters and interrupt causes (IRQ_STATUS)
    counters_t     counters;
    cause_vec_t    causes;

    // Configuration, graph banks and operation table
    dec_cfg_t      cfg;
    graph_entry_t  bank_entry       [NumBanks] [NumSlots];
    bit            bank_written     [NumBanks] [NumSlots];
    op_entry_t     op_table         [  NumOps];

    // Listing i of slot s in a bank is an edge, as the swap check found
    bit            bank_edge_ok     [NumBanks] [NumSlots] [NumNeighbors];
    bit            active_valid;
    bit            active_bank;
    bit            swap_pending;
    bit            swap_bank;
    round_t        swap_round;
    bit            swap_checked;
    int unsigned   swap_asym;

    // Mask monitor
    bit            mask_synced;
    mask_frame_t   kept_masks       [       $];
    realtime       kept_arrival     [       $];

    // Ingest state
    bit            event_dropping;
    slot_vec_t     running;
    slot_vec_t     previous_mask;
    bit            previous_valid;
    bit            frame_seen;
    round_t        previous_round;
    session_t      previous_session;

    // Layer store and window state
    stored_layer_t store            [       $];
    slot_vec_t     carry;
    bit            carry_lost;

    // Leave the windows of newly stored layers to the caller, which runs
    // them once it knows which window sizes apply
    bit            hold_windows;

    // Window work state, vertex index 1024 * offset + slot
    int            win_layers;
    int            uf_parent        [      ];
    bit            member           [      ];
    bit            vertex_defect    [      ];
    int            cluster_defects  [      ];
    bit            cluster_touch    [      ];
    byte           growth[int];
    int unsigned   member_count;
    int            member_list      [       $];
    int unsigned   edge_ops;

    function new();
      for (int b = 0; b < NumBanks; b++) for (int s = 0; s < NumSlots; s++) bank_entry[b][s] = '0;
      reset();
    endfunction

    // Reset as rst_n does; graph RAM contents are kept but read as empty
    function void reset();
      records.delete();
      frames.delete();
      windows.delete();
      last_corrections.delete();
      foreach (counters[i]) counters[i] = 0;
      causes = '0;
      cfg.commit = CommitReset;
      cfg.buffer = BufferReset;
      for (int b = 0; b < NumBanks; b++)
      for (int s = 0; s < NumSlots; s++) begin
        bank_written[b][s] = 0;
        for (int i = 0; i < NumNeighbors; i++) bank_edge_ok[b][s][i] = 0;
      end
      foreach (op_table[i]) op_table[i] = '0;
      active_valid = 0;
      active_bank = 0;
      swap_pending = 0;
      swap_bank = 0;
      swap_round = '0;
      swap_checked = 0;
      swap_asym = 0;
      mask_synced = 0;
      kept_masks.delete();
      kept_arrival.delete();
      event_dropping = 1;
      running = '0;
      previous_mask = '0;
      previous_valid = 0;
      frame_seen = 0;
      previous_round = '0;
      previous_session = '0;
      store.delete();
      carry = '0;
      carry_lost = 0;
      hold_windows = 0;
    endfunction

    // Count an event and raise its cause
    function void count(counter_e counter, cause_e cause, bit raise = 1);
      if (counters[counter] != 32'hFFFF_FFFF) counters[counter]++;
      if (raise) causes[cause] = 1'b1;
    endfunction

    // Graph entry as a layer of the given bank reads it
    function graph_entry_t entry_of(bit bank_valid, bit bank, int unsigned slot);
      if (!bank_valid || !bank_written[bank][slot]) return '0;
      return bank_entry[bank][slot];
    endfunction

    // Bank in use: active, named by a stored layer or by a pending swap
    function bit bank_in_use(bit bank);
      if (active_valid && active_bank == bank) return 1;
      if (swap_pending && swap_bank == bank) return 1;
      foreach (store[i]) if (store[i].bank_valid && store[i].bank == bank) return 1;
      return 0;
    endfunction

    // GRAPH_DATA2 write of one entry; returns 1 when refused (bank in use)
    function bit graph_write(bit bank, slot_t slot, graph_entry_t entry);
      if (bank_in_use(bank)) begin
        count(CntGraphRefused, CauseGraph);
        return 1;
      end
      bank_entry[bank][slot]   = entry;
      bank_written[bank][slot] = 1;
      return 0;
    endfunction

    // Swap check: which listings of a bank are edges; returns the listings
    // of valid entries that are not
    function int unsigned check_bank(bit bank);
      int unsigned asym;
      asym = 0;
      for (int s = 0; s < NumSlots; s++) begin
        graph_entry_t entry;
        entry = entry_of(1, bank, s);
        for (int i = 0; i < NumNeighbors; i++) begin
          bank_edge_ok[bank][s][i] = 0;
          if (!entry.valid || !entry.neighbor[i].present) continue;
          bank_edge_ok[bank][s][i] = listing_is_edge(bank, s, i);
          if (!bank_edge_ok[bank][s][i]) asym++;
        end
      end
      return asym;
    endfunction

    // Listing rule of the graph table
    function bit listing_is_edge(bit bank, int unsigned slot, int unsigned index);
      graph_entry_t entry, other;
      int unsigned target;
      bit          reverse;
      entry  = entry_of(1, bank, slot);
      target = int'(entry.neighbor[index].slot);
      if (target == slot) return 0;
      other = entry_of(1, bank, target);
      if (!entry.valid || !other.valid) return 0;
      for (int j = 0; j < index; j++)
      if (entry.neighbor[j].present && int'(entry.neighbor[j].slot) == target) return 0;
      reverse = 0;
      for (int j = 0; j < NumNeighbors; j++)
      if (other.neighbor[j].present && int'(other.neighbor[j].slot) == slot) reverse = 1;
      return reverse;
    endfunction

    // GRAPH_SWAP write. With timed = 0 the check is taken as ended before
    // the named round arrives; with timed = 1 the swap waits for
    // swap_check_ended(), which the testbench calls 5,120 cycles after the
    // write unless a later request has replaced it.
    function void graph_swap(bit bank, round_t round, bit timed = 0);
      swap_pending = 1;
      swap_bank = bank;
      swap_round = round;
      swap_asym = check_bank(bank);
      swap_checked = 0;
      if (!timed) swap_check_ended();
    endfunction

    // End of the swap check of the pending request: count its listings
    function void swap_check_ended();
      if (!swap_pending || swap_checked) return;
      swap_checked = 1;
      for (int i = 0; i < swap_asym; i++) count(CntAsym, CauseGraph);
    endfunction

    // OP_DATA write of one entry
    function void op_write(op_id_t id, seam_t seam, bit opens);
      op_table[id].seam  = seam;
      op_table[id].opens = opens;
    endfunction

    // CTRL write of C and B; returns 1 when refused with pslverr
    function bit ctrl_write(int unsigned commit, int unsigned buffer);
      if (commit < 1 || commit > MaxCommit || buffer < 1 || buffer > MaxBuffer
          || commit + buffer > MaxWindow)
        return 1;
      cfg.commit = commit;
      cfg.buffer = buffer;
      return 0;
    endfunction

    // A mask frame as the monitor sees it
    function void mask_frame(mask_frame_t frame);
      if (!mask_synced) begin
        mask_synced = 1;
        return;
      end
      if (frame.beats != MaskFrameBeats || kept_masks.size() >= MaskKeep) begin
        count(CntMaskDrop, CauseFrame);
        return;
      end
      kept_masks.push_back(frame);
      kept_arrival.push_back($realtime);
    endfunction

    // Find the oldest kept mask of a round, then release the kept masks. A
    // mask frame that ended in the cycle of the event frame's last beat is
    // neither paired nor released, so it is skipped by its arrival time.
    function bit pair_mask(round_t round, output slot_vec_t mask);
      bit found;
      found = 0;
      mask  = '0;
      foreach (kept_masks[i])
      if (kept_masks[i].round == round && kept_arrival[i] != $realtime) begin
        mask  = kept_masks[i].mask;
        found = 1;
        break;
      end
      release_masks(round);
      return found;
    endfunction

    // Release every kept mask whose round is not one of r + 1 to r + 4
    function void release_masks(round_t round);
      mask_frame_t kept[$];
      realtime arrival[$];
      foreach (kept_masks[i]) begin
        round_t ahead;
        ahead = kept_masks[i].round - round;
        if ((ahead >= 16'd1 && ahead <= 16'd4) || kept_arrival[i] == $realtime) begin
          kept.push_back(kept_masks[i]);
          arrival.push_back(kept_arrival[i]);
        end
      end
      kept_masks   = kept;
      kept_arrival = arrival;
    endfunction

    // No kept mask of the round: the previous stored layer's mask, every
    // word erased, and the layer is not lost
    function void take_previous_mask(ref stored_layer_t layer);
      layer.mask   = previous_valid ? previous_mask : '0;
      layer.erased = '1;
      count(CntNoMask, CauseFrame);
    endfunction

    // Drop the beats up to and including the next with ev_tlast high, after a
    // reset or a frame cut at its 18th beat; returns 1 for a dropped frame.
    // The testbench delimits frames at ev_tlast or the 18th beat, so a run of
    // dropped beats comes as one or more frames, the last with raw_last set.
    function bit drop_event_beats(event_frame_t frame);
      bit last;
      last = frame.raw_beats == 0 || frame.raw_last;
      if (event_dropping) begin
        event_dropping = !last;
        return 1;
      end
      event_dropping = !last && frame.raw_beats >= EventFrameBeats;
      return 0;
    endfunction

    // Apply a checked swap whose round has come and give the layer's bank
    function void layer_bank(round_t round, output bit bank_valid, output bit bank);
      if (swap_pending && swap_checked && round_at_or_after(round, swap_round)) begin
        active_valid = 1;
        active_bank  = swap_bank;
        swap_pending = 0;
      end
      bank_valid = active_valid;
      bank = active_bank;
    endfunction

    // Opens rule: seam numbers that the header opens
    function logic [NumSeams-1:0] opened_seams(stored_layer_t layer);
      logic [NumSeams-1:0] opened;
      opened = '0;
      for (int c = 0; c < NumCtx; c++)
      if (layer.listed[c] && op_table[layer.op[c]].opens && op_table[layer.op[c]].seam != 0)
        opened[op_table[layer.op[c]].seam] = 1'b1;
      return opened;
    endfunction

    // Fresh rule for slot s
    function bit is_fresh(int unsigned slot, graph_entry_t entry, logic [NumSeams-1:0] opened);
      if (!previous_valid || !previous_mask[slot]) return 1;
      return entry.seam != 0 && opened[entry.seam];
    endfunction

    // Detectors and defects of a layer, updating the running results
    function void form_detectors(ref stored_layer_t layer, input slot_vec_t events);
      logic [NumSeams-1:0] opened;
      slot_vec_t event_bits;
      opened = opened_seams(layer);
      if (layer.lost) begin
        event_bits = running;
        running = '0;
      end else begin
        event_bits = events;
        running ^= events;
      end
      layer.detector = '0;
      layer.defect   = '0;
      for (int s = 0; s < NumSlots; s++) begin
        graph_entry_t entry;
        bit fresh;
        entry = entry_of(layer.bank_valid, layer.bank, s);
        if (!entry.valid || !layer.mask[s]) continue;
        fresh = is_fresh(s, entry, opened);
        if (fresh && entry.fresh) continue;
        layer.detector[s] = 1'b1;
        layer.defect[s]   = fresh ? running[s] : event_bits[s];
      end
    endfunction

    // An event frame as the event input takes it
    function void event_frame(event_frame_t frame);
      stored_layer_t layer;
      bit malformed;
      slot_vec_t mask;
      if (drop_event_beats(frame)) return;
      malformed = frame.raw_beats != 0 && !(frame.raw_beats == EventFrameBeats && frame.raw_last);
      if (frame.raw_beats != 0) begin
        beat_t beats[$];
        for (int i = 0; i < frame.raw_beats && i < EventFrameBeats; i++)
        beats.push_back(frame.raw[i]);
        frame = event_frame_decode(beats, frame.raw_last);
      end
      if (malformed) count(CntMalformed, CauseFrame);

      // Gap or session change
      if (frame_seen && (frame.round != round_t'(previous_round + 16'd1) ||
                         frame.session != previous_session)) begin
        count(CntFlush, CauseFlush);
        flush();
      end
      frame_seen = 1;
      previous_round = frame.round;
      previous_session = frame.session;

      // Header, bank and mask
      layer.round = frame.round;
      layer.session = frame.session;
      layer.listed = frame.parity;
      layer.op = frame.op;
      layer.erased = frame.erased;
      layer.lost = frame.lost || malformed;
      layer.malformed = malformed;
      layer_bank(frame.round, layer.bank_valid, layer.bank);
      layer.no_mask = !pair_mask(frame.round, mask);
      if (layer.no_mask) take_previous_mask(layer);
      else layer.mask = mask;

      // Detectors, then store
      form_detectors(layer, frame.events);
      previous_mask  = layer.mask;
      previous_valid = 1;
      store.push_back(layer);
      count(CntLayers, CauseFrame, 0);
      if (!hold_windows) run_windows(0);
    endfunction

    // CTRL.FLUSH write, after any frame in progress
    function void flush();
      run_windows(1);
      carry = '0;
      carry_lost = 0;
      running = '0;
      previous_mask = '0;
      previous_valid = 0;
    endfunction

    // IRQ_STATUS write of 1s
    function void clear_causes(cause_vec_t bits);
      causes &= ~bits;
    endfunction

    // Layers stored and not yet committed
    function int unsigned stored_layers();
      return store.size();
    endfunction

    // Pop the next predicted record; returns 0 when none is left
    function bit next_record(output record_t record);
      if (records.size() == 0) return 0;
      record = records.pop_front();
      return 1;
    endfunction

    // Pop the next predicted frame beat; returns 0 when none is left
    function bit next_frame(output frame_beat_t beat);
      if (frames.size() == 0) return 0;
      beat = frames.pop_front();
      return 1;
    endfunction

    // Run every window that can start; a final flush decodes the rest too
    function void run_windows(bit final_flush);
      int unsigned width;
      width = cfg.commit + cfg.buffer;
      while (store.size() >= width) run_window(width, cfg.commit);
      if (final_flush && store.size() > 0) begin
        run_window(store.size(), store.size());
        carry = '0;
      end
    endfunction

    // -----------------------------------------------------------------------
    // Window graph

    // Vertex helpers
    function int vertex(int offset, int slot);
      return NumSlots * offset + slot;
    endfunction

    function bit is_detector(int offset, int slot);
      if (offset < 0 || offset >= win_layers) return 0;
      return store[offset].detector[slot];
    endfunction

    function graph_entry_t vertex_entry(int offset, int slot);
      return entry_of(store[offset].bank_valid, store[offset].bank, slot);
    endfunction

    // Erasure rule: the time edge up from (s, r) has weight 0
    function bit erased_up(int offset, int slot);
      return store[offset].lost || store[offset].erased[slot/ErasureWordBits];
    endfunction

    // Edge e of vertex (offset, slot): whether it exists, its key, weight and
    // other end (vertex index, or -1 for the boundary)
    function bit vertex_edge(int offset, int slot, int number, output int key, output int weight,
                             output int other);
      graph_entry_t entry;
      entry = vertex_entry(offset, slot);
      key = 0;
      weight = 2;
      other = -1;
      case (number)
        0, 1, 2, 3: begin
          int neighbor;
          if (!entry.neighbor[number].present) return 0;
          if (!bank_edge_ok[store[offset].bank][slot][number] || !store[offset].bank_valid)
            return 0;
          neighbor = int'(entry.neighbor[number].slot);
          key = edge_key(
              EdgeSpatial,
              offset,
              slot < neighbor ? slot : neighbor,
              slot < neighbor ? neighbor : slot
          );
          if (is_detector(offset, neighbor)) other = vertex(offset, neighbor);
          return 1;
        end
        4: begin
          if (offset == 0 || !store[offset-1].mask[slot]) return 0;
          key = edge_key(EdgeTime, offset - 1, slot, 0);
          if (erased_up(offset - 1, slot)) weight = 0;
          if (is_detector(offset - 1, slot)) other = vertex(offset - 1, slot);
          return 1;
        end
        5: begin
          key = edge_key(EdgeTime, offset, slot, 0);
          if (erased_up(offset, slot)) weight = 0;
          if (is_detector(offset + 1, slot)) other = vertex(offset + 1, slot);
          return 1;
        end
        6: begin
          if (!entry.bnd) return 0;
          key = edge_key(EdgeBoundary, offset, slot, 0);
          return 1;
        end
        default: return 0;
      endcase
    endfunction

    function int edge_key(edge_kind_e kind, int offset, int slot, int other);
      return int'(kind) + 4 * (slot + NumSlots * (other + NumSlots * offset));
    endfunction

    // Correction edge of vertex edge e, named by the layer whose results it changes
    function correction_t edge_correction(int offset, int slot, int number);
      correction_t  corr;
      graph_entry_t entry;
      entry = vertex_entry(offset, slot);
      corr.layer = offset;
      corr.slot = slot;
      corr.other = 0;
      case (number)
        0, 1, 2, 3: begin
          corr.kind  = EdgeSpatial;
          corr.other = int'(entry.neighbor[number].slot);
        end
        4: begin
          corr.kind  = EdgeTime;
          corr.layer = offset - 1;
        end
        5: corr.kind = EdgeTime;
        default: corr.kind = EdgeBoundary;
      endcase
      return corr;
    endfunction

    function bit edge_full(int key, int weight);
      if (weight == 0) return 1;
      return growth.exists(key) && int'(growth[key]) >= weight;
    endfunction

    // Union-find
    function int find(int v);
      int root;
      root = v;
      while (uf_parent[root] != root) root = uf_parent[root];
      while (uf_parent[v] != root) begin
        int next;
        next = uf_parent[v];
        uf_parent[v] = root;
        v = next;
      end
      return root;
    endfunction

    function void unite(int a, int b);
      int ra, rb;
      ra = find(a);
      rb = find(b);
      if (ra == rb) return;
      if (rb < ra) begin
        int swap;
        swap = ra;
        ra   = rb;
        rb   = swap;
      end
      uf_parent[rb] = ra;
      cluster_defects[ra] += cluster_defects[rb];
      cluster_touch[ra] = cluster_touch[ra] || cluster_touch[rb];
    endfunction

    // A detector joins the cluster of member v
    function void join_cluster(int v, int cluster_vertex);
      member[v] = 1;
      member_count++;
      member_list.push_back(v);
      uf_parent[v] = find(cluster_vertex);
      if (vertex_defect[v]) cluster_defects[find(cluster_vertex)]++;
    endfunction

    // Closure: follow full edges from the pending vertices
    function void closure(ref int pending[$]);
      while (pending.size() > 0) begin
        int v, offset, slot;
        v = pending.pop_front();
        offset = v / NumSlots;
        slot = v % NumSlots;
        for (int e = 0; e < NumEdges; e++) begin
          int key, weight, other;
          if (!vertex_edge(offset, slot, e, key, weight, other)) continue;
          edge_ops++;
          if (!edge_full(key, weight)) continue;
          if (other < 0) cluster_touch[find(v)] = 1;
          else if (!member[other]) begin
            join_cluster(other, v);
            pending.push_back(other);
          end else unite(v, other);
        end
      end
    endfunction

    function bit cluster_grows(int root);
      return cluster_defects[root] % 2 == 1 && !cluster_touch[root];
    endfunction

    // Growth with closure; returns 1 when the window is over capacity
    function bit grow(ref window_stats_t stats);
      int pending[$];
      growth.delete();
      edge_ops = 0;
      member_count = 0;
      member_list.delete();
      for (int v = 0; v < win_layers * NumSlots; v++) begin
        uf_parent[v] = v;
        member[v] = 0;
        cluster_defects[v] = 0;
        cluster_touch[v] = 0;
      end

      // Every defect starts a cluster
      for (int v = 0; v < win_layers * NumSlots; v++)
      if (vertex_defect[v]) begin
        member[v] = 1;
        member_count++;
        member_list.push_back(v);
        cluster_defects[v] = 1;
        pending.push_back(v);
      end
      closure(pending);

      stats.steps = 0;
      forever begin
        int grown  [$];
        int growing[$];
        if (member_count > MaxMembers) begin
          stats.grow_ops = edge_ops;
          return 1;
        end

        // Members of growing clusters, parities at the start of the step
        foreach (member_list[i])
        if (cluster_grows(find(member_list[i]))) growing.push_back(member_list[i]);
        if (growing.size() == 0) break;
        if (stats.steps == MaxSteps) begin
          stats.grow_ops = edge_ops;
          return 1;
        end
        stats.steps++;

        // Grow every edge by its growing ends
        foreach (growing[i]) begin
          int offset, slot;
          offset = growing[i] / NumSlots;
          slot   = growing[i] % NumSlots;
          for (int e = 0; e < NumEdges; e++) begin
            int key, weight, other;
            if (!vertex_edge(offset, slot, e, key, weight, other)) continue;
            edge_ops++;
            if (edge_full(key, weight)) continue;
            growth[key] = growth.exists(key) ? growth[key] + 1 : 1;
            if (int'(growth[key]) >= weight) begin
              growth[key] = byte'(weight);
              grown.push_back(growing[i]);
            end
          end
        end

        // Closure from the members whose edges became full
        pending = grown;
        closure(pending);
      end
      stats.grow_ops = edge_ops;
      return member_count > MaxMembers;
    endfunction

    // Spanning forest and peeling of every cluster; fills the correction
    function void forest_and_peel(ref window_stats_t stats, ref correction_t corrections[$]);
      bit reached[int];
      bit parity[int];
      bit done_cluster[int];
      int sorted[$];
      int cluster_members[int][$];
      edge_ops = 0;
      stats.peel_ops = 0;
      sorted = member_list;
      sorted.sort();
      foreach (sorted[i]) begin
        parity[sorted[i]] = vertex_defect[sorted[i]];
        cluster_members[find(sorted[i])].push_back(sorted[i]);
      end

      foreach (sorted[index]) begin
        int v, root, start, start_edge;
        int order[$];
        int parent_edge[int];
        int parent_vertex[int];
        int pending[$];
        v = sorted[index];
        root = find(v);
        if (done_cluster.exists(root)) continue;
        done_cluster[root] = 1;

        // Start: the lowest member with a full boundary edge, or the lowest member.
        // In the top layer the boundary edge (6) is tried before the edge up (5).
        start = v;
        start_edge = -1;
        if (cluster_touch[root]) begin
          start = -1;
          for (int m = 0; m < cluster_members[root].size(); m++) begin
            int u;
            u = cluster_members[root][m];
            if (start >= 0) break;
            for (int k = 0; k < NumEdges; k++) begin
              int e, key, weight, other;
              e = k;
              if (u / NumSlots == win_layers - 1 && k >= 5) e = 11 - k;
              if (!vertex_edge(u / NumSlots, u % NumSlots, e, key, weight, other)) continue;
              edge_ops++;
              if (other < 0 && edge_full(key, weight)) begin
                start = u;
                start_edge = e;
                break;
              end
            end
          end
        end

        if (start < 0) begin
          start = v;
          start_edge = -1;
        end

        // Breadth-first tree over full edges, edges in order 0 to 6
        reached[start] = 1;
        parent_edge[start] = start_edge;
        parent_vertex[start] = -1;
        order.push_back(start);
        pending.push_back(start);
        while (pending.size() > 0) begin
          int u, offset, slot;
          u = pending.pop_front();
          offset = u / NumSlots;
          slot = u % NumSlots;
          for (int e = 0; e < NumEdges; e++) begin
            int key, weight, other;
            if (!vertex_edge(offset, slot, e, key, weight, other)) continue;
            if (other < 0) continue;
            edge_ops++;
            if (!edge_full(key, weight) || reached.exists(other) || !member[other]) continue;
            reached[other] = 1;
            parent_edge[other] = e;
            parent_vertex[other] = u;
            order.push_back(other);
            pending.push_back(other);
          end
        end

        // Peel in reverse order of reach; a parent edge is held as seen from
        // the parent, or from the start member for its boundary edge
        for (int i = order.size() - 1; i >= 0; i--) begin
          int u, e, parent;
          u = order[i];
          stats.peel_ops++;
          if (!parity[u]) continue;
          e = parent_edge[u];
          parent = parent_vertex[u];
          if (e < 0) continue;
          parity[u] = 0;
          if (parent < 0) corrections.push_back(edge_correction(u / NumSlots, u % NumSlots, e));
          else begin
            corrections.push_back(edge_correction(parent / NumSlots, parent % NumSlots, e));
            parity[parent] = !parity[parent];
          end
        end
      end
      stats.forest_ops = edge_ops;
    endfunction

    // Seam numbers whose results a correction edge changes
    function void edge_seams(correction_t corr, output int seam_a, output int seam_b);
      graph_entry_t entry;
      entry  = vertex_entry(corr.layer, corr.slot);
      seam_a = int'(entry.seam);
      seam_b = 0;
      if (corr.kind == EdgeSpatial) begin
        entry  = vertex_entry(corr.layer, corr.other);
        seam_b = int'(entry.seam);
      end
    endfunction

    // Observable that a correction edge flips, as a label
    function label_t edge_label(correction_t corr);
      graph_entry_t entry;
      int unsigned lower, upper;
      if (corr.kind == EdgeTime) return '0;
      if (corr.kind == EdgeBoundary) begin
        entry = vertex_entry(corr.layer, corr.slot);
        return entry.bnd_label;
      end
      lower = corr.slot < corr.other ? corr.slot : corr.other;
      upper = corr.slot < corr.other ? corr.other : corr.slot;
      entry = vertex_entry(corr.layer, lower);
      for (int i = 0; i < NumNeighbors; i++)
      if (entry.neighbor[i].present && int'(entry.neighbor[i].slot) == upper)
        return entry.neighbor[i].label;
      return '0;
    endfunction

    // Records, frame beat and carried defects of one commit step
    function void commit(int commit_layers, bit overflow, correction_t corrections[$]);
      obs_vec_t  flips;
      slot_vec_t next_carry;
      flips = '0;
      next_carry = '0;
      for (int o = 0; o < commit_layers; o++) begin
        for (int c = 0; c < NumCtx; c++) begin
          int seam;
          bit flip;
          bit not_decoded;
          if (!store[o].listed[c]) continue;
          seam = int'(op_table[store[o].op[c]].seam);
          flip = 0;
          not_decoded = seam == 0 || !store[o].bank_valid || store[o].no_mask ||
              store[o].malformed || overflow || carry_lost;
          if (seam == 0) count(CntNoSeam, CauseOperation);
          if (!not_decoded)
            foreach (corrections[i]) begin
              int seam_a, seam_b;
              if (corrections[i].layer != o) continue;
              edge_seams(corrections[i], seam_a, seam_b);
              flip ^= (seam_a == seam) ^ (seam_b == seam);
            end
          records.push_back(make_record(store[o].op[c], flip, store[o].session, not_decoded));
        end
      end
      if (!overflow)
        foreach (corrections[i]) begin
          label_t label;
          if (corrections[i].layer >= commit_layers) continue;
          label = edge_label(corrections[i]);
          if (label.present) flips[label.obs] ^= 1'b1;
          if (corrections[i].kind == EdgeTime && corrections[i].layer == commit_layers - 1)
            next_carry[corrections[i].slot] ^= 1'b1;
        end
      frames.push_back(make_frame_beat(store[commit_layers-1].round, flips));
      count(CntWindows, CauseFrame, 0);
      carry = next_carry;
      carry_lost = overflow || (carry_lost && next_carry != '0);
    endfunction

    // Self-check: the correction flips exactly the window's defects
    function void check_syndrome(correction_t corrections[$]);
      bit flipped[int];
      foreach (corrections[i]) begin
        int offset, slot;
        offset = corrections[i].layer;
        slot   = corrections[i].slot;
        if (is_detector(offset, slot)) flipped[vertex(offset, slot)] ^= 1'b1;
        if (corrections[i].kind == EdgeTime && is_detector(offset + 1, slot))
          flipped[vertex(offset+1, slot)] ^= 1'b1;
        if (corrections[i].kind == EdgeSpatial && is_detector(offset, corrections[i].other))
          flipped[vertex(offset, corrections[i].other)] ^= 1'b1;
      end
      foreach (flipped[v])
      if (flipped[v] && !vertex_defect[v])
        $error(
            "model: the correction of the window at round %0d flips vertex (%0d, %0d)",
            store[0].round,
            v % NumSlots,
            store[v/NumSlots].round
        );
      foreach (member_list[i]) begin
        int v;
        v = member_list[i];
        if (vertex_defect[v] && !(flipped.exists(v) && flipped[v]))
          $error(
              "model: the correction of the window at round %0d leaves vertex (%0d, %0d) wrong",
              store[0].round,
              v % NumSlots,
              store[v/NumSlots].round
          );
      end
    endfunction

    // One window of the given layers from the head of the store
    function void run_window(int unsigned layers, int unsigned commit_layers);
      window_stats_t stats;
      correction_t   corrections[$];
      bit            overflow;
      win_layers = layers;
      uf_parent = new[layers * NumSlots];
      member = new[layers * NumSlots];
      vertex_defect = new[layers * NumSlots];
      cluster_defects = new[layers * NumSlots];
      cluster_touch = new[layers * NumSlots];

      // Defects, carried ones included
      stats = '{default: 0};
      stats.top_round = store[layers-1].round;
      stats.layers = layers;
      stats.commit_layers = commit_layers;
      for (int o = 0; o < layers; o++)
      for (int s = 0; s < NumSlots; s++) begin
        vertex_defect[vertex(o, s)] = store[o].defect[s] ^
            (o == 0 && carry[s] && store[o].detector[s]);
        if (vertex_defect[vertex(o, s)]) stats.defects++;
      end

      // Growth, forest and peeling
      overflow = stats.defects > MaxDefects;
      if (!overflow) overflow = grow(stats);
      stats.members = member_count;
      if (!overflow) begin
        forest_and_peel(stats, corrections);
        check_syndrome(corrections);
      end
      stats.overflow = overflow;
      if (overflow) begin
        corrections.delete();
        count(CntOverflow, CauseCapacity);
      end
      stats.corrections = corrections.size();
      last_corrections  = corrections;
      if (verbose) begin
        $display("model: window of rounds %0d to %0d, %0d defects, %0d steps, %0d corrections",
                 store[0].round, stats.top_round, stats.defects, stats.steps, corrections.size());
        for (int o = 0; o < layers; o++)
        for (int s = 0; s < NumSlots; s++)
        if (vertex_defect[vertex(o, s)]) $display("model:   defect (%0d, %0d)", s, store[o].round);
        foreach (corrections[i])
        $display(
            "model:   correction %s layer %0d slot %0d other %0d",
            corrections[i].kind.name(),
            corrections[i].layer,
            corrections[i].slot,
            corrections[i].other
        );
      end

      commit(commit_layers, overflow, corrections);
      windows.push_back(stats);
      for (int o = 0; o < commit_layers; o++) void'(store.pop_front());
    endfunction

  endclass

endpackage
