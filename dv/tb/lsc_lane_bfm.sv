// Readout lane model
//
//   set_idle(input int percent)
//   set_seed(input logic [63:0] seed)
//   send_words(input int tag, input logic [63:0] words, input logic [15:0] results[64])
//   send_beat(input int lane, input logic [31:0] beat)
//   queue_beat_at(input int lane, input logic [31:0] beat, input longint cycle)
//   send_beat_at(input int lane, input logic [31:0] beat, input longint cycle)
//   wait_idle()
//
// send_words deals the chosen words to the four lanes in turn, in a random
// order, and returns when every beat was accepted. A lane holds a beat until
// it is taken. A timed beat goes out in its cycle of the testbench counter,
// and no other beat uses its lane while it waits.

module lsc_lane_bfm
  import lsc_tb_pkg::*;
(
    input  logic                               clk,
    input  longint                             cycle,
    output logic   [NumReadoutLanes-1:0]       tvalid,
    input  logic   [NumReadoutLanes-1:0]       tready,
    output logic   [NumReadoutLanes-1:0][31:0] tdata
);

  localparam int ShowingNone = 0;
  localparam int ShowingQueued = 1;
  localparam int ShowingTimed = 2;

  int idle_percent;
  logic [63:0] rng;
  logic [31:0] pending[NumReadoutLanes][$];
  logic [31:0] timed_beat[NumReadoutLanes][$];
  longint timed_cycle[NumReadoutLanes][$];
  int showing[NumReadoutLanes];
  longint unsigned beats_sent;

  initial begin
    tvalid = '0;
    tdata = '0;
    rng = 64'h1A9E_0000_0000_0001;
    for (int lane = 0; lane < NumReadoutLanes; lane++) showing[lane] = ShowingNone;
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
        if (showing[lane] == ShowingTimed) begin
          void'(timed_beat[lane].pop_front());
          void'(timed_cycle[lane].pop_front());
        end else if (showing[lane] == ShowingQueued) begin
          void'(pending[lane].pop_front());
        end
        showing[lane] = ShowingNone;
      end
    end
  end

  // Present the next beat on every lane that is not holding one
  always @(negedge clk) begin
    for (int lane = 0; lane < NumReadoutLanes; lane++) begin
      if (showing[lane] != ShowingNone) continue;
      if (timed_beat[lane].size() > 0) begin
        if (cycle >= timed_cycle[lane][0]) begin
          tvalid[lane]  = 1'b1;
          tdata[lane]   = timed_beat[lane][0];
          showing[lane] = ShowingTimed;
        end else begin
          tvalid[lane] = 1'b0;
          tdata[lane]  = '0;
        end
      end else if (pending[lane].size() > 0 && !rng_percent(rng, idle_percent)) begin
        tvalid[lane]  = 1'b1;
        tdata[lane]   = pending[lane][0];
        showing[lane] = ShowingQueued;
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
      if (pending[lane].size() > 0 || timed_beat[lane].size() > 0) busy = 1'b1;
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
    foreach (order[i])
      pending[i%NumReadoutLanes].push_back(readout_beat(tag, order[i], results[order[i]]));
    wait_idle();
  endtask

  task automatic send_beat(input int lane, input logic [31:0] beat);
    pending[lane].push_back(beat);
    wait_idle();
  endtask

  task automatic queue_beat_at(input int lane, input logic [31:0] beat, input longint at_cycle);
    timed_beat[lane].push_back(beat);
    timed_cycle[lane].push_back(at_cycle);
  endtask

  task automatic send_beat_at(input int lane, input logic [31:0] beat, input longint at_cycle);
    queue_beat_at(lane, beat, at_cycle);
    wait_idle();
  endtask

endmodule
