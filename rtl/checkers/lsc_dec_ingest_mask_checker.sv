// Decoder mask monitor checks

module lsc_dec_ingest_mask_checker #(
    parameter int unsigned Slots = 8,
    parameter int unsigned Pages = 128,
    parameter int unsigned PageW = 7
) (
    input logic             clk,
    input logic             rst_n,
    input logic             header,
    input logic [Pages-1:0] page_taken,
    input logic [Pages-1:0] page_busy,
    input logic             keep,
    input logic [PageW-1:0] fill_page,
    input logic             done_valid,
    input logic [PageW-1:0] done_page,
    input logic             rd_en,
    input logic [PageW-1:0] rd_page
);

  // Find a free page at every header
  assert property (@(posedge clk) disable iff (!rst_n) header |-> !(&page_taken))
  else $error("dec mask: no free page at a mask header");

  // Keep a frame only in a page that is not busy
  assert property (@(posedge clk) disable iff (!rst_n) keep |-> !page_busy[fill_page])
  else $error("dec mask: frame kept in a busy page");

  // Read and free only busy pages
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> page_busy[rd_page])
  else $error("dec mask: read of a page that is not busy");

  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> page_busy[done_page])
  else $error("dec mask: page freed that is not busy");

  // Cover points
  c_pages_beyond_slots :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(page_busy) > Slots);

endmodule

bind lsc_dec_ingest_mask lsc_dec_ingest_mask_checker #(
    .Slots(Slots),
    .Pages(Pages),
    .PageW(PageW)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .header    (mask_valid && state_q == MaskHeader && !mask_last),
    .page_taken(page_taken),
    .page_busy (page_busy_q),
    .keep      (frame_good && !drop),
    .fill_page (fill_page_q),
    .done_valid(done_valid),
    .done_page (done_page),
    .rd_en     (rd_en),
    .rd_page   (rd_page)
);
