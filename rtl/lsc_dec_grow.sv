// Window load and union-find growth

module lsc_dec_grow
  import lsc_dec_pkg::*;
  import lsc_dec_engine_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             start,
    input  logic                                             clean,
    input  layer_t                                           base,
    input  win_count_t                                       layers,
    input  logic           [ NumSlots-1:0]                   carry,
    input  logic           [MaxWindow-1:0][ErasureWords-1:0] erased_of,
    output logic                                             done,
    output logic                                             overflow,
    output logic                                             clean_done,
    output cluster_count_t                                   clusters,

    lsc_dec_lrd_if.client    rows,
    lsc_dec_fetch_if.client  fetch,
    lsc_dec_vstate_if.client vstate,
    lsc_dec_ctab_if.client   ctab,
    lsc_dec_list_if.client   members
);

  typedef enum logic [4:0] {
    StIdle,
    StLoadMeta,
    StLoadWord,
    StLoadRow,
    StLoadBits,
    StSnapStart,
    StSnapNext,
    StWalkRead,
    StWalkVertex,
    StWalkGrow,
    StWalkLookup,
    StWalkDecide,
    StWalkRequest,
    StWalkFetch,
    StEdge,
    StFindWait,
    StBoundary,
    StJoin,
    StUnion,
    StUnionChild,
    StFinish,
    StHold,
    StClean
  } state_e;

  typedef enum logic [1:0] {
    ActSnap,
    ActBoundary,
    ActJoin,
    ActUnion
  } action_e;

  state_e                          state_q;
  action_e                         action_q;
  offset_t                         offset_q;
  logic           [  NumWords-1:0] words_q;
  word_idx_t                       word_q;
  word_t                           bits_q;
  member_count_t                   count_q;
  member_count_t                   pos_q;
  member_count_t                   walk_end_q;
  cluster_count_t                  clusters_q;
  cluster_count_t                  id_q;
  logic                            any_grow_q;
  logic           [MaxDefects-1:0] grow_q;
  step_count_t                     steps_q;
  logic                            overflow_q;
  vertex_t                         vertex_q;
  edge_t                           edge_q;
  logic                            bnd_seen_q;
  cluster_t                        find_addr_q;
  logic                            find_second_q;
  cluster_t                        root_a_q;
  cluster_entry_t                  entry_a_q;
  cluster_t                        root_b_q;
  cluster_entry_t                  entry_b_q;
  cluster_entry_t                  child_q;
  member_count_t                   clean_pos_q;
  logic                            clean_valid_q;
  logic                            clean_write_q;
  vertex_t                         clean_vertex_q;
  logic                            snap_write_q;
  cluster_t                        snap_id_q;
  logic                            snap_grows_q;

  logic           [  NumWords-1:0] carry_words;
  word_t                           carry_word;
  word_idx_t                       next_word;
  logic           [      BitW-1:0] next_bit;
  vertex_t                         defect_vertex;
  vert_state_t                     walk_state;
  vertex_t                         other_vertex_q;
  cluster_t                        other_cluster_q;
  logic           [  NumEdges-1:0] full;
  logic           [  NumEdges-1:0] pending;
  logic                            top_vertex;
  logic                            bnd_first;
  edge_t                           own_rank;
  edge_t                           root_rank;
  edge_t                           next_edge;
  logic                            next_to_vertex;
  logic                            next_member;
  vertex_t                         next_other;
  cluster_t                        next_cluster;
  logic                            walk_grows_q;
  logic                            zero_weight_near;
  cluster_t                        walk_cluster_q;
  logic                            walk_in_step_q;
  grown_t                          walk_grown_q;
  logic                            last_layer;
  logic                            root_found;
  member_count_t                   count_next;
  logic                            find_jump;
  cluster_t                        find_next;
  logic                            root_grows;
  logic                            snap_last;
  cluster_entry_t                  merged;
  logic                            a_is_parent;
  logic                            mem_en;
  logic                            mem_we;
  member_t                         mem_addr;
  vertex_t                         mem_wdata;
  vertex_t                         mem_rdata;
  logic                            unused_walk;

  // Lowest set bit of a word
  function automatic logic [BitW-1:0] lowest_bit(word_t bits);
    logic [BitW-1:0] index;
    index = '0;
    for (int i = WordBits - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = BitW'(i);
      end
    end
    return index;
  endfunction

  function automatic word_idx_t lowest_word(logic [NumWords-1:0] words);
    word_idx_t index;
    index = '0;
    for (int i = NumWords - 1; i >= 0; i--) begin
      if (words[i]) begin
        index = WordW'(i);
      end
    end
    return index;
  endfunction

  // Carried defects by word
  always_comb begin
    for (int unsigned w = 0; w < NumWords; w++) begin
      carry_words[w] = |carry[w*WordBits+:WordBits];
    end
    carry_word = carry[word_q*WordBits+:WordBits];
  end

  // A new member has a full edge only through a zero-weight time edge, because
  // any member whose growth filled an edge to it closed that edge itself.
  // Test the member once it sits in vertex_q, off the list RAM's read path.
  assign zero_weight_near = erased_of[vertex_q.offset][vertex_q.slot[SlotW-1:ErasureBitW]] ||
      (vertex_q.offset != '0 &&
       erased_of[vertex_q.offset-1'b1][vertex_q.slot[SlotW-1:ErasureBitW]]);

  // Count members with an incrementer of its own, so that the reset and the
  // state decode only pick its result
  assign count_next = count_q + 1'b1;

  assign next_word = lowest_word(words_q);
  assign next_bit = lowest_bit(bits_q);
  assign defect_vertex = '{offset: offset_q, slot: {word_q, next_bit}};
  assign last_layer = win_count_t'(offset_q) + 1'b1 >= layers;
  assign walk_state = vstate.rdata[vram_lane(vertex_q)];
  assign unused_walk = ^{walk_state.member, walk_state.reached, walk_state.parity};

  // Rank the member's boundary edge against the cluster's root edge
  assign top_vertex = win_count_t'(vertex_q.offset) + 1'b1 == layers;
  assign own_rank = boundary_rank(edge_q, top_vertex);
  assign root_rank = boundary_rank(entry_a_q.bnd_edge, top_vertex);
  assign bnd_first = !entry_a_q.bnd_valid ||
      {vertex_q, own_rank} < {entry_a_q.bnd_member, root_rank};

  // Next full edge that needs closing, at most one boundary edge a visit
  always_comb begin
    for (int e = 0; e < NumEdges; e++) begin
      full[e] = edge_full(
        fetch.edges[e].exists,
        fetch.edges[e].zero_weight,
        fetch.edges[e].to_vertex,
        fetch.edges[e].other_state.grown,
        fetch.state.grown
      );
      pending[e] = edge_t'(e) >= edge_q && (fetch.edges[e].to_vertex || !bnd_seen_q) && full[e];
    end

    // Skip the edge up from the top layer while the boundary edge is full,
    // because that one ranks first there and closes the same boundary
    if (top_vertex && full[EdgeBoundary]) begin
      pending[EdgeUp] = 1'b0;
    end
    next_edge = '0;
    next_to_vertex = 1'b0;
    next_member = 1'b0;
    next_other = '0;
    next_cluster = '0;
    for (int e = NumEdges - 1; e >= 0; e--) begin
      if (pending[e]) begin
        next_edge = edge_t'(e);
        next_to_vertex = fetch.edges[e].to_vertex;
        next_member = fetch.edges[e].other_state.member;
        next_other = fetch.edges[e].other;
        next_cluster = fetch.edges[e].other_state.cluster;
      end
    end
  end

  assign root_found = ctab.rdata.parent == find_addr_q;

  // Next address of a find
  // A root lists itself as parent, so the parent read is the next address in
  // every case but the two that move on to another cluster. This leaves the
  // root test a single select on the address flops.
  assign find_jump = root_found && !find_second_q && (action_q == ActSnap || action_q == ActUnion);
  assign find_next = !find_jump ? ctab.rdata.parent :
      action_q == ActSnap ? cluster_t'(id_q + 1'b1) : other_cluster_q;
  assign root_grows = ctab.rdata.parity && !ctab.rdata.touches;
  assign snap_last = id_q + 1'b1 == clusters_q;

  // Merge two roots by rank
  always_comb begin
    a_is_parent = entry_a_q.rank >= entry_b_q.rank;
    merged = a_is_parent ? entry_a_q : entry_b_q;
    merged.parity = entry_a_q.parity ^ entry_b_q.parity;
    merged.touches = entry_a_q.touches || entry_b_q.touches;
    merged.min_member = entry_a_q.min_member < entry_b_q.min_member ?
        entry_a_q.min_member : entry_b_q.min_member;
    if (entry_a_q.bnd_valid && (!entry_b_q.bnd_valid ||
        {entry_a_q.bnd_member, entry_a_q.bnd_edge} < {entry_b_q.bnd_member, entry_b_q.bnd_edge}))
    begin
      merged.bnd_valid  = 1'b1;
      merged.bnd_member = entry_a_q.bnd_member;
      merged.bnd_edge   = entry_a_q.bnd_edge;
    end else begin
      merged.bnd_valid  = entry_b_q.bnd_valid;
      merged.bnd_member = entry_b_q.bnd_member;
      merged.bnd_edge   = entry_b_q.bnd_edge;
    end
    if (entry_a_q.rank == entry_b_q.rank) begin
      merged.rank = entry_a_q.rank + 1'b1;
    end
  end

  // Load, growth steps and cleanup
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= StIdle;
      overflow_q <= 1'b0;
      clusters_q <= '0;
      count_q <= '0;
      steps_q <= '0;
      clean_valid_q <= 1'b0;
    end else begin
      clean_valid_q <= 1'b0;
      case (state_q)
        StIdle: begin
          if (start) begin
            offset_q <= '0;
            clusters_q <= '0;
            count_q <= '0;
            steps_q <= '0;
            overflow_q <= 1'b0;
            state_q <= StLoadMeta;
          end
        end

        // Walk the defect words of each layer
        StLoadMeta: begin
          words_q <= rows.meta.defect_words | (offset_q == '0 ? carry_words : '0);
          state_q <= StLoadWord;
        end
        StLoadWord: begin
          if (words_q == '0) begin
            if (last_layer) begin
              pos_q <= '0;
              walk_end_q <= '0;
              state_q <= StWalkRead;
            end else begin
              offset_q <= offset_q + 1'b1;
              words_q  <= rows.meta.defect_words;
            end
          end else begin
            word_q <= next_word;
            words_q[next_word] <= 1'b0;
            state_q <= StLoadRow;
          end
        end
        StLoadRow: begin
          bits_q  <= rows.row.defect ^ (offset_q == '0 ? carry_word & rows.row.detector : '0);
          state_q <= StLoadBits;
        end
        StLoadBits: begin
          if (bits_q == '0) begin
            state_q <= StLoadWord;
          end else if (clusters_q == cluster_count_t'(MaxDefects)) begin
            overflow_q <= 1'b1;
            state_q <= StFinish;
          end else begin
            bits_q[next_bit] <= 1'b0;
            clusters_q <= clusters_q + 1'b1;
            count_q <= count_next;
          end
        end

        // Freeze which clusters grow, then end or start a step
        StSnapStart: begin
          id_q <= '0;
          any_grow_q <= 1'b0;
          state_q <= StSnapNext;
        end
        StSnapNext: begin
          if (id_q == clusters_q) begin
            if (!any_grow_q) begin
              state_q <= StFinish;
            end else if (steps_q == step_count_t'(MaxSteps)) begin
              overflow_q <= 1'b1;
              state_q <= StFinish;
            end else begin
              steps_q <= steps_q + 1'b1;
              walk_end_q <= count_q;
              pos_q <= '0;
              state_q <= StWalkRead;
            end
          end else begin
            action_q <= ActSnap;
            find_addr_q <= cluster_t'(id_q);
            find_second_q <= 1'b0;
            state_q <= StFindWait;
          end
        end

        // Walk the members, growing those of growing clusters
        StWalkRead: begin
          if (pos_q == count_q) begin
            state_q <= StSnapStart;
          end else begin
            state_q <= StWalkVertex;
          end
        end
        StWalkVertex: begin
          vertex_q <= mem_rdata;
          walk_in_step_q <= pos_q < walk_end_q;
          state_q <= StWalkGrow;
        end
        StWalkGrow: begin
          walk_cluster_q <= walk_state.cluster;
          walk_grown_q   <= walk_state.grown;
          if (!walk_in_step_q && !zero_weight_near) begin
            pos_q   <= pos_q + 1'b1;
            state_q <= StWalkRead;
          end else begin
            state_q <= StWalkLookup;
          end
        end
        StWalkLookup: begin
          walk_grows_q <= walk_in_step_q && grow_q[walk_cluster_q];
          state_q <= StWalkDecide;
        end
        StWalkDecide: begin
          if (walk_in_step_q && (!walk_grows_q || walk_grown_q == GrownFull)) begin
            pos_q   <= pos_q + 1'b1;
            state_q <= StWalkRead;
          end else begin
            state_q <= StWalkRequest;
          end
        end
        StWalkRequest: begin
          state_q <= StWalkFetch;
        end
        StWalkFetch: begin
          if (fetch.done) begin
            edge_q <= '0;
            bnd_seen_q <= 1'b0;
            state_q <= StEdge;
          end
        end

        // Close over the full edges of the member
        StEdge: begin
          if (pending == '0) begin
            pos_q   <= pos_q + 1'b1;
            state_q <= StWalkRead;
          end else begin
            edge_q <= next_edge;
            other_vertex_q <= next_other;
            other_cluster_q <= next_cluster;
            find_addr_q <= fetch.state.cluster;
            find_second_q <= 1'b0;
            state_q <= StFindWait;
            if (!next_to_vertex) begin
              action_q <= ActBoundary;
            end else if (next_member) begin
              action_q <= ActUnion;
            end else begin
              action_q <= ActJoin;
            end
          end
        end

        // Follow parent pointers to the root
        StFindWait: begin
          find_addr_q <= find_next;
          if (root_found && find_second_q) begin
            root_b_q  <= find_addr_q;
            entry_b_q <= ctab.rdata;
            state_q   <= StUnion;
          end else if (root_found && action_q == ActSnap) begin
            if (root_grows) begin
              any_grow_q <= 1'b1;
            end
            id_q <= id_q + 1'b1;
            if (snap_last) begin
              state_q <= StSnapNext;
            end
          end else if (root_found) begin
            root_a_q  <= find_addr_q;
            entry_a_q <= ctab.rdata;
            case (action_q)
              ActBoundary: state_q <= StBoundary;
              ActJoin: state_q <= StJoin;
              default: begin
                find_second_q <= 1'b1;
              end
            endcase
          end
        end

        // Apply the full edge
        StBoundary: begin
          bnd_seen_q <= 1'b1;
          edge_q <= edge_q + 1'b1;
          state_q <= StEdge;
        end
        StJoin: begin
          if (count_q == member_count_t'(MaxMembers)) begin
            overflow_q <= 1'b1;
            state_q <= StFinish;
          end else begin
            count_q <= count_next;
            edge_q  <= edge_q + 1'b1;
            state_q <= StEdge;
          end
        end
        StUnion: begin
          if (root_a_q == root_b_q) begin
            edge_q  <= edge_q + 1'b1;
            state_q <= StEdge;
          end else begin
            child_q <= a_is_parent ? entry_b_q : entry_a_q;
            child_q.parent <= a_is_parent ? root_a_q : root_b_q;
            state_q <= StUnionChild;
          end
        end
        StUnionChild: begin
          edge_q  <= edge_q + 1'b1;
          state_q <= StEdge;
        end

        // Report the end of growth and wait for cleanup
        StFinish, StHold: begin
          state_q <= StHold;
          if (clean) begin
            clean_pos_q <= '0;
            state_q <= StClean;
          end
        end

        // Clear the state of every member
        StClean: begin
          if (clean_pos_q != count_q) begin
            clean_pos_q   <= clean_pos_q + 1'b1;
            clean_valid_q <= 1'b1;
          end else if (!clean_valid_q) begin
            state_q <= StIdle;
          end
        end

        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // Write each cluster's growth flag a cycle after its root is found, which
  // keeps the cluster table's read data off the flags' decode
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_write_q <= 1'b0;
    end else begin
      snap_write_q <= state_q == StFindWait && root_found && !find_second_q && action_q == ActSnap;
    end
  end

  always_ff @(posedge clk) begin
    snap_id_q    <= id_q[ClusterW-1:0];
    snap_grows_q <= root_grows;
    if (snap_write_q) begin
      grow_q[snap_id_q] <= snap_grows_q;
    end
  end

  // Clear each member a cycle after its list read returns
  // The last clear lands in the cycle after clean_done, while the engine
  // reports the window done and nothing else uses the vertex state.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clean_write_q <= 1'b0;
    end else begin
      clean_write_q <= clean_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (clean_valid_q) begin
      clean_vertex_q <= mem_rdata;
    end
  end

  assign done = state_q == StFinish;
  assign overflow = overflow_q;
  assign clean_done = state_q == StClean && clean_pos_q == count_q && !clean_valid_q;
  assign clusters = clusters_q;

  // Layer store reads
  // Look one layer ahead while the current one has no defect word left
  assign rows.meta_layer = base + layer_t'(offset_q) +
      layer_t'(state_q == StLoadWord && words_q == '0);
  assign rows.rd_en = state_q == StLoadWord && words_q != '0;
  assign rows.rd_layer = base + layer_t'(offset_q);
  assign rows.rd_word = next_word;
  assign rows.release_valid = 1'b0;
  assign rows.release_count = '0;

  // Fetch requests
  assign fetch.req = state_q == StWalkRequest;
  assign fetch.vertex = vertex_q;

  // Member list
  always_comb begin
    mem_en = 1'b0;
    mem_we = 1'b0;
    mem_addr = pos_q[MemberW-1:0];
    mem_wdata = other_vertex_q;
    case (state_q)
      StLoadBits: begin
        mem_en = bits_q != '0 && clusters_q != cluster_count_t'(MaxDefects);
        mem_we = 1'b1;
        mem_addr = count_q[MemberW-1:0];
        mem_wdata = defect_vertex;
      end
      StWalkRead: begin
        mem_en = pos_q != count_q;
      end
      StJoin: begin
        mem_en   = count_q != member_count_t'(MaxMembers);
        mem_we   = 1'b1;
        mem_addr = count_q[MemberW-1:0];
      end
      StClean: begin
        mem_en   = clean_pos_q != count_q;
        mem_addr = clean_pos_q[MemberW-1:0];
      end
      default: ;
    endcase
  end

  assign members.en = mem_en;
  assign members.we = mem_we;
  assign members.addr = mem_addr;
  assign members.wdata = mem_wdata;
  assign mem_rdata = members.rdata;

  // Vertex state reads and writes
  // A read takes its row from read_vertex, which keeps the list RAM's read
  // data off the write mask
  always_comb begin
    vertex_t target;
    vertex_t read_vertex;
    vert_state_t value;
    vert_state_t fields;
    target = vertex_q;
    value = '0;
    fields = '1;
    vstate.en = 1'b0;
    vstate.we = 1'b0;
    case (state_q)
      StLoadBits: begin
        vstate.en = bits_q != '0 && clusters_q != cluster_count_t'(MaxDefects);
        vstate.we = 1'b1;
        target = defect_vertex;
        value = '{
            member: 1'b1,
            grown: '0,
            cluster: clusters_q[ClusterW-1:0],
            reached: 1'b0,
            parity: 1'b1
        };
      end
      StWalkVertex: begin
        vstate.en = 1'b1;
      end
      StWalkDecide: begin
        vstate.en = walk_grows_q && walk_grown_q != GrownFull;
        vstate.we = 1'b1;
        value.grown = walk_grown_q + 1'b1;
        fields = '0;
        fields.grown = '1;
      end
      StJoin: begin
        vstate.en = count_q != member_count_t'(MaxMembers);
        vstate.we = 1'b1;
        target = other_vertex_q;
        value = '{member: 1'b1, grown: '0, cluster: root_a_q, reached: 1'b0, parity: 1'b0};
      end
      default: ;
    endcase
    if (clean_write_q) begin
      vstate.en = 1'b1;
      vstate.we = 1'b1;
      target = clean_vertex_q;
    end
    read_vertex  = state_q == StWalkVertex ? mem_rdata : target;
    vstate.addr  = vram_addr(read_vertex);
    vstate.wdata = {Lanes{value}};
    vstate.wmask = lane_row(target, fields);
  end

  // Cluster table reads and writes
  always_comb begin
    cluster_entry_t updated;
    ctab.en = 1'b0;
    ctab.we = 1'b0;
    ctab.addr = find_addr_q;
    ctab.wdata = '0;
    updated = entry_a_q;
    case (state_q)
      StLoadBits: begin
        ctab.en = bits_q != '0 && clusters_q != cluster_count_t'(MaxDefects);
        ctab.we = 1'b1;
        ctab.addr = clusters_q[ClusterW-1:0];
        ctab.wdata = '{
            parent: clusters_q[ClusterW-1:0],
            rank: '0,
            parity: 1'b1,
            touches: 1'b0,
            min_member: defect_vertex,
            bnd_valid: 1'b0,
            bnd_member: '0,
            bnd_edge: '0
        };
      end
      StSnapNext: begin
        ctab.en   = id_q != clusters_q;
        ctab.addr = cluster_t'(id_q);
      end
      StEdge: begin
        ctab.en   = pending != '0;
        ctab.addr = fetch.state.cluster;
      end
      StFindWait: begin
        ctab.en = 1'b0;
        if (!root_found) begin
          ctab.en   = 1'b1;
          ctab.addr = ctab.rdata.parent;
        end else if (find_second_q) begin
          ctab.en = 1'b0;
        end else if (action_q == ActSnap) begin
          ctab.en   = !snap_last;
          ctab.addr = cluster_t'(id_q + 1'b1);
        end else if (action_q == ActUnion) begin
          ctab.en   = 1'b1;
          ctab.addr = other_cluster_q;
        end
      end
      StBoundary: begin
        ctab.en = 1'b1;
        ctab.we = 1'b1;
        ctab.addr = root_a_q;
        updated.touches = 1'b1;
        if (bnd_first) begin
          updated.bnd_valid  = 1'b1;
          updated.bnd_member = vertex_q;
          updated.bnd_edge   = edge_q;
        end
        ctab.wdata = updated;
      end
      StJoin: begin
        ctab.en = count_q != member_count_t'(MaxMembers) && other_vertex_q < entry_a_q.min_member;
        ctab.we = 1'b1;
        ctab.addr = root_a_q;
        updated.min_member = other_vertex_q;
        ctab.wdata = updated;
      end
      StUnion: begin
        ctab.en = root_a_q != root_b_q;
        ctab.we = 1'b1;
        ctab.addr = a_is_parent ? root_a_q : root_b_q;
        ctab.wdata = merged;
      end
      StUnionChild: begin
        ctab.en = 1'b1;
        ctab.we = 1'b1;
        ctab.addr = a_is_parent ? root_b_q : root_a_q;
        ctab.wdata = child_q;
      end
      default: ;
    endcase
  end

endmodule
