// Whole-word graph reads and bank choice for the ingest unit

interface lsc_dec_gword_if;
  import lsc_dec_pkg::*;

  // Word read, data one cycle after rd_en
  logic                     rd_en;
  logic                     rd_bank;
  word_idx_t                rd_word;
  word_t                    valid;
  word_t                    fresh;
  seam_t     [WordBits-1:0] seam;

  // Bank of a layer, decided in the cycle its header is taken
  logic                     layer_start;
  round_t                   layer_round;
  logic                     layer_bank_valid;
  logic                     layer_bank;

  // Banks named by stored layers, for the in-use rule
  logic      [NumBanks-1:0] stored_banks;

  modport ingest(
      output rd_en,
      output rd_bank,
      output rd_word,
      input valid,
      input fresh,
      input seam,
      output layer_start,
      output layer_round,
      input layer_bank_valid,
      input layer_bank
  );
  modport graph(
      input rd_en,
      input rd_bank,
      input rd_word,
      output valid,
      output fresh,
      output seam,
      input layer_start,
      input layer_round,
      output layer_bank_valid,
      output layer_bank,
      input stored_banks
  );
  modport layers(output stored_banks);
endinterface
