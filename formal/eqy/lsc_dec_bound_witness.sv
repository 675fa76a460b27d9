// Boundary edge witnesses inside the growth and peeling units

module lsc_dec_grow_witness
  import lsc_dec_pkg::*;
  import lsc_dec_engine_pkg::*;
(
    input cluster_entry_t entry_a_q,
    input cluster_entry_t entry_b_q,
    input cluster_entry_t child_q
);

  typedef struct packed {
    logic [EdgeW:0] valid_key;
    logic [EdgeW:0] touch_key;
    logic           down;
    logic           stray;
  } witness_t;

  (* keep *)witness_t entry_a_witness;
  (* keep *)witness_t entry_b_witness;
  (* keep *)witness_t child_witness;

  // Same encoding as the cluster table model
  function automatic witness_t witness_of(cluster_entry_t entry);
    witness_t witness;
    witness.valid_key = entry.bnd_valid ? {1'b0, entry.bnd_edge} + 1'b1 : '0;
    witness.touch_key = entry.touches ? {1'b0, entry.bnd_edge} + 1'b1 : '0;
    witness.down = entry.bnd_edge == EdgeDown;
`ifdef MUTANT_SIDE
    witness.stray = 1'b0;
`else
    witness.stray = entry.touches && !entry.bnd_valid;
`endif
    return witness;
  endfunction

  assign entry_a_witness = witness_of(entry_a_q);
  assign entry_b_witness = witness_of(entry_b_q);
  assign child_witness   = witness_of(child_q);

endmodule

module lsc_dec_peel_witness
  import lsc_dec_pkg::*;
  import lsc_dec_engine_pkg::*;
(
    input peel_state_e  state_q,
    input order_entry_t root_q,
    input order_entry_t node_q
);

  typedef struct packed {
    logic [EdgeW:0] edge_key;
    logic           down;
  } witness_t;

  (* keep *) witness_t root_witness;
  (* keep *) witness_t node_witness;
  (* keep *) logic emit_stray;

  function automatic witness_t witness_of(order_entry_t entry);
    witness_t witness;
    witness.edge_key = entry.has_edge ? {1'b0, entry.edge_num} + 1'b1 : '0;
    witness.down = entry.edge_num == EdgeDown;
    return witness;
  endfunction

  assign root_witness = witness_of(root_q);
  assign node_witness = witness_of(node_q);

  // Only a node with an edge goes past its parity test. The gate side ties
  // the flag to zero, as for the stray entries of the cluster table.
`ifdef MUTANT_SIDE
  assign emit_stray = 1'b0;
`else
  assign emit_stray = !node_q.has_edge && state_q inside {
      PeelRevFlip, PeelEmitCheck, PeelEmitOwn, PeelEmitRead, PeelEmitOther
  };
`endif

endmodule

bind lsc_dec_grow lsc_dec_grow_witness u_witness (
    .entry_a_q(entry_a_q),
    .entry_b_q(entry_b_q),
    .child_q  (child_q)
);

bind lsc_dec_peel lsc_dec_peel_witness u_witness (
    .state_q(state_q),
    .root_q (root_q),
    .node_q (node_q)
);
