// Readout lane model
//
//   set_idle(input int percent)
//   set_seed(input logic [63:0] seed)
//   send_words(input int tag, input logic [63:0] words, input logic [15:0] results[64])
//   send_beat(input int lane, input logic [31:0] beat)
//   send_beat_at(input int lane, input logic [31:0] beat, input longint cycle)
//   wait_idle()
//
// send_words spreads the chosen words over the four lanes in a random order and
// returns when every beat was accepted. A lane holds a beat until it is taken.
// send_beat_at presents its beat in the given cycle of the testbench counter,
// ahead of any queued beat on that lane.

module lsc_lane_bfm
  import lsc_tb_pkg::*;
(
    input  logic                               clk,
    input  longint                             cycle,
    output logic   [NumReadoutLanes-1:0]       tvalid,
    input  logic   [NumReadoutLanes-1:0]       tready,
    output logic   [NumReadoutLanes-1:0][31:0] tdata
);

  int idle_percent;
  logic [63:0] rng;
  logic [31:0] pending[NumReadoutLanes][$];
  logic [31:0] forced_beat[NumReadoutLanes];
  longint forced_cycle[NumReadoutLanes];
  bit forced[NumReadoutLanes];
  bit showing_forced[NumReadoutLanes];
  bit presented[NumReadoutLanes];
  longint unsigned beats_sent;

  initial begin
    tvalid = '0;
    tdata = '0;
    rng = 64'h1A9E_0000_0000_0001;
    for (int lane = 0; lane < NumReadoutLanes; lane++) begin
      forced[lane] = 1'b0;
      showing_forced[lane] = 1'b0;
      presented[lane] = 1'b0;
    end
  end

  task automatic set_idle(input int percent);
    idle_percent = percent;
  endtask

  task automatic set_seed(input logic [63:0] seed);
    rng = seed;
  endtask

  // Take accepted beats off their lanes
  always @(posedge clk) begin
    for (int lane = 0; lane < NumReadoutLanes; lane++) begin
      if (tvalid[lane] === 1'b1 && tready[lane] === 1'b1) begin
        beats_sent++;
        presented[lane] = 1'b0;
        if (showing_forced[lane]) forced[lane] = 1'b0;
        else void'(pending[lane].pop_front());
      end
    end
  end

  // Present the next beat on every lane
  always @(negedge clk) begin
    for (int lane = 0; lane < NumReadoutLanes; lane++) begin
      if (presented[lane]) continue;
      showing_forced[lane] = 1'b0;
      if (forced[lane] && cycle >= forced_cycle[lane]) begin
        tvalid[lane] = 1'b1;
        tdata[lane] = forced_beat[lane];
        showing_forced[lane] = 1'b1;
        presented[lane] = 1'b1;
      end else if (pending[lane].size() > 0 && !forced[lane] && !rng_percent(
              rng, idle_percent
          )) begin
        tvalid[lane] = 1'b1;
        tdata[lane] = pending[lane][0];
        presented[lane] = 1'b1;
      end else begin
        tvalid[lane] = 1'b0;
        tdata[lane]  = '0;
      end
    end
  end

  task automatic wait_idle();
    bit busy;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int lane = 0; lane < NumReadoutLanes; lane++)
      if (pending[lane].size() > 0 || forced[lane]) busy = 1'b1;
    end while (busy);
  endtask

  task automatic send_words(input int tag, input logic [63:0] words,
                            input logic [15:0] results[NumWords]);
    int order[$];
    for (int w = 0; w < NumWords; w++) if (words[w]) order.push_back(w);

    // Shuffle, then deal to the lanes
    for (int i = order.size() - 1; i > 0; i--) begin
      int j, swap;
      j = rng_below(rng, i + 1);
      swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    foreach (order[i]) begin
      int lane;
      lane = rng_below(rng, NumReadoutLanes);
      pending[lane].push_back(readout_beat(tag, order[i], results[order[i]]));
    end
    wait_idle();
  endtask

  task automatic send_beat(input int lane, input logic [31:0] beat);
    pending[lane].push_back(beat);
    wait_idle();
  endtask

  task automatic send_beat_at(input int lane, input logic [31:0] beat, input longint at_cycle);
    while (forced[lane]) @(posedge clk);
    forced_beat[lane] = beat;
    forced_cycle[lane] = at_cycle;
    forced[lane] = 1'b1;
    while (forced[lane]) @(posedge clk);
  endtask

endmodule
