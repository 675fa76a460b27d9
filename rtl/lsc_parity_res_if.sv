// Parity results by commit entry, and context release

interface lsc_parity_res_if;
  import lsc_pkg::*;

  logic par_valid[NumCtx];
  entry_t par_entry[NumCtx];
  logic par_value[NumCtx];
  logic par_erased[NumCtx];
  round_t par_round[NumCtx];
  logic era_valid[NumCtx];
  entry_t era_entry[NumCtx];
  logic end_valid[NumCtx];
  entry_t end_entry[NumCtx];
  logic [NumCtx-1:0] ctx_done;

  modport parity(
      output par_valid,
      output par_entry,
      output par_value,
      output par_erased,
      output par_round,
      output era_valid,
      output era_entry,
      output end_valid,
      output end_entry,
      output ctx_done
  );

  modport commit(
      input par_valid,
      input par_entry,
      input par_value,
      input par_erased,
      input par_round,
      input era_valid,
      input era_entry,
      input end_valid,
      input end_entry
  );

  modport sched(input ctx_done);
endinterface
