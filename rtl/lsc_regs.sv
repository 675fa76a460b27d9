// Register file

module lsc_regs
  import lsc_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic               [11:0] paddr,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic               [31:0] pwdata,
    input  logic               [ 3:0] pstrb,
    input  logic               [ 2:0] pprot,
    output logic               [31:0] prdata,
    output logic                      pready,
    output logic                      pslverr,
    output logic                      irq,
           lsc_ctrl_if.regs           ctrl,
           lsc_mapwin_if.regs         mapwin,
           lsc_otab_if.client         otab,
           lsc_commit_if.dst          commit_bus,
           lsc_frame_if.reader        frame,
           lsc_event_if.regs          events
);

  localparam int unsigned CountW = 16;
  localparam int unsigned NumCounters = 11;
  localparam int unsigned IncW = 3;
  localparam int unsigned LinkErrMax = 4;
  // Link errors of a cycle: one per link from the link unit, one from the
  // scheduler and the parity unit's count, at most 9
  localparam int unsigned LinkSumW = ParityLinkErrW + 1;
  localparam int unsigned LogLevelW = $clog2(LogDepth) + 1;
  localparam int unsigned WordAddrW = 10;
  localparam int unsigned CounterW = $clog2(NumCounters);
  localparam int unsigned RangeW = SlotW + 2;
  localparam int unsigned MapWords = NumSlots / 8;
  localparam logic [31:0] BlockId = 32'h4C53_0001;
  localparam logic [31:0] MapReadMask = 32'h7777_7777;

  // Word addresses of the register blocks
  localparam logic [WordAddrW-1:0] CounterBase = WordAddrW'(12'h040 >> 2);
  localparam logic [WordAddrW-1:0] PatchBase = WordAddrW'(12'h080 >> 2);
  localparam logic [WordAddrW-1:0] OutcomeBase = WordAddrW'(12'h400 >> 2);
  localparam logic [WordAddrW-1:0] MapBase = WordAddrW'(12'h800 >> 2);

  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegCtrl,
    RegStartRound,
    RegDeadline,
    RegLinkTimeout,
    RegStatus,
    RegInstrLo,
    RegInstrHi,
    RegQueue,
    RegMapCtrl,
    RegFrame,
    RegXform,
    RegLogData,
    RegLogStatus,
    RegIrqStatus,
    RegIrqEnable,
    RegCounter,
    RegPatchRange,
    RegPatchCfg,
    RegOutcome,
    RegMap,
    RegRecordTimeout
  } reg_e;

  typedef enum logic [3:0] {
    CntMaskLate,
    CntBeatLate,
    CntBeatDup,
    CntBeatTag,
    CntRoundLost,
    CntDecoderErr,
    CntSyncErr,
    CntPushRefused,
    CntMapConflict,
    CntLinkErr,
    CntRecordTimeout
  } counter_e;

  typedef logic [CountW-1:0] count_t;
  typedef logic [IncW-1:0] inc_t;

  // Register fields
  typedef struct packed {
    logic [15:0] zero_high;
    session_t    session;
    logic [5:0]  zero_low;
    logic        sync_en;
    logic        run;
  } ctrl_reg_t;

  typedef struct packed {
    logic [4:0]     zero_high;
    logic [SlotW:0] count;
    logic [5:0]     zero_low;
    slot_t          base;
  } patch_range_reg_t;

  typedef struct packed {
    logic [22:0] zero_high;
    logic        enable;
    logic [3:0]  zero_low;
    dist_t       distance;
  } patch_cfg_reg_t;

  typedef struct packed {
    round_t     round;
    logic       valid;
    logic [4:0] zero;
    logic       unreliable;
    logic       outcome;
    op_id_t     op_id;
  } log_data_reg_t;

  // Decoded request, captured in the setup phase
  reg_e                             decode_sel;
  logic             [WordAddrW-1:0] word_addr;
  logic             [WordAddrW-1:0] counter_offset;
  logic             [WordAddrW-1:0] patch_offset;
  reg_e                             reg_sel;
  logic             [ CounterW-1:0] counter_sel;
  patch_t                           patch_sel;
  op_id_t                           index;
  logic                             request_write;
  logic             [         31:0] wdata;
  logic             [          3:0] strb;

  // Access
  logic                             ready_q;
  logic                             ready;
  logic                             setup;
  logic                             access;
  logic                             write;
  logic                             read;
  logic             [         31:0] byte_mask;
  logic             [         31:0] old_value;
  ctrl_reg_t                        ctrl_cur;
  patch_range_reg_t                 range_cur;
  patch_cfg_reg_t                   cfg_cur;
  ctrl_reg_t                        ctrl_new;
  patch_range_reg_t                 range_new;
  patch_cfg_reg_t                   cfg_new;
  round_t                           start_round_new;
  phase_t                           deadline_new;
  logic             [          7:0] link_timeout_new;
  timeout_t                         record_timeout_new;
  logic             [         31:0] instr_lo_new;
  logic             [         31:0] instr_hi_new;
  logic             [NumCauses-1:0] irq_enable_new;
  logic             [         31:0] read_value;
  logic                             read_only;
  logic                             range_error;
  logic                             error;
  logic                             push;
  logic                             refused;
  logic                             refused_q;
  logic                             setup_q;
  logic             [         31:0] push_hi;

  // Register state
  logic                             sync_en_q;
  session_t                         session_q;
  round_t                           start_round_q;
  phase_t                           deadline_q;
  logic             [          7:0] link_timeout_q;
  timeout_t                         record_timeout_q;
  logic             [         31:0] instr_lo_q;
  logic             [         31:0] instr_hi_q;
  refuse_e                          refuse_q;
  patch_cfg_t                       patch_q            [ NumPatches];
  logic             [NumCauses-1:0] irq_status_q;
  logic             [NumCauses-1:0] irq_enable_q;
  logic             [NumCauses-1:0] causes;
  count_t                           counter_q          [NumCounters];
  inc_t                             counter_inc        [NumCounters];
  logic                             conflict_q;
  logic                             conflict_rise;
  logic                             log_overflow_q;
  logic             [ LinkSumW-1:0] link_errors;

  // Outcome log
  commit_t                          log_head;
  logic             [LogLevelW-1:0] log_level;
  logic                             log_overflow;
  logic                             log_pop;
  log_data_reg_t                    log_data;

  // Decode the address
  assign word_addr = paddr[11:2];
  assign counter_offset = word_addr - CounterBase;
  assign patch_offset = word_addr - PatchBase;

  always_comb begin
    decode_sel = RegNone;
    unique case (word_addr[WordAddrW-1:8])
      2'b00: begin
        if (word_addr >= CounterBase && word_addr < CounterBase + WordAddrW'(NumCounters)) begin
          decode_sel = RegCounter;
        end else if (word_addr >= PatchBase && word_addr < PatchBase + WordAddrW'(2 * NumPatches)) begin
          decode_sel = word_addr[0] ? RegPatchCfg : RegPatchRange;
        end else begin
          case (word_addr[7:0])
            8'h00:   decode_sel = RegId;
            8'h01:   decode_sel = RegCtrl;
            8'h02:   decode_sel = RegStartRound;
            8'h03:   decode_sel = RegDeadline;
            8'h04:   decode_sel = RegLinkTimeout;
            8'h05:   decode_sel = RegStatus;
            8'h06:   decode_sel = RegInstrLo;
            8'h07:   decode_sel = RegInstrHi;
            8'h08:   decode_sel = RegQueue;
            8'h09:   decode_sel = RegMapCtrl;
            8'h0A:   decode_sel = RegFrame;
            8'h0B:   decode_sel = RegXform;
            8'h0C:   decode_sel = RegLogData;
            8'h0D:   decode_sel = RegLogStatus;
            8'h0E:   decode_sel = RegIrqStatus;
            8'h0F:   decode_sel = RegIrqEnable;
            8'h1B:   decode_sel = RegRecordTimeout;
            default: decode_sel = RegNone;
          endcase
        end
      end
      2'b01, 2'b10, 2'b11: begin
        if (word_addr >= MapBase && word_addr < MapBase + WordAddrW'(MapWords)) begin
          decode_sel = RegMap;
        end else if (word_addr >= OutcomeBase && word_addr < MapBase) begin
          decode_sel = RegOutcome;
        end
      end
    endcase
  end

  // Qualify the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Refuse accesses from the first reset cycle on, before the flag clears
  assign ready  = ready_q && rst_n;
  assign setup  = psel && !penable;
  assign access = psel && penable && ready;
  assign write  = access && request_write;
  assign read   = access && !request_write;

  // The bus holds the request from the setup phase to the end of the access,
  // so it is decoded and captured in the setup phase. This keeps paddr and
  // pwdata off the paths to pslverr and prdata. A setup phase in reset is
  // captured as no register, so its access ends with an error after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_sel <= RegNone;
      counter_sel <= '0;
      patch_sel <= '0;
      index <= '0;
      request_write <= 1'b0;
    end else if (setup) begin
      reg_sel <= decode_sel;
      counter_sel <= counter_offset[CounterW-1:0];
      patch_sel <= patch_offset[1+:PatchW];
      index <= paddr[2+:OpIdW];
      request_write <= pwrite;
    end
  end

  // Merge an INSTR_HI write into the held half in the setup phase too, so
  // that the pushed instruction leaves a register on its way through the
  // push checks
  always_ff @(posedge clk) begin
    if (setup) begin
      wdata <= pwdata;
      strb  <= pstrb;
      for (int b = 0; b < 4; b++) begin
        push_hi[8*b+:8] <= pstrb[b] ? pwdata[8*b+:8] : instr_hi_q[8*b+:8];
      end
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
    ctrl_cur.run = ctrl.running;
    ctrl_cur.sync_en = sync_en_q;
    ctrl_cur.session = session_q;

    range_cur = '0;
    range_cur.base = patch_q[patch_sel].base;
    range_cur.count = patch_q[patch_sel].count;

    cfg_cur = '0;
    cfg_cur.distance = patch_q[patch_sel].distance;
    cfg_cur.enable = patch_q[patch_sel].enable;
  end

  // Read the current value of the register
  always_comb begin
    old_value = '0;
    case (reg_sel)
      RegId: old_value = BlockId;
      RegCtrl: old_value = ctrl_cur;
      RegStartRound: old_value[RoundW-1:0] = start_round_q;
      RegDeadline: old_value[PhaseW-1:0] = deadline_q;
      RegLinkTimeout: old_value[7:0] = link_timeout_q;
      RegRecordTimeout: old_value[RecordTimeoutW-1:0] = record_timeout_q;
      RegStatus: begin
        old_value[RoundW-1:0] = ctrl.round;
        old_value[16+:PhaseW] = ctrl.phase;
        old_value[24] = ctrl.running;
        old_value[25] = mapwin.swap_pending;
      end
      RegInstrLo: old_value = instr_lo_q;
      RegInstrHi: old_value = instr_hi_q;
      RegQueue: begin
        old_value[QueueW:0] = ctrl.queue_level;
        old_value[8+:CondW+1] = ctrl.cond_level;
        old_value[16+:3] = refuse_q;
      end
      RegMapCtrl: begin
        old_value[0] = mapwin.swap_pending;
        old_value[1] = mapwin.conflict;
      end
      RegFrame: begin
        old_value[0+:NumPatches] = frame.fx;
        old_value[8+:NumPatches] = frame.fz;
      end
      RegXform: begin
        for (int p = 0; p < NumPatches; p++) begin
          old_value[XformW*p+:XformW] = frame.xform[p];
        end
      end
      RegLogData: old_value = log_data;
      RegLogStatus: begin
        old_value[0+:LogLevelW] = log_level;
        old_value[8] = log_level == '0;
        old_value[9] = log_overflow_q;
      end
      RegIrqStatus: old_value[NumCauses-1:0] = irq_status_q;
      RegIrqEnable: old_value[NumCauses-1:0] = irq_enable_q;
      RegCounter: begin
        for (int c = 0; c < NumCounters; c++) begin
          if (counter_sel == CounterW'(c)) begin
            old_value[CountW-1:0] = counter_q[c];
          end
        end
      end
      RegPatchRange: old_value = range_cur;
      RegPatchCfg: old_value = cfg_cur;
      RegOutcome: begin
        old_value[0] = otab.row[0].in_flight;
        old_value[1] = otab.row[0].committed;
        old_value[2] = otab.row[0].outcome;
        old_value[3] = otab.row[0].unreliable;
        old_value[4] = otab.row[0].owed;
      end
      RegMap: old_value = mapwin.rd_data & MapReadMask;
      default: old_value = '0;
    endcase
  end

  // Merge the written bytes into each register
  assign ctrl_new = (ctrl_cur & ~byte_mask) | (wdata & byte_mask);
  assign range_new = (range_cur & ~byte_mask) | (wdata & byte_mask);
  assign cfg_new = (cfg_cur & ~byte_mask) | (wdata & byte_mask);
  assign start_round_new = (start_round_q & ~byte_mask[RoundW-1:0])
      | (wdata[RoundW-1:0] & byte_mask[RoundW-1:0]);
  assign deadline_new = (deadline_q & ~byte_mask[PhaseW-1:0])
      | (wdata[PhaseW-1:0] & byte_mask[PhaseW-1:0]);
  assign link_timeout_new = (link_timeout_q & ~byte_mask[7:0]) | (wdata[7:0] & byte_mask[7:0]);
  assign record_timeout_new = (record_timeout_q & ~byte_mask[RecordTimeoutW-1:0])
      | (wdata[RecordTimeoutW-1:0] & byte_mask[RecordTimeoutW-1:0]);
  assign instr_lo_new = (instr_lo_q & ~byte_mask) | (wdata & byte_mask);
  assign instr_hi_new = (instr_hi_q & ~byte_mask) | (wdata & byte_mask);
  assign irq_enable_new = (irq_enable_q & ~byte_mask[NumCauses-1:0])
      | (wdata[NumCauses-1:0] & byte_mask[NumCauses-1:0]);

  // Check the access
  always_comb begin
    read_only   = 1'b0;
    range_error = 1'b0;
    case (reg_sel)
      RegId, RegStatus, RegQueue, RegFrame, RegXform, RegLogData, RegOutcome: read_only = 1'b1;
      RegDeadline: begin
        range_error = deadline_new < PhaseW'(DeadlineMin) || deadline_new > PhaseW'(DeadlineMax);
      end
      RegLinkTimeout: range_error = link_timeout_new < 8'(LinkTimeoutMin);
      RegRecordTimeout: range_error = record_timeout_new < timeout_t'(RecordTimeoutMin);
      RegPatchRange: begin
        range_error = RangeW'(range_new.base) + RangeW'(range_new.count) > RangeW'(NumSlots);
      end
      RegPatchCfg: begin
        range_error = cfg_new.distance < dist_t'(DistanceMin);
      end
      default: ;
    endcase
  end

  // Push in the cycle after the setup phase, which is always the access
  // phase and never waits, since a setup phase out of reset leaves ready
  // high. Taking it from a register keeps psel, penable and the reset tree
  // off the push checks. A push in the first cycle of reset is cleared with
  // everything it wrote.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
    end else begin
      setup_q <= setup;
    end
  end

  assign push = setup_q && request_write && reg_sel == RegInstrHi;
  assign refused = push && !ctrl.push_ok;
  assign error = reg_sel == RegNone || (write && (read_only || range_error)) || refused;

  assign pready = ready;
  assign pslverr = access && error;
  assign prdata = read ? read_value : '0;
  assign read_value = old_value;

  // Control registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_en_q <= 1'b0;
      session_q <= '0;
      start_round_q <= '0;
      deadline_q <= PhaseW'(DeadlineReset);
      link_timeout_q <= 8'(LinkTimeoutReset);
      record_timeout_q <= timeout_t'(RecordTimeoutReset);
      instr_lo_q <= '0;
      instr_hi_q <= '0;
      refuse_q <= RefuseNone;
      irq_enable_q <= '0;
      for (int p = 0; p < NumPatches; p++) begin
        patch_q[p] <= '{base: '0, count: '0, distance: dist_t'(DistanceMin), enable: 1'b0};
      end
    end else begin
      if (write && !error) begin
        case (reg_sel)
          RegCtrl: begin
            sync_en_q <= ctrl_new.sync_en;
            session_q <= ctrl_new.session;
          end
          RegStartRound: start_round_q <= start_round_new;
          RegDeadline: deadline_q <= deadline_new;
          RegLinkTimeout: link_timeout_q <= link_timeout_new;
          RegRecordTimeout: record_timeout_q <= record_timeout_new;
          RegInstrLo: instr_lo_q <= instr_lo_new;
          RegInstrHi: instr_hi_q <= instr_hi_new;
          RegIrqEnable: irq_enable_q <= irq_enable_new;
          RegPatchRange: begin
            patch_q[patch_sel].base  <= range_new.base;
            patch_q[patch_sel].count <= range_new.count;
          end
          RegPatchCfg: begin
            patch_q[patch_sel].distance <= cfg_new.distance;
            patch_q[patch_sel].enable   <= cfg_new.enable;
          end
          default: ;
        endcase
      end
      if (refused) begin
        refuse_q <= ctrl.push_reason;
      end
    end
  end

  // Scheduler controls

  always_comb begin
    // Let a write that sets RUN also bring its own SYNC_EN and SESSION
    ctrl.sync_en = sync_en_q;
    ctrl.session = session_q;
    if (write && reg_sel == RegCtrl) begin
      ctrl.sync_en = ctrl_new.sync_en;
      ctrl.session = ctrl_new.session;
    end
    ctrl.run_set = write && reg_sel == RegCtrl && strb[0] && wdata[0];
  end

  assign ctrl.start_round = start_round_q;
  assign ctrl.deadline = deadline_q;
  assign ctrl.link_timeout = link_timeout_q;
  assign ctrl.record_timeout = record_timeout_q;
  assign ctrl.clear_owed = write && reg_sel == RegRecordTimeout && !range_error && strb[3]
      && wdata[ClearOwedBit];
  assign ctrl.patch = patch_q;
  assign ctrl.push_valid = push;
  assign ctrl.push_instr = {push_hi, instr_lo_q};

  // Map window
  assign mapwin.wr_valid = write && reg_sel == RegMap;
  assign mapwin.wr_addr = index[0+:$clog2(MapWords)];
  assign mapwin.wr_data = wdata;
  assign mapwin.wr_strb = strb;
  assign mapwin.rd_addr = index[0+:$clog2(MapWords)];
  assign mapwin.swap_req = write && reg_sel == RegMapCtrl && strb[0] && wdata[0];

  // Outcome table window
  assign otab.id[0] = index;
  assign otab.set_valid = 1'b0;
  assign otab.set_id = '0;

  // Outcome log
  assign log_pop = read && reg_sel == RegLogData;

  // Append at the commit edge, a cycle ahead of the broadcast
  lsc_regs_log u_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(commit_bus.log_valid),
      .push_data (commit_bus.log_data),
      .pop       (log_pop),
      .head      (log_head),
      .level     (log_level),
      .overflow  (log_overflow)
  );

  always_comb begin
    log_data = '0;
    if (log_level != '0) begin
      log_data.op_id = log_head.op_id;
      log_data.outcome = log_head.outcome;
      log_data.unreliable = log_head.unreliable;
      log_data.valid = 1'b1;
      log_data.round = log_head.round;
    end
  end

  // Count events
  assign conflict_rise = mapwin.conflict && !conflict_q;

  always_comb begin
    counter_inc[CntMaskLate] = inc_t'(events.sched_late) + inc_t'(events.sched_skip);
    counter_inc[CntBeatLate] = events.late_beats;
    counter_inc[CntBeatDup] = events.dup_drops;
    counter_inc[CntBeatTag] = events.tag_drops;
    // A skipped mask frame also loses its round
    counter_inc[CntRoundLost] = inc_t'(events.lost_round) + inc_t'(events.sched_skip);
    counter_inc[CntDecoderErr] = inc_t'(events.decoder_error);
    counter_inc[CntSyncErr] = inc_t'(events.sync_error);
    counter_inc[CntPushRefused] = inc_t'(refused_q);
    counter_inc[CntMapConflict] = inc_t'(conflict_rise);
    // Every link error counts, up to four in a cycle
    counter_inc[CntLinkErr] = (link_errors > LinkSumW'(LinkErrMax)) ?
        inc_t'(LinkErrMax) : inc_t'(link_errors);
    counter_inc[CntRecordTimeout] = inc_t'(events.record_timeout);
  end

  always_comb begin
    link_errors = LinkSumW'(events.parity_link_errors);
    for (int l = 0; l < NumLinks; l++) begin
      link_errors += LinkSumW'(events.link_error[l]) + LinkSumW'(events.sched_link_error[l]);
    end
  end

  // Count a refused push one cycle late, which keeps the push checks off the
  // counter's carry chain. The cycle after an access is never an access, so a
  // clear never drops this increment.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused_q <= 1'b0;
    end else begin
      refused_q <= refused;
    end
  end

  // Keep the increment of the cycle in which a write clears the counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCounters; c++) begin
        counter_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumCounters; c++) begin
        logic [CountW:0] sum;
        sum = {1'b0, counter_q[c]} + (CountW + 1)'(counter_inc[c]);
        if (write && reg_sel == RegCounter && counter_sel == CounterW'(c)) begin
          counter_q[c] <= count_t'(counter_inc[c]);
        end else if (sum[CountW]) begin
          counter_q[c] <= '1;
        end else begin
          counter_q[c] <= sum[CountW-1:0];
        end
      end
    end
  end

  // Raise interrupt causes
  always_comb begin
    causes = '0;
    causes[CauseLateRound] = events.sched_late || events.sched_skip
        || events.late_beats != '0 || events.lost_round;
    causes[CauseMapConflict] = conflict_rise;
    causes[CauseQueue] = refused;
    causes[CauseLogOverflow] = log_overflow;
    causes[CauseDecoder] = events.decoder_error || events.record_timeout;
    causes[CauseLink] = link_errors != '0;
    causes[CauseSync] = events.sync_error;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      log_overflow_q <= 1'b0;
      conflict_q <= 1'b0;
    end else begin
      conflict_q <= mapwin.conflict;
      if (write && reg_sel == RegIrqStatus) begin
        irq_status_q <= (irq_status_q & ~(wdata[NumCauses-1:0] & byte_mask[NumCauses-1:0])) | causes;
      end else begin
        irq_status_q <= irq_status_q | causes;
      end
      if (write && reg_sel == RegLogStatus && strb[1] && wdata[9]) begin
        log_overflow_q <= log_overflow;
      end else begin
        log_overflow_q <= log_overflow_q || log_overflow;
      end
    end
  end

  assign irq = rst_n && |(irq_status_q & irq_enable_q);

  // Unused inputs and reserved fields
  logic unused;
  assign unused = ^{
      paddr[1:0],
      pprot,
      ctrl.session_active,
      commit_bus.valid,
      commit_bus.data,
      commit_bus.upd_valid,
      commit_bus.upd,
      counter_offset,
      patch_offset,
      ctrl_new.zero_high,
      ctrl_new.zero_low,
      ctrl_new.run,
      range_new.zero_high,
      range_new.zero_low,
      cfg_new.zero_high,
      cfg_new.zero_low
  };

endmodule
