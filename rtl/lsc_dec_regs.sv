// Decoder register file

module lsc_dec_regs
  import lsc_dec_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                       [11:0] paddr,
    input  logic                              psel,
    input  logic                              penable,
    input  logic                              pwrite,
    input  logic                       [31:0] pwdata,
    input  logic                       [ 3:0] pstrb,
    input  logic                       [ 2:0] pprot,
    output logic                       [31:0] prdata,
    output logic                              pready,
    output logic                              pslverr,
    output logic                              irq,
           lsc_dec_cfg_if.regs                cfg,
           lsc_dec_gwr_if.regs                gwr,
           lsc_dec_optab_if.table_side        optab_ingest,
           lsc_dec_optab_if.table_side        optab_commit,
           lsc_dec_event_if.regs              events
);

  localparam int unsigned WordAddrW = 10;
  localparam int unsigned NumCounters = 10;
  localparam int unsigned CounterSelW = $clog2(NumCounters);
  localparam int unsigned CtrlSumW = SeamW + 2;
  localparam logic [WordAddrW-1:0] CounterBase = WordAddrW'(12'h040 >> 2);
  localparam logic [WordAddrW-1:0] MaxDecodeAddr = WordAddrW'(12'h068 >> 2);
  localparam logic [31:0] GraphData0Mask = 32'h0000_1FFF;

  typedef enum logic [3:0] {
    RegNone,
    RegId,
    RegCtrl,
    RegStatus,
    RegIrqStatus,
    RegIrqEnable,
    RegGraphAddr,
    RegGraphData0,
    RegGraphData1,
    RegGraphData2,
    RegGraphSwap,
    RegOpAddr,
    RegOpData,
    RegCounter,
    RegMaxDecode
  } reg_e;

  typedef enum logic [CounterSelW-1:0] {
    CntLayers,
    CntWindows,
    CntMaskDrop,
    CntNoMask,
    CntMalformed,
    CntFlush,
    CntOverflow,
    CntGraphRefused,
    CntNoSeam,
    CntAsym
  } counter_e;

  typedef logic [CounterW-1:0] count_t;

  // Register fields
  typedef struct packed {
    logic [14:0] zero_high;
    logic        flush;
    logic [2:0]  zero_mid;
    logic [4:0]  buffer_layers;
    logic [2:0]  zero_low;
    logic [4:0]  commit_layers;
  } ctrl_reg_t;

  typedef struct packed {
    logic [18:0] zero;
    logic        swap_pending;
    logic        active_valid;
    logic        active_bank;
    logic        flush_pending;
    logic        window_busy;
    logic        zero_low;
    logic [6:0]  stored_layers;
  } status_reg_t;

  typedef struct packed {
    logic [20:0] zero;
    logic        bank;
    slot_t       slot;
  } graph_addr_reg_t;

  typedef struct packed {
    logic        pending;
    logic [13:0] zero;
    logic        bank;
    round_t      round;
  } graph_swap_reg_t;

  typedef struct packed {
    logic [22:0] zero_high;
    logic        opens;
    logic [2:0]  zero_low;
    seam_t       seam;
  } op_data_reg_t;

  // One neighbor in the layout of GRAPH_DATA1 and GRAPH_DATA2
  typedef struct packed {
    label_t label;
    logic   present;
    slot_t  slot;
  } neighbor_word_t;

  // Decoded request, captured in the setup phase
  reg_e                               decode_sel;
  logic            [   WordAddrW-1:0] word_addr;
  logic            [   WordAddrW-1:0] counter_offset;
  reg_e                               reg_sel;
  logic            [ CounterSelW-1:0] counter_sel;
  logic                               request_write;
  logic            [            31:0] wdata;
  logic            [             3:0] strb;

  // Access
  logic                               ready_q;
  logic                               setup;
  logic                               access;
  logic                               write;
  logic                               read;
  logic            [            31:0] byte_mask;
  logic            [            31:0] old_value;
  logic            [            31:0] irq_enable_new;
  logic            [            31:0] graph_data_new   [          3];
  logic            [            31:0] op_addr_new;
  logic            [            31:0] ctrl_bytes;
  logic            [            31:0] graph_addr_bytes;
  logic            [            31:0] graph_swap_bytes;
  logic            [            31:0] op_data_bytes;
  logic                               read_only;
  logic                               range_error;
  logic                               refused;
  logic                               error;
  logic                               write_ok;

  // Register state
  logic            [             4:0] commit_q;
  logic            [             4:0] buffer_q;
  logic            [   NumCauses-1:0] irq_status_q;
  logic            [   NumCauses-1:0] irq_enable_q;
  logic                               irq_q;
  logic                               graph_bank_q;
  slot_t                              graph_slot_q;
  logic            [            31:0] graph_data_q     [          3];
  logic                               swap_bank_q;
  round_t                             swap_round_q;
  op_id_t                             op_addr_q;
  op_entry_t                          op_table_q       [     NumOps];
  count_t                             counter_q        [NumCounters];
  logic                               counter_inc      [NumCounters];
  logic            [ NumCounters-1:0] count_event_q;
  count_t                             max_decode_q;
  logic            [   NumCauses-1:0] causes;

  // Register views
  ctrl_reg_t                          ctrl_cur;
  ctrl_reg_t                          ctrl_new;
  status_reg_t                        status_cur;
  graph_addr_reg_t                    graph_addr_cur;
  graph_addr_reg_t                    graph_addr_new;
  graph_swap_reg_t                    graph_swap_cur;
  graph_swap_reg_t                    graph_swap_new;
  op_data_reg_t                       op_data_cur;
  op_data_reg_t                       op_data_new;
  logic            [    CtrlSumW-1:0] ctrl_sum;
  neighbor_word_t  [NumNeighbors-1:0] neighbor_words;

  // Decode the address
  assign word_addr = paddr[11:2];
  assign counter_offset = word_addr - CounterBase;

  always_comb begin
    decode_sel = RegNone;
    if (paddr[1:0] == 2'b00) begin
      if (word_addr >= CounterBase && word_addr < CounterBase + WordAddrW'(NumCounters)) begin
        decode_sel = RegCounter;
      end else if (word_addr == MaxDecodeAddr) begin
        decode_sel = RegMaxDecode;
      end else begin
        case (word_addr)
          10'h000: decode_sel = RegId;
          10'h001: decode_sel = RegCtrl;
          10'h002: decode_sel = RegStatus;
          10'h003: decode_sel = RegIrqStatus;
          10'h004: decode_sel = RegIrqEnable;
          10'h005: decode_sel = RegGraphAddr;
          10'h006: decode_sel = RegGraphData0;
          10'h007: decode_sel = RegGraphData1;
          10'h008: decode_sel = RegGraphData2;
          10'h009: decode_sel = RegGraphSwap;
          10'h00A: decode_sel = RegOpAddr;
          10'h00B: decode_sel = RegOpData;
          default: decode_sel = RegNone;
        endcase
      end
    end
  end

  // Hold the bus off in reset and in the cycle in which reset ends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Leave rst_n out of the access itself, which keeps the reset tree off the
  // write paths. Every register here resets ahead of a write, and the pulses
  // to the other units are gated with rst_n on their own.
  assign pready = ready_q && rst_n;
  assign setup  = psel && !penable;
  assign access = psel && penable && ready_q;
  assign write  = access && request_write;
  assign read   = access && !request_write;

  // Capture the request in its setup phase, which keeps paddr and pwdata off
  // the paths to pslverr and prdata. A setup phase in reset is captured as no
  // register, so its access ends with an error.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_sel <= RegNone;
      counter_sel <= '0;
      request_write <= 1'b0;
    end else if (setup) begin
      reg_sel <= decode_sel;
      counter_sel <= counter_offset[CounterSelW-1:0];
      request_write <= pwrite;
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      wdata <= pwdata;
      strb  <= pstrb;
    end
  end

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{strb[b]}};
    end
  end

  // Assemble the registers with several fields
  always_comb begin
    ctrl_cur = '0;
    ctrl_cur.commit_layers = commit_q;
    ctrl_cur.buffer_layers = buffer_q;

    status_cur = '0;
    status_cur.stored_layers = 7'(events.stored_layers);
    status_cur.window_busy = events.window_busy;
    status_cur.flush_pending = events.flush_pending;
    status_cur.active_bank = gwr.active_bank;
    status_cur.active_valid = gwr.active_valid;
    status_cur.swap_pending = gwr.swap_pending;

    graph_addr_cur = '0;
    graph_addr_cur.bank = graph_bank_q;
    graph_addr_cur.slot = graph_slot_q;

    graph_swap_cur = '0;
    graph_swap_cur.pending = gwr.swap_pending;
    graph_swap_cur.bank = swap_bank_q;
    graph_swap_cur.round = swap_round_q;

    op_data_cur = '0;
    op_data_cur.opens = op_table_q[op_addr_q].opens;
    op_data_cur.seam = op_table_q[op_addr_q].seam;
  end

  // Read the current value of the register
  always_comb begin
    old_value = '0;
    case (reg_sel)
      RegId: old_value = BlockId;
      RegCtrl: old_value = ctrl_cur;
      RegStatus: old_value = status_cur;
      RegIrqStatus: old_value[NumCauses-1:0] = irq_status_q;
      RegIrqEnable: old_value[NumCauses-1:0] = irq_enable_q;
      RegGraphAddr: old_value = graph_addr_cur;
      RegGraphData0: old_value = graph_data_q[0];
      RegGraphData1: old_value = graph_data_q[1];
      RegGraphData2: old_value = graph_data_q[2];
      RegGraphSwap: old_value = graph_swap_cur;
      RegOpAddr: old_value[OpIdW-1:0] = op_addr_q;
      RegOpData: old_value = op_data_cur;
      RegCounter: begin
        for (int c = 0; c < NumCounters; c++) begin
          if (counter_sel == CounterSelW'(c)) begin
            old_value = counter_q[c];
          end
        end
      end
      RegMaxDecode: old_value = max_decode_q;
      default: old_value = '0;
    endcase
  end

  // Merge the written bytes into each register
  function automatic logic [31:0] merge_bytes(input logic [31:0] current, input logic [31:0] data,
                                              input logic [31:0] mask);
    return (current & ~mask) | (data & mask);
  endfunction

  always_comb begin
    ctrl_bytes = merge_bytes(ctrl_cur, wdata, byte_mask);
    ctrl_new = '0;
    ctrl_new.commit_layers = ctrl_bytes[4:0];
    ctrl_new.buffer_layers = ctrl_bytes[12:8];
    ctrl_new.flush = strb[2] && wdata[16];

    irq_enable_new = merge_bytes(32'(irq_enable_q), wdata, byte_mask);

    graph_addr_bytes = merge_bytes(graph_addr_cur, wdata, byte_mask);
    graph_addr_new = '0;
    graph_addr_new.slot = graph_addr_bytes[SlotW-1:0];
    graph_addr_new.bank = graph_addr_bytes[SlotW];

    for (int w = 0; w < 3; w++) begin
      graph_data_new[w] = merge_bytes(graph_data_q[w], wdata, byte_mask);
    end

    graph_swap_bytes = merge_bytes(graph_swap_cur, wdata, byte_mask);
    graph_swap_new = '0;
    graph_swap_new.round = graph_swap_bytes[RoundW-1:0];
    graph_swap_new.bank = graph_swap_bytes[RoundW];

    op_addr_new = merge_bytes(32'(op_addr_q), wdata, byte_mask);

    op_data_bytes = merge_bytes(op_data_cur, wdata, byte_mask);
    op_data_new = '0;
    op_data_new.seam = op_data_bytes[SeamW-1:0];
    op_data_new.opens = op_data_bytes[8];
  end

  assign ctrl_sum = CtrlSumW'(ctrl_new.commit_layers) + CtrlSumW'(ctrl_new.buffer_layers);

  // Check the access
  always_comb begin
    read_only   = 1'b0;
    range_error = 1'b0;
    case (reg_sel)
      RegId, RegStatus, RegCounter, RegMaxDecode: read_only = 1'b1;
      RegCtrl: begin
        // Refuse B = 0, because with no buffer layer a measurement error in the
        // top layer looks the same as a data error on a boundary edge
        range_error = ctrl_new.commit_layers == '0
            || ctrl_new.commit_layers > 5'(MaxCommit)
            || ctrl_new.buffer_layers == '0
            || ctrl_new.buffer_layers > 5'(MaxBuffer)
            || ctrl_sum > CtrlSumW'(MaxWindow);
      end
      default: ;
    endcase
  end

  assign refused = write && reg_sel == RegGraphData2 && gwr.bank_in_use[graph_bank_q];
  assign error = reg_sel == RegNone || (write && (read_only || range_error)) || refused;
  assign write_ok = write && !error;

  assign pslverr = access && error && rst_n;
  assign prdata = read && !error ? old_value : '0;

  // Control registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_q <= 5'(CommitReset);
      buffer_q <= 5'(BufferReset);
      irq_enable_q <= '0;
      graph_bank_q <= 1'b0;
      graph_slot_q <= '0;
      graph_data_q <= '{default: '0};
      swap_bank_q <= 1'b0;
      swap_round_q <= '0;
      op_addr_q <= '0;
    end else if (write_ok) begin
      case (reg_sel)
        RegCtrl: begin
          commit_q <= ctrl_new.commit_layers;
          buffer_q <= ctrl_new.buffer_layers;
        end
        RegIrqEnable: irq_enable_q <= irq_enable_new[NumCauses-1:0];
        RegGraphAddr: begin
          graph_bank_q <= graph_addr_new.bank;
          graph_slot_q <= graph_addr_new.slot;
        end
        RegGraphData0: graph_data_q[0] <= graph_data_new[0] & GraphData0Mask;
        RegGraphData1: graph_data_q[1] <= graph_data_new[1];
        RegGraphData2: begin
          graph_data_q[2] <= graph_data_new[2];
          graph_slot_q <= graph_slot_q + 1'b1;
        end
        RegGraphSwap: begin
          swap_bank_q  <= graph_swap_new.bank;
          swap_round_q <= graph_swap_new.round;
        end
        RegOpAddr: op_addr_q <= op_addr_new[OpIdW-1:0];
        RegOpData: op_addr_q <= op_addr_q + 1'b1;
        default: ;
      endcase
    end
  end

  // Configuration
  assign cfg.commit_layers = win_count_t'(commit_q);
  assign cfg.buffer_layers = win_count_t'(buffer_q);
  assign cfg.flush = rst_n && write_ok && reg_sel == RegCtrl && ctrl_new.flush;

  // Graph entry write, words 0 and 1 from their registers and word 2 as written
  assign neighbor_words = {graph_data_new[2], graph_data_q[1]};

  always_comb begin
    gwr.wr_entry = '0;
    gwr.wr_entry.valid = graph_data_q[0][0];
    gwr.wr_entry.fresh = graph_data_q[0][1];
    gwr.wr_entry.bnd = graph_data_q[0][2];
    gwr.wr_entry.seam = graph_data_q[0][7:3];
    gwr.wr_entry.bnd_label = graph_data_q[0][12:8];
    for (int n = 0; n < NumNeighbors; n++) begin
      gwr.wr_entry.neighbor[n].present = neighbor_words[n].present;
      gwr.wr_entry.neighbor[n].slot = neighbor_words[n].slot;
      gwr.wr_entry.neighbor[n].label = neighbor_words[n].label;
    end
  end

  assign gwr.wr_valid = rst_n && write_ok && reg_sel == RegGraphData2;
  assign gwr.wr_bank = graph_bank_q;
  assign gwr.wr_slot = graph_slot_q;

  // Swap request
  // A write to GRAPH_SWAP has no error case, so the request skips the error
  // terms of the other registers, which keeps them off the swap check's start
  assign gwr.swap_valid = rst_n && write && reg_sel == RegGraphSwap;
  assign gwr.swap_bank = graph_swap_new.bank;
  assign gwr.swap_round = graph_swap_new.round;

  // Operation table, cleared by reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_table_q <= '{default: '0};
    end else if (write_ok && reg_sel == RegOpData) begin
      op_table_q[op_addr_q] <= '{opens: op_data_new.opens, seam: op_data_new.seam};
    end
  end

  for (genvar p = 0; p < NumCtx; p++) begin : g_optab_port
    assign optab_ingest.entry[p] = op_table_q[optab_ingest.id[p]];
    assign optab_commit.entry[p] = op_table_q[optab_commit.id[p]];
  end

  // Count events
  // Take each event into a flop first and count it a cycle later, which keeps
  // the other units' event logic off the counters' adders. A counter still
  // holds the event by the edge at which irq rises for it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_event_q <= '0;
    end else begin
      count_event_q[CntLayers] <= events.layer_stored;
      count_event_q[CntWindows] <= events.window_done;
      count_event_q[CntMaskDrop] <= events.mask_drop;
      count_event_q[CntNoMask] <= events.no_mask;
      count_event_q[CntMalformed] <= events.malformed;
      count_event_q[CntFlush] <= events.flush;
      count_event_q[CntOverflow] <= events.overflow;
      count_event_q[CntGraphRefused] <= refused;
      count_event_q[CntNoSeam] <= events.no_seam;
      count_event_q[CntAsym] <= gwr.asym;
    end
  end

  always_comb begin
    for (int c = 0; c < NumCounters; c++) begin
      counter_inc[c] = count_event_q[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter_q <= '{default: '0};
      max_decode_q <= '0;
    end else begin
      for (int c = 0; c < NumCounters; c++) begin
        if (counter_inc[c] && counter_q[c] != '1) begin
          counter_q[c] <= counter_q[c] + 1'b1;
        end
      end
      if (events.window_done && events.decode_cycles > max_decode_q) begin
        max_decode_q <= events.decode_cycles;
      end
    end
  end

  // Raise interrupt causes
  always_comb begin
    causes = '0;
    causes[CauseFrame] = events.no_mask || events.malformed || events.mask_drop;
    causes[CauseFlush] = events.flush;
    causes[CauseCapacity] = events.overflow;
    causes[CauseGraph] = refused || gwr.asym;
    causes[CauseOperation] = events.no_seam;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      if (write_ok && reg_sel == RegIrqStatus) begin
        irq_status_q <= (irq_status_q & ~(wdata[NumCauses-1:0] & byte_mask[NumCauses-1:0])) | causes;
      end else begin
        irq_status_q <= irq_status_q | causes;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q && rst_n;

  // Unused inputs and reserved fields
  logic unused;
  assign unused = ^{
      pprot,
      counter_offset,
      ctrl_new,
      graph_addr_new,
      graph_swap_new,
      op_data_new,
      irq_enable_new,
      op_addr_new,
      ctrl_bytes,
      graph_addr_bytes,
      graph_swap_bytes,
      op_data_bytes
  };

endmodule
