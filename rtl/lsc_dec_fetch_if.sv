// Edges of one vertex, fetched for growth and the spanning forest

interface lsc_dec_fetch_if;
  import lsc_dec_pkg::*;
  import lsc_dec_engine_pkg::*;

  // Results valid from done until the next request
  logic                       req;
  vertex_t                    vertex;
  logic                       done;
  vert_state_t                state;
  edge_desc_t  [NumEdges-1:0] edges;

  modport unit(input req, input vertex, output done, output state, output edges);
  modport client(output req, output vertex, input done, input state, input edges);
endinterface
