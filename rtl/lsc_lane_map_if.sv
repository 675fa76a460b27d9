// Parity reads of the active map

interface lsc_lane_map_if;
  import lsc_pkg::*;

  word_idx_t word[NumLanes];
  map_entry_t entry[NumLanes][WordBits];
  word_vec_t ctx_words[NumCtx];

  modport parity(output word, input entry, input ctx_words);
  modport bmap(input word, output entry, output ctx_words);
endinterface
