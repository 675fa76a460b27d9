// Neighbor instance model on one link

module lsc_neighbor_bfm
  import lsc_tb_pkg::*;
  import lsc_link_pkg::*;
(
    input  logic          clk,
    input  longint        cycle,
    input  logic          rx_valid,
    input  logic   [31:0] rx_data,
    output logic          tx_valid,
    output logic   [31:0] tx_data
);

  localparam longint Never = -1;

  string name;
  int errors;
  bit verbose;

  // Cadence of the block on the other end, set by the test
  longint phase0_cycle;
  int block_deadline;
  int report_phase;

  // Beats to send, kept in cycle order
  logic [31:0] tx_queue[$];
  longint tx_at[$];
  logic [31:0] sent[$];
  longint sent_cycle[$];

  // Beats received from the block
  logic [31:0] received[$];
  longint received_cycle[$];
  longint quiet_until;
  int dropped_in_quiet;

  // Owner behaviour, one entry per tag
  bit owner_on[NumLinkTags];
  int owner_distance[NumLinkTags];
  bit owner_epoch[NumLinkTags];
  bit go_held_back[NumLinkTags];
  int split_delay[NumLinkTags];
  bit ready_latched[NumLinkTags];
  int ready_distance[NumLinkTags];
  int stale_ready[NumLinkTags];
  bit own_active[NumLinkTags];
  bit own_epoch[NumLinkTags];
  int own_length[NumLinkTags];
  longint own_go_round[NumLinkTags];
  longint own_split_go_round[NumLinkTags];
  longint own_split_round[NumLinkTags];
  bit own_split_sent[NumLinkTags];
  int own_pairings[NumLinkTags];
  report_t own_reports[NumLinkTags][$];
  longint own_report_cycle[NumLinkTags][$];

  // Partner behaviour, one entry per tag
  bit partner_on[NumLinkTags];
  int partner_distance[NumLinkTags];
  bit partner_epoch[NumLinkTags];
  bit partner_held[NumLinkTags];
  bit part_active[NumLinkTags];
  bit part_epoch[NumLinkTags];
  int part_length[NumLinkTags];
  longint part_first_round[NumLinkTags];
  longint part_split_round[NumLinkTags];
  int part_pairings[NumLinkTags];
  bit part_parity[NumLinkTags][int];
  bit part_erased[NumLinkTags][int];
  bit part_skip[NumLinkTags][int];
  int part_phase_shift[NumLinkTags][int];

  initial begin
    name = $sformatf("%m");
    tx_valid = 1'b0;
    tx_data = '0;
    phase0_cycle = Never;
    block_deadline = 48;
    report_phase = 53;
    quiet_until = Never;
    clear_protocol();
  end

  //--------------------------------------------------------------------------
  // Cadence
  //--------------------------------------------------------------------------

  task automatic set_cadence(input longint first_phase0, input int deadline);
    phase0_cycle   = first_phase0;
    block_deadline = deadline;
    report_phase   = deadline + 5;
  endtask

  function automatic longint round_of(longint at_cycle);
    if (phase0_cycle == Never || at_cycle < phase0_cycle) return Never;
    return (at_cycle - phase0_cycle) / RoundCycles;
  endfunction

  function automatic int phase_of(longint at_cycle);
    if (phase0_cycle == Never || at_cycle < phase0_cycle) return -1;
    return int'((at_cycle - phase0_cycle) % RoundCycles);
  endfunction

  // Phases past 63 fall into the next round
  function automatic longint cycle_of(longint round, int phase);
    return phase0_cycle + round * RoundCycles + phase;
  endfunction

  function automatic string when(longint at_cycle);
    if (round_of(at_cycle) == Never) return $sformatf("cycle %0d", at_cycle);
    return $sformatf(
        "cycle %0d (round %0d phase %0d)", at_cycle, round_of(at_cycle), phase_of(at_cycle)
    );
  endfunction

  function automatic void bfm_error(string message);
    errors++;
    $error("%s: %s", name, message);
  endfunction

  //--------------------------------------------------------------------------
  // Transmit side
  //--------------------------------------------------------------------------

  // Queue a beat for a cycle. Reports due in the same cycle share one beat.
  function automatic void send_at(logic [31:0] beat, longint at_cycle);
    int index;
    if (!beat[31])
      foreach (tx_queue[i])
      if (tx_at[i] == at_cycle && !tx_queue[i][31]) begin
        tx_queue[i] |= beat;
        return;
      end
    index = tx_queue.size();
    for (int i = 0; i < tx_queue.size(); i++)
    if (tx_at[i] > at_cycle) begin
      index = i;
      break;
    end
    tx_queue.insert(index, beat);
    tx_at.insert(index, at_cycle);
  endfunction

  function automatic void send(logic [31:0] beat);
    send_at(beat, cycle + 1);
  endfunction

  function automatic void send_at_phase(logic [31:0] beat, longint round, int phase);
    send_at(beat, cycle_of(round, phase));
  endfunction

  function automatic void flush_tx();
    tx_queue.delete();
    tx_at.delete();
  endfunction

  // Drive the oldest due beat. A beat that meets a busy cycle slips by one.
  always @(negedge clk) begin
    if (tx_queue.size() > 0 && tx_at[0] <= cycle) begin
      if (tx_at[0] < cycle && verbose)
        $display("%s: beat for cycle %0d slipped to %0d", name, tx_at[0], cycle);
      tx_valid = 1'b1;
      tx_data  = tx_queue.pop_front();
      void'(tx_at.pop_front());
      sent.push_back(tx_data);
      sent_cycle.push_back(cycle);
      $display("%s: %s sent %s", name, when(cycle), beat_text(tx_data));
    end else begin
      tx_valid = 1'b0;
      tx_data  = '0;
    end
  end

  //--------------------------------------------------------------------------
  // Receive side
  //--------------------------------------------------------------------------

  function automatic bit is_kind(logic [31:0] beat, int kind, int tag);
    link_beat_t d;
    d = decode_beat(beat);
    if (kind < 0) return !d.control && (tag < 0 || d.reports[tag].valid);
    return d.control && d.kind == kind && (tag < 0 || kind == KindHello || d.tag == tag);
  endfunction

  // First received beat of a kind from a cycle on, -1 for a report
  function automatic int find_beat(int kind, int tag, longint from_cycle);
    foreach (received[i])
    if (received_cycle[i] >= from_cycle && is_kind(received[i], kind, tag)) return i;
    return -1;
  endfunction

  function automatic int count_beats(int kind, int tag, longint from_cycle, longint to_cycle);
    int n;
    n = 0;
    foreach (received[i])
    if (received_cycle[i] >= from_cycle && received_cycle[i] <= to_cycle && is_kind(
            received[i], kind, tag
        ))
      n++;
    return n;
  endfunction

  function automatic int beats_between(longint from_cycle, longint to_cycle);
    int n;
    n = 0;
    foreach (received_cycle[i])
    if (received_cycle[i] >= from_cycle && received_cycle[i] <= to_cycle) n++;
    return n;
  endfunction

  // Wait for a beat, and give its log index or -1 after the given cycles
  task automatic wait_beat(input int kind, input int tag, input longint from_cycle,
                           input int cycles, output int index);
    longint limit;
    limit = cycle + cycles;
    index = find_beat(kind, tag, from_cycle);
    while (index < 0 && cycle < limit) begin
      @(posedge clk);
      #1;
      index = find_beat(kind, tag, from_cycle);
    end
  endtask

  task automatic expect_beat(input int kind, input int tag, input longint from_cycle,
                             input int cycles, input string what, output int index);
    wait_beat(kind, tag, from_cycle, cycles, index);
    if (index < 0)
      bfm_error($sformatf("no %s within %0d cycles of cycle %0d", what, cycles, from_cycle));
  endtask

  task automatic expect_no_beat(input int kind, input int tag, input longint from_cycle,
                                input longint to_cycle, input string what);
    int n;
    while (cycle <= to_cycle) @(posedge clk);
    #1;
    n = count_beats(kind, tag, from_cycle, to_cycle);
    if (n > 0)
      bfm_error($sformatf("%0d times %s between cycles %0d and %0d", n, what, from_cycle, to_cycle
                ));
  endtask

  always @(posedge clk) begin
    if (rx_valid === 1'b1) take_beat(rx_data, cycle);
    else if (rx_valid === 1'b0 && !$isunknown(rx_data) && rx_data != 0)
      bfm_error($sformatf("tx_data is %08h while tx_valid is low in %s", rx_data, when(cycle)));
    if (phase0_cycle != Never && cycle >= phase0_cycle && phase_of(cycle) == 0)
      decide(round_of(cycle));
  end

  task automatic take_beat(input logic [31:0] beat, input longint at_cycle);
    link_beat_t d;
    d = decode_beat(beat);
    received.push_back(beat);
    received_cycle.push_back(at_cycle);
    $display("%s: %s received %s", name, when(at_cycle), beat_text(beat));
    if (!d.well_formed) begin
      bfm_error($sformatf("malformed beat %08h in %s: %s", beat, when(at_cycle), d.problem));
      return;
    end
    if (quiet_until != Never && at_cycle <= quiet_until && !(d.control && d.kind == KindHello))
    begin
      dropped_in_quiet++;
      return;
    end
    if (d.control) begin
      case (d.kind)
        KindHello: take_hello();
        KindReady: take_ready(d, at_cycle);
        KindGo: take_go(d, at_cycle);
        default: take_split_go(d, at_cycle);
      endcase
    end else begin
      for (int t = 0; t < NumLinkTags; t++)
      if (d.reports[t].valid) take_report(t, d.reports[t], at_cycle);
    end
  endtask

  //--------------------------------------------------------------------------
  // Protocol state
  //--------------------------------------------------------------------------

  function automatic void clear_protocol();
    for (int t = 0; t < NumLinkTags; t++) begin
      owner_epoch[t] = 1'b0;
      ready_latched[t] = 1'b0;
      own_active[t] = 1'b0;
      own_split_sent[t] = 1'b0;
      partner_epoch[t] = 1'b0;
      partner_held[t] = 1'b0;
      part_active[t] = 1'b0;
    end
  endfunction

  // Drop every report still queued for a tag
  function automatic void drop_reports(int tag);
    for (int i = tx_queue.size() - 1; i >= 0; i--)
    if (!tx_queue[i][31]) begin
      tx_queue[i][6*tag+:6] = '0;
      if (tx_queue[i] == 0) begin
        tx_queue.delete(i);
        tx_at.delete(i);
      end
    end
  endfunction

  // A HELLO from the block ends every pairing and clears the epochs
  function automatic void take_hello();
    for (int t = 0; t < NumLinkTags; t++) if (part_active[t]) drop_reports(t);
    clear_protocol();
  endfunction

  // Reset of the modelled neighbor: lose the queue, send HELLO in the second
  // cycle and drop what arrives in the quiet time
  task automatic neighbor_reset();
    flush_tx();
    for (int t = 0; t < NumLinkTags; t++) partner_on[t] = 1'b0;
    for (int t = 0; t < NumLinkTags; t++) owner_on[t] = 1'b0;
    clear_protocol();
    send_at(hello_beat(), cycle + 2);
    quiet_until = cycle + 2 + LinkQuietCycles;
  endtask

  //--------------------------------------------------------------------------
  // Owner behaviour
  //--------------------------------------------------------------------------

  // Answer READY with GO at the next phase 0, then SPLIT-GO as early as the
  // protocol allows plus the split delay, and check one report per round
  task automatic act_as_owner(input int tag, input int distance);
    owner_on[tag] = 1'b1;
    owner_distance[tag] = distance;
    go_held_back[tag] = 1'b0;
    split_delay[tag] = 0;
  endtask

  task automatic stop_owner(input int tag);
    owner_on[tag] = 1'b0;
  endtask

  function automatic void take_ready(link_beat_t d, longint at_cycle);
    if (!owner_on[d.tag]) return;
    if (d.epoch != owner_epoch[d.tag]) begin
      stale_ready[d.tag]++;
      return;
    end
    ready_latched[d.tag]  = 1'b1;
    ready_distance[d.tag] = d.value;
  endfunction

  function automatic void take_report(int tag, report_t field, longint at_cycle);
    int k;
    bit want_split, want_partial;
    longint due_round;
    if (!owner_on[tag]) return;
    if (!own_active[tag] || field.epoch != own_epoch[tag]) begin
      bfm_error($sformatf(
                "report of tag %0d with epoch %0d in %s matches no pairing",
                tag,
                field.epoch,
                when(
                    at_cycle
                )
                ));
      return;
    end
    own_reports[tag].push_back(field);
    own_report_cycle[tag].push_back(at_cycle);
    k = own_reports[tag].size();
    want_split = k > own_length[tag];
    want_partial = k == 1 || want_split;
    if (field.split != want_split || field.partial != want_partial)
      bfm_error($sformatf(
                "report %0d of tag %0d has split %0d and partial %0d, expected %0d and %0d",
                k,
                tag,
                field.split,
                field.partial,
                want_split,
                want_partial
                ));

    // Merge round k is round g+1+k after GO in round g, reported one round later
    due_round = want_split ? own_split_round[tag] + 1 : own_go_round[tag] + 2 + k;
    if (round_of(at_cycle) != due_round || phase_of(at_cycle) > block_deadline + 5)
      bfm_error($sformatf(
                "report %0d of tag %0d in %s, expected in round %0d by phase %0d",
                k,
                tag,
                when(
                    at_cycle
                ),
                due_round,
                block_deadline + 5
                ));
    if (want_split) own_active[tag] = 1'b0;
  endfunction

  //--------------------------------------------------------------------------
  // Partner behaviour
  //--------------------------------------------------------------------------

  // Send READY at every phase 0 from the next one until GO arrives, then one
  // report per merge round and one for the split
  task automatic act_as_partner(input int tag, input int distance);
    partner_on[tag] = 1'b1;
    partner_distance[tag] = distance;
    partner_held[tag] = 1'b1;
    part_parity[tag].delete();
    part_erased[tag].delete();
    part_skip[tag].delete();
    part_phase_shift[tag].delete();
  endtask

  task automatic stop_partner(input int tag);
    partner_on[tag]   = 1'b0;
    partner_held[tag] = 1'b0;
    if (part_active[tag]) drop_reports(tag);
    part_active[tag] = 1'b0;
  endtask

  // Round 0 is the split round, 1 to d the merge rounds
  task automatic set_partner_round(input int tag, input int round, input bit parity,
                                   input bit erased, input bit skip = 1'b0, input int shift = 0);
    part_parity[tag][round] = parity;
    part_erased[tag][round] = erased;
    part_skip[tag][round] = skip;
    part_phase_shift[tag][round] = shift;
  endtask

  function automatic void queue_report(int tag, int round, longint in_round);
    int phase;
    bit parity, erased;
    phase  = report_phase;
    parity = part_parity[tag].exists(round) ? part_parity[tag][round] : 1'b0;
    erased = part_erased[tag].exists(round) ? part_erased[tag][round] : 1'b0;
    if (part_phase_shift[tag].exists(round)) phase += part_phase_shift[tag][round];
    if (part_skip[tag].exists(round) && part_skip[tag][round]) return;
    send_at(report_beat(tag, report_field(part_epoch[tag], round == 0, round <= 1, parity, erased)),
            cycle_of(in_round, phase));
  endfunction

  function automatic void take_go(link_beat_t d, longint at_cycle);
    longint round;
    if (!partner_on[d.tag]) return;
    if (!partner_held[d.tag] || part_active[d.tag] || d.epoch != partner_epoch[d.tag]) begin
      bfm_error($sformatf(
                "GO of tag %0d epoch %0d in %s, with no partner held at that epoch",
                d.tag,
                d.epoch,
                when(
                    at_cycle
                )
                ));
      return;
    end
    round = round_of(at_cycle);
    part_epoch[d.tag] = partner_epoch[d.tag];
    partner_epoch[d.tag] = !partner_epoch[d.tag];
    partner_held[d.tag] = 1'b0;
    part_active[d.tag] = 1'b1;
    part_length[d.tag] = d.value;
    part_first_round[d.tag] = round + 2;
    part_split_round[d.tag] = Never;
    part_pairings[d.tag]++;
    if (d.value < partner_distance[d.tag])
      bfm_error($sformatf(
                "GO of tag %0d carries merge length %0d, below the distance %0d",
                d.tag,
                d.value,
                partner_distance[d.tag]
                ));
    for (int k = 1; k <= d.value; k++) queue_report(d.tag, k, round + 2 + k);
  endfunction

  function automatic void take_split_go(link_beat_t d, longint at_cycle);
    longint round;
    if (!partner_on[d.tag]) return;
    round = round_of(at_cycle);
    if (!part_active[d.tag] || part_split_round[d.tag] != Never || d.epoch != part_epoch[d.tag])
    begin
      bfm_error($sformatf(
                "SPLIT-GO of tag %0d epoch %0d in %s, with no merge waiting for it",
                d.tag,
                d.epoch,
                when(
                    at_cycle
                )
                ));
      return;
    end
    part_split_round[d.tag] = round + 2;
    if (round + 2 < part_first_round[d.tag] + part_length[d.tag])
      bfm_error($sformatf(
                "SPLIT-GO of tag %0d in %s puts the split inside the %0d merge rounds",
                d.tag,
                when(
                    at_cycle
                ),
                part_length[d.tag]
                ));
    queue_report(d.tag, 0, round + 3);
  endfunction

  //--------------------------------------------------------------------------
  // Phase-0 decisions
  //--------------------------------------------------------------------------

  task automatic decide(input longint round);
    for (int t = 0; t < NumLinkTags; t++) begin
      // Partner
      if (partner_on[t] && partner_held[t])
        send_at(ready_beat(t, partner_epoch[t], partner_distance[t]), cycle + 1);
      if (partner_on[t] && part_active[t] && part_split_round[t] != Never
            && round > part_split_round[t] + 1)
        part_active[t] = 1'b0;

      // Owner
      if (!owner_on[t]) continue;
      if (own_active[t] && !own_split_sent[t] && round >= own_split_go_round[t]) begin
        send_at(split_go_beat(t, own_epoch[t]), cycle + 1);
        own_split_sent[t]  = 1'b1;
        own_split_round[t] = round + 2;
      end else if (!own_active[t] && ready_latched[t] && !go_held_back[t]) begin
        own_length[t] = ready_distance[t] > owner_distance[t] ? ready_distance[t] :
            owner_distance[t];
        send_at(go_beat(t, owner_epoch[t], own_length[t]), cycle + 1);
        own_epoch[t] = owner_epoch[t];
        owner_epoch[t] = !owner_epoch[t];
        ready_latched[t] = 1'b0;
        own_active[t] = 1'b1;
        own_split_sent[t] = 1'b0;
        own_go_round[t] = round;
        own_split_go_round[t] = round + own_length[t] + split_delay[t];
        own_reports[t].delete();
        own_report_cycle[t].delete();
        own_pairings[t]++;
      end
    end
  endtask

endmodule
