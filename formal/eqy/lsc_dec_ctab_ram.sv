// Cluster table model for the boundary edge proof

module lsc_dec_ctab_ram
  import lsc_dec_pkg::*;
  import lsc_dec_engine_pkg::*;
#(
    parameter int unsigned Depth = MaxDefects,
    parameter int unsigned Width = $bits(cluster_entry_t),
    parameter int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    input  logic [Width-1:0] wmask,
    output logic [Width-1:0] rdata
);

  // Boundary fields, kept apart from the rest of each entry
  typedef struct packed {
    logic  touches;
    logic  valid;
    edge_t number;
  } bound_t;

  // Witness of one entry's boundary fields, compared between the two sides
  typedef struct packed {
    logic [EdgeW:0] valid_key;
    logic [EdgeW:0] touch_key;
    logic           down;
    logic           stray;
  } witness_t;

  cluster_entry_t write_entry;
  cluster_entry_t write_mask;
  cluster_entry_t write_plain;
  bound_t         write_bound;
  bound_t         bound_mask;
  cluster_entry_t plain_all    [Depth];
  bound_t         bound_all    [Depth];
  cluster_entry_t read_plain;
  bound_t         read_bound;
  cluster_entry_t read_plain_q;
  bound_t         read_bound_q;
  cluster_entry_t read_entry;
  (* keep *)witness_t       read_witness;

  // Strip the boundary fields from a word
  function automatic cluster_entry_t plain_of(cluster_entry_t entry);
    cluster_entry_t plain;
    plain = entry;
    plain.touches = 1'b0;
    plain.bnd_valid = 1'b0;
    plain.bnd_edge = '0;
    return plain;
  endfunction

  // Encode the fields that must agree on both sides
  // A key is zero while its flag is clear and the edge number plus one while
  // it is set, so equal keys mean equal flags and, under the flag, equal
  // numbers. The stray flag marks a touching entry without a boundary edge.
  // The gate side ties it to zero, so the induction carries the fact that the
  // unchanged RTL never holds one.
  function automatic witness_t witness_of(bound_t bound);
    witness_t witness;
    witness.valid_key = bound.valid ? {1'b0, bound.number} + 1'b1 : '0;
    witness.touch_key = bound.touches ? {1'b0, bound.number} + 1'b1 : '0;
    witness.down = bound.number == EdgeDown;
`ifdef MUTANT_SIDE
    witness.stray = 1'b0;
`else
    witness.stray = bound.touches && !bound.valid;
`endif
    return witness;
  endfunction

  assign write_entry = cluster_entry_t'(wdata);
  assign write_mask = cluster_entry_t'(wmask);
  assign write_plain = plain_of(write_entry);
  assign write_bound = '{
          touches: write_entry.touches,
          valid: write_entry.bnd_valid,
          number: write_entry.bnd_edge
      };
  assign bound_mask = '{
          touches: write_mask.touches,
          valid: write_mask.bnd_valid,
          number: write_mask.bnd_edge
      };

  // Entries
  for (genvar i = 0; i < Depth; i++) begin : g_entry
    cluster_entry_t plain_q;
    bound_t         bound_q;
    (* keep *)witness_t       witness;

    always_ff @(posedge clk) begin
      if (en && we && addr == AddrW'(i)) begin
        plain_q <= (plain_q & ~write_mask) | (write_plain & write_mask);
        bound_q <= (bound_q & ~bound_mask) | (write_bound & bound_mask);
      end
    end

    assign witness = witness_of(bound_q);
    assign plain_all[i] = plain_q;
    assign bound_all[i] = bound_q;
  end

  // Select the addressed word with an AND-OR tree
  // An indexed read becomes a shifter as wide as the whole array at every
  // stage, which the solver has to encode in full.
  always_comb begin
    read_plain = '0;
    read_bound = '0;
    for (int i = 0; i < Depth; i++) begin
      read_plain = read_plain | (plain_all[i] & {$bits(cluster_entry_t) {addr == AddrW'(i)}});
      read_bound = read_bound | (bound_all[i] & {$bits(bound_t) {addr == AddrW'(i)}});
    end
  end

  // Read one cycle after the address and hold the word through a write
  always_ff @(posedge clk) begin
    if (en && !we) begin
      read_plain_q <= read_plain;
      read_bound_q <= read_bound;
    end
  end

  always_comb begin
    read_entry = read_plain_q;
    read_entry.touches = read_bound_q.touches;
    read_entry.bnd_valid = read_bound_q.valid;
    read_entry.bnd_edge = read_bound_q.number;
  end

  assign read_witness = witness_of(read_bound_q);
  assign rdata = Width'(read_entry);

endmodule
