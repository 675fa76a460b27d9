// Commit entry allocation at grant

interface lsc_alloc_if;
  import lsc_pkg::*;

  localparam int unsigned Ports = NumCtx;

  logic   [EntryW:0] free_count;
  entry_t            free_idx           [Ports];
  logic              valid              [Ports];
  entry_t            entry              [Ports];
  op_id_t            op_id              [Ports];
  patch_t            target             [Ports];
  pauli_t            pauli              [Ports];

  // Operations retired without running, committed unreliable with outcome 0
  logic              retire_valid;
  op_id_t            retire_op_id;
  logic              retire_entry_valid;
  entry_t            retire_entry;
  logic              retire_ready;

  modport sched(
      input free_count,
      input free_idx,
      output valid,
      output entry,
      output op_id,
      output target,
      output pauli,
      output retire_valid,
      output retire_op_id,
      output retire_entry_valid,
      output retire_entry,
      input retire_ready
  );

  modport commit(
      output free_count,
      output free_idx,
      input valid,
      input entry,
      input op_id,
      input target,
      input pauli,
      input retire_valid,
      input retire_op_id,
      input retire_entry_valid,
      input retire_entry,
      output retire_ready
  );
endinterface
