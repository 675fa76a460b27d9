// Spanning forest and peeling

module lsc_dec_peel
  import lsc_dec_pkg::*;
  import lsc_dec_engine_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  win_count_t                     commit_layers,
    input  logic           [MaxWindow-1:0] bank_valid_of,
    input  logic           [MaxWindow-1:0] bank_of,
    input  cluster_count_t                 clusters,
    output logic                           done,

    lsc_dec_fetch_if.client  fetch,
    lsc_dec_vstate_if.client vstate,
    lsc_dec_ctab_if.client   ctab,
    lsc_dec_gvert_if.engine  gvert,
    lsc_dec_corr_if.peel     corr,
    lsc_dec_list_if.client   order
);


  typedef struct packed {
    win_count_t layer;
    logic       seam_a_valid;
    seam_t      seam_a;
    logic       seam_b_valid;
    seam_t      seam_b;
    label_t     label;
    logic       carry_valid;
    slot_t      carry_slot;
  } beat_t;

  peel_state_e                   state_q;
  cluster_count_t                id_q;
  member_count_t                 head_q;
  member_count_t                 tail_q;
  member_count_t                 rev_q;
  edge_t                         edge_q;
  order_entry_t                  node_q;
  vertex_t                       bfs_vertex_q;
  graph_entry_t                  own_entry_q;
  order_entry_t                  root_q;
  logic                          own_bank_q;
  logic                          other_bank_q;
  logic                          committed_q;
  slot_t                         other_slot_q;
  beat_t                         beat_q;
  logic                          finish_q;

  cluster_entry_t                root_entry;
  vertex_t                       start_vertex;
  logic                          peel_root;
  vertex_t                       next_other;
  logic           [NumEdges-1:0] takes;
  edge_t                         next_edge;
  logic                          node_parity;
  offset_t                       lower;
  logic                          committed;
  logic                          spatial;
  logic                          carry_edge;
  slot_t                         other_slot;
  label_t                        other_label;
  beat_t                         beat;
  logic                          ord_en;
  logic                          ord_we;
  member_t                       ord_addr;
  order_entry_t                  ord_wdata;
  order_entry_t                  ord_rdata;
  logic                          unused_root;
  logic                          unused_entry;

  assign root_entry = ctab.rdata;
  assign unused_root = ^{root_entry.rank, root_entry.parity, root_entry.bnd_valid};
  assign unused_entry = ^{own_entry_q.bnd, own_entry_q.fresh, own_entry_q.valid};

  // Skip a cluster that lies above the committed layers, since even its lowest
  // time edge down ends at offset commit_layers or higher.
  assign peel_root = root_entry.parent == cluster_t'(id_q) &&
      win_count_t'(root_entry.min_member.offset) <= commit_layers;

  assign start_vertex = root_entry.touches ? root_entry.bnd_member : root_entry.min_member;

  // Lowest full edge of the vertex to a member not yet reached
  always_comb begin
    for (int e = 0; e < NumEdges; e++) begin
      takes[e] = edge_t'(e) >= edge_q && edge_t'(e) != EdgeBoundary &&
          fetch.edges[e].to_vertex && fetch.edges[e].other_state.member &&
          !fetch.edges[e].other_state.reached &&
          edge_full(
        fetch.edges[e].exists,
        fetch.edges[e].zero_weight,
        fetch.edges[e].to_vertex,
        fetch.edges[e].other_state.grown,
        fetch.state.grown
      );
    end
    next_edge  = '0;
    next_other = '0;
    for (int e = NumEdges - 1; e >= 0; e--) begin
      if (takes[e]) begin
        next_edge  = edge_t'(e);
        next_other = fetch.edges[e].other;
      end
    end
  end

  assign node_parity = vstate.rdata[vram_lane(node_q.vertex)].parity;
  assign lower = node_q.edge_num == EdgeDown ? node_q.owner.offset - 1'b1 : node_q.owner.offset;
  assign committed = win_count_t'(lower) < commit_layers;
  assign spatial = node_q.edge_num < edge_t'(NumNeighbors);
  assign other_slot = own_entry_q.neighbor[node_q.edge_num[1:0]].slot;

  // Carry every time edge up from the last committed layer
  // This includes an edge that leads to the boundary here, as the edge up from
  // the top layer of a flush window does. The next window applies a carried
  // bit only where its first layer has a detector, and a flush clears it.
  always_comb begin
    carry_edge = 1'b0;
    if (node_q.edge_num == EdgeDown) begin
      carry_edge = win_count_t'(node_q.owner.offset) == commit_layers;
    end else if (node_q.edge_num == EdgeUp) begin
      carry_edge = win_count_t'(node_q.owner.offset) + 1'b1 == commit_layers;
    end
  end

  // Label of the edge as the other slot lists it
  always_comb begin
    other_label = '0;
    for (int j = NumNeighbors - 1; j >= 0; j--) begin
      if (gvert.entry.neighbor[j].present && gvert.edge_ok[j] &&
          gvert.entry.neighbor[j].slot == node_q.owner.slot) begin
        other_label = gvert.entry.neighbor[j].label;
      end
    end
  end

  // Correction beat
  always_comb begin
    seam_t  own_seam;
    label_t own_bnd_label;
    own_seam = state_q == PeelEmitOwn ? gvert.entry.seam : own_entry_q.seam;
    own_bnd_label = state_q == PeelEmitOwn ? gvert.entry.bnd_label : own_entry_q.bnd_label;
    beat = '0;
    beat.layer = win_count_t'(lower);
    beat.seam_a_valid = bank_valid_of[lower];
    beat.seam_a = own_seam;
    beat.carry_valid = carry_edge;
    beat.carry_slot = node_q.owner.slot;
    if (spatial) begin
      beat.seam_b_valid = bank_valid_of[node_q.owner.offset];
      beat.seam_b = gvert.entry.seam;
      beat.label = node_q.owner.slot < other_slot ?
          own_entry_q.neighbor[node_q.edge_num[1:0]].label : other_label;
    end else if (node_q.edge_num == EdgeBoundary) begin
      beat.label = own_bnd_label;
    end
  end

  // Forest of each root, then peeling in reverse order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= PeelIdle;
      finish_q <= 1'b0;
    end else begin
      finish_q <= 1'b0;
      case (state_q)
        PeelIdle: begin
          if (start) begin
            id_q <= '0;
            state_q <= PeelClusterRead;
          end
        end

        // Take each root in turn
        PeelClusterRead: begin
          if (id_q == clusters) begin
            finish_q <= 1'b1;
            state_q  <= PeelIdle;
          end else begin
            state_q <= PeelClusterCheck;
          end
        end
        // Take the root into a register before writing it, which keeps the
        // cluster table's read data off the other RAMs' ports
        PeelClusterCheck: begin
          if (!peel_root) begin
            id_q <= id_q + 1'b1;
            state_q <= PeelClusterRead;
          end else begin
            head_q <= '0;
            tail_q <= member_count_t'(1);
            root_q <= '{
                vertex: start_vertex,
                owner: start_vertex,
                edge_num: root_entry.bnd_edge,
                has_edge: root_entry.touches,
                from_vertex: 1'b0
            };
            state_q <= PeelClusterStart;
          end
        end
        PeelClusterStart: begin
          state_q <= PeelBfsRead;
        end

        // Breadth-first tree over full edges
        PeelBfsRead: begin
          if (head_q == tail_q) begin
            rev_q   <= tail_q - 1'b1;
            state_q <= PeelRevRead;
          end else begin
            state_q <= PeelBfsVertex;
          end
        end
        PeelBfsVertex: begin
          bfs_vertex_q <= ord_rdata.vertex;
          state_q <= PeelBfsRequest;
        end
        PeelBfsRequest: begin
          state_q <= PeelBfsFetch;
        end
        PeelBfsFetch: begin
          if (fetch.done) begin
            edge_q  <= '0;
            state_q <= PeelBfsEdge;
          end
        end
        PeelBfsEdge: begin
          if (takes == '0) begin
            head_q  <= head_q + 1'b1;
            state_q <= PeelBfsRead;
          end else begin
            tail_q <= tail_q + 1'b1;
            edge_q <= next_edge + 1'b1;
          end
        end

        // Peel from the last vertex reached back to the root
        PeelRevRead: begin
          state_q <= PeelRevState;
        end
        PeelRevState: begin
          node_q  <= ord_rdata;
          state_q <= PeelRevLoad;
        end
        // Look up the banks of both ends and the commit test early, so that
        // the graph reads start from flops
        PeelRevLoad: begin
          own_bank_q <= bank_of[lower];
          other_bank_q <= bank_of[node_q.owner.offset];
          committed_q <= committed;
          state_q <= PeelRevParity;
        end
        PeelRevParity: begin
          if (node_parity && node_q.has_edge) begin
            state_q <= node_q.from_vertex ? PeelRevFlip : PeelEmitCheck;
          end else begin
            state_q <= PeelRevNext;
          end
        end
        PeelRevFlip: begin
          state_q <= PeelEmitCheck;
        end

        // Send the edge if its lower end is committed
        PeelEmitCheck: begin
          state_q <= committed_q ? PeelEmitOwn : PeelRevNext;
        end
        // Read the other end's entry from the register, a cycle after the own
        // entry arrives, to keep the graph RAM's read data off its read port
        PeelEmitOwn: begin
          own_entry_q  <= gvert.entry;
          other_slot_q <= gvert.entry.neighbor[node_q.edge_num[1:0]].slot;
          if (spatial) begin
            state_q <= PeelEmitRead;
          end else begin
            beat_q  <= beat;
            state_q <= PeelEmitSend;
          end
        end
        PeelEmitRead: begin
          state_q <= PeelEmitOther;
        end
        PeelEmitOther: begin
          beat_q  <= beat;
          state_q <= PeelEmitSend;
        end
        PeelEmitSend: begin
          if (corr.ready) begin
            state_q <= PeelRevNext;
          end
        end

        PeelRevNext: begin
          if (rev_q == '0) begin
            id_q <= id_q + 1'b1;
            state_q <= PeelClusterRead;
          end else begin
            rev_q   <= rev_q - 1'b1;
            state_q <= PeelRevRead;
          end
        end

        default: begin
          state_q <= PeelIdle;
        end
      endcase
    end
  end

  assign done = finish_q;

  // Order list
  always_comb begin
    ord_en = 1'b0;
    ord_we = 1'b0;
    ord_addr = head_q[MemberW-1:0];
    ord_wdata = '0;
    case (state_q)
      PeelClusterStart: begin
        ord_en = 1'b1;
        ord_we = 1'b1;
        ord_addr = '0;
        ord_wdata = root_q;
      end
      PeelBfsRead: begin
        ord_en = head_q != tail_q;
      end
      PeelBfsEdge: begin
        ord_en = takes != '0;
        ord_we = 1'b1;
        ord_addr = tail_q[MemberW-1:0];
        ord_wdata = '{
            vertex: next_other,
            owner: bfs_vertex_q,
            edge_num: next_edge,
            has_edge: 1'b1,
            from_vertex: 1'b1
        };
      end
      PeelRevRead: begin
        ord_en   = 1'b1;
        ord_addr = rev_q[MemberW-1:0];
      end
      default: ;
    endcase
  end

  assign order.en = ord_en;
  assign order.we = ord_we;
  assign order.addr = ord_addr;
  assign order.wdata = ord_wdata;
  assign ord_rdata = order.rdata;

  // Fetch each vertex taken from the queue
  assign fetch.req = state_q == PeelBfsRequest;
  assign fetch.vertex = bfs_vertex_q;

  // Vertex state: reached marks, parities
  always_comb begin
    vertex_t target;
    vert_state_t value;
    vert_state_t fields;
    target = node_q.vertex;
    value = '0;
    fields = '0;
    vstate.en = 1'b0;
    vstate.we = 1'b0;
    case (state_q)
      PeelClusterStart: begin
        vstate.en = 1'b1;
        vstate.we = 1'b1;
        target = root_q.vertex;
        value.reached = 1'b1;
        fields.reached = 1'b1;
      end
      PeelBfsEdge: begin
        vstate.en = takes != '0;
        vstate.we = 1'b1;
        target = next_other;
        value.reached = 1'b1;
        fields.reached = 1'b1;
      end
      PeelRevLoad: begin
        vstate.en = 1'b1;
      end
      PeelRevParity: begin
        vstate.en = node_parity && node_q.has_edge && node_q.from_vertex;
        target = node_q.owner;
      end
      PeelRevFlip: begin
        vstate.en = 1'b1;
        vstate.we = 1'b1;
        target = node_q.owner;
        fields.parity = 1'b1;
      end
      default: ;
    endcase
    vstate.addr  = vram_addr(target);
    vstate.wdata = {Lanes{value}};

    // Flip the parity of every lane of the row just read, of which the mask
    // writes the owner's lane alone. This keeps the lane select off the path
    // from the RAM's read data back to its write data.
    if (state_q == PeelRevFlip) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        vstate.wdata[lane].parity = !vstate.rdata[lane].parity;
      end
    end
    vstate.wmask = lane_row(target, fields);
  end

  // Cluster table reads
  assign ctab.en = state_q == PeelClusterRead && id_q != clusters;
  assign ctab.we = 1'b0;
  assign ctab.addr = cluster_t'(id_q);
  assign ctab.wdata = '0;

  // Graph entries of the edge's ends
  always_comb begin
    gvert.rd_en   = 1'b0;
    gvert.rd_bank = own_bank_q;
    gvert.rd_slot = node_q.owner.slot;
    if (state_q == PeelEmitCheck) begin
      gvert.rd_en = committed_q;
    end else if (state_q == PeelEmitRead) begin
      gvert.rd_en   = 1'b1;
      gvert.rd_bank = other_bank_q;
      gvert.rd_slot = other_slot_q;
    end
  end

  // Correction edges
  assign corr.valid = state_q == PeelEmitSend;
  assign corr.layer = beat_q.layer;
  assign corr.seam_a_valid = beat_q.seam_a_valid;
  assign corr.seam_a = beat_q.seam_a;
  assign corr.seam_b_valid = beat_q.seam_b_valid;
  assign corr.seam_b = beat_q.seam_b;
  assign corr.label = beat_q.label;
  assign corr.carry_valid = beat_q.carry_valid;
  assign corr.carry_slot = beat_q.carry_slot;

endmodule
