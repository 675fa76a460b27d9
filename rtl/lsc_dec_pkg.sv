// Decoder shared definitions

package lsc_dec_pkg;

  // Tile and window sizes
  localparam int unsigned NumSlots = 1024;
  localparam int unsigned WordBits = 64;
  localparam int unsigned NumWords = NumSlots / WordBits;
  localparam int unsigned ErasureWordBits = 16;
  localparam int unsigned ErasureWords = NumSlots / ErasureWordBits;
  localparam int unsigned NumBanks = 2;
  localparam int unsigned NumSeams = 32;
  localparam int unsigned NumOps = 256;
  localparam int unsigned NumCtx = 4;
  localparam int unsigned NumNeighbors = 4;
  localparam int unsigned NumEdges = 7;
  localparam int unsigned NumObs = 16;
  localparam int unsigned StoreLayers = 64;
  localparam int unsigned MaxWindow = 32;
  localparam int unsigned MaxCommit = 16;
  localparam int unsigned MaxBuffer = 16;
  localparam int unsigned MaskKeep = 4;
  localparam int unsigned OutDepth = 16;

  // Capacity of one window
  localparam int unsigned MaxDefects = 1024;
  localparam int unsigned MaxMembers = 4096;
  localparam int unsigned MaxSteps = 64;

  // Frames
  localparam int unsigned MaskFrameBeats = NumWords + 1;
  localparam int unsigned EventFrameBeats = NumWords + 2;
  localparam int unsigned SwapCheckCycles = 5120;

  // Register reset values
  localparam int unsigned CommitReset = 4;
  localparam int unsigned BufferReset = 4;
  localparam logic [31:0] BlockId = 32'h4C44_0001;

  // Widths
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned WordW = $clog2(NumWords);
  localparam int unsigned BitW = $clog2(WordBits);
  localparam int unsigned ErasureBitW = $clog2(ErasureWordBits);
  localparam int unsigned ErasureWordW = $clog2(ErasureWords);
  localparam int unsigned SeamW = $clog2(NumSeams);
  localparam int unsigned OpIdW = 8;
  localparam int unsigned CtxW = $clog2(NumCtx);
  localparam int unsigned ObsW = $clog2(NumObs);
  localparam int unsigned LayerW = $clog2(StoreLayers);
  localparam int unsigned CountW = LayerW + 1;
  localparam int unsigned WinW = $clog2(MaxWindow + 1);
  localparam int unsigned EdgeW = $clog2(NumEdges);
  localparam int unsigned RoundW = 16;
  localparam int unsigned SessionW = 8;
  localparam int unsigned CounterW = 32;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [WordW-1:0] word_idx_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [SeamW-1:0] seam_t;
  typedef logic [OpIdW-1:0] op_id_t;
  typedef logic [LayerW-1:0] layer_t;
  typedef logic [CountW-1:0] layer_count_t;
  typedef logic [WinW-1:0] win_count_t;
  typedef logic [EdgeW-1:0] edge_t;
  typedef logic [RoundW-1:0] round_t;
  typedef logic [SessionW-1:0] session_t;
  typedef logic [NumObs-1:0] obs_vec_t;

  // Edge label, bit 4 present, 3:0 observable
  typedef struct packed {
    logic            present;
    logic [ObsW-1:0] obs;
  } label_t;

  typedef struct packed {
    logic   present;
    slot_t  slot;
    label_t label;
  } neighbor_t;

  // Graph entry as written through the APB window
  typedef struct packed {
    neighbor_t [NumNeighbors-1:0] neighbor;
    label_t                       bnd_label;
    seam_t                        seam;
    logic                         bnd;
    logic                         fresh;
    logic                         valid;
  } graph_entry_t;

  // Operation table entry
  typedef struct packed {
    logic  opens;
    seam_t seam;
  } op_entry_t;

  // Header operation of one context
  typedef struct packed {
    logic   valid;
    op_id_t id;
  } layer_op_t;

  // Stored layer, apart from its rows
  typedef struct packed {
    round_t                  round;
    session_t                session;
    logic                    lost;
    logic                    first;
    logic                    last;
    logic                    bank_valid;
    logic                    bank;
    logic [ErasureWords-1:0] erased;
    logic [NumWords-1:0]     defect_words;
    layer_op_t [NumCtx-1:0]  ops;
  } layer_meta_t;

  // One row of a stored layer
  typedef struct packed {
    word_t mask;
    word_t detector;
    word_t defect;
  } layer_row_t;

  // Correction record fields
  localparam int unsigned RecFinalBit = 8;
  localparam int unsigned RecFlipBit = 9;
  localparam int unsigned RecNotDecodedBit = 12;
  localparam int unsigned RecSessionLsb = 16;

  // Interrupt causes
  typedef enum logic [2:0] {
    CauseFrame = 3'd0,
    CauseFlush = 3'd1,
    CauseCapacity = 3'd2,
    CauseGraph = 3'd3,
    CauseOperation = 3'd4
  } cause_e;
  localparam int unsigned NumCauses = 5;

endpackage
