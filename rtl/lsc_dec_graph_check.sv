// Graph swap check

module lsc_dec_graph_check
  import lsc_dec_pkg::*;
#(
    parameter  int unsigned PairSlots = 2,
    localparam int unsigned NumPairs  = NumSlots / PairSlots,
    localparam int unsigned PairW     = $clog2(NumPairs)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        start,
    input  logic                                        start_bank,
    output logic                                        bank,
    input  logic      [ NumSlots-1:0]                   valid,
    input  logic                                        port_free,
    output logic                                        rd_want,
    output logic                                        rd_en,
    output logic      [    PairW-1:0]                   rd_pair,
    input  neighbor_t [PairSlots-1:0][NumNeighbors-1:0] rd_neighbor,
    output logic                                        wr_en,
    output logic      [    PairW-1:0]                   wr_pair,
    output logic      [PairSlots-1:0][NumNeighbors-1:0] wr_edge_ok,
    output logic                                        done,
    output logic                                        finish,
    output logic                                        asym
);

  localparam int unsigned Listings = PairSlots * NumNeighbors;
  localparam int unsigned ListW = $clog2(Listings);
  localparam int unsigned HalfW = $clog2(PairSlots);
  localparam int unsigned Records = 4;
  localparam int unsigned RecordW = $clog2(Records);
  localparam int unsigned PairCountW = PairW + 1;
  localparam int unsigned BacklogW = $clog2(NumSlots * NumNeighbors + 1);

  typedef logic [RecordW-1:0] record_t;
  typedef logic [RecordW:0] record_ptr_t;
  typedef logic [Listings-1:0] listing_mask_t;

  // One pair of slots in the check, from its read to its result
  typedef struct packed {
    logic [PairW-1:0]     pair;
    logic                 filled;
    listing_mask_t        present;
    listing_mask_t        need;
    listing_mask_t        edge_found;
    slot_t [Listings-1:0] slot;
  } record_entry_t;

  // Read waiting for the port, then in flight until the next cycle
  typedef struct packed {
    logic             own;
    logic [PairW-1:0] pair;
    logic             neighbor;
    record_t          record;
    logic [ListW-1:0] listing;
    logic [HalfW-1:0] half;
    slot_t            origin;
  } read_tag_t;

  logic                           running_q;
  logic                           done_q;
  logic                           bank_q;
  logic          [PairCountW-1:0] next_pair_q;
  record_ptr_t                    alloc_q;
  record_ptr_t                    issue_q;
  record_ptr_t                    retire_q;
  record_entry_t                  record_q        [Records];
  read_tag_t                      request_q;
  read_tag_t                      tag_q;
  logic                           result_valid_q;
  logic          [     PairW-1:0] result_pair_q;
  listing_mask_t                  result_edge_q;
  logic          [  BacklogW-1:0] backlog_q;

  // Issue
  record_t                        issue_index;
  record_t                        alloc_index;
  record_t                        retire_index;
  logic                           issue_live;
  logic                           issue_ready;
  logic          [     ListW-1:0] issue_listing;
  listing_mask_t                  issue_bit;
  slot_t                          issue_target;
  logic                           request_live;
  logic                           issue;
  logic                           select_free;
  logic                           select_neighbor;
  logic                           select_own;
  logic                           records_full;
  logic                           pairs_left;
  listing_mask_t                  need_after;
  logic                           issue_advance;

  // Fill and return
  listing_mask_t                  fill_present;
  listing_mask_t                  fill_need;
  slot_t         [  Listings-1:0] fill_slot;
  logic                           reverse_found;

  // Retire
  logic                           retire_ready;
  listing_mask_t                  retire_asym;
  logic          [       ListW:0] retire_count;

  assign issue_index  = issue_q[RecordW-1:0];
  assign alloc_index  = alloc_q[RecordW-1:0];
  assign retire_index = retire_q[RecordW-1:0];
  assign records_full = alloc_q == {~retire_q[RecordW], retire_q[RecordW-1:0]};
  assign pairs_left   = next_pair_q != PairCountW'(NumPairs);

  // Pick the next read: the listings of the oldest unissued pair first, then
  // the next pair itself
  assign issue_live   = issue_q != alloc_q && record_q[issue_index].filled;
  assign issue_ready  = issue_live && record_q[issue_index].need != '0;

  always_comb begin
    issue_listing = '0;
    for (int k = Listings - 1; k >= 0; k--) begin
      if (record_q[issue_index].need[k]) begin
        issue_listing = ListW'(k);
      end
    end
  end

  assign issue_bit = listing_mask_t'(1) << issue_listing;
  assign issue_target = record_q[issue_index].slot[issue_listing];

  // Choose each read a cycle before it goes to the RAM, which keeps the
  // choice off the RAM's address and the write port logic behind it
  assign request_live = request_q.own || request_q.neighbor;
  assign issue = running_q && request_live && port_free;
  // A start resets the check ahead of these choices, so they leave it out and
  // keep the register write path off the request flops
  assign select_free = running_q && (!request_live || issue);
  assign select_neighbor = select_free && issue_ready;
  assign select_own = select_free && !issue_ready && !records_full && pairs_left;

  assign need_after = record_q[issue_index].need & ~(select_neighbor ? issue_bit : '0);
  assign issue_advance = running_q && issue_live && need_after == '0;

  assign rd_want = running_q && request_live;
  assign rd_en = issue;
  assign rd_pair = request_q.pair;
  assign bank = bank_q;

  // Judge the listings that need no reverse read as the pair arrives
  always_comb begin
    for (int k = 0; k < Listings; k++) begin
      slot_t origin;
      logic  repeated;

      origin = {record_q[tag_q.record].pair, HalfW'(k / NumNeighbors)};
      fill_slot[k] = rd_neighbor[k/NumNeighbors][k%NumNeighbors].slot;
      // Leave the listings of an entry without VALID uncounted, since its
      // words may be left from before a reset
      fill_present[k] = rd_neighbor[k/NumNeighbors][k%NumNeighbors].present && valid[origin];

      repeated = 1'b0;
      for (int j = 0; j < k % NumNeighbors; j++) begin
        if (rd_neighbor[k/NumNeighbors][j].present
            && rd_neighbor[k/NumNeighbors][j].slot == fill_slot[k]) begin
          repeated = 1'b1;
        end
      end

      fill_need[k] = fill_present[k] && valid[origin] && fill_slot[k] != origin && !repeated;
    end
  end

  // Look for the reverse listing in the neighbor's entry
  always_comb begin
    reverse_found = 1'b0;
    for (int n = 0; n < NumNeighbors; n++) begin
      if (rd_neighbor[tag_q.half][n].present && rd_neighbor[tag_q.half][n].slot == tag_q.origin) begin
        reverse_found = 1'b1;
      end
    end
  end

  // Retire the oldest pair once its last reverse read has returned
  assign retire_ready = running_q && !start && retire_q != issue_q
      && !(request_q.neighbor && request_q.record == retire_index)
      && !(tag_q.neighbor && tag_q.record == retire_index);
  assign retire_asym = record_q[retire_index].present & ~record_q[retire_index].edge_found;
  assign retire_count = (ListW + 1)'($countones(retire_asym));

  // Write each result a cycle after its retire, for the same reason as the
  // read. The bank stays in use until its check ends, so nothing reads the
  // result before it is written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= retire_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_ready) begin
      result_pair_q <= record_q[retire_index].pair;
      result_edge_q <= record_q[retire_index].edge_found;
    end
  end

  assign wr_en   = result_valid_q;
  assign wr_pair = result_pair_q;

  always_comb begin
    for (int k = 0; k < Listings; k++) begin
      wr_edge_ok[k/NumNeighbors][k%NumNeighbors] = result_edge_q[k];
    end
  end

  // Step the check
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      running_q <= rst_n;
      done_q <= 1'b0;
      next_pair_q <= '0;
      alloc_q <= '0;
      issue_q <= '0;
      retire_q <= '0;
      request_q <= '0;
      tag_q <= '0;
      for (int r = 0; r < Records; r++) begin
        record_q[r].filled <= 1'b0;
      end
    end else if (running_q) begin
      tag_q <= issue ? request_q : '0;
      if (issue) begin
        request_q <= '0;
      end

      // Reserve a record for the pair read
      if (select_own) begin
        record_q[alloc_index].pair <= next_pair_q[PairW-1:0];
        record_q[alloc_index].filled <= 1'b0;
        alloc_q <= alloc_q + 1'b1;
        next_pair_q <= next_pair_q + 1'b1;
        request_q <= '0;
        request_q.own <= 1'b1;
        request_q.pair <= next_pair_q[PairW-1:0];
        request_q.record <= alloc_index;
      end

      // Ask for the entry of a listed slot
      if (select_neighbor) begin
        request_q.own <= 1'b0;
        request_q.neighbor <= 1'b1;
        request_q.pair <= issue_target[SlotW-1:HalfW];
        request_q.record <= issue_index;
        request_q.listing <= issue_listing;
        request_q.half <= issue_target[HalfW-1:0];
        request_q.origin <= {record_q[issue_index].pair, HalfW'(issue_listing / NumNeighbors)};
      end
      if (issue_live) begin
        record_q[issue_index].need <= need_after;
      end
      if (issue_advance) begin
        issue_q <= issue_q + 1'b1;
      end

      // Fill the record of a returned pair
      if (tag_q.own) begin
        record_q[tag_q.record].filled <= 1'b1;
        record_q[tag_q.record].present <= fill_present;
        record_q[tag_q.record].need <= fill_need;
        record_q[tag_q.record].edge_found <= '0;
        record_q[tag_q.record].slot <= fill_slot;
      end

      // Note an edge found by a reverse read
      if (tag_q.neighbor && valid[{tag_q.pair, tag_q.half}] && reverse_found) begin
        record_q[tag_q.record].edge_found[tag_q.listing] <= 1'b1;
      end

      if (retire_ready) begin
        retire_q <= retire_q + 1'b1;
      end

      if (!pairs_left && retire_q == alloc_q) begin
        running_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_q <= 1'b0;
    end else if (start) begin
      bank_q <= start_bank;
    end
  end

  assign done   = done_q;
  assign finish = running_q && !start && !pairs_left && retire_q == alloc_q;

  // Pulse once for each listing that is not an edge
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      backlog_q <= '0;
    end else begin
      backlog_q <= backlog_q - BacklogW'(backlog_q != '0)
          + (retire_ready ? BacklogW'(retire_count) : '0);
    end
  end

  assign asym = backlog_q != '0;

endmodule
