// Layer store

module lsc_dec_layers
  import lsc_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lsc_dec_lwr_if.layers   lwr,
    lsc_dec_lrd_if.layers   lrd_grow,
    lsc_dec_lrd_if.layers   lrd_peel,
    lsc_dec_lrd_if.layers   lrd_commit,
    lsc_dec_gword_if.layers gword,
    lsc_dec_event_if.layers events
);

  localparam int unsigned RowAddrW = LayerW + WordW;
  localparam int unsigned RowBits = $bits(layer_row_t);
  localparam int unsigned MetaPorts = 3;

  // Metadata is split in flop arrays of at most 4,096 bits each
  typedef struct packed {
    round_t              round;
    session_t            session;
    logic                lost;
    logic                no_mask;
    logic                malformed;
    logic                first;
    logic                bank_valid;
    logic                bank;
    logic [NumWords-1:0] defect_words;
  } layer_info_t;

  typedef layer_op_t [NumCtx-1:0] layer_ops_t;

  layer_t                          head_q;
  layer_count_t                    count_q;
  layer_t                          tail;
  layer_t                          newest;
  logic         [    RowAddrW-1:0] wr_addr;
  logic         [    RowAddrW-1:0] rd_addr;
  logic                            rd_en;
  layer_row_t                      rd_row;

  layer_info_t                     info_q        [StoreLayers];
  layer_ops_t                      ops_q         [StoreLayers];
  logic         [ErasureWords-1:0] erased_q      [StoreLayers];
  logic         [ StoreLayers-1:0] last_q;
  logic         [ StoreLayers-1:0] stored_q;
  logic         [ StoreLayers-1:0] released;
  logic         [    NumBanks-1:0] banks;
  win_count_t                      release_count;
  logic                            unused_inputs;
  layer_count_t                    count_next;
  layer_t                          meta_select   [  MetaPorts];
  layer_meta_t                     meta_read     [  MetaPorts];

  assign tail = head_q + layer_t'(count_q);
  assign newest = tail - layer_t'(1);

  // Rows of every layer
  assign wr_addr = {tail, lwr.row_word};

  // Share the one read port, the engine never reads on two ports at once
  always_comb begin
    rd_en   = 1'b1;
    rd_addr = {lrd_commit.rd_layer, lrd_commit.rd_word};
    if (lrd_grow.rd_en) begin
      rd_addr = {lrd_grow.rd_layer, lrd_grow.rd_word};
    end else if (lrd_peel.rd_en) begin
      rd_addr = {lrd_peel.rd_layer, lrd_peel.rd_word};
    end else if (!lrd_commit.rd_en) begin
      rd_en = 1'b0;
    end
  end

  lsc_dec_ram_1r1w #(
      .Depth(StoreLayers * NumWords),
      .Width(RowBits)
  ) u_rows (
      .clk    (clk),
      .wr_en  (lwr.row_we),
      .wr_addr(wr_addr),
      .wr_data(lwr.row),
      .wr_mask('1),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_row)
  );

  assign lrd_grow.row = rd_row;
  assign lrd_peel.row = rd_row;
  assign lrd_commit.row = rd_row;

  // Ring position and fill
  assign release_count = lrd_commit.release_valid ? lrd_commit.release_count : '0;
  assign count_next = count_q + layer_count_t'(lwr.push) - layer_count_t'(release_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_q + layer_t'(release_count);
      count_q <= count_next;
    end
  end

  // Mark the released layers
  always_comb begin
    for (int layer = 0; layer < StoreLayers; layer++) begin
      released[layer] = layer_t'(layer - int'(head_q)) < layer_t'(release_count)
          && release_count != '0;
    end
  end

  // Track stored layers and 'last' flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored_q <= '0;
      last_q   <= '0;
    end else begin
      for (int layer = 0; layer < StoreLayers; layer++) begin
        if (lwr.push && layer_t'(layer) == tail) begin
          stored_q[layer] <= 1'b1;
          last_q[layer]   <= 1'b0;
        end else begin
          if (released[layer]) begin
            stored_q[layer] <= 1'b0;
          end
          if (lwr.mark_last && count_q != '0 && layer_t'(layer) == newest) begin
            last_q[layer] <= 1'b1;
          end
        end
      end
    end
  end

  // Store the metadata of a pushed layer
  always_ff @(posedge clk) begin
    if (lwr.push) begin
      info_q[tail] <= '{
          round: lwr.meta.round,
          session: lwr.meta.session,
          lost: lwr.meta.lost,
          no_mask: lwr.meta.no_mask,
          malformed: lwr.meta.malformed,
          first: lwr.meta.first,
          bank_valid: lwr.meta.bank_valid,
          bank: lwr.meta.bank,
          defect_words: lwr.meta.defect_words
      };
      ops_q[tail] <= lwr.meta.ops;
      erased_q[tail] <= lwr.meta.erased;
    end
  end

  // Metadata reads, one for each reader
  assign meta_select[0] = lrd_grow.meta_layer;
  assign meta_select[1] = lrd_peel.meta_layer;
  assign meta_select[2] = lrd_commit.meta_layer;

  always_comb begin
    for (int port = 0; port < MetaPorts; port++) begin
      meta_read[port].round = info_q[meta_select[port]].round;
      meta_read[port].session = info_q[meta_select[port]].session;
      meta_read[port].lost = info_q[meta_select[port]].lost;
      meta_read[port].no_mask = info_q[meta_select[port]].no_mask;
      meta_read[port].malformed = info_q[meta_select[port]].malformed;
      meta_read[port].first = info_q[meta_select[port]].first;
      meta_read[port].last = last_q[meta_select[port]];
      meta_read[port].bank_valid = info_q[meta_select[port]].bank_valid;
      meta_read[port].bank = info_q[meta_select[port]].bank;
      meta_read[port].erased = erased_q[meta_select[port]];
      meta_read[port].defect_words = info_q[meta_select[port]].defect_words;
      meta_read[port].ops = ops_q[meta_select[port]];
    end
  end

  assign lrd_grow.meta   = meta_read[0];
  assign lrd_peel.meta   = meta_read[1];
  assign lrd_commit.meta = meta_read[2];

  // Banks named by stored layers
  always_comb begin
    banks = '0;
    for (int layer = 0; layer < StoreLayers; layer++) begin
      if (stored_q[layer] && info_q[layer].bank_valid) begin
        banks[info_q[layer].bank] = 1'b1;
      end
    end
  end

  // Only the commit unit releases, and 'last' comes from mark_last
  assign unused_inputs = ^{
      lrd_grow.release_valid,
      lrd_grow.release_count,
      lrd_peel.release_valid,
      lrd_peel.release_count,
      lwr.meta.last
  };

  // Fill state
  assign lrd_grow.head = head_q;
  assign lrd_grow.count = count_q;
  assign lrd_peel.head = head_q;
  assign lrd_peel.count = count_q;
  assign lrd_commit.head = head_q;
  assign lrd_grow.last_flags = last_q;
  assign lrd_peel.last_flags = last_q;
  assign lrd_commit.last_flags = last_q;
  assign lrd_commit.count = count_q;
  assign lwr.count = count_q;
  assign lwr.full = count_q == layer_count_t'(StoreLayers);
  assign gword.stored_banks = banks;
  assign events.stored_layers = count_q;

endmodule
