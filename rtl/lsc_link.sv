// Neighbor link endpoints

module lsc_link
  import lsc_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
           lsc_link_ctl_if.link   ctl,
           lsc_link_rep_if.link   rep,
           lsc_event_if.link      events,
    output logic                  east_tx_valid,
    output logic           [31:0] east_tx_data,
    input  logic                  east_rx_valid,
    input  logic           [31:0] east_rx_data,
    output logic                  west_tx_valid,
    output logic           [31:0] west_tx_data,
    input  logic                  west_rx_valid,
    input  logic           [31:0] west_rx_data
);

  assign east_tx_valid = 1'b0;
  assign east_tx_data = '0;
  assign west_tx_valid = 1'b0;
  assign west_tx_data = '0;
  assign events.link_error = '0;

  always_comb begin
    for (int l = 0; l < NumLinks; l++) begin
      ctl.rx_valid[l] = 1'b0;
      ctl.rx_tag[l] = '0;
      ctl.rx_beat[l] = '0;
      ctl.hello[l] = 1'b0;
      rep.hello[l] = 1'b0;
      for (int t = 0; t < NumLinkTags; t++) begin
        rep.rx_report[l][t] = '0;
      end
    end
  end

  logic unused;
  always_comb begin
    unused = ^{clk, rst_n, east_rx_valid, east_rx_data, west_rx_valid, west_rx_data};
    unused ^= ^{LinkControlBit, LinkKindLsb, LinkCtlTagLsb, LinkEpochBit, LinkValueLsb, LinkReportW};
    unused ^= ^{LinkQueueDepth, LinkQuietCycles, LinkEast, LinkWest};
    for (int l = 0; l < NumLinks; l++) begin
      for (int t = 0; t < NumLinkTags; t++) begin
        unused ^= ctl.tx_valid[l][t] ^ (^ctl.tx_beat[l][t]) ^ (^rep.tx_report[l][t]);
      end
    end
  end

endmodule
