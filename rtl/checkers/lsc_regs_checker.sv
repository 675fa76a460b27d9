// Register file checks

module lsc_regs_checker
  import lsc_pkg::*;
#(
    parameter int unsigned NumCounters = 11
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic     [              11:0] paddr,
    input logic                          psel,
    input logic                          penable,
    input logic                          pwrite,
    input logic     [              31:0] pwdata,
    input logic     [               3:0] pstrb,
    input logic                          pready,
    input logic                          pslverr,
    input logic     [              31:0] prdata,
    input logic                          irq,
    input logic     [     NumCauses-1:0] irq_status,
    input logic     [     NumCauses-1:0] irq_enable,
    input logic     [$clog2(LogDepth):0] log_level,
    input logic                          log_pop,
    input logic                          log_push,
    input logic     [               4:0] reg_kind,
    input logic                          write,
    input logic                          read,
    input logic     [               3:0] strb,
    input logic     [              31:0] wdata,
    input logic     [               3:0] counter_sel,
    input logic     [     NumCauses-1:0] causes,
    input logic     [              15:0] counter_value     [NumCounters],
    input logic     [               2:0] counter_inc       [NumCounters],
    input logic                          push,
    input logic                          push_ok,
    input refuse_e                       push_reason,
    input instr_t                        push_instr,
    input logic                          run_set,
    input round_t                        start_round,
    input logic                          commit_valid,
    input op_id_t                        commit_id,
    input logic                          log_overflow,
    input logic     [      NumLinks-1:0] link_error,
    input logic     [      NumLinks-1:0] sched_link_error,
    input logic     [ParityLinkErrW-1:0] parity_link_errors,
    input logic     [              15:0] link_count,
    input logic                          link_count_write,
    input logic                          record_timeout,
    input timeout_t                      timeout_value,
    input logic                          clear_owed
);

  localparam int unsigned LevelW = $clog2(LogDepth) + 1;
  localparam logic [LevelW-1:0] LogFull = LevelW'(LogDepth);

  logic [48:0] request;
  logic [48:0] request_q;
  logic        setup_q;
  logic        waiting_q;
  logic        reset_setup_q;
  logic [ 2:0] link_events;
  logic        link_live_q;
  logic [15:0] link_count_q;
  logic [ 2:0] link_events_q;
  logic        link_write_q;
  logic [16:0] link_sum;

  // Remember the previous bus cycle, forgetting a transfer cut by reset
  assign request = {paddr, pwrite, pwdata, pstrb};

  always_ff @(posedge clk) begin
    request_q <= request;
    setup_q   <= rst_n && psel && !penable;
    waiting_q <= rst_n && psel && penable && !pready;
  end

  // Remember an access set up in reset until it ends
  always_ff @(posedge clk) begin
    if (psel && !penable && !rst_n) begin
      reset_setup_q <= 1'b1;
    end else if (!psel || (penable && pready)) begin
      reset_setup_q <= 1'b0;
    end
  end

  // Follow a setup phase with an access phase of the same transfer
  assert property (@(posedge clk) disable iff (!rst_n)
      setup_q |-> psel && penable && request == request_q)
  else $error("apb: setup phase not followed by a matching access phase");

  // Hold a waiting access stable
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting_q |-> psel && penable && request == request_q)
  else $error("apb: access phase changed while waiting");

  // Enter an access only from a setup phase
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("apb: penable without psel");

  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable)
  else $error("apb: access phase not ended after completion");

  // Stall the bus in reset and in the cycle after
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && !irq)
  else $error("apb: bus not held in reset");

  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && !irq)
  else $error("apb: bus not held in the cycle after reset");

  // End an access set up in reset with an error and no data
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_setup_q && psel && penable && pready |-> pslverr && prdata == '0)
  else $error("apb: access set up in reset was performed");

  // Report errors only in a completing access
  assert property (@(posedge clk) pslverr |-> psel && penable && pready)
  else $error("apb: pslverr outside an access");

  // Drive the interrupt from the enabled causes
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("regs: irq disagrees with IRQ_STATUS and IRQ_ENABLE");

  // Keep the log level in bounds
  assert property (@(posedge clk) disable iff (!rst_n) log_level <= LogFull)
  else $error("regs: log level %0d above the depth", log_level);

  assert property (@(posedge clk) disable iff (!rst_n)
      log_level == '0 && log_pop && !log_push |=> log_level == '0)
  else $error("regs: pop of an empty log changed the level");

  assert property (@(posedge clk) disable iff (!rst_n) log_level == LogFull && log_push && !log_pop |=> log_level == LogFull)
  else $error("regs: push into a full log changed the level");

  // Count every link error of the cycle, up to four: one per link from the
  // link unit, one per link from the scheduler and the parity unit's count
  logic [3:0] link_errors_all;

  always_comb begin
    link_errors_all = 4'(parity_link_errors);
    for (int l = 0; l < NumLinks; l++) begin
      link_errors_all += 4'(link_error[l]) + 4'(sched_link_error[l]);
    end
  end

  assign link_events = (link_errors_all > 4'd4) ? 3'd4 : 3'(link_errors_all);

  always_ff @(posedge clk) begin
    link_live_q   <= rst_n;
    link_count_q  <= link_count;
    link_events_q <= link_events;
    link_write_q  <= link_count_write;
  end

  assign link_sum = {1'b0, link_count_q} + 17'(link_events_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      link_live_q && !link_write_q && !link_sum[16] |-> link_count == link_sum[15:0])
  else $error("regs: CNT_LINK_ERR did not add the link errors of the cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      link_live_q && link_write_q |-> link_count == 16'(link_events_q))
  else $error("regs: CNT_LINK_ERR write did not keep the errors of its cycle");

  assert property (@(posedge clk) disable iff (!rst_n) link_events != '0 |=> irq_status[CauseLink])
  else $error("regs: link error did not raise the link cause");

  assert property (@(posedge clk) disable iff (!rst_n) record_timeout |=> irq_status[CauseDecoder])
  else $error("regs: record timeout did not raise the decoder cause");

  // Change RECORD_TIMEOUT only at the edge that ends its write, so that a
  // write completed in a phase-0 cycle applies from the next phase 0
  localparam logic [4:0] KindRecordTimeout = 5'd22;
  localparam logic [4:0] KindOutcome = 5'd20;

  logic timeout_write_q;

  always_ff @(posedge clk) begin
    timeout_write_q <= write && reg_kind == KindRecordTimeout && !pslverr;
  end

  assert property (@(posedge clk) disable iff (!rst_n) !timeout_write_q |-> timeout_value == $past(
      timeout_value
  ))
  else $error("regs: RECORD_TIMEOUT changed without a write");

  // Clear the owed bits on a write of 1 to CLEAR_OWED that completes without
  // an error, and read CLEAR_OWED as 0
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_owed == (write && reg_kind == KindRecordTimeout && !pslverr && strb[3] && wdata[ClearOwedBit]))
  else $error("regs: CLEAR_OWED pulse %0b disagrees with the write", clear_owed);

  assert property (@(posedge clk) disable iff (!rst_n)
      read && reg_kind == KindRecordTimeout |-> prdata[31:RecordTimeoutW] == '0)
  else $error("regs: RECORD_TIMEOUT read 0x%08h with a reserved bit set", prdata);

  assert property (@(posedge clk) disable iff (!rst_n)
      read && reg_kind == KindOutcome |-> prdata[31:5] == '0 && !(prdata[4] && prdata[0]))
  else $error("regs: OUTCOME read 0x%08h with a reserved bit or owed while in flight", prdata);

  // Cover points of the test plan

  // Register kinds and counters as lsc_regs numbers them. Keep them in step
  // with its reg_e and counter_e, which are local to that module.
  localparam int unsigned NumKinds = 23;
  localparam int unsigned Around = 4;
  localparam logic [4:0] KindNone = 5'd0;
  localparam logic [4:0] KindDeadline = 5'd4;
  localparam logic [4:0] KindLinkTimeout = 5'd5;
  localparam logic [4:0] KindIrqStatus = 5'd15;
  localparam logic [4:0] KindCounter = 5'd17;
  localparam logic [4:0] KindPatchRange = 5'd18;
  localparam logic [4:0] KindPatchCfg = 5'd19;
  localparam int unsigned CounterBeatTag = 3;
  localparam int unsigned CounterDecoderErr = 5;

  // Register kinds that software can write, indexed by kind
  localparam logic [NumKinds-1:0] WritableKinds = 23'h6F_C5BC;

  // Note the register kinds written since reset
  logic [NumKinds-1:0] written_kinds;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_kinds <= '0;
    end else if (write) begin
      written_kinds[reg_kind] <= 1'b1;
    end
  end

  for (genvar k = 1; k < NumKinds; k++) begin : g_kind
    c_reset_value_read :
    cover property (@(posedge clk) disable iff (!rst_n)
        read && reg_kind == 5'(k) && !written_kinds[k]);

    if (WritableKinds[k]) begin : g_writable
      for (genvar b = 0; b < 4; b++) begin : g_strobe
        c_strobe_alone :
        cover property (@(posedge clk) disable iff (!rst_n)
            write && reg_kind == 5'(k) && strb == 4'(1 << b));
      end
    end
  end

  // Range checks, on the value written with every strobe of its field
  for (genvar d = 0; d < 64; d++) begin : g_deadline
    c_deadline_value :
    cover property (@(posedge clk) disable iff (!rst_n)
        write && reg_kind == KindDeadline && strb[0] && wdata[5:0] == 6'(d));
  end

  for (genvar t = 0; t < 21; t++) begin : g_link_timeout
    c_link_timeout_value :
    cover property (@(posedge clk) disable iff (!rst_n)
        write && reg_kind == KindLinkTimeout && strb[0] && wdata[7:0] == (t < 20 ? 8'(t) : 8'hFF));
  end

  c_clear_owed :
  cover property (@(posedge clk) disable iff (!rst_n) clear_owed);

  c_clear_owed_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      write && reg_kind == KindRecordTimeout && strb[3] && wdata[ClearOwedBit] && pslverr);

  c_timeout_lowered :
  cover property (@(posedge clk) disable iff (!rst_n) timeout_write_q && timeout_value < $past(
      timeout_value
  ));

  c_outcome_owed_read :
  cover property (@(posedge clk) disable iff (!rst_n) read && reg_kind == KindOutcome && prdata[4]);

  for (genvar t = 0; t < 3; t++) begin : g_record_timeout
    c_record_timeout_value :
    cover property (@(posedge clk) disable iff (!rst_n)
        write && reg_kind == KindRecordTimeout && strb[1:0] == '1
        && wdata[RecordTimeoutW-1:0] == (t == 0 ? '0 : t == 1 ? 12'd1 : '1));
  end

  for (genvar d = 0; d < 16; d++) begin : g_distance
    c_distance_value :
    cover property (@(posedge clk) disable iff (!rst_n)
        write && reg_kind == KindPatchCfg && strb[0] && wdata[3:0] == 4'(d));
  end

  for (genvar e = 0; e < 2; e++) begin : g_range_end
    c_range_end :
    cover property (@(posedge clk) disable iff (!rst_n)
        write && reg_kind == KindPatchRange && strb == '1
        && 12'(wdata[9:0]) + 12'(wdata[26:16]) == 12'(NumSlots + e));
  end

  c_unlisted_read :
  cover property (@(posedge clk) disable iff (!rst_n) read && reg_kind == KindNone);

  c_unlisted_write :
  cover property (@(posedge clk) disable iff (!rst_n) write && reg_kind == KindNone);

  // Refusal reasons
  for (genvar r = 1; r < 8; r++) begin : g_refusal
    c_refusal_reason :
    cover property (@(posedge clk) disable iff (!rst_n)
        push && !push_ok && push_reason == refuse_e'(r));
  end

  // Split naming the patches of its merge in the same or the other order
  instr_ops_t pushed;
  patch_t     merge_a       [NumPatches];
  patch_t     merge_b       [NumPatches];
  logic       split_same;
  logic       split_swapped;

  assign pushed = instr_ops_t'(push_instr);
  assign split_same = merge_a[pushed.patch_a] == pushed.patch_a
      && merge_b[pushed.patch_a] == pushed.patch_b;
  assign split_swapped = merge_a[pushed.patch_a] == pushed.patch_b
      && merge_b[pushed.patch_a] == pushed.patch_a;

  always_ff @(posedge clk) begin
    if (push && push_ok && pushed.opcode inside {OpMergeZz, OpMergeXx}) begin
      merge_a[pushed.patch_a] <= pushed.patch_a;
      merge_b[pushed.patch_a] <= pushed.patch_b;
      merge_a[pushed.patch_b] <= pushed.patch_a;
      merge_b[pushed.patch_b] <= pushed.patch_b;
    end
  end

  c_split_same_order :
  cover property (@(posedge clk) disable iff (!rst_n)
      push && push_ok && pushed.opcode == OpSplit && split_same);

  c_split_other_order :
  cover property (@(posedge clk) disable iff (!rst_n)
      push && push_ok && pushed.opcode == OpSplit && split_swapped);

  // A measure that reuses an ID, pushed up to two cycles before its commit.
  // The commit edge ends the cycle before the broadcast.
  logic   measure_q [3];
  op_id_t measure_id[3];

  always_ff @(posedge clk) begin
    measure_q[0]  <= rst_n && push && pushed.opcode == OpMeasure;
    measure_id[0] <= pushed.op_id;
    for (int k = 1; k < 3; k++) begin
      measure_q[k]  <= measure_q[k-1];
      measure_id[k] <= measure_id[k-1];
    end
  end

  for (genvar k = 0; k < 3; k++) begin : g_measure_reuse
    c_measure_before_commit :
    cover property (@(posedge clk) disable iff (!rst_n)
        commit_valid && measure_q[k] && measure_id[k] == commit_id);
  end

  // Interrupt causes raised by their events, irq by each enable alone
  for (genvar c = 0; c < NumCauses; c++) begin : g_cause
    if (c != CauseLink) begin : g_built
      c_cause_raised :
      cover property (@(posedge clk) disable iff (!rst_n) causes[c]);

      c_irq_enable_alone :
      cover property (@(posedge clk) disable iff (!rst_n) irq && irq_enable == NumCauses'(1 << c));
    end
  end

  c_clear_without_byte0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      write && reg_kind == KindIrqStatus && !strb[0]);

  // Clears from 4 cycles before to 4 cycles after an event of the same cause
  // or counter
  logic [  NumCauses-1:0] cause_q      [Around];
  logic [  NumCauses-1:0] cause_clear_q[Around];
  logic [  NumCauses-1:0] cause_clear;
  logic [NumCounters-1:0] count_event;
  logic [NumCounters-1:0] count_clear;
  logic [NumCounters-1:0] count_event_q[Around];
  logic [NumCounters-1:0] count_clear_q[Around];

  assign cause_clear = write && reg_kind == KindIrqStatus && strb[0] ? wdata[NumCauses-1:0] : '0;

  always_comb begin
    for (int n = 0; n < NumCounters; n++) begin
      count_event[n] = counter_inc[n] != '0;
      count_clear[n] = write && reg_kind == KindCounter && counter_sel == 4'(n);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < Around; k++) begin
        cause_q[k]       <= '0;
        cause_clear_q[k] <= '0;
        count_event_q[k] <= '0;
        count_clear_q[k] <= '0;
      end
    end else begin
      cause_q[0]       <= causes;
      cause_clear_q[0] <= cause_clear;
      count_event_q[0] <= count_event;
      count_clear_q[0] <= count_clear;
      for (int k = 1; k < Around; k++) begin
        cause_q[k]       <= cause_q[k-1];
        cause_clear_q[k] <= cause_clear_q[k-1];
        count_event_q[k] <= count_event_q[k-1];
        count_clear_q[k] <= count_clear_q[k-1];
      end
    end
  end

  c_cause_clear_with_event :
  cover property (@(posedge clk) disable iff (!rst_n) (cause_clear & causes) != '0);

  c_counter_clear_with_event :
  cover property (@(posedge clk) disable iff (!rst_n) (count_clear & count_event) != '0);

  for (genvar k = 0; k < Around; k++) begin : g_around
    c_cause_clear_after_event :
    cover property (@(posedge clk) disable iff (!rst_n) (cause_clear & cause_q[k]) != '0);

    c_cause_clear_before_event :
    cover property (@(posedge clk) disable iff (!rst_n) (cause_clear_q[k] & causes) != '0);

    c_counter_clear_after_event :
    cover property (@(posedge clk) disable iff (!rst_n) (count_clear & count_event_q[k]) != '0);

    c_counter_clear_before_event :
    cover property (@(posedge clk) disable iff (!rst_n) (count_clear_q[k] & count_event) != '0);
  end

  // Saturated counters, and counting again after a clear
  logic [NumCounters-1:0] saturated_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      saturated_before <= '0;
    end else begin
      for (int n = 0; n < NumCounters; n++) begin
        if (counter_value[n] == '1) begin
          saturated_before[n] <= 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < 2; i++) begin : g_saturate
    localparam int unsigned Counter = i == 0 ? CounterBeatTag : CounterDecoderErr;

    c_counter_saturated :
    cover property (@(posedge clk) disable iff (!rst_n)
        counter_value[Counter] == '1 && count_event[Counter]);

    c_counter_after_saturation :
    cover property (@(posedge clk) disable iff (!rst_n)
        saturated_before[Counter] && counter_value[Counter] != '1 && counter_value[Counter] != '0
        && count_event[Counter]);
  end

  // Outcome log: full, overflow, empty read and reads around a commit
  logic commit_q[Around];
  logic pop_q   [Around];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < Around; k++) begin
        commit_q[k] <= 1'b0;
        pop_q[k]    <= 1'b0;
      end
    end else begin
      commit_q[0] <= log_push;
      pop_q[0]    <= log_pop;
      for (int k = 1; k < Around; k++) begin
        commit_q[k] <= commit_q[k-1];
        pop_q[k]    <= pop_q[k-1];
      end
    end
  end

  c_log_full :
  cover property (@(posedge clk) disable iff (!rst_n) log_level == LogFull);

  c_log_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) log_overflow);

  c_log_read_empty :
  cover property (@(posedge clk) disable iff (!rst_n) log_pop && log_level == '0);

  c_log_read_with_commit :
  cover property (@(posedge clk) disable iff (!rst_n) log_pop && log_push);

  c_log_read_with_commit_full :
  cover property (@(posedge clk) disable iff (!rst_n) log_pop && log_push && log_level == LogFull);

  for (genvar k = 0; k < 3; k++) begin : g_log_read_before
    c_log_read_before_commit :
    cover property (@(posedge clk) disable iff (!rst_n) pop_q[k] && log_push);
  end

  for (genvar k = 0; k < Around; k++) begin : g_log_read_after
    c_log_read_after_commit :
    cover property (@(posedge clk) disable iff (!rst_n) log_pop && commit_q[k]);
  end

  // Accesses set up in the cycle in which reset ends, and held over a reset
  logic reset_q;

  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
  end

  c_read_setup_as_reset_ends :
  cover property (@(posedge clk) rst_n && reset_q && psel && !penable && !pwrite);

  c_write_setup_as_reset_ends :
  cover property (@(posedge clk) rst_n && reset_q && psel && !penable && pwrite);

  c_access_held_over_reset :
  cover property (@(posedge clk) !rst_n && psel && penable);

  // A run started 6 rounds before the round number wraps
  c_start_before_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) run_set && start_round == 16'hFFFA);

endmodule

bind lsc_regs lsc_regs_checker u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .paddr             (paddr),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .pready            (pready),
    .pslverr           (pslverr),
    .prdata            (prdata),
    .irq               (irq),
    .irq_status        (irq_status_q),
    .irq_enable        (irq_enable_q),
    .log_level         (log_level),
    .log_pop           (log_pop),
    .log_push          (commit_bus.log_valid),
    .reg_kind          (reg_sel),
    .write             (write),
    .read              (read),
    .strb              (strb),
    .wdata             (wdata),
    .counter_sel       (counter_sel),
    .causes            (causes),
    .counter_value     (counter_q),
    .counter_inc       (counter_inc),
    .push              (ctrl.push_valid),
    .push_ok           (ctrl.push_ok),
    .push_reason       (ctrl.push_reason),
    .push_instr        (ctrl.push_instr),
    .run_set           (ctrl.run_set),
    .start_round       (start_round_q),
    .commit_valid      (commit_bus.valid),
    .commit_id         (commit_bus.data.op_id),
    .log_overflow      (log_overflow),
    .link_error        (events.link_error),
    .sched_link_error  (events.sched_link_error),
    .parity_link_errors(events.parity_link_errors),
    .link_count        (counter_q[CntLinkErr]),
    .link_count_write  (write && reg_sel == RegCounter && counter_sel == CounterW'(CntLinkErr)),
    .record_timeout    (events.record_timeout),
    .timeout_value     (record_timeout_q),
    .clear_owed        (ctrl.clear_owed)
);
