// Round cadence

interface lsc_cadence_if;
  import lsc_pkg::*;

  logic running;
  round_t round;
  phase_t phase;
  logic boundary;
  logic deadline;
  logic drain;
  round_t open_round;
  logic open_valid;
  bank_t open_bank;
  bank_t prev_bank;
  phase_t deadline_phase;
  logic [7:0] link_timeout;

  modport src(
      output running,
      output round,
      output phase,
      output boundary,
      output deadline,
      output drain,
      output open_round,
      output open_valid,
      output open_bank,
      output prev_bank,
      output deadline_phase,
      output link_timeout
  );

  modport dst(
      input running,
      input round,
      input phase,
      input boundary,
      input deadline,
      input drain,
      input open_round,
      input open_valid,
      input open_bank,
      input prev_bank,
      input deadline_phase,
      input link_timeout
  );
endinterface
