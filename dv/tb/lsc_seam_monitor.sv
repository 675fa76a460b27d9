// Cross-boundary seam parity monitor

// Bound into every lsc_top. On the partner side of a cross-instance merge it
// measures the edges from the last seam beat accepted at the readout lanes to
// the decode of the partial report at the owner, which the link's timing puts
// one edge after the beat leaves this block.
module lsc_seam_monitor
  import lsc_tb_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic [NumReadoutLanes-1:0]       ro_tvalid,
    input logic [NumReadoutLanes-1:0]       ro_tready,
    input logic [NumReadoutLanes-1:0][31:0] ro_tdata,
    input logic                             east_tx_valid,
    input logic [               31:0]       east_tx_data,
    input logic                             west_tx_valid,
    input logic [               31:0]       west_tx_data
);

  longint count;
  logic [NumWords-1:0] watched[NumLinks][NumLinkTags];
  int round_tag[NumLinks][NumLinkTags];
  logic [NumWords-1:0] seen[NumLinks][NumLinkTags];
  longint last_beat[NumLinks][NumLinkTags];
  int worst;
  int samples;
  int erased_reports;

  initial begin
    count = 0;
    worst = 0;
    samples = 0;
    erased_reports = 0;
    for (int l = 0; l < NumLinks; l++)
    for (int t = 0; t < NumLinkTags; t++) begin
      watched[l][t] = '0;
      seen[l][t] = '0;
      round_tag[l][t] = -1;
    end
  end

  // Name the seam words of the partner's context on a link tag
  task automatic watch(input int link, input int tag, input logic [NumWords-1:0] words);
    watched[link][tag] = words;
    seen[link][tag] = '0;
    round_tag[link][tag] = -1;
  endtask

  function automatic void take_report(int link, logic [31:0] beat);
    for (int t = 0; t < NumLinkTags; t++) begin
      // Partial reports only, bit 0 valid and bit 3 partial
      if (!beat[6*t] || !beat[6*t+3] || watched[link][t] == 0) continue;
      if (seen[link][t] == watched[link][t]) begin
        int edges;
        edges = int'(count + 1 - last_beat[link][t]);
        samples++;
        if (edges > worst) worst = edges;
      end else erased_reports++;
      seen[link][t] = '0;
    end
  endfunction

  always @(posedge clk) begin
    count++;
    if (rst_n !== 1'b1) begin
      for (int l = 0; l < NumLinks; l++) for (int t = 0; t < NumLinkTags; t++) seen[l][t] = '0;
    end else begin
      for (int lane = 0; lane < NumReadoutLanes; lane++) begin
        int tag, w;
        if (!(ro_tvalid[lane] === 1'b1 && ro_tready[lane] === 1'b1)) continue;
        tag = int'(ro_tdata[lane][31:24]);
        w   = int'(ro_tdata[lane][21:16]);
        for (int l = 0; l < NumLinks; l++)
        for (int t = 0; t < NumLinkTags; t++) begin
          if (!watched[l][t][w]) continue;
          if (round_tag[l][t] != tag) begin
            round_tag[l][t] = tag;
            seen[l][t] = '0;
          end
          if (!seen[l][t][w]) begin
            seen[l][t][w]   = 1'b1;
            last_beat[l][t] = count;
          end
        end
      end
      if (east_tx_valid === 1'b1 && east_tx_data[31] === 1'b0) take_report(LinkEast, east_tx_data);
      if (west_tx_valid === 1'b1 && west_tx_data[31] === 1'b0) take_report(LinkWest, west_tx_data);
    end
  end

endmodule
