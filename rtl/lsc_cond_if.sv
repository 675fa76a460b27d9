// Conditional push, arming and patch release

interface lsc_cond_if;
  import lsc_pkg::*;

  logic                       push_valid;
  instr_t                     push_instr;
  logic                       push_ok;
  refuse_e                    push_reason;
  logic                       push_accept;
  cond_idx_t                  push_idx;
  logic      [NumPatches-1:0] arm_valid;
  cond_idx_t                  arm_idx       [NumPatches];
  logic      [NumPatches-1:0] release_patch;
  logic      [       CondW:0] level;

  modport sched(
      output push_valid,
      output push_instr,
      input push_ok,
      input push_reason,
      output push_accept,
      input push_idx,
      output arm_valid,
      output arm_idx,
      input release_patch,
      input level
  );

  modport ffwd(
      input push_valid,
      input push_instr,
      output push_ok,
      output push_reason,
      input push_accept,
      output push_idx,
      input arm_valid,
      input arm_idx,
      output release_patch,
      output level
  );
endinterface
