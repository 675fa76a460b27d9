// Mask builder reads of the active map and swap gating

interface lsc_mask_map_if;
  import lsc_pkg::*;

  logic                   beat_req;
  logic      [       3:0] beat_idx;
  logic      [NumCtx-1:0] ctx_active;
  logic      [      63:0] beat_bits;
  logic                   frame_busy;
  logic      [NumCtx-1:0] ctx_busy;
  logic                   swapped;
  word_vec_t              ctx_words  [NumCtx];

  modport sched(
      output beat_req,
      output beat_idx,
      output ctx_active,
      input beat_bits,
      output frame_busy,
      output ctx_busy,
      input swapped,
      input ctx_words
  );

  modport bmap(
      input beat_req,
      input beat_idx,
      input ctx_active,
      output beat_bits,
      input frame_busy,
      input ctx_busy,
      output swapped,
      output ctx_words
  );
endinterface
