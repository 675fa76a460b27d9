// Commit broadcast and its frame update

interface lsc_commit_if;
  import lsc_pkg::*;

  logic       valid;
  commit_t    data;
  logic       upd_valid;
  frame_upd_t upd;

  modport src(output valid, output data, output upd_valid, output upd);
  modport dst(input valid, input data, input upd_valid, input upd);
endinterface
