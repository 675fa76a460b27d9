// Written readout beats and erasures

interface lsc_beat_if;
  import lsc_pkg::*;

  logic      valid       [NumLanes];
  word_idx_t word        [NumLanes];
  word_t     bits        [NumLanes];
  round_t    round;
  logic      erase_valid;
  round_t    erase_round;
  word_vec_t erase_words;

  modport src(
      output valid,
      output word,
      output bits,
      output round,
      output erase_valid,
      output erase_round,
      output erase_words
  );

  modport dst(
      input valid,
      input word,
      input bits,
      input round,
      input erase_valid,
      input erase_round,
      input erase_words
  );
endinterface
