// Error events and counter increments

interface lsc_event_if;
  import lsc_pkg::*;

  logic                     sched_late;
  logic                     sched_skip;
  logic                     sync_error;
  logic      [         2:0] dup_drops;
  logic      [         2:0] tag_drops;
  logic      [         2:0] late_beats;
  logic                     lost_round;
  logic                     decoder_error;
  logic                     record_timeout;
  logic      [NumLinks-1:0] link_error;
  logic      [NumLinks-1:0] sched_link_error;
  link_err_t                parity_link_errors;

  modport sched(output sched_late, output sched_skip, output sync_error, output sched_link_error);
  modport ingest(output dup_drops, output tag_drops, output late_beats, output lost_round);
  modport commit(output decoder_error, output record_timeout);
  modport link(output link_error);
  modport parity(output parity_link_errors);
  modport regs(
      input sched_late,
      input sched_skip,
      input sync_error,
      input dup_drops,
      input tag_drops,
      input late_beats,
      input lost_round,
      input decoder_error,
      input record_timeout,
      input link_error,
      input sched_link_error,
      input parity_link_errors
  );
endinterface
