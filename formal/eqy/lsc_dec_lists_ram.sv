// Member and order list model for the boundary edge proof

module lsc_dec_lists_ram
  import lsc_dec_pkg::*;
  import lsc_dec_engine_pkg::*;
#(
    parameter int unsigned Depth = MaxMembers,
    parameter int unsigned Width = $bits(order_entry_t) + VertexW,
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

  // Edge fields of the order entry, kept apart from the rest of each word
  typedef struct packed {
    logic  has_edge;
    edge_t number;
  } bound_t;

  // Witness of one word's edge fields, compared between the two sides
  // The key is zero without an edge and the edge number plus one with it.
  typedef struct packed {
    logic [EdgeW:0] edge_key;
    logic           down;
  } witness_t;

  typedef struct packed {
    order_entry_t order;
    vertex_t      member;
  } word_t;

  word_t    write_word;
  word_t    write_mask;
  word_t    write_plain;
  bound_t   write_bound;
  bound_t   bound_mask;
  word_t    plain_all    [Depth];
  bound_t   bound_all    [Depth];
  word_t    read_plain;
  bound_t   read_bound;
  word_t    read_plain_q;
  bound_t   read_bound_q;
  word_t    read_word;
  (* keep *)witness_t read_witness;

  function automatic word_t plain_of(word_t word);
    word_t plain;
    plain = word;
    plain.order.has_edge = 1'b0;
    plain.order.edge_num = '0;
    return plain;
  endfunction

  function automatic witness_t witness_of(bound_t bound);
    witness_t witness;
    witness.edge_key = bound.has_edge ? {1'b0, bound.number} + 1'b1 : '0;
    witness.down = bound.number == EdgeDown;
    return witness;
  endfunction

  assign write_word  = word_t'(wdata);
  assign write_mask  = word_t'(wmask);
  assign write_plain = plain_of(write_word);
  assign write_bound = '{has_edge: write_word.order.has_edge, number: write_word.order.edge_num};
  assign bound_mask  = '{has_edge: write_mask.order.has_edge, number: write_mask.order.edge_num};

  // Words
  for (genvar i = 0; i < Depth; i++) begin : g_word
    word_t    plain_q;
    bound_t   bound_q;
    (* keep *) witness_t witness;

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
      read_plain = read_plain | (plain_all[i] & {$bits(word_t) {addr == AddrW'(i)}});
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
    read_word = read_plain_q;
    read_word.order.has_edge = read_bound_q.has_edge;
    read_word.order.edge_num = read_bound_q.number;
  end

  assign read_witness = witness_of(read_bound_q);
  assign rdata = Width'(read_word);

endmodule
