// Outcome table lookups

interface lsc_otab_if #(
    parameter int unsigned Ports = 1
);
  import lsc_pkg::*;

  op_id_t    id        [Ports];
  otab_row_t row       [Ports];
  logic      set_valid;
  op_id_t    set_id;

  modport client(output id, input row, output set_valid, output set_id);
  modport commit(input id, output row, input set_valid, input set_id);
endinterface
