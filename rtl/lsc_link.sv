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
  localparam int unsigned LevelW = $clog2(LinkQueueDepth) + 1;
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
  typedef logic [LevelW-1:0] level_t;

  typedef struct packed {
    link_tag_t tag;
    link_ctl_t beat;
  } queue_entry_t;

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
  queue_entry_t                queue_q     [NumLinks] [LinkQueueDepth];
  level_t                      level_q     [NumLinks];
  queue_entry_t                queue_next  [NumLinks] [LinkQueueDepth];
  level_t                      level_next  [NumLinks];
  logic                        report_any  [NumLinks];
  report_beat_t                report_beat [NumLinks];
  logic                        ctl_any     [NumLinks];
  queue_entry_t                ctl_head    [NumLinks];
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

    // Pick the oldest control beat, from the queue or else from this cycle
    always_comb begin
      ctl_any[l]  = level_q[l] != '0;
      ctl_head[l] = queue_q[l][0];
      if (level_q[l] == '0) begin
        for (int t = NumLinkTags - 1; t >= 0; t--) begin
          if (ctl.tx_valid[l][t]) begin
            ctl_any[l]  = 1'b1;
            ctl_head[l] = '{tag: link_tag_t'(t), beat: ctl.tx_beat[l][t]};
          end
        end
      end
    end

    // Reports go first, and a HELLO received empties the queue before it can
    // send its head
    assign ctl_pop[l] = ctl_any[l] && !report_any[l] && !hello_load && !rx_hello_q[l];

    assign ctl_beat[l] = control_beat(
        ctl_head[l].beat.kind, ctl_head[l].tag, ctl_head[l].beat.epoch, ctl_head[l].beat.value
    );

    // Shift out the head, then append this cycle's beats in tag order
    always_comb begin
      logic   bypass;
      level_t slot;
      queue_next[l] = queue_q[l];
      bypass = ctl_pop[l] && level_q[l] == '0;
      slot = level_q[l];
      if (ctl_pop[l] && level_q[l] != '0) begin
        for (int i = 0; i < LinkQueueDepth - 1; i++) begin
          queue_next[l][i] = queue_q[l][i+1];
        end
        slot = level_q[l] - 1'b1;
      end
      for (int t = 0; t < NumLinkTags; t++) begin
        if (ctl.tx_valid[l][t]) begin
          if (bypass) begin
            bypass = 1'b0;
          end else begin
            if (slot < level_t'(LinkQueueDepth)) begin
              queue_next[l][slot[LevelW-2:0]] = '{tag: link_tag_t'(t), beat: ctl.tx_beat[l][t]};
            end
            slot = slot + 1'b1;
          end
        end
      end
      level_next[l] = rx_hello_q[l] ? '0 : slot;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        level_q[l] <= '0;
        for (int i = 0; i < LinkQueueDepth; i++) begin
          queue_q[l][i] <= '0;
        end
      end else begin
        level_q[l] <= level_next[l];
        queue_q[l] <= queue_next[l];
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
