// Vertex edge fetch

module lsc_dec_fetch
  import lsc_dec_pkg::*;
  import lsc_dec_engine_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input layer_t                                       base,
    input win_count_t                                   layers,
    input logic       [MaxWindow-1:0]                   bank_of,
    input logic       [MaxWindow-1:0][ErasureWords-1:0] erased_of,

    lsc_dec_fetch_if.unit    fetch,
    lsc_dec_lrd_if.client    rows,
    lsc_dec_gvert_if.engine  gvert,
    lsc_dec_vstate_if.client vstate
);

  // Other ends read after the entry: four neighbors, below, above
  localparam int unsigned Ends = NumNeighbors + 2;
  localparam int unsigned EndW = $clog2(Ends + 1);
  localparam int unsigned EndBelow = NumNeighbors;
  localparam int unsigned EndAbove = NumNeighbors + 1;

  typedef logic [EndW-1:0] end_idx_t;

  typedef enum logic [1:0] {
    StIdle,
    StEntry,
    StRead
  } state_e;

  state_e                         state_q;
  vertex_t                        vertex_q;
  logic                           bank_q;
  neighbor_t   [NumNeighbors-1:0] neighbor_q;
  logic                           valid_q;
  logic                           bnd_q;
  logic        [NumNeighbors-1:0] edge_ok_q;
  vert_state_t                    own_q;
  end_idx_t                       issue_q;
  logic                           capture_q;
  end_idx_t                       capture_idx_q;
  vertex_t                        capture_vertex_q;
  logic        [        Ends-1:0] detector_q;
  logic                           mask_below_q;
  vert_state_t [        Ends-1:0] end_state_q;
  vertex_t                        end_vertex;
  end_idx_t                       end_idx;
  logic                           issue;
  vert_state_t                    captured_state;
  offset_t                        below;
  offset_t                        above;
  logic        [ErasureWordW-1:0] own_erasure_word;

  assign below = vertex_q.offset - 1'b1;
  assign above = vertex_q.offset + 1'b1;
  assign own_erasure_word = vertex_q.slot[SlotW-1:ErasureBitW];

  // Read below and above first, as they need no graph entry
  always_comb begin
    end_idx = issue_q - end_idx_t'(2);
    if (issue_q == end_idx_t'(0)) begin
      end_idx = end_idx_t'(EndBelow);
    end else if (issue_q == end_idx_t'(1)) begin
      end_idx = end_idx_t'(EndAbove);
    end
    end_vertex = vertex_q;
    if (end_idx == end_idx_t'(EndBelow)) begin
      end_vertex.offset = below;
    end else if (end_idx == end_idx_t'(EndAbove)) begin
      end_vertex.offset = above;
    end else begin
      end_vertex.slot = neighbor_q[end_idx[1:0]].slot;
    end
  end

  assign issue = state_q == StEntry || (state_q == StRead && issue_q < end_idx_t'(Ends));

  // Sequence the reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= StIdle;
      issue_q   <= '0;
      capture_q <= 1'b0;
    end else begin
      capture_q <= issue;
      case (state_q)
        StIdle: begin
          issue_q <= '0;
          if (fetch.req) begin
            state_q <= StEntry;
          end
        end
        StEntry: begin
          issue_q <= issue_q + 1'b1;
          state_q <= StRead;
        end
        StRead: begin
          if (issue) begin
            issue_q <= issue_q + 1'b1;
          end else begin
            state_q <= StIdle;
          end
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  // Capture the entry, own state and other ends
  always_ff @(posedge clk) begin
    if (state_q == StIdle && fetch.req) begin
      vertex_q <= fetch.vertex;
      bank_q   <= bank_of[fetch.vertex.offset];
    end
    if (state_q == StEntry) begin
      own_q <= vstate.rdata[vram_lane(vertex_q)];
    end
    if (state_q == StRead && issue_q == end_idx_t'(1)) begin
      neighbor_q <= gvert.entry.neighbor;
      valid_q <= gvert.entry.valid;
      bnd_q <= gvert.entry.bnd;
      edge_ok_q <= gvert.edge_ok;
    end
    if (issue) begin
      capture_idx_q <= end_idx;
      capture_vertex_q <= end_vertex;
    end
    if (capture_q) begin
      detector_q[capture_idx_q]  <= rows.row.detector[capture_vertex_q.slot[BitW-1:0]];
      end_state_q[capture_idx_q] <= captured_state;
      if (capture_idx_q == end_idx_t'(EndBelow)) begin
        mask_below_q <= rows.row.mask[capture_vertex_q.slot[BitW-1:0]];
      end
    end
  end

  assign captured_state = vstate.rdata[vram_lane(capture_vertex_q)];

  // Graph entry read
  // Read the entry from flops a cycle after the request, which keeps the
  // requester's logic off the graph RAM's ports. It still arrives before the
  // first neighbor read, since below and above go first.
  assign gvert.rd_en = state_q == StEntry;
  assign gvert.rd_bank = bank_q;
  assign gvert.rd_slot = vertex_q.slot;

  // Row reads of the other ends' layers
  assign rows.rd_en = issue;
  assign rows.rd_layer = base + layer_t'(end_vertex.offset);
  assign rows.rd_word = end_vertex.slot[SlotW-1:BitW];
  assign rows.meta_layer = '0;
  assign rows.release_valid = 1'b0;
  assign rows.release_count = '0;

  // Vertex state reads, own first
  assign vstate.en = (state_q == StIdle && fetch.req) || issue;
  assign vstate.we = 1'b0;
  assign vstate.addr = issue ? vram_addr(end_vertex) : vram_addr(fetch.vertex);
  assign vstate.wdata = '0;
  assign vstate.wmask = '0;

  // Edge descriptions
  always_comb begin
    for (int unsigned k = 0; k < NumNeighbors; k++) begin
      fetch.edges[k].exists = valid_q && neighbor_q[k].present && edge_ok_q[k];
      fetch.edges[k].zero_weight = 1'b0;
      fetch.edges[k].to_vertex = detector_q[k];
      fetch.edges[k].other = '{offset: vertex_q.offset, slot: neighbor_q[k].slot};
    end

    fetch.edges[EdgeDown].exists = vertex_q.offset != '0 && mask_below_q;
    fetch.edges[EdgeDown].zero_weight = erased_of[below][own_erasure_word];
    fetch.edges[EdgeDown].to_vertex = detector_q[EndBelow];
    fetch.edges[EdgeDown].other = '{offset: below, slot: vertex_q.slot};

    fetch.edges[EdgeUp].exists = 1'b1;
    fetch.edges[EdgeUp].zero_weight = erased_of[vertex_q.offset][own_erasure_word];
    fetch.edges[EdgeUp].to_vertex =
        win_count_t'(vertex_q.offset) + 1'b1 < layers && detector_q[EndAbove];
    fetch.edges[EdgeUp].other = '{offset: above, slot: vertex_q.slot};

    fetch.edges[EdgeBoundary].exists = bnd_q;
    fetch.edges[EdgeBoundary].zero_weight = 1'b0;
    fetch.edges[EdgeBoundary].to_vertex = 1'b0;
    fetch.edges[EdgeBoundary].other = vertex_q;

    for (int unsigned k = 0; k < Ends; k++) begin
      fetch.edges[k].other_state = fetch.edges[k].to_vertex ? end_state_q[k] : '0;
    end
    fetch.edges[EdgeBoundary].other_state = '0;
  end

  // Results settle in the cycle after done, when the client first reads them
  assign fetch.done  = state_q == StRead && !issue;
  assign fetch.state = own_q;

endmodule
