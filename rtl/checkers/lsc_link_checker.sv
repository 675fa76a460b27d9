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
    input link_ctl_t                      ctl_tx_beat  [NumLinks][NumLinkTags],
    input link_report_t                   tx_report    [NumLinks][NumLinkTags],
    input logic                           rx_valid     [NumLinks],
    input link_tag_t                      rx_tag       [NumLinks],
    input link_ctl_t                      rx_beat      [NumLinks],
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

    // Keep the receive fields at zero without a received control beat, so
    // that no stale tag or kind reaches the scheduler
    a_rx_idle_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        !rx_valid[l] |-> rx_tag[l] == '0 && rx_beat[l] == '0)
    else $error("link %0d: receive fields set without a received control beat", l);

    a_error_from_beat :
    assert property (@(posedge clk) disable iff (!rst_n) live_q && link_error[l] |-> port_valid_q[l])
    else $error("link %0d: link error without a received beat", l);

    // Twins of the link proof. Every control beat presented by the scheduler
    // leaves once, in presentation order and tag order within a cycle, in the
    // first cycle without a report after the beats ahead of it, unless a
    // reset or a HELLO empties the queue first.
    localparam int unsigned ModelDepth = LinkQueueDepth + 2;

    logic        [31:0] model_beat  [ModelDepth];
    int unsigned        model_count;
    logic               ctl_shown;
    logic               ctl_slot;
    logic               ctl_due_q;
    logic        [31:0] head_beat;

    assign ctl_shown = tx_valid[l] && tx_data[l][LinkControlBit]
        && tx_data[l][LinkKindLsb+:3] != 3'(LinkHello);
    assign ctl_slot = rst_n && age_q != '0 && !report_any[l] && !ctl_hello[l];
    assign head_beat = model_beat[0];

    // Follow the queue as the specification gives it
    always_ff @(posedge clk) begin
      int unsigned count;
      if (!rst_n || ctl_hello[l]) begin
        model_count <= 0;
        ctl_due_q   <= 1'b0;
      end else begin
        count = model_count;
        if (ctl_shown && count != 0) begin
          for (int i = 0; i < ModelDepth - 1; i++) begin
            model_beat[i] <= model_beat[i+1];
          end
          count--;
        end
        ctl_due_q <= ctl_slot && (count != 0 || push_any[l]);
        for (int t = 0; t < NumLinkTags; t++) begin
          if (ctl_tx_valid[l][t] && count < ModelDepth) begin
            model_beat[count] <= {
              1'b1,
              3'(ctl_tx_beat[l][t].kind),
              link_tag_t'(t),
              ctl_tx_beat[l][t].epoch,
              21'd0,
              ctl_tx_beat[l][t].value
            };
            count++;
          end
        end
        model_count <= count;
      end
    end

    a_ctl_presented :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_q && ctl_shown |-> model_count != 0 && tx_data[l] == head_beat)
    else $error("link %0d: control beat sent out of order or never presented", l);

    // The proof assumes that a decision presents its beats only once the
    // previous decision's beats have left, so check that here
    a_ctl_presented_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_any[l] |-> model_count == 0 || (model_count == 1 && ctl_shown))
    else $error("link %0d: control beat presented while an older one waits", l);

    a_ctl_on_time :
    assert property (@(posedge clk) disable iff (!rst_n) live_q |-> ctl_shown == ctl_due_q)
    else $error("link %0d: control beat not sent in the first free cycle", l);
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
    .ctl_tx_beat  (ctl.tx_beat),
    .tx_report    (rep.tx_report),
    .rx_valid     (ctl.rx_valid),
    .rx_tag       (ctl.rx_tag),
    .rx_beat      (ctl.rx_beat),
    .rx_report    (rep.rx_report),
    .ctl_hello    (ctl.hello),
    .rep_hello    (rep.hello),
    .queue_held   (held_q),
    .queue_pop    (ctl_pop),
    .link_error   (events.link_error)
);
