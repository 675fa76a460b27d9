// Link endpoint proof harness

module lsc_link_formal
  import lsc_pkg::*;
#(
    parameter int unsigned Link = LinkEast
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic         [NumLinks-1:0][NumLinkTags-1:0] tx_valid,
    input link_ctl_t    [NumLinks-1:0][NumLinkTags-1:0] tx_beat,
    input link_report_t [NumLinks-1:0][NumLinkTags-1:0] tx_report,
    input logic         [NumLinks-1:0]                  rx_valid,
    input logic         [NumLinks-1:0][           31:0] rx_data,
    input logic         [NumLinks-1:0]                  pick,
    input link_tag_t    [NumLinks-1:0]                  pick_tag
);

  localparam int unsigned CountW = $clog2(LinkQueueDepth) + 3;

  typedef logic [CountW-1:0] count_t;

  // Unit under proof
  lsc_link_ctl_if ctl ();
  lsc_link_rep_if rep ();
  lsc_event_if events ();
  logic        port_valid[NumLinks];
  logic [31:0] port_data [NumLinks];

  lsc_link u_link (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl          (ctl),
      .rep          (rep),
      .events       (events),
      .east_tx_valid(port_valid[LinkEast]),
      .east_tx_data (port_data[LinkEast]),
      .east_rx_valid(rx_valid[LinkEast]),
      .east_rx_data (rx_data[LinkEast]),
      .west_tx_valid(port_valid[LinkWest]),
      .west_tx_data (port_data[LinkWest]),
      .west_rx_valid(rx_valid[LinkWest]),
      .west_rx_data (rx_data[LinkWest])
  );

  // Drive the unit's inputs
  for (genvar l = 0; l < NumLinks; l++) begin : g_drive
    for (genvar t = 0; t < NumLinkTags; t++) begin : g_tag
      assign ctl.tx_valid[l][t]  = tx_valid[l][t];
      assign ctl.tx_beat[l][t]   = tx_beat[l][t];
      assign rep.tx_report[l][t] = tx_report[l][t];
    end
  end

  // Start in reset
  logic first_cycle = 1'b1;
  logic rst_n_q;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    rst_n_q <= rst_n;
  end

  always_comb begin
    m_start_in_reset : assume (!first_cycle || !rst_n);
  end

  // Load HELLO into the transmit register in the first cycle after reset
  logic hello_out;

  assign hello_out = rst_n && !first_cycle && !rst_n_q;

  // Check one link, as the two share nothing but the reset
  for (genvar l = Link; l <= Link; l++) begin : g_link

    // Control beats seen at the port, presented by the scheduler, and reports
    logic   shown;
    logic   report_any;
    logic   slot;
    count_t presented;
    count_t below_pick;

    assign shown = port_valid[l] && port_data[l][LinkControlBit]
        && (port_data[l][LinkKindLsb+:3] != 3'(LinkHello));

    always_comb begin
      report_any = 1'b0;
      presented  = '0;
      below_pick = '0;
      for (int t = 0; t < NumLinkTags; t++) begin
        report_any |= tx_report[l][t].valid;
        if (tx_valid[l][t]) begin
          presented += 1'b1;
          if (link_tag_t'(t) < pick_tag[l]) begin
            below_pick += 1'b1;
          end
        end
      end
    end

    // A control beat may take the transmit register at this edge
    assign slot = rst_n && !hello_out && !report_any && !ctl.hello[l];

    // Beats presented and not yet seen at the port
    count_t pending;
    count_t waiting;

    assign waiting = pending - count_t'(shown);

    always_ff @(posedge clk) begin
      if (!rst_n || ctl.hello[l]) begin
        pending <= '0;
      end else begin
        pending <= waiting + presented;
      end
    end

    // Present only the beat kinds of the scheduler, never in a HELLO cycle,
    // and only once the beats of the previous decision have left, as the
    // phase-0 decisions are a round apart
    logic present_ok;

    always_comb begin
      present_ok = !ctl.hello[l] || (presented == '0);
      present_ok &= (waiting == '0) || (presented == '0);
      for (int t = 0; t < NumLinkTags; t++) begin
        if (tx_valid[l][t]) begin
          present_ok &= (tx_beat[l][t].kind == LinkReady) || (tx_beat[l][t].kind == LinkGo)
              || (tx_beat[l][t].kind == LinkSplitGo);
        end
      end
    end

    always_comb begin
      m_present_rules : assume (!rst_n || present_ok);
    end

    // Follow one presented beat, any one, to the port
    logic      watch_live;
    count_t    ahead;
    link_tag_t watch_tag;
    link_ctl_t watch_beat;
    logic      watch_start;
    logic      at_head;
    logic      due_q;
    logic      live_next;
    count_t    ahead_next;

    assign watch_start = rst_n && !watch_live && pick[l] && tx_valid[l][pick_tag[l]];
    assign at_head = watch_live && shown && (ahead == '0);

    always_comb begin
      live_next  = watch_live && !at_head;
      ahead_next = ahead - count_t'(watch_live && shown && (ahead != '0));
      if (watch_start) begin
        live_next  = 1'b1;
        ahead_next = waiting + below_pick;
      end
      if (ctl.hello[l]) begin
        live_next = 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        watch_live <= 1'b0;
        ahead      <= '0;
        due_q      <= 1'b0;
      end else begin
        watch_live <= live_next;
        ahead      <= ahead_next;
        due_q      <= live_next && (ahead_next == '0) && slot;
      end
    end

    always_ff @(posedge clk) begin
      if (watch_start) begin
        watch_tag  <= pick_tag[l];
        watch_beat <= tx_beat[l][pick_tag[l]];
      end
    end

    // Build the beat that the watched message must leave as
    logic [31:0] watch_data;

    always_comb begin
      watch_data = '0;
      watch_data[LinkControlBit] = 1'b1;
      watch_data[LinkKindLsb+:3] = watch_beat.kind;
      watch_data[LinkCtlTagLsb+:LinkTagW] = watch_tag;
      watch_data[LinkEpochBit] = watch_beat.epoch;
      watch_data[LinkValueLsb+:DistW] = watch_beat.value;
    end

    // Send no control beat that was not presented, so none twice
    always_comb begin
      a_ctl_presented : assert (!rst_n || !shown || (pending != '0));
    end

    // Send the watched beat as presented, after the beats ahead of it
    always_comb begin
      a_ctl_in_order : assert (!rst_n || !at_head || (port_data[l] == watch_data));
    end

    // Send it in the first free cycle once the beats ahead have left
    always_comb begin
      a_ctl_on_time : assert (!rst_n || (at_head == due_q));
    end

    // Reach the cases that the proofs cover
    logic behind_full;

    always_ff @(posedge clk) begin
      if (watch_start) begin
        behind_full <= ahead_next == count_t'(LinkQueueDepth - 1);
      end
    end

    always_comb begin
      c_sent_behind_full : cover (rst_n && at_head && behind_full);
    end

    always_comb begin
      c_flushed : cover (rst_n && ctl.hello[l] && watch_live && (ahead == count_t'(2)));
    end

  end

endmodule
