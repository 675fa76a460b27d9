// Link endpoint checks

module lsc_link_checker
  import lsc_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           east_tx_valid,
    input logic         [           31:0] east_tx_data,
    input logic                           east_rx_valid,
    input logic         [           31:0] east_rx_data,
    input logic                           west_tx_valid,
    input logic         [           31:0] west_tx_data,
    input logic                           west_rx_valid,
    input logic         [           31:0] west_rx_data,
    input logic                           ctl_tx_valid [NumLinks][NumLinkTags],
    input link_report_t                   tx_report    [NumLinks][NumLinkTags],
    input logic                           rx_valid     [NumLinks],
    input link_report_t                   rx_report    [NumLinks][NumLinkTags],
    input logic                           ctl_hello    [NumLinks],
    input logic                           rep_hello    [NumLinks],
    input logic         [NumLinkTags-1:0] queue_held   [NumLinks],
    input logic                           queue_pop    [NumLinks],
    input logic         [   NumLinks-1:0] link_error
);

  localparam int unsigned LevelW = $clog2(LinkQueueDepth) + 1;
  localparam int unsigned AgeW = $clog2(LinkQuietCycles + 2);
  localparam logic [AgeW-1:0] AgeLimit = AgeW'(LinkQuietCycles + 1);
  localparam logic [31:0] HelloBeat = {1'b1, 3'(LinkHello), 28'd0};

  logic [AgeW-1:0] age_q;
  logic            tx_valid      [NumLinks];
  logic [    31:0] tx_data       [NumLinks];
  logic            port_valid    [NumLinks];
  logic [    31:0] port_data     [NumLinks];
  logic            report_any    [NumLinks];
  logic [    31:0] report_beat   [NumLinks];
  logic [LevelW:0] queue_need    [NumLinks];
  logic            push_any      [NumLinks];
  logic            report_decoded[NumLinks];
  logic            live_q;
  logic            report_q      [NumLinks];
  logic [    31:0] report_beat_q [NumLinks];
  logic            port_valid_q  [NumLinks];
  logic            port_hello_q  [NumLinks];

  // Count cycles since reset, the first cycle after reset being 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (age_q != AgeLimit) begin
      age_q <= age_q + 1'b1;
    end
  end

  assign tx_valid[LinkEast] = east_tx_valid;
  assign tx_data[LinkEast] = east_tx_data;
  assign tx_valid[LinkWest] = west_tx_valid;
  assign tx_data[LinkWest] = west_tx_data;
  assign port_valid[LinkEast] = east_rx_valid;
  assign port_data[LinkEast] = east_rx_data;
  assign port_valid[LinkWest] = west_rx_valid;
  assign port_data[LinkWest] = west_rx_data;

  // Remember the previous cycle
  always_ff @(posedge clk) begin
    live_q <= rst_n;
    for (int l = 0; l < NumLinks; l++) begin
      report_q[l] <= report_any[l];
      report_beat_q[l] <= report_beat[l];
      port_valid_q[l] <= port_valid[l];
      port_hello_q[l] <= port_valid[l] && port_data[l] == HelloBeat;
    end
  end

  // Keep the transmit ports idle in reset
  a_tx_reset :
  assert property (@(posedge clk) !rst_n |-> !east_tx_valid && !west_tx_valid)
  else $error("link: tx_valid high in reset");

  for (genvar l = 0; l < NumLinks; l++) begin : g_link

    // Work out the expected report beat and the queue demand
    always_comb begin
      report_any[l] = 1'b0;
      report_beat[l] = '0;
      push_any[l] = 1'b0;
      queue_need[l] = (LevelW + 1)'($countones(queue_held[l])) - (LevelW + 1)'(queue_pop[l]);
      report_decoded[l] = 1'b0;
      for (int t = 0; t < NumLinkTags; t++) begin
        if (tx_report[l][t].valid) begin
          report_any[l] = 1'b1;
          report_beat[l][LinkReportW*t+:LinkReportW] = tx_report[l][t];
        end
        if (ctl_tx_valid[l][t]) begin
          push_any[l]   = 1'b1;
          queue_need[l] = queue_need[l] + 1'b1;
        end
        if (rx_report[l][t].valid) begin
          report_decoded[l] = 1'b1;
        end
      end
    end

    // Stay idle in the first cycle after reset and send HELLO in the second
    a_idle_after_reset :
    assert property (@(posedge clk) rst_n && age_q == '0 |-> !tx_valid[l])
    else $error("link %0d: tx_valid high in the first cycle after reset", l);

    a_hello_after_reset :
    assert property (@(posedge clk) rst_n && age_q == AgeW'(1) |-> tx_valid[l] && tx_data[l] == HelloBeat)
    else $error("link %0d: no HELLO in the second cycle after reset", l);

    // Never overflow the control queue
    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_need[l] <= (LevelW + 1)'(LinkQueueDepth))
    else $error("link %0d: control queue overflow", l);

    // Offer control beats only once the last decision's beats have left,
    // because the endpoint sends held beats in tag order
    a_queue_drained :
    assert property (@(posedge clk) disable iff (!rst_n) push_any[l] |-> queue_held[l] == '0)
    else $error("link %0d: control beat offered while an older one is still held", l);

    // Send a report in the next cycle, whatever is queued
    a_report_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_q && report_q[l] |-> tx_valid[l] && tx_data[l] == report_beat_q[l])
    else $error("link %0d: report not sent in the cycle after it was presented", l);

    // Decode nothing but HELLO from reset to the end of the quiet time
    a_quiet :
    assert property (@(posedge clk)
        rst_n && age_q <= AgeW'(LinkQuietCycles) |-> !rx_valid[l] && !report_decoded[l])
    else $error("link %0d: beat decoded in the quiet time", l);

    // Decode HELLO exactly when one arrived in the previous cycle
    a_hello_decode :
    assert property (@(posedge clk) disable iff (!rst_n) live_q |-> ctl_hello[l] == port_hello_q[l])
    else $error("link %0d: HELLO decode disagrees with the received beat", l);

    a_hello_same :
    assert property (@(posedge clk) disable iff (!rst_n) ctl_hello[l] == rep_hello[l])
    else $error("link %0d: the two HELLO outputs differ", l);

    // Empty the control queue at a HELLO, which decides nothing on the link
    a_hello_flush :
    assert property (@(posedge clk) disable iff (!rst_n) ctl_hello[l] |=> queue_held[l] == '0)
    else $error("link %0d: control queue not emptied by HELLO", l);

    a_hello_no_beat :
    assert property (@(posedge clk) disable iff (!rst_n) ctl_hello[l] |-> !push_any[l])
    else $error("link %0d: control beat presented in the cycle of a HELLO", l);

    // Decode at most one kind of beat, and none that was malformed
    a_one_decode :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        {rx_valid[l], report_decoded[l], ctl_hello[l], link_error[l]}
    ) <= 1)
    else $error("link %0d: one beat decoded as several", l);

    a_error_from_beat :
    assert property (@(posedge clk) disable iff (!rst_n) live_q && link_error[l] |-> port_valid_q[l])
    else $error("link %0d: link error without a received beat", l);
  end

endmodule

bind lsc_link lsc_link_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .east_tx_valid(east_tx_valid),
    .east_tx_data (east_tx_data),
    .east_rx_valid(east_rx_valid),
    .east_rx_data (east_rx_data),
    .west_tx_valid(west_tx_valid),
    .west_tx_data (west_tx_data),
    .west_rx_valid(west_rx_valid),
    .west_rx_data (west_rx_data),
    .ctl_tx_valid (ctl.tx_valid),
    .tx_report    (rep.tx_report),
    .rx_valid     (ctl.rx_valid),
    .rx_report    (rep.rx_report),
    .ctl_hello    (ctl.hello),
    .rep_hello    (rep.hello),
    .queue_held   (held_q),
    .queue_pop    (ctl_pop),
    .link_error   (events.link_error)
);
