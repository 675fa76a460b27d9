// Decoder testbench types

package lsc_dec_tb_pkg;
  import lsc_dec_pkg::*;

  typedef logic [NumSlots-1:0] slot_vec_t;
  typedef logic [63:0] beat_t;
  typedef logic [31:0] record_t;
  typedef logic [31:0] frame_beat_t;
  typedef logic [NumCauses-1:0] cause_vec_t;

  // Register offsets
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrIrqStatus = 12'h00C;
  localparam logic [11:0] AddrIrqEnable = 12'h010;
  localparam logic [11:0] AddrGraphAddr = 12'h014;
  localparam logic [11:0] AddrGraphData0 = 12'h018;
  localparam logic [11:0] AddrGraphData1 = 12'h01C;
  localparam logic [11:0] AddrGraphData2 = 12'h020;
  localparam logic [11:0] AddrGraphSwap = 12'h024;
  localparam logic [11:0] AddrOpAddr = 12'h028;
  localparam logic [11:0] AddrOpData = 12'h02C;
  localparam logic [11:0] AddrCounterBase = 12'h040;
  localparam logic [11:0] AddrMaxDecode = 12'h068;

  // Counters in register order, from CNT_LAYERS at 0x040
  typedef enum int {
    CntLayers = 0,
    CntWindows = 1,
    CntMaskDrop = 2,
    CntNoMask = 3,
    CntMalformed = 4,
    CntFlush = 5,
    CntOverflow = 6,
    CntGraphRefused = 7,
    CntNoSeam = 8,
    CntAsym = 9
  } counter_e;
  localparam int NumCounters = 10;
  typedef int unsigned counters_t[NumCounters];

  // Window configuration from CTRL
  typedef struct {
    int unsigned commit;
    int unsigned buffer;
  } dec_cfg_t;

  // Mask frame as the controller sends it
  typedef struct {
    round_t      round;
    slot_vec_t   mask;
    int unsigned beats;  // 17 when well formed
  } mask_frame_t;

  // Event frame, from its fields or, when raw_beats is not 0, from raw beats
  typedef struct {
    round_t                      round;
    logic                        lost;
    logic                        erasure_flag;
    logic [NumCtx-1:0]           parity;
    op_id_t [NumCtx-1:0]         op;
    session_t                    session;
    logic [ErasureWords-1:0]     erased;
    slot_vec_t                   events;
    int unsigned                 raw_beats;
    beat_t [EventFrameBeats-1:0] raw;
    logic                        raw_last;      // tlast on raw[raw_beats-1]
  } event_frame_t;

  // Statistics of one window, counted by the reference model
  typedef struct {
    round_t      top_round;
    int unsigned layers;
    int unsigned commit_layers;
    int unsigned defects;
    int unsigned members;
    int unsigned steps;
    int unsigned grow_ops;
    int unsigned forest_ops;
    int unsigned peel_ops;
    int unsigned corrections;
    bit          overflow;
  } window_stats_t;

  // Graph entry as the three words of the graph window
  function automatic logic [31:0] graph_word(graph_entry_t entry, int unsigned index);
    logic [31:0] word;
    word = '0;
    if (index == 0) begin
      word[0] = entry.valid;
      word[1] = entry.fresh;
      word[2] = entry.bnd;
      word[7:3] = entry.seam;
      word[12:8] = entry.bnd_label;
    end else begin
      for (int half = 0; half < 2; half++) begin
        neighbor_t n;
        n = entry.neighbor[2*(index-1)+half];
        word[16*half+:10] = n.slot;
        word[16*half+10] = n.present;
        word[16*half+11+:5] = n.label;
      end
    end
    return word;
  endfunction

  // Graph entry from its three words
  function automatic graph_entry_t graph_entry(logic [31:0] word0, logic [31:0] word1,
                                               logic [31:0] word2);
    graph_entry_t entry;
    logic [63:0] listing;
    entry.valid = word0[0];
    entry.fresh = word0[1];
    entry.bnd = word0[2];
    entry.seam = word0[7:3];
    entry.bnd_label = word0[12:8];
    listing = {word2, word1};
    for (int i = 0; i < NumNeighbors; i++) begin
      entry.neighbor[i].slot = listing[16*i+:10];
      entry.neighbor[i].present = listing[16*i+10];
      entry.neighbor[i].label = listing[16*i+11+:5];
    end
    return entry;
  endfunction

  // Event header beat
  function automatic beat_t event_header(event_frame_t frame);
    beat_t beat;
    beat = '0;
    beat[15:0] = frame.round;
    beat[16] = frame.lost;
    beat[17] = frame.erasure_flag;
    beat[23:20] = frame.parity;
    for (int c = 0; c < NumCtx; c++) beat[24+8*c+:8] = frame.op[c];
    beat[63:56] = frame.session;
    return beat;
  endfunction

  // Beats of an event frame in order, with tlast
  function automatic void event_frame_beats(event_frame_t frame, ref beat_t data[$],
                                            ref bit last[$]);
    data.delete();
    last.delete();
    if (frame.raw_beats != 0) begin
      for (int i = 0; i < frame.raw_beats; i++) begin
        data.push_back(frame.raw[i]);
        last.push_back(i == frame.raw_beats - 1 ? frame.raw_last : 1'b0);
      end
      return;
    end
    data.push_back(event_header(frame));
    last.push_back(1'b0);
    data.push_back(beat_t'(frame.erased));
    last.push_back(1'b0);
    for (int w = 0; w < NumWords; w++) begin
      data.push_back(frame.events[WordBits*w+:WordBits]);
      last.push_back(w == NumWords - 1);
    end
  endfunction

  // Fields of an event frame from its header, erasure and event beats
  function automatic event_frame_t event_frame_decode(beat_t data[$], bit last);
    event_frame_t frame;
    frame = '{default: '0};
    if (data.size() > 0) begin
      frame.round = data[0][15:0];
      frame.lost = data[0][16];
      frame.erasure_flag = data[0][17];
      frame.parity = data[0][23:20];
      for (int c = 0; c < NumCtx; c++) frame.op[c] = data[0][24+8*c+:8];
      frame.session = data[0][63:56];
    end
    if (data.size() > 1) frame.erased = data[1][ErasureWords-1:0];
    for (int w = 0; w < NumWords; w++)
    if (data.size() > w + 2) frame.events[WordBits*w+:WordBits] = data[w+2];
    if (data.size() != EventFrameBeats || !last) begin
      frame.raw_beats = data.size();
      for (int i = 0; i < data.size() && i < EventFrameBeats; i++) frame.raw[i] = data[i];
      frame.raw_last = last;
    end
    return frame;
  endfunction

  // Beats of a mask frame; a frame of other than 17 beats repeats or drops mask beats
  function automatic void mask_frame_beats(mask_frame_t frame, ref beat_t data[$], ref bit last[$]);
    int unsigned beats;
    beats = frame.beats == 0 ? MaskFrameBeats : frame.beats;
    data.delete();
    last.delete();
    for (int i = 0; i < beats; i++) begin
      if (i == 0) data.push_back(beat_t'(frame.round));
      else data.push_back(frame.mask[WordBits*((i-1)%NumWords)+:WordBits]);
      last.push_back(i == beats - 1);
    end
  endfunction

  // Well-formed mask frame
  function automatic mask_frame_t make_mask_frame(round_t round, slot_vec_t mask);
    mask_frame_t frame;
    frame.round = round;
    frame.mask  = mask;
    frame.beats = MaskFrameBeats;
    return frame;
  endfunction

  // Correction record
  function automatic record_t make_record(op_id_t id, bit flip, session_t session,
                                          bit not_decoded = 1'b0);
    record_t record;
    record = '0;
    record[7:0] = id;
    record[RecFinalBit] = 1'b1;
    record[RecFlipBit] = flip;
    record[RecNotDecodedBit] = not_decoded;
    record[RecSessionLsb+:SessionW] = session;
    return record;
  endfunction

  // Frame flip beat
  function automatic frame_beat_t make_frame_beat(round_t round, obs_vec_t flips);
    frame_beat_t beat;
    beat[15:0] = round;
    for (int p = 0; p < NumObs / 2; p++) begin
      beat[16+2*p]   = flips[2*p];
      beat[16+2*p+1] = flips[2*p+1];
    end
    return beat;
  endfunction

  // Serial order of rounds, a at or after b
  function automatic bit round_at_or_after(round_t a, round_t b);
    round_t difference;
    difference = a - b;
    return difference < 16'd32768;
  endfunction

  function automatic string counter_name(int index);
    case (index)
      CntLayers: return "CNT_LAYERS";
      CntWindows: return "CNT_WINDOWS";
      CntMaskDrop: return "CNT_MASK_DROP";
      CntNoMask: return "CNT_NO_MASK";
      CntMalformed: return "CNT_MALFORMED";
      CntFlush: return "CNT_FLUSH";
      CntOverflow: return "CNT_OVERFLOW";
      CntGraphRefused: return "CNT_GRAPH_REFUSED";
      CntNoSeam: return "CNT_NO_SEAM";
      CntAsym: return "CNT_ASYM";
      default: return "CNT_UNKNOWN";
    endcase
  endfunction

endpackage
