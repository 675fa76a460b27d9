// Graph table

module lsc_dec_graph
  import lsc_dec_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          lsc_dec_gwr_if.graph   gwr,
          lsc_dec_gword_if.graph gword,
          lsc_dec_gvert_if.graph gvert
);

  localparam int unsigned PairSlots = 2;
  localparam int unsigned NumPairs = NumSlots / PairSlots;
  localparam int unsigned PairW = $clog2(NumPairs);
  localparam int unsigned SeamRows = NumBanks * NumWords;
  localparam int unsigned SeamRowW = $clog2(SeamRows);
  localparam int unsigned SeamWordW = WordBits * SeamW;
  localparam int unsigned ElapsedW = $clog2(SwapCheckCycles + 1);

  typedef logic [PairW-1:0] pair_t;

  // Entry as stored, without VALID and FRESH, which live in flops
  typedef struct packed {
    logic [NumNeighbors-1:0]      edge_ok;
    neighbor_t [NumNeighbors-1:0] neighbor;
    label_t                       bnd_label;
    seam_t                        seam;
    logic                         bnd;
  } stored_entry_t;

  localparam int unsigned StoredW = $bits(stored_entry_t);
  localparam int unsigned PairWordW = PairSlots * StoredW;

  typedef stored_entry_t [PairSlots-1:0] pair_word_t;

  // Slot flags of each bank
  logic          [ NumSlots-1:0]                   valid_q           [NumBanks];
  logic          [ NumSlots-1:0]                   fresh_q           [NumBanks];

  // Swap state
  logic                                            active_valid_q;
  logic                                            active_bank_q;
  logic                                            pending_q;
  logic                                            pending_bank_q;
  round_t                                          pending_round_q;
  logic          [ ElapsedW-1:0]                   elapsed_q;
  logic          [ NumBanks-1:0]                   checked_q;
  round_t                                          round_ahead;
  logic                                            swap_due;
  logic                                            swap_apply;

  // Entry RAMs, one per bank
  logic                                            ram_wr_en         [NumBanks];
  pair_t                                           ram_wr_addr       [NumBanks];
  pair_word_t                                      ram_wr_data       [NumBanks];
  pair_word_t                                      ram_wr_mask       [NumBanks];
  logic                                            ram_rd_en         [NumBanks];
  pair_t                                           ram_rd_addr       [NumBanks];
  pair_word_t                                      ram_rd_data       [NumBanks];
  logic                                            host_valid_q;
  logic                                            host_bank_q;
  slot_t                                           host_slot_q;
  stored_entry_t                                   host_entry_q;
  stored_entry_t                                   entry_mask;
  stored_entry_t                                   edge_mask;

  // Swap check
  logic                                            check_bank;
  logic                                            check_rd_want;
  logic                                            check_rd_en;
  pair_t                                           check_rd_pair;
  neighbor_t     [PairSlots-1:0][NumNeighbors-1:0] check_rd_neighbor;
  logic                                            check_wr_en;
  pair_t                                           check_wr_pair;
  logic          [PairSlots-1:0][NumNeighbors-1:0] check_wr_edge_ok;
  logic                                            check_done;
  logic                                            check_finish;
  logic                                            check_port_free;
  logic          [ NumSlots-1:0]                   check_valid;
  pair_word_t                                      check_word;

  // Engine reads
  logic                                            vert_bank_q;
  logic                                            vert_half_q;
  logic                                            vert_valid_q;
  logic                                            vert_fresh_q;
  stored_entry_t                                   vert_stored;

  // Seam RAM
  logic                                            seam_wr_en;
  logic          [ SeamRowW-1:0]                   seam_wr_addr;
  logic          [SeamWordW-1:0]                   seam_wr_data;
  logic          [SeamWordW-1:0]                   seam_wr_mask;
  logic                                            seam_rd_en;
  logic          [ SeamRowW-1:0]                   seam_rd_addr;
  logic          [SeamWordW-1:0]                   seam_rd_data;
  word_t                                           word_valid_q;
  word_t                                           word_fresh_q;

  // Keep VALID and FRESH of every slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '{default: '0};
      fresh_q <= '{default: '0};
    end else if (gwr.wr_valid) begin
      valid_q[gwr.wr_bank][gwr.wr_slot] <= gwr.wr_entry.valid;
      fresh_q[gwr.wr_bank][gwr.wr_slot] <= gwr.wr_entry.fresh;
    end
  end

  // Track the active bank and the pending swap
  assign round_ahead = gword.layer_round - pending_round_q;
  assign swap_due = pending_q && check_done && elapsed_q == ElapsedW'(SwapCheckCycles);

  // Give a swap request written in the cycle of a header priority, so that
  // the request it replaces never applies
  assign swap_apply = gword.layer_start && swap_due && !round_ahead[RoundW-1] && !gwr.swap_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_valid_q <= 1'b0;
      active_bank_q <= 1'b0;
      pending_q <= 1'b0;
      pending_bank_q <= 1'b0;
      pending_round_q <= '0;
      elapsed_q <= '0;
    end else begin
      if (gwr.swap_valid) begin
        pending_q <= 1'b1;
        pending_bank_q <= gwr.swap_bank;
        pending_round_q <= gwr.swap_round;
        elapsed_q <= ElapsedW'(1);
      end else if (swap_apply) begin
        pending_q <= 1'b0;
        active_valid_q <= 1'b1;
        active_bank_q <= pending_bank_q;
      end else if (pending_q && elapsed_q != ElapsedW'(SwapCheckCycles)) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
    end
  end

  assign gword.layer_bank_valid = swap_apply || active_valid_q;
  assign gword.layer_bank = swap_apply ? pending_bank_q : active_bank_q;

  assign gwr.swap_pending = pending_q;
  assign gwr.active_valid = active_valid_q;
  assign gwr.active_bank = active_bank_q;

  for (genvar b = 0; b < NumBanks; b++) begin : g_in_use
    assign gwr.bank_in_use[b] = (active_valid_q && active_bank_q == 1'(b))
        || gword.stored_banks[b] || (pending_q && pending_bank_q == 1'(b));
  end

  // Note which banks a completed check describes. A written bank loses its
  // edges until it is checked again, because its check results are stale.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (gwr.wr_valid && gwr.wr_bank == 1'(b)) begin
          checked_q[b] <= 1'b0;
        end else if (check_finish && check_bank == 1'(b)) begin
          checked_q[b] <= 1'b1;
        end
      end
    end
  end

  // Check the bank of each swap request
  assign check_port_free = !(gvert.rd_en && gvert.rd_bank == check_bank);
  assign check_valid = valid_q[check_bank];
  assign check_word = ram_rd_data[check_bank];

  always_comb begin
    for (int h = 0; h < PairSlots; h++) begin
      for (int n = 0; n < NumNeighbors; n++) begin
        check_rd_neighbor[h][n] = check_word[h].neighbor[n];
      end
    end
  end

  lsc_dec_graph_check u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (gwr.swap_valid),
      .start_bank (gwr.swap_bank),
      .bank       (check_bank),
      .valid      (check_valid),
      .port_free  (check_port_free),
      .rd_want    (check_rd_want),
      .rd_en      (check_rd_en),
      .rd_pair    (check_rd_pair),
      .rd_neighbor(check_rd_neighbor),
      .wr_en      (check_wr_en),
      .wr_pair    (check_wr_pair),
      .wr_edge_ok (check_wr_edge_ok),
      .done       (check_done),
      .finish     (check_finish),
      .asym       (gwr.asym)
  );

  // Write an entry into the RAMs a cycle after the register unit sends it,
  // which keeps the bus decode off the RAMs' write ports. Its bank is out of
  // use, so nothing reads the entry in that cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_valid_q <= 1'b0;
    end else begin
      host_valid_q <= gwr.wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (gwr.wr_valid) begin
      host_bank_q <= gwr.wr_bank;
      host_slot_q <= gwr.wr_slot;
      host_entry_q <= '{
          edge_ok: '0,
          neighbor: gwr.wr_entry.neighbor,
          bnd_label: gwr.wr_entry.bnd_label,
          seam: gwr.wr_entry.seam,
          bnd: gwr.wr_entry.bnd
      };
    end
  end

  // Mask the entry fields and the edge fields of one slot
  always_comb begin
    entry_mask = '1;
    entry_mask.edge_ok = '0;

    edge_mask = '0;
    edge_mask.edge_ok = '1;
  end

  // Share each entry RAM among the register writes, the check and the engine.
  // A bank being checked is in use, so its writes come from the check alone.
  // The RAM enables are not gated with rst_n, whose input delay and fan-out
  // left too little time for the wrapper and the macros' setup. Every client
  // is idle from the first reset edge on, and an access in flight at that edge
  // only finishes a register write or a read that nobody takes.
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic host_write;
    logic check_write;
    logic vert_read;
    logic check_want;
    logic check_read;

    assign host_write  = host_valid_q && host_bank_q == 1'(b);
    assign check_write = check_wr_en && check_bank == 1'(b);
    assign vert_read   = gvert.rd_en && gvert.rd_bank == 1'(b);
    assign check_want  = check_rd_want && check_bank == 1'(b);
    assign check_read  = check_rd_en && check_bank == 1'(b);

    always_comb begin
      ram_wr_en[b]   = host_write || check_write;
      ram_wr_addr[b] = check_wr_pair;
      ram_wr_data[b] = '0;
      ram_wr_mask[b] = '0;
      for (int h = 0; h < PairSlots; h++) begin
        ram_wr_data[b][h].edge_ok = check_wr_edge_ok[h];
        ram_wr_mask[b][h] = edge_mask;
      end
      if (host_write) begin
        ram_wr_addr[b] = host_slot_q[SlotW-1:1];
        ram_wr_data[b] = {PairSlots{host_entry_q}};
        ram_wr_mask[b] = '0;
        ram_wr_mask[b][host_slot_q[0]] = entry_mask;
      end

      // The check reads this bank whenever it wants to and the engine does
      // not, so its wish alone can enable the read. This keeps the port test
      // off the path to the write port.
      ram_rd_en[b]   = vert_read || check_want;
      ram_rd_addr[b] = check_read ? check_rd_pair : gvert.rd_slot[SlotW-1:1];
    end

    lsc_dec_ram_1r1w #(
        .Depth(NumPairs),
        .Width(PairWordW)
    ) u_entries (
        .clk    (clk),
        .wr_en  (ram_wr_en[b]),
        .wr_addr(ram_wr_addr[b]),
        .wr_data(ram_wr_data[b]),
        .wr_mask(ram_wr_mask[b]),
        .rd_en  (ram_rd_en[b]),
        .rd_addr(ram_rd_addr[b]),
        .rd_data(ram_rd_data[b])
    );
  end

  // Answer entry reads of the engine
  always_ff @(posedge clk) begin
    if (gvert.rd_en) begin
      vert_bank_q  <= gvert.rd_bank;
      vert_half_q  <= gvert.rd_slot[0];
      vert_valid_q <= valid_q[gvert.rd_bank][gvert.rd_slot];
      vert_fresh_q <= fresh_q[gvert.rd_bank][gvert.rd_slot];
    end
  end

  assign vert_stored = ram_rd_data[vert_bank_q][vert_half_q];

  always_comb begin
    gvert.entry = '0;
    gvert.entry.valid = vert_valid_q;
    gvert.entry.fresh = vert_fresh_q;
    gvert.entry.bnd = vert_stored.bnd;
    gvert.entry.seam = vert_stored.seam;
    gvert.entry.bnd_label = vert_stored.bnd_label;
    gvert.entry.neighbor = vert_stored.neighbor;
    gvert.edge_ok = checked_q[vert_bank_q] ? vert_stored.edge_ok : '0;
  end

  // Keep the seam numbers of each 64-slot word in one RAM row
  // Its enables are not gated with rst_n either, for the same reason.
  assign seam_wr_en   = host_valid_q;
  assign seam_wr_addr = {host_bank_q, host_slot_q[SlotW-1:BitW]};
  assign seam_wr_data = {WordBits{host_entry_q.seam}};

  always_comb begin
    for (int i = 0; i < WordBits; i++) begin
      seam_wr_mask[SeamW*i+:SeamW] = {SeamW{host_slot_q[BitW-1:0] == BitW'(i)}};
    end
  end

  assign seam_rd_en   = gword.rd_en;
  assign seam_rd_addr = {gword.rd_bank, gword.rd_word};

  lsc_dec_ram_1r1w #(
      .Depth(SeamRows),
      .Width(SeamWordW)
  ) u_seams (
      .clk    (clk),
      .wr_en  (seam_wr_en),
      .wr_addr(seam_wr_addr),
      .wr_data(seam_wr_data),
      .wr_mask(seam_wr_mask),
      .rd_en  (seam_rd_en),
      .rd_addr(seam_rd_addr),
      .rd_data(seam_rd_data)
  );

  // Answer word reads of the ingest unit
  always_ff @(posedge clk) begin
    if (gword.rd_en) begin
      word_valid_q <= valid_q[gword.rd_bank][WordBits*gword.rd_word+:WordBits];
      word_fresh_q <= fresh_q[gword.rd_bank][WordBits*gword.rd_word+:WordBits];
    end
  end

  assign gword.valid = word_valid_q;
  assign gword.fresh = word_fresh_q;
  assign gword.seam  = seam_rd_data;

endmodule
