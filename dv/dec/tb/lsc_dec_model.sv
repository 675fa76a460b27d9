// Decoder reference model

package lsc_dec_model_pkg;
  import lsc_dec_pkg::*;
  import lsc_dec_tb_pkg::*;

  // One stored layer as the ingest unit forms it
  typedef struct {
    round_t              round;
    session_t            session;
    bit                  lost;
    bit                  bank_valid;
    bit                  bank;
    logic [NumWords-1:0] erased;
    logic [NumCtx-1:0]   listed;
    op_id_t [NumCtx-1:0] op;
    slot_vec_t           mask;
    slot_vec_t           detector;
    slot_vec_t           defect;
    slot_vec_t           result;
    bit                  last;
  } stored_layer_t;

  // One committed correction edge
  typedef struct {
    int unsigned offset;
    int unsigned slot;
    int unsigned number;
    int unsigned other;
  } correction_t;

  class lsc_dec_model;

    // Predicted output streams, in order
    record_t       records         [       $];
    frame_beat_t   frames          [       $];
    window_stats_t windows         [       $];
    correction_t   last_corrections[       $];

    // Predicted counters and interrupt causes (IRQ_STATUS)
    counters_t     counters;
    cause_vec_t    causes;

    // Configuration, graph banks and operation table
    dec_cfg_t      cfg;
    graph_entry_t  bank_entry      [NumBanks] [NumSlots];
    op_entry_t     op_table        [  NumOps];

    function new();
      reset();
    endfunction

    // Reset as rst_n does; graph RAM contents are kept but read as empty
    function void reset();
    endfunction

    // GRAPH_DATA2 write of one entry; returns 1 when refused (bank in use)
    function bit graph_write(bit bank, slot_t slot, graph_entry_t entry);
      return 0;
    endfunction

    // GRAPH_SWAP write; the check is taken as ended before the named round arrives
    function void graph_swap(bit bank, round_t round);
    endfunction

    // OP_DATA write of one entry
    function void op_write(op_id_t id, seam_t seam, bit opens);
    endfunction

    // CTRL write of C and B; returns 1 when refused with pslverr
    function bit ctrl_write(int unsigned commit, int unsigned buffer);
      return 0;
    endfunction

    // A mask frame as the monitor sees it
    function void mask_frame(mask_frame_t frame);
    endfunction

    // An event frame as the event input takes it
    function void event_frame(event_frame_t frame);
    endfunction

    // CTRL.FLUSH write, after any frame in progress
    function void flush();
    endfunction

    // IRQ_STATUS write of 1s
    function void clear_causes(cause_vec_t bits);
      causes &= ~bits;
    endfunction

    // Layers stored and not yet committed
    function int unsigned stored_layers();
      return 0;
    endfunction

    // Pop the next predicted record; returns 0 when none is left
    function bit next_record(output record_t record);
      if (records.size() == 0) return 0;
      record = records.pop_front();
      return 1;
    endfunction

    // Pop the next predicted frame beat; returns 0 when none is left
    function bit next_frame(output frame_beat_t beat);
      if (frames.size() == 0) return 0;
      beat = frames.pop_front();
      return 1;
    endfunction

  endclass

endpackage
