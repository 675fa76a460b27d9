// Counted events for the register unit

interface lsc_dec_event_if;
  import lsc_dec_pkg::*;

  logic                        layer_stored;
  logic                        mask_drop;
  logic                        no_mask;
  logic                        malformed;
  logic                        flush;
  logic                        window_done;
  logic                        overflow;
  logic                        no_seam;
  logic         [CounterW-1:0] decode_cycles;
  logic                        window_busy;
  logic                        flush_pending;
  layer_count_t                stored_layers;

  modport ingest(
      output layer_stored,
      output mask_drop,
      output no_mask,
      output malformed,
      output flush
  );
  modport commit(
      output window_done,
      output overflow,
      output no_seam,
      output decode_cycles,
      output window_busy,
      output flush_pending
  );
  modport layers(output stored_layers);
  modport regs(
      input stored_layers,
      input layer_stored,
      input mask_drop,
      input no_mask,
      input malformed,
      input flush,
      input window_done,
      input overflow,
      input no_seam,
      input decode_cycles,
      input window_busy,
      input flush_pending
  );
endinterface
