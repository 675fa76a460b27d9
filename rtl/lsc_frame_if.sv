// Pauli frame state and its non-commit inputs

interface lsc_frame_if;
  import lsc_pkg::*;

  logic       [NumPatches-1:0] fx;
  logic       [NumPatches-1:0] fz;
  xform_t                      xform      [NumPatches];
  logic                        cond_valid;
  frame_upd_t                  cond_upd;
  logic                        s_valid;
  patch_t                      s_patch;
  logic       [NumPatches-1:0] h_start;

  modport frame(
      output fx,
      output fz,
      output xform,
      input cond_valid,
      input cond_upd,
      input s_valid,
      input s_patch,
      input h_start
  );

  modport ffwd(input xform, output cond_valid, output cond_upd, output s_valid, output s_patch);

  modport sched(output h_start);

  modport reader(input fx, input fz, input xform);
endinterface
