// Cross-boundary seam parity monitor

// Bound into every lsc_top. The owner of a cross-instance merge times its
// joint parity from the edge that accepts the later of the two halves' last
// seam beats to the edge at which the parity reaches the commit unit, with
// the seam events that the parity checker of each block exports. The partner
// hands its half over through lsc_tb_pkg, marked with the edge that opened
// its readout window, which both blocks share because they run in phase. The partner also times the decode
// of each partial report at the owner from its readout lanes, which the
// link's timing puts one edge after the beat leaves this block.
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
    input logic [               31:0]       west_tx_data,
    input logic                             boundary,
    input logic                             seam_beat     [NumContexts],
    input logic                             pair_busy     [NumContexts],
    input logic                             pair_owner    [NumContexts],
    input logic                             pair_west     [NumContexts],
    input logic [                1:0]       pair_tag      [NumContexts],
    input logic                             partial_sent  [NumContexts],
    input logic                             partial_erased[NumContexts],
    input logic                             joint_parity  [NumContexts],
    input logic                             joint_erased  [NumContexts]
);

  localparam int JointLatencyMax = 7;

  longint count;
  logic [NumWords-1:0] watched[NumLinks][NumLinkTags];
  int round_tag[NumLinks][NumLinkTags];
  logic [NumWords-1:0] seen[NumLinks][NumLinkTags];
  longint last_beat[NumLinks][NumLinkTags];
  int worst;
  int samples;
  int erased_reports;

  // Chain position, set by the testbench, and the owner's own halves
  int position;
  bit own_seen[NumContexts];
  longint own_accepted[NumContexts];
  longint window;
  int joint_worst;
  int joint_samples;
  int joint_untimed;
  int joint_late;

  initial begin
    count = 0;
    worst = 0;
    samples = 0;
    erased_reports = 0;
    joint_worst = 0;
    joint_samples = 0;
    joint_untimed = 0;
    joint_late = 0;
    for (int c = 0; c < NumContexts; c++) own_seen[c] = 1'b0;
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

  function automatic int wire_of(int c);
    return chain_wire(position, pair_west[c] === 1'b1 ? LinkWest : LinkEast);
  endfunction

  // Hand the partner's half of a parity round to the owner's monitor
  function automatic void send_half(int c);
    partial_half_t half;
    half.window = window;
    half.accepted = own_accepted[c];
    half.timed = own_seen[c] && partial_erased[c] === 1'b0;
    partial_halves[wire_of(c)][int'(pair_tag[c])].push_back(half);
  endfunction

  // Time the owner's joint parity against the later half. A round with an
  // erased half, or with the neighbor model as partner, is counted untimed.
  function automatic void take_joint(int c);
    int link_wire, tag, found, edges;
    longint later;
    link_wire = wire_of(c);
    tag = int'(pair_tag[c]);
    found = -1;
    if (own_seen[c])
      foreach (partial_halves[link_wire][tag][i])
      if (found < 0 && partial_halves[link_wire][tag][i].window == window) found = i;
    if (found < 0 || joint_erased[c] !== 1'b0 || !partial_halves[link_wire][tag][found].timed) begin
      joint_untimed++;
      if (found >= 0)
        for (int i = 0; i <= found; i++) void'(partial_halves[link_wire][tag].pop_front());
      return;
    end
    later = partial_halves[link_wire][tag][found].accepted;
    if (own_accepted[c] > later) later = own_accepted[c];
    for (int i = 0; i <= found; i++) void'(partial_halves[link_wire][tag].pop_front());
    edges = int'(count - later);
    joint_samples++;
    if (edges > joint_worst) joint_worst = edges;
    if (edges > JointLatencyMax) begin
      joint_late++;
      $error(
          "context %0d: joint parity reached the commit unit %0d edges after the later half's last seam beat, over %0d",
          c, edges, JointLatencyMax);
    end
  endfunction

  always @(posedge clk) begin
    count++;

    // Seam halves and joint parities, beats being one edge past the lanes
    if (rst_n !== 1'b1) begin
      for (int c = 0; c < NumContexts; c++) own_seen[c] = 1'b0;
    end else begin
      for (int c = 0; c < NumContexts; c++) begin
        if (pair_busy[c] === 1'b1 && pair_owner[c] === 1'b1 && joint_parity[c] === 1'b1)
          take_joint(c);
        if (pair_busy[c] === 1'b1 && pair_owner[c] === 1'b0 && partial_sent[c] === 1'b1)
          send_half(c);
        if (boundary === 1'b1) own_seen[c] = 1'b0;
        else if (seam_beat[c] === 1'b1) begin
          own_seen[c] = 1'b1;
          own_accepted[c] = count - 1;
        end
      end
      if (boundary === 1'b1) window = count;
    end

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
