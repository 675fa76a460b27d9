// Operation table lookups

interface lsc_dec_optab_if #(
    parameter int unsigned Ports = 1
);
  import lsc_dec_pkg::*;

  op_id_t    id   [Ports];
  op_entry_t entry[Ports];

  modport client(output id, input entry);
  modport table_side(input id, output entry);
endinterface
