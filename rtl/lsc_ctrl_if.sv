// Register file to scheduler

interface lsc_ctrl_if;
  import lsc_pkg::*;

  logic                  run_set;
  logic                  sync_en;
  session_t              session;
  round_t                start_round;
  phase_t                deadline;
  logic       [     7:0] link_timeout;
  timeout_t              record_timeout;
  logic                  clear_owed;
  patch_cfg_t            patch          [NumPatches];
  logic                  push_valid;
  instr_t                push_instr;
  logic                  push_ok;
  refuse_e               push_reason;
  logic                  running;
  round_t                round;
  phase_t                phase;
  logic       [QueueW:0] queue_level;
  logic       [ CondW:0] cond_level;
  session_t              session_active;

  modport regs(
      output run_set,
      output sync_en,
      output session,
      output start_round,
      output deadline,
      output link_timeout,
      output record_timeout,
      output clear_owed,
      output patch,
      output push_valid,
      output push_instr,
      input push_ok,
      input push_reason,
      input running,
      input round,
      input phase,
      input queue_level,
      input cond_level,
      input session_active
  );

  modport sched(
      input run_set,
      input sync_en,
      input session,
      input start_round,
      input deadline,
      input link_timeout,
      input patch,
      input push_valid,
      input push_instr,
      output push_ok,
      output push_reason,
      output running,
      output round,
      output phase,
      output queue_level,
      output cond_level,
      output session_active
  );
endinterface
