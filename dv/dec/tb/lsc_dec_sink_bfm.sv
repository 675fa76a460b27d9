// Decoder output stream sink

module lsc_dec_sink_bfm (
    input  logic          clk,
    input  logic          rst_n,
    input  longint        cycle,
    input  logic          tvalid,
    output logic          tready,
    input  logic   [31:0] tdata
);

  logic   [31:0] beats           [$];
  longint        beat_cycle      [$];
  int            backpressure;
  bit            stalled;
  longint        taken;
  int            protocol_errors;
  string         name;

  logic          held_valid;
  logic   [31:0] held_data;

  initial begin
    tready = 1'b0;
    name   = "sink";
  end

  task automatic set_backpressure(input int percent);
    backpressure = percent;
  endtask

  task automatic stall(input bit on);
    stalled = on;
  endtask

  function automatic bit pop(output logic [31:0] data, output longint when);
    if (beats.size() == 0) return 1'b0;
    data = beats.pop_front();
    when = beat_cycle.pop_front();
    return 1'b1;
  endfunction

  // Draw the ready line, low for a share of the cycles
  always @(negedge clk) begin
    tready = !stalled && (backpressure == 0 || $urandom_range(99) >= backpressure);
  end

  // Take beats, and hold the stream to its rules: a beat that is offered
  // stays offered and unchanged until it is taken
  always @(posedge clk) begin
    if (rst_n !== 1'b1) held_valid <= 1'b0;
    else begin
      if (held_valid === 1'b1 && (tvalid !== 1'b1 || tdata !== held_data)) begin
        protocol_errors++;
        $error("%s: beat %08h withdrawn or changed before it was taken", name, held_data);
      end
      if (tvalid === 1'b1 && tready === 1'b1) begin
        beats.push_back(tdata);
        beat_cycle.push_back(cycle);
        taken++;
      end
      held_valid <= tvalid === 1'b1 && tready !== 1'b1;
      held_data  <= tdata;
    end
  end

endmodule
