// Per-round context plan

interface lsc_plan_if;
  import lsc_pkg::*;

  logic      valid;
  round_t    round;
  ctx_plan_t ctx[NumCtx];

  modport src(output valid, output round, output ctx);
  modport dst(input valid, input round, input ctx);
endinterface
