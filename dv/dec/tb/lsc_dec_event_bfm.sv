// Decoder event stream driver

module lsc_dec_event_bfm (
    input  logic        clk,
    input  logic        ev_tready,
    output logic        ev_tvalid,
    output logic [63:0] ev_tdata,
    output logic        ev_tlast
);

  typedef struct {
    logic [63:0] data;
    logic        last;
    int          gap;
  } beat_t;

  beat_t  pending     [$];
  int     gap_percent;
  bit     presented;
  longint beats_sent;

  initial begin
    ev_tvalid = 1'b0;
    ev_tdata  = '0;
    ev_tlast  = 1'b0;
  end

  task automatic set_gap(input int percent);
    gap_percent = percent;
  endtask

  task automatic put_beat(input logic [63:0] data, input bit last);
    beat_t beat;
    beat.data = data;
    beat.last = last;
    beat.gap  = 0;
    while (gap_percent > 0 && $urandom_range(99) < gap_percent && beat.gap < 8) beat.gap++;
    pending.push_back(beat);
  endtask

  // Queue a frame of any length, with ev_tlast on beat last_index (none if
  // it lies past the end)
  task automatic put_frame(input logic [63:0] beats[$], input int last_index);
    foreach (beats[index]) put_beat(beats[index], index == last_index);
  endtask

  function automatic int queued();
    return pending.size() + (presented ? 1 : 0);
  endfunction

  task automatic wait_idle();
    while (pending.size() > 0 || presented) @(posedge clk);
  endtask

  task automatic clear();
    pending.delete();
  endtask

  // Present the next beat and hold it until it is taken
  always @(negedge clk) begin
    if (!presented) begin
      ev_tvalid = 1'b0;
      ev_tlast  = 1'b0;
      if (pending.size() > 0) begin
        if (pending[0].gap > 0) pending[0].gap--;
        else begin
          ev_tvalid = 1'b1;
          ev_tdata  = pending[0].data;
          ev_tlast  = pending[0].last;
          presented = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (presented && ev_tready === 1'b1) begin
      void'(pending.pop_front());
      presented = 1'b0;
      beats_sent++;
    end
  end

  // Drop the beat on the bus, for a reset of the testbench side
  task automatic abandon();
    pending.delete();
    presented = 1'b0;
    ev_tvalid = 1'b0;
    ev_tlast  = 1'b0;
  endtask

endmodule
