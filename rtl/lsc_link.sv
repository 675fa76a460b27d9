// Neighbor link endpoints

module lsc_link
  import lsc_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
           lsc_link_ctl_if.link        ctl,
           lsc_link_rep_if.link        rep,
           lsc_event_if.link           events,
    output logic                       east_tx_valid,
    output logic                [31:0] east_tx_data,
    input  logic                       east_rx_valid,
    input  logic                [31:0] east_rx_data,
    output logic                       west_tx_valid,
    output logic                [31:0] west_tx_data,
    input  logic                       west_rx_valid,
    input  logic                [31:0] west_rx_data
);

  localparam int unsigned BeatW = 32;
  localparam int unsigned KindW = 3;
  localparam int unsigned LifeW = $clog2(LinkQuietCycles + 2);

  // The life counter starts one above the quiet time, so that its first value
  // marks the idle cycle after reset and the next LinkQuietCycles values the
  // quiet time, which begins with the HELLO cycle.
  localparam logic [LifeW-1:0] LifeStart = LifeW'(LinkQuietCycles + 1);

  // Field bounds
  localparam int unsigned ReportFieldsW = NumLinkTags * LinkReportW;
  localparam int unsigned CtlZeroLsb = LinkValueLsb + DistW;
  localparam int unsigned CtlZeroW = LinkEpochBit - CtlZeroLsb;
  localparam int unsigned ReportZeroW = LinkControlBit - ReportFieldsW;

  typedef logic [BeatW-1:0] beat_t;
  typedef logic [NumLinkTags-1:0] tag_vec_t;

  // Report beat layout, bit 31 down to bit 0
  typedef struct packed {
    logic                           control;
    logic [ReportZeroW-1:0]         zero;
    link_report_t [NumLinkTags-1:0] field;
  } report_beat_t;

  // Build a control beat
  function automatic beat_t control_beat(logic [KindW-1:0] kind, link_tag_t tag, logic epoch,
                                         dist_t value);
    beat_t beat;
    beat = '0;
    beat[LinkControlBit] = 1'b1;
    beat[LinkKindLsb+:KindW] = kind;
    beat[LinkCtlTagLsb+:LinkTagW] = tag;
    beat[LinkEpochBit] = epoch;
    beat[LinkValueLsb+:DistW] = value;
    return beat;
  endfunction

  // Reset and quiet time
  logic         [   LifeW-1:0] life_q;
  logic                        hello_load;
  logic                        quiet_q;

  // Transmit side
  logic                        tx_valid_q  [NumLinks];
  beat_t                       tx_data_q   [NumLinks];
  tag_vec_t                    held_q      [NumLinks];
  link_ctl_t                   held_beat_q [NumLinks] [NumLinkTags];
  tag_vec_t                    offered     [NumLinks];
  tag_vec_t                    held_next   [NumLinks];
  logic                        report_any  [NumLinks];
  report_beat_t                report_beat [NumLinks];
  logic                        ctl_any     [NumLinks];
  logic                        from_held   [NumLinks];
  tag_vec_t                    ctl_sel     [NumLinks];
  link_tag_t                   ctl_tag     [NumLinks];
  link_ctl_t                   ctl_head    [NumLinks];
  logic                        ctl_pop     [NumLinks];
  beat_t                       ctl_beat    [NumLinks];

  // Receive side
  logic                        rx_valid_in [NumLinks];
  beat_t                       rx_data_in  [NumLinks];
  beat_t                       rx_data_q   [NumLinks];
  logic                        rx_error_q  [NumLinks];
  logic                        rx_hello_q  [NumLinks];
  logic                        rx_ctl_q    [NumLinks];
  logic                        rx_report_q [NumLinks];
  logic                        rx_control  [NumLinks];
  logic         [   KindW-1:0] rx_kind     [NumLinks];
  link_tag_t                   rx_tag      [NumLinks];
  logic                        rx_epoch    [NumLinks];
  logic         [CtlZeroW-1:0] rx_zero     [NumLinks];
  dist_t                       rx_value    [NumLinks];
  report_beat_t                rx_report   [NumLinks];
  logic                        rx_malformed[NumLinks];
  logic                        rx_hello    [NumLinks];

  // Check the queue size, which is one held beat per tag
  if (LinkQueueDepth != NumLinkTags) begin : g_depth_check
    $error("lsc_link: LinkQueueDepth must equal NumLinkTags");
  end

  // Count the idle cycle and the quiet time after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      life_q <= LifeStart;
    end else if (life_q != '0) begin
      life_q <= life_q - 1'b1;
    end
  end

  // Keep the quiet time in a flag of its own, because it gates the decoded
  // beats on the path into the phase-0 decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_q <= 1'b1;
    end else begin
      quiet_q <= life_q > LifeW'(1);
    end
  end

  assign hello_load = life_q == LifeStart;

  assign rx_valid_in[LinkEast] = east_rx_valid;
  assign rx_data_in[LinkEast] = east_rx_data;
  assign rx_valid_in[LinkWest] = west_rx_valid;
  assign rx_data_in[LinkWest] = west_rx_data;

  for (genvar l = 0; l < NumLinks; l++) begin : g_link

    // Gather the reports of all tags into one beat
    always_comb begin
      report_any[l]  = 1'b0;
      report_beat[l] = '0;
      for (int t = 0; t < NumLinkTags; t++) begin
        if (rep.tx_report[l][t].valid) begin
          report_any[l] = 1'b1;
          report_beat[l].field[t] = rep.tx_report[l][t];
        end
      end
    end

    // Hold the control beats of a decision one register per tag. Every beat
    // of a phase-0 decision has left before the next decision, so sending the
    // lowest tag first keeps the order of a queue, and a beat arriving late in
    // the phase-0 cycle only has to pass a short select.
    always_comb begin
      for (int t = 0; t < NumLinkTags; t++) begin
        offered[l][t] = ctl.tx_valid[l][t];
      end
    end

    // Pick the oldest control beat, held or else from this cycle
    always_comb begin
      tag_vec_t pending;
      from_held[l] = held_q[l] != '0;
      pending = from_held[l] ? held_q[l] : offered[l];
      ctl_any[l] = pending != '0;
      ctl_sel[l] = pending & ~(pending - 1'b1);
      ctl_tag[l] = '0;
      ctl_head[l] = '0;
      for (int t = 0; t < NumLinkTags; t++) begin
        if (ctl_sel[l][t]) begin
          ctl_tag[l]  = link_tag_t'(t);
          ctl_head[l] = from_held[l] ? held_beat_q[l][t] : ctl.tx_beat[l][t];
        end
      end
    end

    // Reports go first, and a HELLO received empties the held beats before
    // the head can leave
    assign ctl_pop[l] = ctl_any[l] && !report_any[l] && !hello_load && !rx_hello_q[l];

    assign ctl_beat[l] = control_beat(
        ctl_head[l].kind, ctl_tag[l], ctl_head[l].epoch, ctl_head[l].value
    );

    // Keep what did not leave
    assign held_next[l] = (held_q[l] | offered[l]) & ~(ctl_pop[l] ? ctl_sel[l] : '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q[l] <= '0;
        for (int t = 0; t < NumLinkTags; t++) begin
          held_beat_q[l][t] <= '0;
        end
      end else begin
        held_q[l] <= rx_hello_q[l] ? '0 : held_next[l];
        for (int t = 0; t < NumLinkTags; t++) begin
          if (offered[l][t]) begin
            held_beat_q[l][t] <= ctl.tx_beat[l][t];
          end
        end
      end
    end

    // Load the transmit register
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tx_valid_q[l] <= 1'b0;
        tx_data_q[l]  <= '0;
      end else if (hello_load) begin
        tx_valid_q[l] <= 1'b1;
        tx_data_q[l]  <= control_beat(LinkHello, '0, 1'b0, '0);
      end else if (report_any[l]) begin
        tx_valid_q[l] <= 1'b1;
        tx_data_q[l]  <= report_beat[l];
      end else if (ctl_pop[l]) begin
        tx_valid_q[l] <= 1'b1;
        tx_data_q[l]  <= ctl_beat[l];
      end else begin
        tx_valid_q[l] <= 1'b0;
        tx_data_q[l]  <= '0;
      end
    end

    // Split the received beat into its fields
    assign rx_control[l] = rx_data_in[l][LinkControlBit];
    assign rx_kind[l] = rx_data_in[l][LinkKindLsb+:KindW];
    assign rx_tag[l] = rx_data_in[l][LinkCtlTagLsb+:LinkTagW];
    assign rx_epoch[l] = rx_data_in[l][LinkEpochBit];
    assign rx_zero[l] = rx_data_in[l][CtlZeroLsb+:CtlZeroW];
    assign rx_value[l] = rx_data_in[l][LinkValueLsb+:DistW];

    // Check the beat format
    always_comb begin
      rx_malformed[l] = 1'b0;
      if (rx_control[l]) begin
        case (rx_kind[l])
          LinkReady, LinkGo: rx_malformed[l] = rx_zero[l] != '0;
          LinkSplitGo: rx_malformed[l] = rx_zero[l] != '0 || rx_value[l] != '0;
          LinkHello: begin
            rx_malformed[l] = rx_tag[l] != '0 || rx_epoch[l] || rx_zero[l] != '0
                || rx_value[l] != '0;
          end
          default: rx_malformed[l] = 1'b1;
        endcase
      end else begin
        rx_malformed[l] = rx_data_in[l][LinkControlBit-1-:ReportZeroW] != '0;
      end
    end

    assign rx_hello[l] = rx_control[l] && rx_kind[l] == LinkHello;

    // Register the beat with its decode, which keeps the format check off the
    // path from the receive register into the phase-0 decision
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rx_data_q[l]   <= '0;
        rx_error_q[l]  <= 1'b0;
        rx_hello_q[l]  <= 1'b0;
        rx_ctl_q[l]    <= 1'b0;
        rx_report_q[l] <= 1'b0;
      end else begin
        rx_data_q[l]   <= rx_data_in[l];
        rx_error_q[l]  <= rx_valid_in[l] && rx_malformed[l];
        rx_hello_q[l]  <= rx_valid_in[l] && !rx_malformed[l] && rx_hello[l];
        rx_ctl_q[l]    <= rx_valid_in[l] && !rx_malformed[l] && rx_control[l] && !rx_hello[l];
        rx_report_q[l] <= rx_valid_in[l] && !rx_malformed[l] && !rx_control[l];
      end
    end

    assign rx_report[l] = rx_data_q[l];

    // Decode the beat, dropping all but HELLO in the quiet time
    always_comb begin
      ctl.rx_valid[l] = rx_ctl_q[l] && !quiet_q;
      ctl.rx_tag[l]   = '0;
      ctl.rx_beat[l]  = '0;
      if (ctl.rx_valid[l]) begin
        ctl.rx_tag[l] = rx_data_q[l][LinkCtlTagLsb+:LinkTagW];
        ctl.rx_beat[l].kind = link_kind_e'(rx_data_q[l][LinkKindLsb+:KindW]);
        ctl.rx_beat[l].epoch = rx_data_q[l][LinkEpochBit];
        ctl.rx_beat[l].value = rx_data_q[l][LinkValueLsb+:DistW];
      end
    end

    always_comb begin
      for (int t = 0; t < NumLinkTags; t++) begin
        rep.rx_report[l][t] = '0;
        if (rx_report_q[l] && !quiet_q && rx_report[l].field[t].valid) begin
          rep.rx_report[l][t] = rx_report[l].field[t];
        end
      end
    end

    assign ctl.hello[l] = rx_hello_q[l];
    assign rep.hello[l] = rx_hello_q[l];
    assign events.link_error[l] = rx_error_q[l];
  end

  // Drive the ports, holding valid low from the first cycle of reset
  assign east_tx_valid = tx_valid_q[LinkEast] && rst_n;
  assign east_tx_data  = tx_data_q[LinkEast];
  assign west_tx_valid = tx_valid_q[LinkWest] && rst_n;
  assign west_tx_data  = tx_data_q[LinkWest];

endmodule
