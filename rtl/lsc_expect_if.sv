// Expected readout words of a round

interface lsc_expect_if;
  import lsc_pkg::*;

  logic      valid;
  round_t    round;
  word_vec_t words;
  logic      skipped;

  modport src(output valid, output round, output words, output skipped);
  modport dst(input valid, input round, input words, input skipped);
endinterface
