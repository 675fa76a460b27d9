// Decoding engine unit testbench

module lsc_dec_engine_tb;
  import lsc_dec_pkg::*;

  localparam int GridSide = 32;
  localparam int Watchdog = 8_000_000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  lsc_dec_win_if win ();
  lsc_dec_lrd_if lrd_grow ();
  lsc_dec_lrd_if lrd_peel ();
  lsc_dec_gvert_if gvert ();
  lsc_dec_corr_if corr ();

  lsc_dec_engine u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .win     (win.engine),
      .lrd_grow(lrd_grow.client),
      .lrd_peel(lrd_peel.client),
      .gvert   (gvert.engine),
      .corr    (corr.peel)
  );

  // Layer store and graph models
  layer_row_t                      rows          [StoreLayers] [NumWords];
  layer_meta_t                     metas         [StoreLayers];
  graph_entry_t                    entries       [   NumBanks] [NumSlots];
  logic         [NumNeighbors-1:0] edge_ok       [   NumBanks] [NumSlots];
  int                              ready_percent;

  always_ff @(posedge clk) begin
    if (lrd_grow.rd_en) lrd_grow.row <= rows[lrd_grow.rd_layer][lrd_grow.rd_word];
    if (lrd_peel.rd_en) lrd_peel.row <= rows[lrd_peel.rd_layer][lrd_peel.rd_word];
    if (gvert.rd_en) begin
      gvert.entry   <= entries[gvert.rd_bank][gvert.rd_slot];
      gvert.edge_ok <= edge_ok[gvert.rd_bank][gvert.rd_slot];
    end
    corr.ready <= $urandom_range(99) < ready_percent;
  end

  assign lrd_grow.meta  = metas[lrd_grow.meta_layer];
  assign lrd_peel.meta  = metas[lrd_peel.meta_layer];
  assign lrd_grow.head  = '0;
  assign lrd_grow.count = '0;
  assign lrd_peel.head  = '0;
  assign lrd_peel.count = '0;

  // Read port rule of the layer store
  always @(posedge clk) begin
    if (rst_n && lrd_grow.rd_en && lrd_peel.rd_en) begin
      $error("engine read both row ports in one cycle");
    end
    if (rst_n && (lrd_grow.release_valid || lrd_peel.release_valid)) begin
      $error("engine released layers");
    end
  end

  // Window under test, as the reference model sees it
  int                    layers;
  int                    commit_layers;
  int                    base;
  bit                    det             [MaxWindow] [    NumSlots];
  bit                    msk             [MaxWindow] [    NumSlots];
  bit                    val             [MaxWindow] [    NumSlots];
  bit                    ers             [MaxWindow] [ErasureWords];
  bit                    bank_of         [MaxWindow];
  bit                    bvalid          [MaxWindow];
  logic   [NumSlots-1:0] carry;

  // Beats seen and expected
  logic   [        63:0] seen            [        $];
  logic   [        63:0] expected        [        $];
  bit                    expect_overflow;
  int                    errors;
  longint                total_cycles;
  int                    max_cycles;
  int                    carry_beats;
  int                    total_beats;

  always @(posedge clk) begin
    if (rst_n && corr.valid && corr.ready) begin
      seen.push_back(pack_beat(
                     corr.layer,
                     corr.seam_a_valid,
                     corr.seam_a,
                     corr.seam_b_valid,
                     corr.seam_b,
                     corr.label,
                     corr.carry_valid,
                     corr.carry_slot
                     ));
    end
  end

  function automatic logic [63:0] pack_beat(int layer, bit sav, int sa, bit sbv, int sb,
                                            label_t label, bit cv, int cs);
    logic [63:0] b;
    b = '0;
    b[5:0] = layer[5:0];
    b[6] = sav;
    b[11:7] = sav ? sa[4:0] : 5'd0;
    b[12] = sbv;
    b[17:13] = sbv ? sb[4:0] : 5'd0;
    b[22:18] = label;
    b[23] = cv;
    b[33:24] = cv ? cs[9:0] : 10'd0;
    return b;
  endfunction

  // Graph: a grid of slots, two banks with their own labels and seams
  task automatic build_graph(bit with_boundary);
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int s = 0; s < NumSlots; s++) begin
        entries[bank][s] = '0;
      end
    end
    for (int s = 0; s < NumSlots; s++) begin
      int x, y;
      bit valid;
      x = s % GridSide;
      y = s / GridSide;
      valid = !with_boundary || $urandom_range(99) < 95;
      for (int bank = 0; bank < NumBanks; bank++) begin
        entries[bank][s].valid = valid;
        entries[bank][s].fresh = 1'b0;
        entries[bank][s].bnd = with_boundary &&
            (x == 0 || x == GridSide - 1 || $urandom_range(99) < 3);
        entries[bank][s].seam = $urandom_range(99) < 30 ? seam_t'($urandom_range(3)) : '0;
        entries[bank][s].bnd_label = $urandom_range(1) ? label_t'({1'b1, 4'($urandom)}) : '0;
      end
    end
    for (int s = 0; s < NumSlots; s++) begin
      int x, y, order[4], cand[4], count;
      x = s % GridSide;
      y = s / GridSide;
      cand[0] = x > 0 ? s - 1 : -1;
      cand[1] = x < GridSide - 1 ? s + 1 : -1;
      cand[2] = y > 0 ? s - GridSide : -1;
      cand[3] = y < GridSide - 1 ? s + GridSide : -1;
      for (int bank = 0; bank < NumBanks; bank++) begin
        for (int i = 0; i < 4; i++) order[i] = i;
        order.shuffle();
        for (int i = 0; i < 4; i++) begin
          int n;
          n = cand[order[i]];
          if (n >= 0 && $urandom_range(99) < 97) begin
            entries[bank][s].neighbor[i].present = 1'b1;
            entries[bank][s].neighbor[i].slot = slot_t'(n);
          end else if ($urandom_range(99) < 5) begin
            // Listing with no reverse, never an edge
            entries[bank][s].neighbor[i].present = 1'b1;
            entries[bank][s].neighbor[i].slot = slot_t'($urandom_range(NumSlots - 1));
          end else if ($urandom_range(99) < 20) begin
            // Listing of the slot itself or of an earlier neighbor again
            entries[bank][s].neighbor[i].present = 1'b1;
            entries[bank][s].neighbor[i].slot = i > 0 && $urandom_range(1) ?
                entries[bank][s].neighbor[0].slot : slot_t'(s);
          end
          entries[bank][s].neighbor[i].label = $urandom_range(99) < 30 ?
              label_t'({1'b1, 4'($urandom)}) : '0;
        end
      end
    end
    // Listings that are edges, by the specification's rule
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int i = 0; i < NumNeighbors; i++) begin
          int n;
          bit ok, back;
          n = entries[bank][s].neighbor[i].slot;
          back = 1'b0;
          for (int j = 0; j < NumNeighbors; j++) begin
            if (entries[bank][n].neighbor[j].present && entries[bank][n].neighbor[j].slot == s) begin
              back = 1'b1;
            end
          end
          ok = entries[bank][s].neighbor[i].present && back && n != s &&
              entries[bank][s].valid && entries[bank][n].valid;
          for (int j = 0; j < i; j++) begin
            if (entries[bank][s].neighbor[j].present && entries[bank][s].neighbor[j].slot == n) begin
              ok = 1'b0;
            end
          end
          edge_ok[bank][s][i] = ok;
        end
      end
    end
  endtask

  // Spatial edge i of slot s in a layer's bank
  function automatic bit spatial_ok(int o, int s, int i);
    return entries[bank_of[o]][s].valid && entries[bank_of[o]][s].neighbor[i].present &&
        edge_ok[bank_of[o]][s][i];
  endfunction

  // Window contents from random errors on the edges
  task automatic build_window(int w, int c, int error_permille, int fresh_percent,
                              int erase_percent, int carry_permille);
    layers = w;
    commit_layers = c;
    base = $urandom_range(StoreLayers - 1);
    for (int o = 0; o < layers; o++) begin
      bit lost;
      bit bank;
      lost = $urandom_range(99) < 4;
      bank = $urandom_range(1);
      bank_of[o] = bank;
      bvalid[o] = $urandom_range(99) >= 3;
      for (int s = 0; s < NumSlots; s++) begin
        msk[o][s] = entries[bank][s].valid ? $urandom_range(99) < 97 : $urandom_range(99) < 10;
        det[o][s] = bvalid[o] && msk[o][s] && entries[bank][s].valid &&
            $urandom_range(99) >= fresh_percent;
        val[o][s] = 1'b0;
      end
      for (int k = 0; k < ErasureWords; k++) begin
        ers[o][k] = lost || $urandom_range(99) < erase_percent;
      end
      metas[(base+o)%StoreLayers] = '0;
      metas[(base+o)%StoreLayers].lost = lost;
      metas[(base+o)%StoreLayers].bank = bank;
      metas[(base+o)%StoreLayers].bank_valid = bvalid[o];
      for (int k = 0; k < ErasureWords; k++) begin
        metas[(base+o)%StoreLayers].erased[k] = ers[o][k] && !lost;
      end
    end
    // Errors flip the detectors at their ends
    for (int o = 0; o < layers; o++) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (!det[o][s]) continue;
        for (int i = 0; i < NumNeighbors; i++) begin
          if (spatial_ok(o, s, i) && $urandom_range(999) < error_permille) begin
            int n;
            n = entries[bank_of[o]][s].neighbor[i].slot;
            val[o][s] ^= 1'b1;
            if (det[o][n]) val[o][n] ^= 1'b1;
          end
        end
        if ($urandom_range(999) < error_permille) begin
          val[o][s] ^= 1'b1;
          if (o + 1 < layers && det[o+1][s]) val[o+1][s] ^= 1'b1;
        end
      end
    end
    // Carried defects flip detectors of the first layer
    carry = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (det[0][s] && $urandom_range(999) < carry_permille) carry[s] = 1'b1;
    end
    for (int o = 0; o < layers; o++) begin
      int r;
      r = (base + o) % StoreLayers;
      for (int k = 0; k < NumWords; k++) begin
        rows[r][k] = '0;
        for (int b = 0; b < WordBits; b++) begin
          int s;
          bit stored;
          s = k * WordBits + b;
          stored = val[o][s] ^ (o == 0 && carry[s]);
          rows[r][k].mask[b] = msk[o][s];
          rows[r][k].detector[b] = det[o][s];
          rows[r][k].defect[b] = det[o][s] && stored;
        end
        metas[r].defect_words[k] = |rows[r][k].defect;
      end
    end
  endtask

  // Reference decoder, written from the specification's text
  typedef struct {
    bit     exists;
    int     other;
    int     weight;
    longint key;
  } ref_edge_t;

  int cluster_of [MaxWindow*NumSlots];
  int growth     [longint];
  int members    [int]                [$];
  bit cl_parity  [int];
  bit cl_touches [int];
  int step_count;

  function automatic int vid(int o, int s);
    return o * NumSlots + s;
  endfunction

  function automatic ref_edge_t ref_edge(int v, int e);
    ref_edge_t r;
    int o, s;
    o = v / NumSlots;
    s = v % NumSlots;
    r.exists = 1'b0;
    r.other = -1;
    r.weight = 2;
    r.key = 0;
    if (e < NumNeighbors) begin
      int n;
      n = entries[bank_of[o]][s].neighbor[e].slot;
      r.exists = spatial_ok(o, s, e);
      if (det[o][n]) begin
        r.other = vid(o, n);
        r.key = (longint'(1) << 40) | (longint'(o) << 20) | (longint'(s < n ? s : n) << 10) |
            longint'(s < n ? n : s);
      end else begin
        r.key = (longint'(2) << 40) | (longint'(v) << 3) | longint'(e);
      end
    end else if (e == 4) begin
      r.exists = o > 0 && msk[o-1][s];
      if (r.exists && det[o-1][s]) r.other = vid(o - 1, s);
      r.weight = (o > 0 && ers[o-1][s/ErasureWordBits]) ? 0 : 2;
      r.key = (longint'(3) << 40) | (longint'(o - 1) << 10) | longint'(s);
    end else if (e == 5) begin
      r.exists = 1'b1;
      if (o + 1 < layers && det[o+1][s]) r.other = vid(o + 1, s);
      r.weight = ers[o][s/ErasureWordBits] ? 0 : 2;
      r.key = (longint'(3) << 40) | (longint'(o) << 10) | longint'(s);
    end else begin
      r.exists = entries[bank_of[o]][s].bnd;
      r.key = (longint'(4) << 40) | longint'(v);
    end
    return r;
  endfunction

  function automatic bit ref_full(ref_edge_t r);
    int g;
    g = growth.exists(r.key) ? growth[r.key] : 0;
    return r.exists && g >= r.weight;
  endfunction

  // Merge cluster b into a
  function automatic void ref_merge(int a, int b);
    foreach (members[b][k]) begin
      cluster_of[members[b][k]] = a;
      members[a].push_back(members[b][k]);
    end
    cl_parity[a] ^= cl_parity[b];
    cl_touches[a] |= cl_touches[b];
    members.delete(b);
    cl_parity.delete(b);
    cl_touches.delete(b);
  endfunction

  // Closure until no full edge leaves a cluster
  function automatic void ref_closure();
    bit changed;
    do begin
      changed = 1'b0;
      foreach (members[c]) begin
        for (int k = 0; k < members[c].size(); k++) begin
          int v;
          v = members[c][k];
          for (int e = 0; e < NumEdges; e++) begin
            ref_edge_t r;
            r = ref_edge(v, e);
            if (!ref_full(r)) continue;
            if (r.other < 0) begin
              if (!cl_touches[cluster_of[v]]) begin
                cl_touches[cluster_of[v]] = 1'b1;
                changed = 1'b1;
              end
            end else if (cluster_of[r.other] < 0) begin
              cluster_of[r.other] = cluster_of[v];
              members[cluster_of[v]].push_back(r.other);
              changed = 1'b1;
            end else if (cluster_of[r.other] != cluster_of[v]) begin
              ref_merge(cluster_of[v], cluster_of[r.other]);
              changed = 1'b1;
            end
          end
          if (changed) break;
        end
        if (changed) break;
      end
    end while (changed);
  endfunction

  function automatic int ref_member_total();
    int total;
    total = 0;
    foreach (members[c]) total += members[c].size();
    return total;
  endfunction

  // Beat of a committed edge owned by vertex v
  function automatic void ref_emit(int v, int e);
    int o, s, lower, n;
    bit sbv, cv;
    int sb;
    label_t label;
    o = v / NumSlots;
    s = v % NumSlots;
    lower = e == 4 ? o - 1 : o;
    if (lower >= commit_layers) return;
    sbv = 1'b0;
    sb = 0;
    label = '0;
    cv = 1'b0;
    if (e < NumNeighbors) begin
      n   = entries[bank_of[o]][s].neighbor[e].slot;
      sbv = 1'b1;
      sb  = entries[bank_of[o]][n].seam;
      if (s < n) begin
        label = entries[bank_of[o]][s].neighbor[e].label;
      end else begin
        for (int j = NumNeighbors - 1; j >= 0; j--) begin
          if (edge_ok[bank_of[o]][n][j] && entries[bank_of[o]][n].neighbor[j].slot == s) begin
            label = entries[bank_of[o]][n].neighbor[j].label;
          end
        end
      end
    end else if (e == 6) begin
      label = entries[bank_of[o]][s].bnd_label;
    end
    if (e == 4 && o == commit_layers) cv = 1'b1;
    if (e == 5 && o + 1 == commit_layers) cv = 1'b1;
    expected.push_back(
        pack_beat(lower, bvalid[lower], entries[bank_of[lower]][s].seam, sbv, sb, label, cv, s));
  endfunction

  task automatic ref_decode();
    int defects;
    expected.delete();
    growth.delete();
    members.delete();
    cl_parity.delete();
    cl_touches.delete();
    expect_overflow = 1'b0;
    defects = 0;
    step_count = 0;
    for (int v = 0; v < layers * NumSlots; v++) cluster_of[v] = -1;

    // Every defect starts a cluster
    for (int o = 0; o < layers; o++) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (det[o][s] && (val[o][s] ^ (o == 0 && carry[s]) ^ (o == 0 && carry[s]))) begin
          int v;
          v = vid(o, s);
          cluster_of[v] = v;
          members[v].push_back(v);
          cl_parity[v]  = 1'b1;
          cl_touches[v] = 1'b0;
          defects++;
        end
      end
    end
    if (defects > MaxDefects) begin
      expect_overflow = 1'b1;
      return;
    end
    ref_closure();

    // Grow odd clusters that do not touch the boundary
    step_count = 0;
    forever begin
      bit grows[int];
      int inc  [longint];
      bit any;
      if (ref_member_total() > MaxMembers) begin
        expect_overflow = 1'b1;
        return;
      end
      any = 1'b0;
      foreach (members[c]) begin
        grows[c] = cl_parity[c] && !cl_touches[c];
        any |= grows[c];
      end
      if (!any) break;
      if (step_count == MaxSteps) begin
        expect_overflow = 1'b1;
        return;
      end
      step_count++;
      foreach (members[c]) begin
        if (!grows[c]) continue;
        foreach (members[c][k]) begin
          for (int e = 0; e < NumEdges; e++) begin
            ref_edge_t r;
            r = ref_edge(members[c][k], e);
            if (!r.exists || ref_full(r)) continue;
            inc[r.key] = inc.exists(r.key) ? inc[r.key] + 1 : 1;
          end
        end
      end
      foreach (inc[key]) begin
        int g;
        g = growth.exists(key) ? growth[key] : 0;
        g += inc[key];
        growth[key] = g > 2 ? 2 : g;
      end
      ref_closure();
    end

    // Spanning tree of each cluster, then peeling
    foreach (members[c]) begin
      int root, root_edge, queue[$], order[$], parent_v[int], parent_e[int], parity[int];
      bit reached[int];
      root = -1;
      root_edge = -1;
      if (cl_touches[c]) begin
        foreach (members[c][k]) begin
          int v;
          v = members[c][k];

          // Try the boundary edge before the edge up in the top layer
          for (int n = 0; n < NumEdges; n++) begin
            ref_edge_t r;
            int e;
            e = v / NumSlots == layers - 1 && n >= 5 ? 11 - n : n;
            r = ref_edge(v, e);
            if (ref_full(r) && r.other < 0 && (root < 0 || v < root)) begin
              root = v;
              root_edge = e;
              break;
            end
          end
        end
      end else begin
        root = members[c][0];
        foreach (members[c][k]) if (members[c][k] < root) root = members[c][k];
      end
      queue.push_back(root);
      reached[root]  = 1'b1;
      parent_v[root] = -1;
      parent_e[root] = root_edge;
      while (queue.size() > 0) begin
        int v;
        v = queue.pop_front();
        order.push_back(v);
        for (int e = 0; e < NumEdges; e++) begin
          ref_edge_t r;
          r = ref_edge(v, e);
          if (ref_full(r) && r.other >= 0 && !reached.exists(r.other)) begin
            if (cluster_of[r.other] != c) $error("reference: full edge leaves a cluster");
            reached[r.other]  = 1'b1;
            parent_v[r.other] = v;
            parent_e[r.other] = e;
            queue.push_back(r.other);
          end
        end
      end
      if (order.size() != members[c].size()) $error("reference: cluster not connected");
      foreach (order[k]) begin
        int o, s;
        o = order[k] / NumSlots;
        s = order[k] % NumSlots;
        parity[order[k]] = val[o][s] ^ (o == 0 && carry[s]) ^ (o == 0 && carry[s]);
      end
      for (int k = order.size() - 1; k >= 0; k--) begin
        int v;
        v = order[k];
        if (!parity[v]) continue;
        if (parent_v[v] >= 0) begin
          ref_emit(parent_v[v], parent_e[v]);
          parity[parent_v[v]] ^= 1'b1;
        end else if (parent_e[v] >= 0) begin
          ref_emit(v, parent_e[v]);
        end else begin
          $error("reference: odd root in a cluster off the boundary");
        end
      end
    end
  endtask

  int debug = 0;
  int eng_cycles [int];
  int grow_cycles[int];
  int peel_cycles[int];
  always @(posedge clk) begin
    if (rst_n && u_dut.state_q != 0 && u_dut.state_q != 1) begin
      eng_cycles[int'(u_dut.state_q)]++;
      if (u_dut.state_q == 2) grow_cycles[int'(u_dut.u_grow.state_q)]++;
      if (u_dut.state_q == 3) peel_cycles[int'(u_dut.u_peel.state_q)]++;
    end
  end
  always @(posedge clk) begin
    if (debug > 0 && rst_n) begin
      $display("%t eng %0d grow %0d peel %0d fetch %0d ps %b pd %b", $time, u_dut.state_q,
               u_dut.u_grow.state_q, u_dut.u_peel.state_q, u_dut.u_fetch.state_q, u_dut.peel_start,
               u_dut.peel_done);
      debug--;
    end
  end

  // Run one window through the engine and compare
  task automatic run_window(string name);
    int cycles;
    bit got_overflow;
    seen.delete();
    ref_decode();
    @(posedge clk);
    if ($test$plusargs("debug")) debug = 30000;
    win.start <= 1'b1;
    win.base <= layer_t'(base);
    win.layers <= win_count_t'(layers);
    win.commit_layers <= win_count_t'(commit_layers);
    win.carry <= carry;
    @(posedge clk);
    win.start <= 1'b0;
    cycles = 1;
    while (!win.done) begin
      @(posedge clk);
      cycles++;
      if (cycles > Watchdog) begin
        $error("%s: window did not end (states %0d %0d %0d %0d)", name, u_dut.state_q,
               u_dut.u_grow.state_q, u_dut.u_peel.state_q, u_dut.u_fetch.state_q);
        $display("FAIL lsc_dec_engine_tb");
        $fatal(1, "engine: window watchdog");
      end
    end
    got_overflow = win.overflow;
    repeat (2) @(posedge clk);
    total_cycles += cycles;
    if (cycles > max_cycles) max_cycles = cycles;
    seen.sort();
    foreach (seen[k]) carry_beats += seen[k][23];
    total_beats += seen.size();
    expected.sort();
    if (got_overflow != expect_overflow) begin
      $error("%s: overflow %0d, expected %0d", name, got_overflow, expect_overflow);
      errors++;
    end else if (!expect_overflow && seen != expected) begin
      $error("%s: %0d correction edges, expected %0d", name, seen.size(), expected.size());
      foreach (expected[k]) if (!(expected[k] inside {seen})) $display("  missing %h", expected[k]);
      foreach (seen[k]) if (!(seen[k] inside {expected})) $display("  extra   %h", seen[k]);
      errors++;
    end else if (expect_overflow && seen.size() != 0) begin
      $error("%s: correction edges in an overflowed window", name);
      errors++;
    end
    $display("%s: W %0d C %0d defects %0d members %0d steps %0d edges %0d overflow %0d cycles %0d",
             name, layers, commit_layers, u_dut.u_grow.clusters_q, u_dut.u_grow.count_q,
             step_count, seen.size(), got_overflow, cycles);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    carry_beats = 0;
    total_beats = 0;
    total_cycles = 0;
    max_cycles = 0;
    ready_percent = 70;
    rst_n = 1'b0;
    win.start = 1'b0;
    win.base = '0;
    win.layers = '0;
    win.commit_layers = '0;
    win.carry = '0;
    build_graph(1'b1);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("engine: clearing the vertex state after reset");

    // Small dense windows
    for (int t = 0; t < ($test$plusargs("sparse_only") ? 0 : 20); t++) begin
      int w;
      w = $urandom_range(1, 4);
      build_window(w, $urandom_range(1, w), 4, 3, 5, 20);
      run_window($sformatf("dense %0d", t));
    end

    // Full windows at low noise
    for (int t = 0; t < 6; t++) begin
      build_window(30, 15, 1, 2, 1, 2);
      run_window($sformatf("sparse %0d", t));
    end

    // Heavy windows up to overflow
    for (int t = 0; t < ($test$plusargs("sparse_only") ? 0 : 3); t++) begin
      build_window(32, 16, 60, 2, 2, 20);
      run_window($sformatf("heavy %0d", t));
    end

    if ($test$plusargs("profile")) begin
      foreach (eng_cycles[k]) $display("engine state %0d: %0d", k, eng_cycles[k]);
      foreach (grow_cycles[k])
      if (grow_cycles[k] > 0) $display("grow state %0d: %0d", k, grow_cycles[k]);
      foreach (peel_cycles[k])
      if (peel_cycles[k] > 0) $display("peel state %0d: %0d", k, peel_cycles[k]);
    end
    // One defect far from any boundary
    build_graph(1'b0);
    for (int t = 0; t < ($test$plusargs("sparse_only") ? 0 : 2); t++) begin
      build_window(t == 0 ? 8 : 32, t == 0 ? 4 : 16, 0, 0, 0, 0);
      for (int o = 0; o < layers; o++) begin
        for (int k = 0; k < ErasureWords; k++) ers[o][k] = 1'b0;
        metas[(base+o)%StoreLayers].erased = '0;
        metas[(base+o)%StoreLayers].lost   = 1'b0;
      end
      for (int o = 0; o < layers; o++) begin
        int r;
        r = (base + o) % StoreLayers;
        bvalid[o] = 1'b1;
        metas[r].bank_valid = 1'b1;
        for (int s = 0; s < NumSlots; s++) begin
          det[o][s] = 1'b1;
          msk[o][s] = 1'b1;
          val[o][s] = o == 0 && s == 16 * GridSide + 16;
        end
        for (int k = 0; k < NumWords; k++) begin
          rows[r][k].mask = '1;
          rows[r][k].detector = '1;
          rows[r][k].defect = '0;
          for (int b = 0; b < WordBits; b++) rows[r][k].defect[b] = val[o][k*WordBits+b];
          metas[r].defect_words[k] = |rows[r][k].defect;
        end
      end
      run_window($sformatf("lone %0d", t));
    end

    $display("engine: %0d correction edges, %0d with a carried defect", total_beats, carry_beats);
    $display("engine: %0d errors, longest window %0d cycles", errors, max_cycles);
    if (errors != 0) begin
      $error("engine: %0d windows differ from the reference", errors);
      $display("FAIL lsc_dec_engine_tb");
    end else begin
      $display("PASS lsc_dec_engine_tb");
    end
    $finish;
  end

endmodule
