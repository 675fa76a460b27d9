// Commit broadcast and its frame update

interface lsc_commit_if;
  import lsc_pkg::*;

  logic       valid;
  commit_t    data;
  logic       upd_valid;
  frame_upd_t upd;

  // The commit of this cycle, which takes effect at the edge that ends it (the
  // commit edge), a cycle ahead of valid and data. Driven combinationally, for
  // the outcome log.
  logic       log_valid;
  commit_t    log_data;

  modport src(
      output valid,
      output data,
      output upd_valid,
      output upd,
      output log_valid,
      output log_data
  );
  modport dst(input valid, input data, input upd_valid, input upd, input log_valid, input log_data);
endinterface
