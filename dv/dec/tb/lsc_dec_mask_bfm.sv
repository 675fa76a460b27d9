// Decoder mask stream driver

module lsc_dec_mask_bfm (
    input  logic        clk,
    output logic        mask_valid,
    output logic [63:0] mask_data,
    output logic        mask_last
);

  typedef struct {
    logic [63:0] data;
    logic        last;
    int          gap;
  } beat_t;

  beat_t  pending     [$];
  int     gap_percent;
  longint beats_sent;

  initial begin
    mask_valid = 1'b0;
    mask_data  = '0;
    mask_last  = 1'b0;
  end

  task automatic set_gap(input int percent);
    gap_percent = percent;
  endtask

  // Queue one beat, with idle cycles drawn ahead of it
  task automatic put_beat(input logic [63:0] data, input bit last);
    beat_t beat;
    beat.data = data;
    beat.last = last;
    beat.gap  = 0;
    while (gap_percent > 0 && $urandom_range(99) < gap_percent && beat.gap < 8) beat.gap++;
    pending.push_back(beat);
  endtask

  // Queue a whole frame, a header and 16 mask beats
  task automatic put_frame(input logic [15:0] round, input logic [1023:0] mask);
    put_beat({48'h0, round}, 1'b0);
    for (int word = 0; word < 16; word++) put_beat(mask[64*word+:64], word == 15);
  endtask

  // Queue a frame of a chosen length, for malformed frames
  task automatic put_frame_beats(input logic [15:0] round, input logic [1023:0] mask,
                                 input int beats);
    for (int index = 0; index < beats; index++)
      put_beat(index == 0 ? {48'h0, round} : mask[64*((index-1)%16)+:64], index == beats - 1);
  endtask

  task automatic wait_idle();
    while (pending.size() > 0 || mask_valid) @(posedge clk);
  endtask

  task automatic clear();
    pending.delete();
  endtask

  // Drive the next beat, never waiting for a ready
  always @(negedge clk) begin
    mask_valid = 1'b0;
    mask_last  = 1'b0;
    if (pending.size() > 0) begin
      if (pending[0].gap > 0) pending[0].gap--;
      else begin
        mask_valid = 1'b1;
        mask_data  = pending[0].data;
        mask_last  = pending[0].last;
        void'(pending.pop_front());
        beats_sent++;
      end
    end
  end

endmodule
