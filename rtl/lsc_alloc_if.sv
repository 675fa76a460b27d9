// Commit entry allocation at grant

interface lsc_alloc_if;
  import lsc_pkg::*;

  localparam int unsigned Ports = NumCtx;

  logic [EntryW:0] free_count;
  entry_t          free_idx[Ports];
  logic            valid[Ports];
  entry_t          entry[Ports];
  op_id_t          op_id[Ports];
  patch_t          target[Ports];
  pauli_t          pauli[Ports];

  modport sched(
      input free_count,
      input free_idx,
      output valid,
      output entry,
      output op_id,
      output target,
      output pauli
  );

  modport commit(
      output free_count,
      output free_idx,
      input valid,
      input entry,
      input op_id,
      input target,
      input pauli
  );
endinterface
