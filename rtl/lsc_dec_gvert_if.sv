// Per-slot graph reads for the decoding engine

interface lsc_dec_gvert_if;
  import lsc_dec_pkg::*;

  // Entry read, data one cycle after rd_en
  logic                            rd_en;
  logic                            rd_bank;
  slot_t                           rd_slot;
  graph_entry_t                    entry;
  logic         [NumNeighbors-1:0] edge_ok;

  modport engine(output rd_en, output rd_bank, output rd_slot, input entry, input edge_ok);
  modport graph(input rd_en, input rd_bank, input rd_slot, output entry, output edge_ok);
endinterface
