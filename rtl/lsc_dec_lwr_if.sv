// Layer store writes from the ingest unit

interface lsc_dec_lwr_if;
  import lsc_dec_pkg::*;

  // Row write into the layer at the tail
  logic         row_we;
  word_idx_t    row_word;
  layer_row_t   row;

  // Push the tail layer with its metadata once its rows are written
  logic         push;
  layer_meta_t  meta;

  // Mark the newest stored layer as the last before a flush
  logic         mark_last;

  // Fill state
  layer_count_t count;
  logic         full;

  modport ingest(
      output row_we,
      output row_word,
      output row,
      output push,
      output meta,
      output mark_last,
      input count,
      input full
  );
  modport layers(
      input row_we,
      input row_word,
      input row,
      input push,
      input meta,
      input mark_last,
      output count,
      output full
  );
endinterface
