// Decoding engine definitions

package lsc_dec_engine_pkg;
  import lsc_dec_pkg::*;

  // Window vertices and capacity
  localparam int unsigned OffsetW = $clog2(MaxWindow);
  localparam int unsigned VertexW = OffsetW + SlotW;
  localparam int unsigned ClusterW = $clog2(MaxDefects);
  localparam int unsigned ClusterCountW = ClusterW + 1;
  localparam int unsigned MemberW = $clog2(MaxMembers);
  localparam int unsigned MemberCountW = MemberW + 1;
  localparam int unsigned StepW = $clog2(MaxSteps + 1);
  localparam int unsigned RankW = $clog2(ClusterW + 1);
  localparam int unsigned GrownW = 2;

  // Vertex state RAM, eight vertices a row
  localparam int unsigned LaneW = 3;
  localparam int unsigned Lanes = 2 ** LaneW;
  localparam int unsigned VramDepth = (MaxWindow * NumSlots) / Lanes;
  localparam int unsigned VramAddrW = VertexW - LaneW;

  // Edge numbers
  localparam edge_t EdgeDown = 3'd4;
  localparam edge_t EdgeUp = 3'd5;
  localparam edge_t EdgeBoundary = 3'd6;

  typedef logic [OffsetW-1:0] offset_t;
  typedef logic [ClusterW-1:0] cluster_t;
  typedef logic [ClusterCountW-1:0] cluster_count_t;
  typedef logic [MemberW-1:0] member_t;
  typedef logic [MemberCountW-1:0] member_count_t;
  typedef logic [StepW-1:0] step_count_t;
  typedef logic [GrownW-1:0] grown_t;
  typedef logic [VramAddrW-1:0] vram_addr_t;
  typedef logic [LaneW-1:0] lane_t;

  localparam grown_t GrownFull = 2'd2;

  // Vertex index 1024 * offset + slot
  typedef struct packed {
    offset_t offset;
    slot_t   slot;
  } vertex_t;

  typedef struct packed {
    logic     member;
    grown_t   grown;
    cluster_t cluster;
    logic     reached;
    logic     parity;
  } vert_state_t;

  typedef vert_state_t [Lanes-1:0] vram_row_t;

  // Union-find node, fields other than parent valid at a root
  typedef struct packed {
    cluster_t         parent;
    logic [RankW-1:0] rank;
    logic             parity;
    logic             touches;
    vertex_t          min_member;
    logic             bnd_valid;
    vertex_t          bnd_member;
    edge_t            bnd_edge;
  } cluster_entry_t;

  // Spanning tree vertex with its parent edge, owned by vertex owner
  typedef struct packed {
    vertex_t vertex;
    vertex_t owner;
    edge_t   edge_num;
    logic    has_edge;
    logic    from_vertex;
  } order_entry_t;

  // One edge of a fetched vertex
  typedef struct packed {
    logic        exists;
    logic        zero_weight;
    logic        to_vertex;
    vertex_t     other;
    vert_state_t other_state;
  } edge_desc_t;

  // Spanning forest and peeling steps, also seen by the checker
  typedef enum logic [4:0] {
    PeelIdle,
    PeelClusterRead,
    PeelClusterCheck,
    PeelBfsRead,
    PeelBfsVertex,
    PeelBfsRequest,
    PeelBfsFetch,
    PeelBfsEdge,
    PeelRevRead,
    PeelRevState,
    PeelRevLoad,
    PeelRevParity,
    PeelRevFlip,
    PeelEmitCheck,
    PeelEmitOwn,
    PeelEmitOther,
    PeelEmitSend,
    PeelRevNext,
    PeelClusterStart,
    PeelEmitRead
  } peel_state_e;

  // Full test, from the growth of both ends
  function automatic logic edge_full(logic exists, logic zero_weight, logic to_vertex,
                                     grown_t other, grown_t own);
    logic [GrownW:0] sum;
    sum = {1'b0, own} + {1'b0, to_vertex ? other : grown_t'(0)};
    return exists && (zero_weight || sum >= {1'b0, GrownFull});
  endfunction

  // Rank of a boundary edge in the choice of a cluster's root edge, where the
  // boundary edge goes before the time edge up in the top layer
  function automatic edge_t boundary_rank(edge_t number, logic top);
    return (top && number == EdgeUp) ? edge_t'(NumEdges) : number;
  endfunction

  function automatic vram_addr_t vram_addr(vertex_t vertex);
    return vram_addr_t'(vertex >> LaneW);
  endfunction

  function automatic lane_t vram_lane(vertex_t vertex);
    return lane_t'(vertex & vertex_t'(Lanes - 1));
  endfunction

  // Place fields in the lane of one vertex
  function automatic vram_row_t lane_row(vertex_t vertex, vert_state_t fields);
    vram_row_t row;
    row = '0;
    row[vram_lane(vertex)] = fields;
    return row;
  endfunction

endpackage
