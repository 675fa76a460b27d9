// Layer store reads and release

interface lsc_dec_lrd_if;
  import lsc_dec_pkg::*;

  // Row read of a stored layer, data one cycle after rd_en
  logic                           rd_en;
  layer_t                         rd_layer;
  word_idx_t                      rd_word;
  layer_row_t                     row;

  // Metadata of a stored layer, combinational
  layer_t                         meta_layer;
  layer_meta_t                    meta;

  // Flush marks of every ring position, bit i for ring index i
  logic         [StoreLayers-1:0] last_flags;

  // Ring position and release of committed layers
  layer_t                         head;
  layer_count_t                   count;
  logic                           release_valid;
  win_count_t                     release_count;

  modport client(
      output rd_en,
      output rd_layer,
      output rd_word,
      input row,
      output meta_layer,
      input meta,
      input last_flags,
      input head,
      input count,
      output release_valid,
      output release_count
  );
  modport layers(
      input rd_en,
      input rd_layer,
      input rd_word,
      output row,
      input meta_layer,
      output meta,
      output last_flags,
      output head,
      output count,
      input release_valid,
      input release_count
  );
endinterface
