// Link protocol monitor between two blocks

module lsc_link_monitor
  import lsc_tb_pkg::*;
  import lsc_link_pkg::*;
#(
    // A side that is a neighbor model is not checked, because tests make it
    // break the protocol on purpose. Its beats still move the other side.
    parameter bit CheckWest = 1'b1,
    parameter bit CheckEast = 1'b1
) (
    input logic          clk,
    input longint        cycle,
    input logic          round_sync,
    input logic          west_rst_n,
    input int            west_deadline,
    input logic          west_valid,
    input logic   [31:0] west_data,
    input logic          east_rst_n,
    input int            east_deadline,
    input logic          east_valid,
    input logic   [31:0] east_data
);

  localparam longint Never = -1;
  localparam int Margin = 2;

  string name;
  int errors;
  int beats_checked;
  bit checked[2];

  // Per sender, 0 the west block and 1 the east block
  bit in_reset[2];
  longint released[2];
  longint grace_until[2];
  bit hello_due[2];
  int phase;
  bit phase_known;

  // Per sender and tag
  bit go_epoch[2][NumLinkTags];
  bit go_sent[2][NumLinkTags];
  bit go_pair_epoch[2][NumLinkTags];
  bit ready_epoch[2][NumLinkTags];
  bit ready_snapshot[2][NumLinkTags];
  bit held[2][NumLinkTags];
  bit pair_valid[2][NumLinkTags];
  bit pair_epoch[2][NumLinkTags];
  bit uncertain[2][NumLinkTags];

  initial begin
    name = $sformatf("%m");
    checked[0] = CheckWest;
    checked[1] = CheckEast;
    phase_known = 1'b0;
    for (int s = 0; s < 2; s++) begin
      in_reset[s] = 1'b1;
      released[s] = Never;
      grace_until[s] = Never;
      hello_due[s] = 1'b0;
      clear_side(s);
    end
  end

  function automatic string side_name(int s);
    return s == 0 ? "west block" : "east block";
  endfunction

  // Errors of a side that is not checked are dropped
  function automatic void monitor_error(int s, string message);
    if (!checked[s]) return;
    errors++;
    $error("%s: cycle %0d: %s", name, cycle, message);
  endfunction

  function automatic void clear_side(int s);
    for (int t = 0; t < NumLinkTags; t++) begin
      go_epoch[s][t] = 1'b0;
      go_sent[s][t] = 1'b0;
      ready_epoch[s][t] = 1'b0;
      ready_snapshot[s][t] = 1'b0;
      held[s][t] = 1'b0;
      pair_valid[s][t] = 1'b0;
      uncertain[s][t] = 1'b0;
    end
  endfunction

  // Receiver drops every beat but HELLO from its release for the quiet time
  function automatic int quiet_state(int r, longint decode_cycle);
    if (in_reset[r] || released[r] == Never) return 1;
    if (decode_cycle < released[r] + 1 - Margin || decode_cycle > released[r] + LinkQuietCycles + Margin)
      return 0;
    if (decode_cycle > released[r] + 1 + Margin && decode_cycle < released[r] + LinkQuietCycles - Margin)
      return 1;
    return 2;
  endfunction

  // Reports leave by phase D+5 of the sender, control beats of a phase-0
  // decision by phase 8
  function automatic void check_phase(int s, link_beat_t d);
    int deadline, last;
    if (!phase_known || (d.control && d.kind == KindHello)) return;
    if (d.control) begin
      if (phase < 1 || phase > 8)
        monitor_error(
            s, $sformatf(
            "%s sent %s in phase %0d, outside phases 1 to 8", side_name(s), kind_name(d.kind), phase
            ));
      return;
    end
    deadline = s == 0 ? west_deadline : east_deadline;
    last = deadline + 5;
    if (last < 64 ? (phase < 1 || phase > last) : (phase > last - 64 && phase < 1))
      monitor_error(s, $sformatf(
                    "%s sent a report in phase %0d, after phase %0d", side_name(s), phase, last));
  endfunction

  function automatic void check_beat(int s, logic [31:0] beat);
    link_beat_t d;
    int r;
    r = 1 - s;
    beats_checked++;
    d = decode_beat(beat);
    if (in_reset[s] || cycle == released[s]) begin
      monitor_error(
          s, $sformatf(
          "%s sent %s in reset or in the first cycle after it", side_name(s), beat_text(beat)));
      return;
    end
    if (!d.well_formed) begin
      monitor_error(s, $sformatf(
                    "%s sent the malformed beat %08h: %s", side_name(s), beat, d.problem));
      return;
    end

    // HELLO in the second cycle after reset and at no other time. A neighbor
    // model resets itself when it sends one.
    if (d.control && d.kind == KindHello) begin
      if (!hello_due[s]) monitor_error(s, $sformatf("%s sent HELLO without a reset", side_name(s)));
      hello_due[s] = 1'b0;
      if (!checked[s]) clear_side(s);
      if (!in_reset[r]) begin
        clear_side(r);
        grace_until[r] = cycle + 3;
      end
      return;
    end
    if (hello_due[s]) begin
      monitor_error(s, $sformatf("%s sent %s before its HELLO", side_name(s), beat_text(beat)));
      hello_due[s] = 1'b0;
    end
    check_phase(s, d);
    if (cycle <= grace_until[s]) return;

    // Epochs
    if (d.control) begin
      int t;
      t = d.tag;
      case (d.kind)
        KindReady: begin
          if (!uncertain[s][t] && d.epoch != ready_snapshot[s][t])
            monitor_error(s, $sformatf(
                          "%s sent READY on tag %0d with epoch %0d, expected %0d",
                          side_name(
                              s
                          ),
                          t,
                          d.epoch,
                          ready_snapshot[s][t]
                          ));
          held[s][t] = 1'b1;
        end
        KindGo: begin
          if (!uncertain[s][t] && d.epoch != go_epoch[s][t])
            monitor_error(s, $sformatf(
                          "%s sent GO on tag %0d with epoch %0d, expected %0d",
                          side_name(
                              s
                          ),
                          t,
                          d.epoch,
                          go_epoch[s][t]
                          ));
          go_pair_epoch[s][t] = d.epoch;
          go_sent[s][t] = 1'b1;
          go_epoch[s][t] = !d.epoch;
          // Only a GO that a held partner expects starts its pairing
          case (quiet_state(
              r, cycle + 1
          ))
            0: begin
              if (held[r][t] && d.epoch == ready_epoch[r][t]) begin
                ready_epoch[r][t] = !d.epoch;
                pair_epoch[r][t] = d.epoch;
                pair_valid[r][t] = 1'b1;
                held[r][t] = 1'b0;
              end
            end
            1: ;
            default: uncertain[r][t] = 1'b1;
          endcase
        end
        default: begin
          if (!go_sent[s][t]) begin
            if (!uncertain[s][t])
              monitor_error(s, $sformatf(
                            "%s sent SPLIT-GO on tag %0d with no GO before it", side_name(s), t));
          end else if (d.epoch != go_pair_epoch[s][t])
            monitor_error(s, $sformatf(
                          "%s sent SPLIT-GO on tag %0d with epoch %0d, its GO had %0d",
                          side_name(
                              s
                          ),
                          t,
                          d.epoch,
                          go_pair_epoch[s][t]
                          ));
        end
      endcase
    end else begin
      for (int t = 0; t < NumLinkTags; t++) begin
        if (!d.reports[t].valid || uncertain[s][t]) continue;
        if (!pair_valid[s][t])
          monitor_error(s, $sformatf(
                        "%s sent a report on tag %0d without a pairing", side_name(s), t));
        else if (d.reports[t].epoch != pair_epoch[s][t])
          monitor_error(s, $sformatf(
                        "%s sent a report on tag %0d with epoch %0d, its GO had %0d",
                        side_name(
                            s
                        ),
                        t,
                        d.reports[t].epoch,
                        pair_epoch[s][t]
                        ));
      end
    end
  endfunction

  always @(posedge clk) begin
    logic rst_n[2];
    logic valid[2];
    logic [31:0] data[2];
    rst_n[0] = west_rst_n;
    rst_n[1] = east_rst_n;
    valid[0] = west_valid;
    valid[1] = east_valid;
    data[0]  = west_data;
    data[1]  = east_data;

    // Resets
    for (int s = 0; s < 2; s++) begin
      if (rst_n[s] !== 1'b1) begin
        in_reset[s]  = 1'b1;
        hello_due[s] = 1'b0;
      end else if (in_reset[s]) begin
        in_reset[s] = 1'b0;
        released[s] = cycle;
        clear_side(s);
      end else if (cycle == released[s] + 1) begin
        hello_due[s] = 1'b1;
      end
    end

    // Snapshot of the partner epochs that a phase-0 decision uses
    if (phase_known && phase == 0)
      for (int s = 0; s < 2; s++)
      for (int t = 0; t < NumLinkTags; t++) ready_snapshot[s][t] = ready_epoch[s][t];

    for (int s = 0; s < 2; s++) begin
      if (!in_reset[s] && $isunknown(valid[s]))
        monitor_error(s, $sformatf("%s has an unknown tx_valid", side_name(s)));
      if (!in_reset[s] && valid[s] === 1'b0 && data[s] !== '0)
        monitor_error(s, $sformatf("%s drives tx_data %08h with tx_valid low", side_name(s), data[s]
                      ));
      if (valid[s] === 1'b1) check_beat(s, data[s]);
      else if (hello_due[s]) begin
        monitor_error(s, $sformatf("%s sent no HELLO in the second cycle after reset", side_name(s)
                      ));
        hello_due[s] = 1'b0;
      end
    end

    // Phase of the next cycle
    if (round_sync === 1'b1) begin
      phase = 0;
      phase_known = 1'b1;
    end else if (phase_known) phase = (phase + 1) % RoundCycles;
  end

  final $display("%s: %0d link beats checked, %0d protocol errors", name, beats_checked, errors);

endmodule
