// Window start and end between the commit unit and the engine

interface lsc_dec_win_if;
  import lsc_dec_pkg::*;

  // Window to decode: layers base to base + layers - 1 of the ring
  logic                      start;
  layer_t                    base;
  win_count_t                layers;
  win_count_t                commit_layers;
  logic       [NumSlots-1:0] carry;

  // Engine result
  logic                      grow_done;
  logic                      done;
  logic                      overflow;

  modport commit(
      output start,
      output base,
      output layers,
      output commit_layers,
      output carry,
      input grow_done,
      input done,
      input overflow
  );
  modport engine(
      input start,
      input base,
      input layers,
      input commit_layers,
      input carry,
      output grow_done,
      output done,
      output overflow
  );
endinterface
