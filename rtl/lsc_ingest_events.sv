// Event frame queue and serializer

module lsc_ingest_events
  import lsc_pkg::*;
#(
    parameter  int unsigned FrameSlots = 8,
    localparam int unsigned BeatBits   = 64,
    localparam int unsigned BeatIdxW   = $clog2(MaskBeats),
    localparam int unsigned FrameBeatW = $clog2(EventFrameBeats),
    localparam int unsigned QueueSlotW = $clog2(FrameSlots),
    localparam int unsigned SlotCountW = $clog2(FrameSlots + 1)
) (
    input logic clk,
    input logic rst_n,
    input session_t session,

    // Closed rounds from the window control
    input logic                   push_valid,
    input round_t                 push_round,
    input logic                   push_lost,
    input word_vec_t              push_erasure,
    input logic      [NumCtx-1:0] push_parity,
    input op_id_t                 push_op_id     [NumCtx],
    input bank_t                  push_cur_bank,
    input logic                   push_cur_valid,
    input bank_t                  push_prev_bank,
    input logic                   push_prev_valid,

    // Bank reads
    output logic [BeatIdxW-1:0] rd_beat,
    input  logic [BeatBits-1:0] bank_bits[NumBanks],

    // Frame fully accepted
    output logic   release_valid,
    output round_t release_round,

    output logic                ev_tvalid,
    input  logic                ev_tready,
    output logic [BeatBits-1:0] ev_tdata,
    output logic                ev_tlast
);

  typedef struct packed {
    round_t              round;
    logic                lost;
    word_vec_t           erasure;
    logic [NumCtx-1:0]   parity;
    op_id_t [NumCtx-1:0] op_id;
    bank_t               cur_bank;
    logic                cur_valid;
    bank_t               prev_bank;
    logic                prev_valid;
  } frame_desc_t;

  localparam logic [FrameBeatW-1:0] HeaderBeat = '0;
  localparam logic [FrameBeatW-1:0] ErasureBeat = FrameBeatW'(1);
  localparam logic [FrameBeatW-1:0] FirstEventBeat = FrameBeatW'(2);
  localparam logic [FrameBeatW-1:0] LastBeat = FrameBeatW'(EventFrameBeats - 1);

  // Keep the backlog well inside half the round number range, so that the
  // signed distance of the lost-round check never wraps
  localparam round_t OverflowMax = round_t'(2 ** (RoundW - 2) - 1);

  frame_desc_t                  slots          [FrameSlots];
  logic        [QueueSlotW-1:0] wr_ptr;
  logic        [QueueSlotW-1:0] rd_ptr;
  logic        [SlotCountW-1:0] count;
  logic                         full;
  logic                         slot_write;
  frame_desc_t                  slot_data;
  logic                         slot_read;
  frame_desc_t                  head;

  round_t                       overflow_count;
  round_t                       overflow_round;
  logic                         overflow_push;
  logic                         overflow_drain;

  logic        [FrameBeatW-1:0] beat_count;
  logic                         out_valid;
  logic                         out_free;
  logic                         load;
  logic        [  BeatBits-1:0] beat_data;
  logic        [  BeatBits-1:0] cur_bits;
  logic        [  BeatBits-1:0] prev_bits;

  assign full = count == SlotCountW'(FrameSlots);
  assign head = slots[rd_ptr];

  // Rounds that find the queue full are counted and queued later as lost
  // frames with every word erased. They are lost anyway, because a full queue
  // still holds the frame of the round two before them.
  assign overflow_push = push_valid && (full || overflow_count != '0);
  assign overflow_drain = !push_valid && !full && overflow_count != '0;

  // Queue write
  always_comb begin
    slot_write = (push_valid && !overflow_push) || overflow_drain;
    slot_data  = '0;
    if (overflow_drain) begin
      slot_data.round = overflow_round;
      slot_data.lost = 1'b1;
      slot_data.erasure = '1;
    end else begin
      slot_data.round = push_round;
      slot_data.lost = push_lost;
      slot_data.erasure = push_erasure;
      slot_data.parity = push_parity;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        slot_data.op_id[ctx] = push_parity[ctx] ? push_op_id[ctx] : '0;
      end
      slot_data.cur_bank   = push_cur_bank;
      slot_data.cur_valid  = push_cur_valid && !push_lost;
      slot_data.prev_bank  = push_prev_bank;
      slot_data.prev_valid = push_prev_valid && !push_lost;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_write) begin
      slots[wr_ptr] <= slot_data;
    end
  end

  // Queue pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (slot_write) begin
        wr_ptr <= wr_ptr + QueueSlotW'(1);
      end
      if (slot_read) begin
        rd_ptr <= rd_ptr + QueueSlotW'(1);
      end
      count <= count + SlotCountW'(slot_write) - SlotCountW'(slot_read);
    end
  end

  // Overflow count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_count <= '0;
      overflow_round <= '0;
    end else if (overflow_push) begin
      if (overflow_count == '0) begin
        overflow_round <= push_round;
      end
      if (overflow_count != OverflowMax) begin
        overflow_count <= overflow_count + 1'b1;
      end
    end else if (overflow_drain) begin
      overflow_count <= overflow_count - 1'b1;
      overflow_round <= overflow_round + 1'b1;
    end
  end

  // Select the two rounds of an event beat
  assign rd_beat = BeatIdxW'(beat_count - FirstEventBeat);

  always_comb begin
    cur_bits  = '0;
    prev_bits = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (head.cur_valid && head.cur_bank == bank_t'(bank)) begin
        cur_bits = bank_bits[bank];
      end
      if (head.prev_valid && head.prev_bank == bank_t'(bank)) begin
        prev_bits = bank_bits[bank];
      end
    end
  end

  // Build the next beat
  always_comb begin
    beat_data = '0;
    case (beat_count)
      HeaderBeat: begin
        beat_data[RoundW-1:0] = head.round;
        beat_data[EvLostBit] = head.lost;
        beat_data[EvErasedBit] = head.erasure != '0;
        beat_data[EvParityLsb+:NumCtx] = head.parity;
        for (int ctx = 0; ctx < NumCtx; ctx++) begin
          beat_data[EvOpIdLsb+ctx*OpIdW+:OpIdW] = head.op_id[ctx];
        end
        beat_data[EvSessionLsb+:SessionW] = session;
      end
      ErasureBeat: beat_data[NumWords-1:0] = head.erasure;
      default: beat_data = cur_bits ^ prev_bits;
    endcase
  end

  // Output register
  assign out_free = !out_valid || ev_tready;
  assign load = count != '0 && out_free;
  assign slot_read = load && beat_count == LastBeat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      beat_count <= '0;
    end else begin
      if (load) begin
        out_valid  <= 1'b1;
        beat_count <= slot_read ? '0 : beat_count + 1'b1;
      end else if (ev_tready) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_tdata <= '0;
      ev_tlast <= 1'b0;
    end else if (load) begin
      ev_tdata <= beat_data;
      ev_tlast <= slot_read;
    end
  end

  // Load the round of the frame as soon as its last beat waits, without
  // ev_tready. It is read only with release_valid, and the previous frame's
  // last beat has left by then, so the early load is never seen.
  always_ff @(posedge clk) begin
    if (count != '0 && beat_count == LastBeat) begin
      release_round <= head.round;
    end
  end

  // Nothing leaves while reset is asserted
  assign ev_tvalid = out_valid && rst_n;
  assign release_valid = ev_tvalid && ev_tready && ev_tlast;

endmodule
