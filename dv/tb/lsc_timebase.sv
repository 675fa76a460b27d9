// Chip timebase model
//
//   enable(input bit on)                 pulse in phase 63 of every round
//   pulse_at_phase(input int phase)      one extra pulse at the next such phase
//   phase                                current phase of the timebase
//
// The timebase counts from the start of simulation, and the blocks that start
// on its pulse take its phase.

module lsc_timebase (
    input  logic clk,
    output logic round_sync
);

  int phase;
  bit enabled;
  int extra_phase;

  initial begin
    round_sync = 1'b0;
    phase = 0;
    enabled = 1'b1;
    extra_phase = -1;
  end

  task automatic enable(input bit on);
    enabled = on;
  endtask

  task automatic pulse_at_phase(input int at_phase);
    extra_phase = at_phase;
  endtask

  // Step the phase and drive the pulse for the coming cycle
  always @(negedge clk) begin
    phase = (phase + 1) % 64;
    round_sync = 1'b0;
    if (enabled && phase == 63) round_sync = 1'b1;
    if (extra_phase == phase) begin
      round_sync  = 1'b1;
      extra_phase = -1;
    end
  end

endmodule
