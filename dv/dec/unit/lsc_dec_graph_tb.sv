// Graph unit testbench

module lsc_dec_graph_tb;
  import lsc_dec_pkg::*;

  localparam int unsigned Seed = 1;
  localparam int unsigned CheckLimit = SwapCheckCycles;

  logic clk;
  logic rst_n;

  lsc_dec_gwr_if gwr ();
  lsc_dec_gword_if gword ();
  lsc_dec_gvert_if gvert ();

  lsc_dec_graph u_graph (
      .clk  (clk),
      .rst_n(rst_n),
      .gwr  (gwr.graph),
      .gword(gword.graph),
      .gvert(gvert.graph)
  );

  // Expected table
  graph_entry_t                    table_entry   [NumBanks][NumSlots];
  logic         [NumNeighbors-1:0] table_edge    [NumBanks][NumSlots];
  int                              asym_expected;
  int                              asym_seen;
  int                              asym_base;
  int                              errors;
  int                              stall_percent;
  logic                            stall_bank;
  logic                            read_request;
  logic                            read_bank;
  slot_t                           read_slot;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count the listings reported as not edges
  always @(posedge clk) begin
    if (rst_n && gwr.asym) begin
      asym_seen <= asym_seen + 1;
    end
  end

  // Steal entry reads at random, on the bank chosen by the test
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gvert.rd_en <= 1'b0;
    end else if (read_request) begin
      gvert.rd_en   <= 1'b1;
      gvert.rd_bank <= read_bank;
      gvert.rd_slot <= read_slot;
    end else begin
      gvert.rd_en   <= $urandom_range(99) < stall_percent;
      gvert.rd_bank <= stall_bank;
      gvert.rd_slot <= slot_t'($urandom);
    end
  end

  task automatic fail(input string text);
    errors++;
    $display("ERROR: %s", text);
  endtask

  // Build a graph of a torus with faults sprinkled in
  task automatic build_graph(input int bank, input int faults);
    for (int s = 0; s < NumSlots; s++) begin
      int row = s / 32;
      int column = s % 32;
      table_entry[bank][s] = '0;
      table_entry[bank][s].valid = 1'b1;
      table_entry[bank][s].fresh = 1'($urandom);
      table_entry[bank][s].bnd = 1'($urandom);
      table_entry[bank][s].seam = seam_t'($urandom);
      table_entry[bank][s].bnd_label = label_t'($urandom);
      table_entry[bank][s].neighbor[0] = '{
          1'b1,
          slot_t'(row * 32 + (column + 1) % 32),
          label_t'($urandom)
      };
      table_entry[bank][s].neighbor[1] = '{
          1'b1,
          slot_t'(row * 32 + (column + 31) % 32),
          label_t'($urandom)
      };
      table_entry[bank][s].neighbor[2] = '{
          1'b1,
          slot_t'(((row + 1) % 32) * 32 + column),
          label_t'($urandom)
      };
      table_entry[bank][s].neighbor[3] = '{
          1'b1,
          slot_t'(((row + 31) % 32) * 32 + column),
          label_t'($urandom)
      };
    end
    for (int f = 0; f < faults; f++) begin
      int s = $urandom_range(NumSlots - 1);
      int n = $urandom_range(NumNeighbors - 1);
      case ($urandom_range(
          4
      ))
        0: table_entry[bank][s].valid = 1'b0;
        1: table_entry[bank][s].neighbor[n].slot = slot_t'(s);
        2: table_entry[bank][s].neighbor[n].slot = slot_t'($urandom);
        3: table_entry[bank][s].neighbor[n].present = 1'b0;
        default:
        table_entry[bank][s].neighbor[n] = table_entry[bank][s].neighbor[(n+1)%NumNeighbors];
      endcase
    end
  endtask

  // Decide every listing by the rule of the graph table
  task automatic expect_edges(input int bank);
    asym_expected = 0;
    for (int u = 0; u < NumSlots; u++) begin
      for (int i = 0; i < NumNeighbors; i++) begin
        neighbor_t listing = table_entry[bank][u].neighbor[i];
        logic edge_ok = listing.present && listing.slot != slot_t'(u)
            && table_entry[bank][u].valid && table_entry[bank][listing.slot].valid;
        logic reverse = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (table_entry[bank][u].neighbor[j].present && table_entry[bank][u].neighbor[j].slot == listing.slot) begin
            edge_ok = 1'b0;
          end
        end
        for (int j = 0; j < NumNeighbors; j++) begin
          if (table_entry[bank][listing.slot].neighbor[j].present
              && table_entry[bank][listing.slot].neighbor[j].slot == slot_t'(u)) begin
            reverse = 1'b1;
          end
        end
        table_edge[bank][u][i] = edge_ok && reverse;
        // Count unused listings of entries with VALID set only
        if (table_entry[bank][u].valid && listing.present && !table_edge[bank][u][i]) begin
          asym_expected++;
        end
      end
    end
  endtask

  task automatic write_bank(input int bank);
    for (int s = 0; s < NumSlots; s++) begin
      gwr.wr_valid <= 1'b1;
      gwr.wr_bank  <= 1'(bank);
      gwr.wr_slot  <= slot_t'(s);
      gwr.wr_entry <= table_entry[bank][s];
      @(posedge clk);
      gwr.wr_valid <= 1'b0;
      @(posedge clk);
    end
  endtask

  // Start a check and time it up to the cycle it finishes
  task automatic run_check(input int bank, input round_t round, output int cycles);
    asym_base = asym_seen;
    gwr.swap_valid <= 1'b1;
    gwr.swap_bank  <= 1'(bank);
    gwr.swap_round <= round;
    @(posedge clk);
    gwr.swap_valid <= 1'b0;
    cycles = 1;
    #1;
    while (!u_graph.u_check.done) begin
      @(posedge clk);
      #1;
      cycles++;
      if (cycles > 4 * CheckLimit) begin
        fail("check did not finish");
        return;
      end
    end
    repeat (NumSlots * NumNeighbors) @(posedge clk);
  endtask

  // Read every entry back through the engine's port
  task automatic compare_entries(input int bank);
    int errors_before = errors;
    stall_percent = 0;
    @(posedge clk);
    for (int s = 0; s < NumSlots; s++) begin
      read_request <= 1'b1;
      read_bank    <= 1'(bank);
      read_slot    <= slot_t'(s);
      @(posedge clk);
      @(posedge clk);
      #1;
      if (gvert.entry != table_entry[bank][s]) begin
        fail($sformatf("entry %0d of bank %0d differs", s, bank));
      end
      if (gvert.edge_ok != table_edge[bank][s]) begin
        fail($sformatf(
             "edges of entry %0d of bank %0d: %b, expected %b",
             s,
             bank,
             gvert.edge_ok,
             table_edge[bank][s]
             ));
      end
      if (errors - errors_before > 10) begin
        break;
      end
    end
    read_request <= 1'b0;
  endtask

  // Read every word back through the ingest unit's port
  task automatic compare_words(input int bank, input logic empty);
    for (int w = 0; w < NumWords; w++) begin
      gword.rd_en   <= 1'b1;
      gword.rd_bank <= 1'(bank);
      gword.rd_word <= word_idx_t'(w);
      @(posedge clk);
      gword.rd_en <= 1'b0;
      #1;
      for (int i = 0; i < WordBits; i++) begin
        int   s = w * WordBits + i;
        logic valid = empty ? 1'b0 : table_entry[bank][s].valid;
        logic fresh = empty ? 1'b0 : table_entry[bank][s].fresh;
        if (gword.valid[i] !== valid || gword.fresh[i] !== fresh
            || gword.seam[i] !== table_entry[bank][s].seam) begin
          fail($sformatf("word %0d slot %0d of bank %0d differs", w, i, bank));
        end
      end
      @(posedge clk);
    end
  endtask

  // Offer a header and return the bank given to its layer
  task automatic header(input round_t round, output logic bank_valid, output logic bank);
    gword.layer_start <= 1'b1;
    gword.layer_round <= round;
    #1;
    bank_valid = gword.layer_bank_valid;
    bank = gword.layer_bank;
    @(posedge clk);
    gword.layer_start <= 1'b0;
  endtask

  initial begin
    int   cycles;
    logic bank_valid;
    logic bank;
    int   seed;

    // Draw the tables from the run's seed
    if (!$value$plusargs("seed=%d", seed)) seed = Seed;
    void'($urandom(seed));
    errors = 0;
    asym_seen = 0;
    stall_percent = 0;
    stall_bank = 1'b0;
    read_request = 1'b0;
    gwr.wr_valid = 1'b0;
    gwr.swap_valid = 1'b0;
    gword.rd_en = 1'b0;
    gword.layer_start = 1'b0;
    gword.stored_banks = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Check a clean torus with no stolen reads
    $display("graph: torus, no stalls");
    build_graph(1, 0);
    expect_edges(1);
    write_bank(1);
    compare_words(1, 1'b0);
    run_check(1, 16'd100, cycles);
    $display("graph: check took %0d cycles, %0d listings not edges", cycles, asym_seen - asym_base);
    if (cycles > CheckLimit) fail($sformatf("check took %0d cycles", cycles));
    if (asym_seen - asym_base != asym_expected)
      fail($sformatf("asym %0d, expected %0d", asym_seen - asym_base, asym_expected));
    compare_entries(1);

    // Apply the swap only after the check time, at the named round
    header(16'd99, bank_valid, bank);
    if (bank_valid) fail("swap applied before its round");
    header(16'd120, bank_valid, bank);
    if (!bank_valid || bank != 1'b1) fail("swap to bank 1 not applied after its round");

    // Check a faulty torus while the engine reads the other bank
    $display("graph: faulty torus, stalls on the other bank");
    build_graph(0, 300);
    expect_edges(0);
    write_bank(0);
    stall_percent = 50;
    stall_bank = 1'b1;
    run_check(0, 16'd200, cycles);
    $display("graph: check took %0d cycles, %0d listings not edges", cycles, asym_seen - asym_base);
    if (cycles > CheckLimit) fail($sformatf("check took %0d cycles", cycles));
    if (asym_seen - asym_base != asym_expected)
      fail($sformatf("asym %0d, expected %0d", asym_seen - asym_base, asym_expected));
    compare_entries(0);
    compare_words(0, 1'b0);

    // Mark the active bank and the pending one in use
    if (gwr.bank_in_use != 2'b11) fail("in-use flags after the second request");
    gword.stored_banks <= 2'b10;

    // Check a faulty graph while the engine reads the same bank
    $display("graph: faulty graph, stalls on the checked bank");
    header(16'd200, bank_valid, bank);
    if (!bank_valid || bank != 1'b0) fail("swap to bank 0 not applied at its round");
    gword.stored_banks <= 2'b00;
    @(posedge clk);
    if (gwr.bank_in_use != 2'b01) fail("in-use flags after the second swap");
    build_graph(1, 2000);
    expect_edges(1);
    write_bank(1);
    stall_percent = 30;
    stall_bank = 1'b1;
    run_check(1, 16'd300, cycles);
    $display("graph: check took %0d cycles with stalls, %0d listings not edges", cycles,
             asym_seen - asym_base);
    if (asym_seen - asym_base != asym_expected)
      fail($sformatf("asym %0d, expected %0d", asym_seen - asym_base, asym_expected));
    compare_entries(1);

    // Clear the flags in reset, keeping the RAMs
    $display("graph: reset");
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    compare_words(1, 1'b1);
    if (gwr.active_valid || gwr.swap_pending) fail("swap state kept over reset");

    // Apply a swap no sooner than the check time, and let a new request
    // replace a pending one
    $display("graph: swap timing");
    stall_percent = 0;
    gwr.swap_valid <= 1'b1;
    gwr.swap_bank  <= 1'b0;
    gwr.swap_round <= 16'd7;
    @(posedge clk);
    gwr.swap_bank  <= 1'b1;
    gwr.swap_round <= 16'd10;
    @(posedge clk);
    gwr.swap_valid <= 1'b0;
    #1;
    if (gwr.bank_in_use != 2'b10) fail("replaced swap still marks its bank");
    repeat (SwapCheckCycles - 2) @(posedge clk);
    header(16'd10, bank_valid, bank);
    if (bank_valid) fail("swap applied before the check time");
    header(16'd10, bank_valid, bank);
    if (!bank_valid || bank != 1'b1) fail("swap not applied at the check time");

    if (errors == 0) begin
      $display("PASS lsc_dec_graph_tb");
    end else begin
      $error("graph: %0d errors", errors);
      $display("FAIL lsc_dec_graph_tb");
    end
    $finish;
  end

endmodule
