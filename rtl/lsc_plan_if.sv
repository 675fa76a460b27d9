// Per-round context plan

interface lsc_plan_if;
  import lsc_pkg::*;

  logic      valid;
  round_t    round;
  ctx_plan_t ctx   [NumCtx];
  ctx_link_t xlink [NumCtx];

  modport src(output valid, output round, output ctx, output xlink);
  modport dst(input valid, input round, input ctx, input xlink);
endinterface
