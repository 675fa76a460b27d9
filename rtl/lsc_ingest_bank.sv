// Round buffer bank

module lsc_ingest_bank
  import lsc_pkg::*;
#(
    localparam int unsigned BeatWords = 4,
    localparam int unsigned BeatWordW = $clog2(BeatWords),
    localparam int unsigned BeatBits  = BeatWords * WordBits,
    localparam int unsigned BeatIdxW  = $clog2(MaskBeats)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic      [NumLanes-1:0] wr_valid,
    input  word_idx_t                wr_word [NumLanes],
    input  word_t                    wr_bits [NumLanes],
    output word_vec_t                arrival,
    input  logic      [BeatIdxW-1:0] rd_beat,
    output logic      [BeatBits-1:0] rd_bits
);

  word_t     results    [NumWords];
  word_vec_t arrive_set;

  // Decode the written words
  always_comb begin
    arrive_set = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (wr_valid[lane]) begin
        arrive_set[wr_word[lane]] = 1'b1;
      end
    end
  end

  // Arrival vector
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival <= '0;
    end else if (clear) begin
      arrival <= '0;
    end else begin
      arrival <= arrival | arrive_set;
    end
  end

  // Result words, four write ports
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (wr_valid[lane]) begin
        results[wr_word[lane]] <= wr_bits[lane];
      end
    end
  end

  // Read one beat, unwritten words as zero
  always_comb begin
    for (int index = 0; index < BeatWords; index++) begin
      word_idx_t word;
      word = {rd_beat, BeatWordW'(index)};
      rd_bits[index*WordBits+:WordBits] = results[word] & {WordBits{arrival[word]}};
    end
  end

endmodule
