// Reference model of one block

package lsc_model_pkg;
  import lsc_tb_pkg::*;
  import lsc_link_pkg::*;

  typedef struct {
    logic rst_n;
    logic round_sync;
    logic [11:0] paddr;
    logic psel;
    logic penable;
    logic pwrite;
    logic [31:0] pwdata;
    logic [3:0] pstrb;
    logic [31:0] prdata;
    logic pready;
    logic pslverr;
    logic irq;
    logic [NumReadoutLanes-1:0] ro_tvalid;
    logic [NumReadoutLanes-1:0] ro_tready;
    logic [31:0] ro_tdata[NumReadoutLanes];
    logic mask_tvalid;
    logic mask_tready;
    logic mask_tlast;
    logic [63:0] mask_tdata;
    logic iss_tvalid;
    logic iss_tready;
    logic [31:0] iss_tdata;
    logic ev_tvalid;
    logic ev_tready;
    logic ev_tlast;
    logic [63:0] ev_tdata;
    logic cor_tvalid;
    logic cor_tready;
    logic [31:0] cor_tdata;
    logic link_tx_valid[NumLinks];
    logic [31:0] link_tx_data[NumLinks];
    logic link_rx_valid[NumLinks];
    logic [31:0] link_rx_data[NumLinks];
  } port_sample_t;

  // What the stimulus may ask of a planned round
  typedef struct {
    bit planned;
    bit lost;
    logic [NumWords-1:0] expected;
    logic [NumSlots-1:0] mask;
    logic [NumContexts-1:0] active;
    int parity_id[NumContexts];
    bit partial[NumContexts];
    logic [NumSlots-1:0] context_mask[NumContexts];
  } round_plan_t;

  localparam longint Never = 64'sh3FFF_FFFF_FFFF_FFFF;
  localparam int EventQueueDepth = 8;
  localparam int WaitingRoundsMax = 16383;
  localparam int LinkEventsPerCycle = 4;

  // A retire commits within this many cycles after it may first commit, in
  // any order with the other retires of its link (link protocol, Reset and
  // HELLO)
  localparam int RetireWindow = 24;

  // Cycles that a retire may wait for the commit unit after it leaves the
  // scheduler, so it commits at most RetireWaitMax + 1 edges after it leaves
  // (interface, Cross-instance merges and Correction stream)
  localparam int RetireWaitMax = 2;

  // OUTCOME bits 3:0 of a retired ID: unreliable, outcome 0, committed
  localparam logic [3:0] RetiredOutcome = 4'b1010;

  // Arming is exact while no other patch has had more instructions queued
  // than its head registers within this many cycles
  localparam int HeadRegisters = 3;
  localparam int ArmWindow = 24;
  localparam int ArmLateCycles = 7;

  // Patch operation kinds
  localparam int KindNone = 0;
  localparam int KindMerge = 1;
  localparam int KindSplit = 2;
  localparam int KindMeasure = 3;
  localparam int KindRotate = 4;
  localparam int KindWait = 5;

  // Pairing steps, both roles
  localparam int PairIdle = 0;
  localparam int PairHeld = 1;
  localparam int PairGoDecoded = 2;
  localparam int PairGoSent = 3;
  localparam int PairStarted = 4;
  localparam int PairSplitGo = 5;
  localparam int PairSplit = 6;

  typedef struct {
    int step;
    int role;
    int seq;
    int patch;
    int ctx;
    int action;
    bit epoch;
    int length;
    longint first;
    longint split_round;
    int merge_id;
    int split_id;
    int reports_taken;
    bit settled[17];
    bit broken;
    longint settle_cycle;
  } pairing_t;

  typedef struct {
    longint round;
    bit epoch;
    bit split;
    bit partial;
    int ctx;
  } report_expect_t;

  typedef struct {
    logic [31:0] beat;
    longint queued;
  } control_expect_t;

  typedef struct {
    int seq;
    logic [63:0] word;
    int opcode;
    int role;
    int link;
    int tag;
    int patch_a;
    int patch_b;
    int ctx;
    int id;
    int target;
    logic [1:0] pauli;
    int basis;
    int count;
    longint push_cycle;
    longint eligible_round;
    bit marked;
    int merge_seq;
  } instr_t;

  typedef struct {
    int kind;
    longint first;
    longint last;
    bit merged;
    int merge_context;
    int merge_action;
    int basis;
    int hold;
    longint release_cycle;
    longint head_from;
    bit cross_held;
    longint cross_start;
    int cross_length;
    int cross_action;
    int cross_ctx;
    longint split_at;
  } patch_state_t;

  typedef struct {
    bit merge_open;
    longint free_round;
    longint active_from;
    longint active_to;
    bit pairing_hold;
  } context_state_t;

  typedef struct {
    int id;
    int kind;
    int ctx;
    int target;
    logic [1:0] pauli;
    logic [3:0] t0;
    longint first_active;
    longint last_active;
    longint parity_round;
    longint grant_cycle;
    bit raw;
    bit unreliable;
    bit closed;
    longint close_cycle;
    bit flip;
    bit frame_x;
    bit frame_z;
    bit final_in;
    longint final_cycle;
    bit commit_scheduled;
    bit own_closed;
    bit crossing;
    int rounds_to_settle;
    int rounds_settled;
    bit remote;
    bit timed_out;
  } op_t;

  typedef struct {
    int seq;
    int patch;
    int id0;
    int id1;
    int condition;
    bit pauli_kind;
    int gate;
    logic [1:0] pauli;
    int tag;
    bit need0;
    bit need1;
    bit known0;
    bit known1;
    bit outcome0;
    bit outcome1;
    bit unreliable0;
    bit unreliable1;
    bit armed;
    longint arm_cycle;
    int arm_slack;
    logic [3:0] t0;
    bit decided;
    longint decide_cycle;
    bit decide_exact;
    longint retire_last;
    longint record_cycle;
    int burst_index;
    bit taken;
    bit issued;
    longint issue_cycle;
    bit done;
    longint push_cycle;
  } cond_t;

  typedef struct {
    bit planned;
    logic [31:0] actions;
    logic [NumSlots-1:0] mask;
    logic [NumWords-1:0] expected;
    logic [NumContexts-1:0] active;
    int parity_id[NumContexts];
    logic [NumSlots-1:0] context_mask[NumContexts];
    logic [NumSlots-1:0] data;
    logic [NumWords-1:0] written;
    longint seam_complete[NumContexts];
    bit partial[NumContexts];
    logic [NumWords-1:0] erased;
    bit lost;
    bit skipped;
    int mask_ready_cycles;
    longint timeout_cycle;
  } round_t;

  typedef struct {
    int id;
    bit outcome;
    bit unreliable;
    int round;
    int round_late;
    bit round_known;
    longint commit_cycle;
    bit exact;
    bit retire;
    longint commit_first;
    longint commit_last;
    logic [3:0] loose;
  } log_entry_t;

  // An operation committed by the record timeout. Until cycle last the
  // design may still take a record for it, or drop it, so each such record
  // leaves the bits it could change uncompared.
  typedef struct {
    longint first;
    longint last;
    bit reliable_otherwise;
    int target;
    logic [1:0] pauli;
  } timeout_window_t;

  // A retire that may commit from cycle first to cycle last. Its request, which
  // names the round of its log entry, falls between first and request_last.
  // A cor_tready drop pins the request to cycle leave and the commit to last.
  // A drop that more than one retire may have taken pins none of them.
  typedef struct {
    longint first;
    longint last;
    longint request_last;
    bit committed;
    bit drop_used;
    bit maybe_dropped;
    bit pinned;
    longint leave;
    logic [3:0] outcome_before;
  } retire_window_t;

  typedef struct {
    longint round;
    logic [63:0] beats[EventBeats];
    int count;
    int next;
    longint earliest;
  } frame_expect_t;

  typedef struct {
    int id;
    longint cycle;
    bit exact;
  } commit_job_t;

  class lsc_model;
    string name;
    string test_name;
    int errors;
    int error_print_limit = 40;
    int notes;
    bit check_reads = 1'b1;
    bit allow_late = 1'b0;
    bit allow_lost = 1'b0;
    bit verbose = 1'b0;

    longint cycle;

    // Reset
    bit in_reset;
    bit setup_in_reset;
    longint reset_release;

    // Registers
    logic [31:0] ctrl;
    int start_round_reg;
    int deadline_shadow;
    int deadline_active;
    longint deadline_write_cycle;
    int link_timeout;
    int link_timeout_active;
    longint link_timeout_write_cycle;
    int record_timeout;
    int record_timeout_active;
    longint record_timeout_write_cycle;
    int patch_base_shadow[NumPatches];
    int patch_count_shadow[NumPatches];
    int patch_dist_shadow[NumPatches];
    bit patch_enable_shadow[NumPatches];
    bit patch_table_pending;
    longint patch_write_cycle;
    int patch_base[NumPatches];
    int patch_count[NumPatches];
    int patch_dist[NumPatches];
    bit patch_enable[NumPatches];
    logic [NumSlots-1:0] patch_slots[NumPatches];
    logic [31:0] instr_lo;
    logic [31:0] instr_hi;
    logic [3:0] map_shadow[NumSlots];
    logic [3:0] map_active[NumSlots];
    logic [NumSlots-1:0] context_slots[NumContexts];
    bit swap_pending;
    bit swap_conflict;
    bit swap_conflict_counted;
    longint swap_request_cycle;
    longint swap_done_cycle;
    longint map_write_cycle;
    logic [6:0] irq_status;
    logic [6:0] irq_enable;
    longint irq_changed;
    int counters[NumCounters];
    longint counter_changed[NumCounters];
    int counter_above[NumCounters];
    int counter_below[NumCounters];
    logic [6:0] irq_loose;
    int refuse_reason;
    longint refuse_changed;
    bit log_overflow;

    // Links
    longint hello_cycle;
    bit link_epoch[NumLinks][NumLinkTags];
    bit ready_valid[NumLinks][NumLinkTags];
    int ready_distance[NumLinks][NumLinkTags];
    longint ready_cycle[NumLinks][NumLinkTags];
    bit last_epoch[NumLinks][NumLinkTags];
    pairing_t pairings[NumLinks][NumLinkTags];
    control_expect_t control_expect[NumLinks][$];
    report_expect_t report_expect[NumLinks][NumLinkTags][$];
    longint hello_decoded[NumLinks];
    longint tolerate_until[NumLinks];
    control_expect_t control_tolerated[NumLinks][$];
    report_expect_t report_tolerated[NumLinks][NumLinkTags][$];
    longint link_event_cycle;
    int link_events_in_cycle;
    int link_cycles_shared;
    int retire_ids[$];
    retire_window_t retire_windows[int];
    longint ready_drop_cycle;
    longint ready_drops[$];
    longint final_accept_cycle;
    int marked_left;
    bit rx_held_valid[NumLinks];
    logic [31:0] rx_held_data[NumLinks];
    int link_beats_seen[NumLinks];
    int reports_checked;
    int controls_checked;
    int worst_report_latency;
    int report_latency_samples;

    // Cadence
    bit started;
    bit armed_sync;
    longint armed_cycle;
    longint phase0_cycle;
    int free_entries;
    bit context_taken[NumContexts];
    int own_splits[int];
    int start_round;
    int session;
    longint round_index;
    int phase;
    bit running;

    // Queue, patches, contexts
    instr_t instrs[int];
    int next_seq;
    int patch_queue[NumPatches][$];
    patch_state_t patches[NumPatches];
    context_state_t contexts[NumContexts];
    int open_merge_a[NumPatches];
    int open_merge_b[NumPatches];
    int open_merge_context[NumPatches];
    bit open_merge[NumPatches];
    bit open_merge_cross[NumPatches];
    logic [4:0] open_merge_link[NumPatches];
    int open_merge_seq[NumPatches];

    // Commit
    op_t ops[int];
    commit_job_t commit_jobs[$];
    int commits_this_cycle;
    bit otab_in_flight[NumIds];
    bit otab_committed[NumIds];
    bit otab_outcome[NumIds];
    bit otab_unreliable[NumIds];
    longint otab_changed[NumIds];
    longint otab_uncertain_until[NumIds];
    longint commit_cycle_of[NumIds];
    int total_commits;
    logic [3:0] otab_loose[NumIds];
    bit otab_owed[NumIds];
    longint owed_from[NumIds];
    longint owed_changed[NumIds];
    timeout_window_t timeouts[int];
    longint timeout_until;
    bit frame_loose;
    int total_timeouts;
    int timeout_records;

    // Conditionals, frame
    cond_t conds[int];
    int retired[$];
    logic [1:0] frame[NumPatches];
    longint queue_long_cycle[NumPatches];
    logic [3:0] xform[NumPatches];
    longint frame_uncertain_until;
    longint issue_valid_since;
    bit issue_valid_seen;
    longint issue_idle_cycle;
    logic [31:0] issue_first_data;
    int worst_commit_latency;
    int worst_arm_latency;
    int commit_latency_samples;
    int arm_latency_samples;
    int inexact_issues;
    int issues_seen;
    int target_latency[$];
    int target_burst[$];

    // Rounds and streams
    round_t rounds[longint];
    frame_expect_t mask_expect[$];
    frame_expect_t event_expect[$];
    int rounds_not_counted;
    longint mask_done[longint];
    longint event_done[longint];
    log_entry_t log_q[$];
    longint log_uncertain_until;
    int mask_frames_checked;
    int event_frames_checked;
    int masks_late;
    int masks_skipped;
    int rounds_lost;

    function new(string name);
      this.name = name;
      errors = 0;
      notes = 0;
      reset_state();
    endfunction

    // Reporting
    function void report(string message);
      errors++;
      if (errors <= error_print_limit)
        $error(
            "%s round %0d phase %0d cycle %0d: %s",
            name,
            round_number(
                round_index
            ),
            phase,
            cycle,
            message
        );
      else if (errors == error_print_limit + 1)
        $error("%s: further mismatches are counted but not printed", name);
    endfunction

    function void trace(string message);
      if (verbose) $display("%s %0d.%0d: %s", name, round_number(round_index), phase, message);
    endfunction

    function void note(string message);
      notes++;
      $display("NOTE %s round %0d phase %0d: %s", name, round_number(round_index), phase, message);
    endfunction

    // Rounds are counted from 0 at START_ROUND, so that the 16-bit round
    // number may wrap
    function int round_number(longint index);
      return int'((longint'(start_round) + index) & 64'hFFFF);
    endfunction

    function longint round_index_of(longint at_cycle);
      if (!started || at_cycle < phase0_cycle) return -1;
      return (at_cycle - phase0_cycle) / RoundCycles;
    endfunction

    function int phase_of(longint at_cycle);
      if (!started || at_cycle < phase0_cycle) return -1;
      return int'((at_cycle - phase0_cycle) % RoundCycles);
    endfunction

    function bit is_running_at(longint at_cycle);
      return started && at_cycle >= phase0_cycle;
    endfunction

    // Reset state
    function void reset_state();
      ctrl = '0;
      start_round_reg = 0;
      deadline_shadow = 48;
      deadline_active = 48;
      deadline_write_cycle = -100;
      link_timeout = 16;
      link_timeout_active = 16;
      link_timeout_write_cycle = -100;
      rounds_not_counted = 0;
      record_timeout = RecordTimeoutReset;
      record_timeout_active = RecordTimeoutReset;
      record_timeout_write_cycle = -100;
      for (int p = 0; p < NumPatches; p++) begin
        patch_base_shadow[p] = 0;
        patch_count_shadow[p] = 0;
        patch_dist_shadow[p] = 3;
        patch_enable_shadow[p] = 1'b0;
        patch_base[p] = 0;
        patch_count[p] = 0;
        patch_dist[p] = 3;
        patch_enable[p] = 1'b0;
        patch_slots[p] = '0;
        patch_queue[p].delete();
        patches[p] = '{
            kind: KindNone,
            first: -1,
            last: -1,
            merged: 1'b0,
            merge_context: 0,
            merge_action: ActIdle,
            basis: 0,
            hold: -1,
            release_cycle: Never,
            head_from: 0,
            cross_held: 1'b0,
            cross_start: Never,
            cross_length: 0,
            cross_action: ActIdle,
            cross_ctx: 0,
            split_at: Never
        };
        open_merge[p] = 1'b0;
        open_merge_cross[p] = 1'b0;
        open_merge_seq[p] = -1;
        queue_long_cycle[p] = -100;
        frame[p] = PauliI;
        xform[p] = XformIdentity;
      end
      patch_table_pending = 1'b0;
      patch_write_cycle = -100;
      instr_lo = '0;
      instr_hi = '0;
      for (int i = 0; i < NumSlots; i++) begin
        map_shadow[i] = '0;
        map_active[i] = '0;
      end
      for (int c = 0; c < NumContexts; c++) begin
        context_slots[c] = '0;
        contexts[c] = '{
            merge_open: 1'b0,
            free_round: -1,
            active_from: Never,
            active_to: -1,
            pairing_hold: 1'b0
        };
      end
      swap_pending = 1'b0;
      swap_conflict = 1'b0;
      swap_conflict_counted = 1'b0;
      swap_request_cycle = -100;
      swap_done_cycle = -100;
      map_write_cycle = -100;
      irq_status = '0;
      irq_enable = '0;
      irq_changed = cycle;
      for (int i = 0; i < NumCounters; i++) begin
        counters[i] = 0;
        counter_changed[i] = cycle;
        counter_above[i] = 0;
        counter_below[i] = 0;
      end
      irq_loose = '0;
      refuse_reason = 0;
      refuse_changed = cycle;
      log_overflow = 1'b0;
      link_event_cycle = -1;
      link_events_in_cycle = 0;
      retire_ids.delete();
      retire_windows.delete();
      ready_drop_cycle = -100;
      ready_drops.delete();
      final_accept_cycle = -100;
      marked_left = 0;
      hello_cycle = Never;
      for (int l = 0; l < NumLinks; l++) begin
        clear_link(l);
        control_expect[l].delete();
        control_tolerated[l].delete();
        hello_decoded[l]  = Never;
        tolerate_until[l] = -1;
        rx_held_valid[l]  = 1'b0;
        for (int t = 0; t < NumLinkTags; t++) begin
          pairings[l][t] = idle_pairing();
          report_expect[l][t].delete();
          report_tolerated[l][t].delete();
        end
      end
      issue_idle_cycle = cycle;
      started = 1'b0;
      armed_sync = 1'b0;
      phase0_cycle = Never;
      start_round = 0;
      session = 0;
      round_index = -1;
      phase = -1;
      running = 1'b0;
      instrs.delete();
      next_seq = 0;
      ops.delete();
      commit_jobs.delete();
      for (int i = 0; i < NumIds; i++) begin
        otab_in_flight[i] = 1'b0;
        otab_committed[i] = 1'b0;
        otab_outcome[i] = 1'b0;
        otab_unreliable[i] = 1'b0;
        otab_changed[i] = cycle;
        otab_uncertain_until[i] = -1;
        commit_cycle_of[i] = -1;
        otab_loose[i] = '0;
        otab_owed[i] = 1'b0;
        owed_from[i] = Never;
        owed_changed[i] = cycle;
      end
      timeouts.delete();
      timeout_until = -100;
      frame_loose   = 1'b0;
      conds.delete();
      frame_uncertain_until = -1;
      issue_valid_seen = 1'b0;
      rounds.delete();
      mask_expect.delete();
      event_expect.delete();
      mask_done.delete();
      event_done.delete();
      log_q.delete();
      log_uncertain_until = -1;
    endfunction

    // Counters and causes
    function void count(int which);
      if (counters[which] < 65535) counters[which]++;
      counter_changed[which] = cycle;
    endfunction

    function void raise(int cause);
      irq_status[cause] = 1'b1;
      irq_changed = cycle;
    endfunction

    //------------------------------------------------------------------------
    // One clock edge
    //------------------------------------------------------------------------

    function void step(input port_sample_t sample, input longint at_cycle);
      cycle = at_cycle;
      commits_this_cycle = 0;

      // Reset and the first cycle after it
      if (sample.rst_n !== 1'b1) begin
        check_quiet_outputs(sample, in_reset ? "in reset" : "in the first cycle of reset");
        if (!in_reset) reset_state();
        in_reset = 1'b1;
        setup_in_reset = sample.psel === 1'b1;
        reset_release = Never;
        return;
      end
      if (in_reset) begin
        in_reset = 1'b0;
        reset_release = cycle;
        hello_cycle = cycle + 1;
        check_quiet_outputs(sample, "in the first cycle after reset");
        return;
      end
      check_port_rules(sample);

      // Cadence of this cycle
      running = is_running_at(cycle);
      if (running) begin
        round_index = round_index_of(cycle);
        phase = phase_of(cycle);
      end

      // Access set up in reset, which ends with an error and does nothing
      if (setup_in_reset && sample.psel !== 1'b1) setup_in_reset = 1'b0;
      if (setup_in_reset && sample.penable === 1'b1 && sample.pready === 1'b1) begin
        if (sample.pslverr !== 1'b1 || (sample.pwrite !== 1'b1 && sample.prdata !== '0))
          report($sformatf(
                 "access set up in reset ended with pslverr %b and read data %08h",
                 sample.pslverr,
                 sample.prdata
                 ));
        setup_in_reset = 1'b0;
        sample.psel = 1'b0;
      end

      // Observations against the state at the start of the cycle
      observe_apb_read(sample);
      observe_mask(sample);
      observe_events(sample);
      observe_issue(sample);
      observe_link_tx(sample);
      check_irq(sample);

      // Updates at the end of the cycle
      run_commit_jobs();
      retire_one();
      step_conditionals();
      apb_write(sample);
      for (int l = 0; l < NumLinks; l++) if (rx_held_valid[l]) receive(l, rx_held_data[l]);
      settle_timeouts();
      if (running && phase == 0) boundary();
      if (running && phase == 1) check_skip();
      if (running && phase == 47) check_mask_late();
      if (running && phase >= 1 && phase <= 47 && sample.mask_tready === 1'b1)
        if (rounds.exists(round_index + 1)) rounds[round_index+1].mask_ready_cycles++;
      if (running && phase == deadline_active + 3) close_round();
      free_own_splits();
      take_beats(sample);
      take_record(sample);
      take_round_sync(sample);
      for (int l = 0; l < NumLinks; l++) begin
        rx_held_valid[l] = sample.link_rx_valid[l] === 1'b1;
        rx_held_data[l]  = sample.link_rx_data[l];
      end

      // Forget instructions that left the queues
      foreach (retired[i]) begin
        if (instrs.exists(retired[i])) instrs.delete(retired[i]);
        if (conds.exists(retired[i])) conds.delete(retired[i]);
      end
      retired.delete();
    endfunction

    //------------------------------------------------------------------------
    // Neighbor links
    //------------------------------------------------------------------------

    function pairing_t idle_pairing();
      pairing_t pairing;
      pairing.step = PairIdle;
      pairing.role = RoleLocal;
      pairing.seq = -1;
      pairing.patch = 0;
      pairing.ctx = 0;
      pairing.action = ActIdle;
      pairing.epoch = 1'b0;
      pairing.length = 0;
      pairing.first = Never;
      pairing.split_round = Never;
      pairing.merge_id = -1;
      pairing.split_id = -1;
      pairing.reports_taken = 0;
      foreach (pairing.settled[i]) pairing.settled[i] = 1'b0;
      pairing.broken = 1'b0;
      pairing.settle_cycle = Never;
      return pairing;
    endfunction

    function void clear_link(int l);
      for (int t = 0; t < NumLinkTags; t++) begin
        link_epoch[l][t] = 1'b0;
        ready_valid[l][t] = 1'b0;
        ready_distance[l][t] = 0;
        ready_cycle[l][t] = Never;
        last_epoch[l][t] = 1'b0;
      end
    endfunction

    function string link_name(int l);
      return l == LinkEast ? "east" : "west";
    endfunction

    function longint round_start(longint index);
      return phase0_cycle + index * RoundCycles;
    endfunction

    // Edge that closes the read-out of a round
    function longint close_cycle_of(longint index);
      return round_start(index + 1) + deadline_active + 3;
    endfunction

    // Count an event that raises the link cause, at most four in a cycle
    function void link_event(int l, string why);
      trace($sformatf("link cause on the %s link: %s", link_name(l), why));
      if (link_event_cycle != cycle) begin
        link_event_cycle = cycle;
        link_events_in_cycle = 0;
      end
      if (link_events_in_cycle < LinkEventsPerCycle) begin
        link_events_in_cycle++;
        count(CntLinkErr);
      end
      if (link_events_in_cycle == 2) link_cycles_shared++;
      raise(IrqLink);
    endfunction

    // The beats of one decision queue in tag order
    function void send_control(int l, int kind, int tag, bit epoch, int value);
      control_expect_t expected;
      int at;
      expected.beat = control_beat(kind, tag, epoch, value);
      expected.queued = cycle;
      at = control_expect[l].size();
      while (at > 0 && control_expect[l][at-1].queued == cycle
             && int'(control_expect[l][at-1].beat[27:26]) > tag)
      at--;
      control_expect[l].insert(at, expected);
      trace($sformatf("%s link control beat %08h due", link_name(l), expected.beat));
    endfunction

    // Transmit side: HELLO after reset, then only the beats that are due
    function void observe_link_tx(input port_sample_t sample);
      for (int l = 0; l < NumLinks; l++) begin
        if (cycle > tolerate_until[l]) begin
          control_tolerated[l].delete();
          for (int t = 0; t < NumLinkTags; t++) report_tolerated[l][t].delete();
        end
        if (cycle == hello_cycle) begin
          if (sample.link_tx_valid[l] !== 1'b1 || sample.link_tx_data[l] !== hello_beat())
            report($sformatf(
                   "%s link sends valid %b data %08h in the second cycle after reset, expected HELLO %08h",
                   link_name(
                       l
                   ),
                   sample.link_tx_valid[l],
                   sample.link_tx_data[l],
                   hello_beat()
                   ));
        end else if (sample.link_tx_valid[l] === 1'b1) begin
          link_beats_seen[l]++;
          if ($isunknown(sample.link_tx_data[l]))
            report($sformatf("%s link sends %08h", link_name(l), sample.link_tx_data[l]));
          else if (sample.link_tx_data[l][31]) check_control_tx(l, sample.link_tx_data[l]);
          else check_report_tx(l, sample.link_tx_data[l]);
        end else if (sample.link_tx_data[l] !== '0)
          report(
              $sformatf(
              "%s link tx_data is %08h while tx_valid is low", link_name(l), sample.link_tx_data[l]
              ));

        // A control beat leaves in the first cycle without a report beat
        if (cycle != hello_cycle && control_expect[l].size() > 0
            && control_expect[l][0].queued < cycle && !(sample.link_tx_valid[l] === 1'b1))
          report($sformatf(
                 "%s link is idle while control beat %08h is due",
                 link_name(
                     l
                 ),
                 control_expect[l][0].beat
                 ));

        // Control beats queued at phase 0 reach the neighbor by the end of phase 9
        while (control_expect[l].size() > 0 && cycle > control_expect[l][0].queued + 8) begin
          report($sformatf(
                 "%s link control beat %08h, due from the decision in cycle %0d, not sent by phase 8",
                 link_name(
                     l
                 ),
                 control_expect[l][0].beat,
                 control_expect[l][0].queued
                 ));
          void'(control_expect[l].pop_front());
        end

        for (int t = 0; t < NumLinkTags; t++)
        while (report_expect[l][t].size() > 0 && cycle > report_latest(
            l, t
        )) begin
          report($sformatf(
                 "%s link report of tag %0d for round %0d not sent by cycle %0d",
                 link_name(
                     l
                 ),
                 t,
                 round_number(
                     report_expect[l][t][0].round
                 ),
                 report_latest(
                     l, t
                 )
                 ));
          finish_report(l, t, report_expect[l][t].pop_front());
        end
      end
    endfunction

    // A beat that was already in the transmit register at a HELLO may still
    // go out, ahead of the beats queued since
    function void check_control_tx(int l, logic [31:0] beat);
      if (control_tolerated[l].size() > 0 && control_tolerated[l][0].beat == beat) begin
        trace($sformatf("%s link control beat %08h sent across a HELLO", link_name(l), beat));
        void'(control_tolerated[l].pop_front());
        return;
      end
      if (control_expect[l].size() == 0 || control_expect[l][0].queued >= cycle
          || control_expect[l][0].beat != beat) begin
        report($sformatf(
               "%s link sends control beat %08h, expected %s",
               link_name(
                   l
               ),
               beat,
               control_expect[l].size() > 0 && control_expect[l][0].queued < cycle ? $sformatf(
                   "%08h", control_expect[l][0].beat
               ) : "none"
               ));
        return;
      end
      trace($sformatf("%s link control beat %08h sent", link_name(l), beat));
      controls_checked++;
      void'(control_expect[l].pop_front());
    endfunction

    // Latest cycle in which the next report of a tag may show on the link
    function longint report_latest(int l, int t);
      report_expect_t expected;
      longint latest;
      expected = report_expect[l][t][0];
      latest   = close_cycle_of(expected.round) + 2;
      if (expected.partial && rounds.exists(
              expected.round
          ) && rounds[expected.round].seam_complete[expected.ctx] + 6 < latest)
        latest = rounds[expected.round].seam_complete[expected.ctx] + 6;
      return latest;
    endfunction

    function void check_report_tx(int l, logic [31:0] beat);
      if (beat[30:24] != 0)
        report($sformatf("%s link report beat %08h has bits 30:24 set", link_name(l), beat));
      for (int t = 0; t < NumLinkTags; t++) begin
        logic [5:0] field;
        report_expect_t expected;
        field = beat[6*t+:6];
        if (!field[0]) continue;
        if (report_tolerated[l][t].size() > 0) begin
          expected = report_tolerated[l][t].pop_front();
          check_report(l, t, expected, field);
          continue;
        end
        if (report_expect[l][t].size() == 0) begin
          report($sformatf(
                 "%s link report beat %08h carries a report of tag %0d, none is due",
                 link_name(
                     l
                 ),
                 beat,
                 t
                 ));
          continue;
        end
        expected = report_expect[l][t].pop_front();
        check_report(l, t, expected, field);
        finish_report(l, t, expected);
      end
    endfunction

    function void check_report(int l, int t, report_expect_t expected, logic [5:0] field);
      longint m, complete;
      bit erased, parity;
      logic [5:0] want;
      logic [NumWords-1:0] words;
      m = expected.round;
      if (!rounds.exists(m)) begin
        report($sformatf("%s link report of tag %0d for a round no longer kept", link_name(l), t));
        return;
      end
      words = slot_words(rounds[m].context_mask[expected.ctx]);
      complete = rounds[m].seam_complete[expected.ctx];
      if (cycle < close_cycle_of(m) + 2 && (complete == Never || cycle < complete + 2))
        report($sformatf(
               "%s link report of tag %0d for round %0d sent in cycle %0d, before its seam words were in",
               link_name(
                   l
               ),
               t,
               round_number(
                   m
               ),
               cycle
               ));
      erased = cycle >= close_cycle_of(m) + 2 && (rounds[m].erased & words) != 0;
      parity = ^(rounds[m].data & rounds[m].context_mask[expected.ctx]);
      want = report_field(
          expected.epoch,
          expected.split,
          expected.partial,
          expected.partial ? parity : field[4],
          erased
      );
      if (field !== want)
        report($sformatf(
               "%s link report of tag %0d for round %0d is %b, expected %b (erased parity partial split epoch valid)",
               link_name(
                   l
               ),
               t,
               round_number(
                   m
               ),
               field,
               want
               ));
      reports_checked++;

      // Edges from the last seam beat to the decode at the owner
      if (expected.partial && complete != Never && !erased) begin
        report_latency_samples++;
        if (int'(cycle + 1 - complete) > worst_report_latency)
          worst_report_latency = int'(cycle + 1 - complete);
      end
    endfunction

    // The split report ends the partner's pairing
    function void finish_report(int l, int t, report_expect_t expected);
      if (!expected.split) return;
      if (pairings[l][t].role == RolePartner) begin
        int c;
        c = pairings[l][t].ctx;
        pairings[l][t] = idle_pairing();

        // Keep the hold of a pairing that took the context since its release
        if (!context_paired(c)) contexts[c].pairing_hold = 1'b0;
      end
    endfunction

    // Receive side, one cycle after the beat was on the wire
    function void receive(int l, logic [31:0] beat);
      int kind, tag, value;
      bit epoch;
      bit quiet;

      // Malformed beats count in any cycle. Others received in the 16 cycles
      // from the end of reset are dropped, except HELLO.
      quiet = hello_cycle == Never || cycle <= hello_cycle + 15;
      if ($isunknown(beat)) begin
        link_event(l, "beat with unknown bits");
        return;
      end
      if (!beat[31]) begin
        int unexpected;
        if (beat[30:24] != 0) begin
          link_event(l, "report beat with bits 30:24 set");
          return;
        end
        if (quiet) return;
        unexpected = 0;
        for (int t = 0; t < NumLinkTags; t++)
        if (beat[6*t] && !owner_report(l, t, beat[6*t+:6])) unexpected++;
        if (unexpected > 0)
          link_event(l, $sformatf("report beat with %0d unexpected fields", unexpected));
        return;
      end

      kind  = int'(beat[30:28]);
      tag   = int'(beat[27:26]);
      epoch = beat[25];
      value = int'(beat[3:0]);
      if (beat[24:4] != 0 || kind > KindHello || (kind == KindHello && beat[27:0] != 0)
          || (kind == KindSplitGo && value != 0)) begin
        link_event(l, $sformatf("malformed control beat %08h", beat));
        return;
      end
      if (quiet && kind != KindHello) return;
      case (kind)
        KindReady: begin
          if (pairings[l][tag].role == RolePartner && pairings[l][tag].step != PairIdle)
            link_event(l, "READY while partnering on the tag");
          else if (epoch == link_epoch[l][tag]) begin
            if (!ready_valid[l][tag]) ready_cycle[l][tag] = cycle;
            ready_valid[l][tag] = 1'b1;
            ready_distance[l][tag] = value;
          end
        end
        KindGo: begin
          if (pairings[l][tag].role != RolePartner || pairings[l][tag].step != PairHeld
              || epoch != link_epoch[l][tag])
            link_event(l, "GO with no held partner");
          else begin
            pairings[l][tag].step   = PairGoDecoded;
            pairings[l][tag].epoch  = epoch;
            pairings[l][tag].length = value;
            link_epoch[l][tag] ^= 1'b1;
            trace($sformatf("GO of tag %0d decoded, merge length %0d", tag, value));
          end
        end
        KindSplitGo: begin
          if (pairings[l][tag].role != RolePartner || pairings[l][tag].step != PairStarted
              || pairings[l][tag].broken || epoch != pairings[l][tag].epoch)
            link_event(l, "SPLIT-GO with no started partner merge");
          else pairings[l][tag].step = PairSplitGo;
        end
        default: take_hello(l);
      endcase
    endfunction

    // Clear the link, cancel the pairings whose merge has not started, break
    // the others and mark the queued instructions of the link
    function void take_hello(int l);
      bit touched;
      int keep_split[NumLinkTags];
      touched = 1'b0;
      trace($sformatf("HELLO on the %s link", link_name(l)));
      clear_link(l);
      hello_decoded[l] = cycle;
      tolerate_until[l] = cycle + 2;
      control_tolerated[l] = control_expect[l];
      control_expect[l].delete();

      for (int t = 0; t < NumLinkTags; t++) begin
        keep_split[t] = -1;
        if (pairings[l][t].step == PairIdle) continue;
        touched = 1'b1;
        if (pairings[l][t].role == RolePartner) begin
          if (pairings[l][t].step < PairStarted) cancel_partner(l, t);
          else break_partner(l, t);
        end else if (pairings[l][t].step == PairGoSent) cancel_owner(l, t);
        else begin
          trace($sformatf("owner pairing of tag %0d broken", t));
          pairings[l][t].broken = 1'b1;
          if (pairings[l][t].step == PairStarted) keep_split[t] = oldest_split(l, t);
        end
      end

      // Mark the queued instructions of the link, except the split of a
      // broken owner merge, which still runs
      foreach (instrs[s]) begin
        if (instrs[s].role == RoleLocal || instrs[s].link != l || instrs[s].marked) continue;
        if (!(instrs[s].opcode inside {OpMergeZz, OpMergeXx, OpSplit})) continue;
        if (!queued(s) || s == keep_split[instrs[s].tag]) continue;
        instrs[s].marked = 1'b1;
        marked_left++;
        touched = 1'b1;
        trace($sformatf("instruction %0d marked by the HELLO", s));
      end
      if (touched) link_event(l, "HELLO cancelled or broke a pairing");
    endfunction

    function bit queued(int seq);
      int p;
      p = instrs[seq].patch_a;
      for (int i = 0; i < patch_queue[p].size(); i++) if (patch_queue[p][i] == seq) return 1'b1;
      return 1'b0;
    endfunction

    function int oldest_split(int l, int t);
      foreach (instrs[s])
      if (instrs[s].opcode == OpSplit && instrs[s].role == RoleOwner && instrs[s].link == l
            && instrs[s].tag == t && instrs[s].patch_a == pairings[l][t].patch && queued(
              s
          ))
        return s;
      return -1;
    endfunction

    function void cancel_partner(int l, int t);
      trace($sformatf("partner pairing of tag %0d cancelled", t));
      contexts[pairings[l][t].ctx].pairing_hold = 1'b0;
      patches[pairings[l][t].patch].cross_held = 1'b0;
      pairings[l][t] = idle_pairing();
    endfunction

    // A broken partner reports nothing more and splits at its next decision.
    // A report already in the transmit register may still go out.
    function void break_partner(int l, int t);
      trace($sformatf("partner pairing of tag %0d broken", t));
      pairings[l][t].broken  = 1'b1;
      report_tolerated[l][t] = report_expect[l][t];
      report_expect[l][t].delete();
      if (pairings[l][t].step == PairSplit) begin
        contexts[pairings[l][t].ctx].pairing_hold = 1'b0;
        pairings[l][t] = idle_pairing();
      end
    endfunction

    // Retire an owner's merge whose GO is cancelled. It holds a commit entry
    // but no captured round.
    function void cancel_owner(int l, int t);
      int p, c;
      trace($sformatf("owner pairing of tag %0d cancelled after GO", t));
      p = pairings[l][t].patch;
      c = pairings[l][t].ctx;
      patches[p].cross_start = Never;
      contexts[c].merge_open = 1'b0;
      contexts[c].pairing_hold = 1'b0;
      contexts[c].active_from = Never;
      contexts[c].active_to = -1;
      open_retire(pairings[l][t].merge_id, p);
      retire_ids.push_back(pairings[l][t].merge_id);
      pairings[l][t] = idle_pairing();
    endfunction

    // Settle a round from its report. Returns 0 for a report that the link
    // error table lists.
    function bit owner_report(int l, int t, logic [5:0] field);
      int k;
      longint m;
      pairing_t pairing;
      pairing = pairings[l][t];
      if (pairing.role != RoleOwner || pairing.step == PairIdle || field[1] != pairing.epoch) begin
        if (field[1] == last_epoch[l][t]) begin
          trace($sformatf("report of tag %0d with the last epoch dropped", t));
          return 1'b1;
        end
        trace($sformatf("report of tag %0d with no pairing of its epoch", t));
        return 1'b0;
      end
      if (pairing.broken) begin
        trace($sformatf("report of tag %0d for a broken pairing dropped", t));
        return 1'b1;
      end
      k = pairing.reports_taken;
      if (k < pairing.length) m = pairing.first + k;
      else if (k == pairing.length) m = pairing.split_round;
      else m = Never;
      if (pairing.step < PairStarted || m == Never || round_start(m) > cycle) begin
        trace($sformatf("report of tag %0d before its round", t));
        return 1'b0;
      end
      if (field[2] != (k == pairing.length) || field[3] != (k == 0 || k == pairing.length)) begin
        trace($sformatf("report of tag %0d with split or partial wrong", t));
        return 1'b0;
      end
      pairings[l][t].reports_taken++;
      if (pairing.settled[k]) begin
        note($sformatf("report %0d of tag %0d came after its round was settled", k, t));
        return 1'b1;
      end
      owner_settle(l, t, k, 1'b1, field[4], field[5], 1'b0);
      return 1'b1;
    endfunction

    function void owner_settle(int l, int t, int k, bit has_report, bit parity, bit erased,
                               bit timeout);
      int id;
      id = k < pairings[l][t].length ? pairings[l][t].merge_id : pairings[l][t].split_id;
      pairings[l][t].settled[k] = 1'b1;
      pairings[l][t].settle_cycle = cycle;
      if (!ops.exists(id)) begin
        report($sformatf("round %0d of tag %0d settles for ID %0d, which has no entry", k, t, id));
        return;
      end
      if (!has_report) begin
        trace($sformatf(
              "round %0d of tag %0d settled erased%s", k, t, timeout ? " at its timeout" : ""));
        ops[id].unreliable = 1'b1;
        if (timeout) link_event(l, $sformatf("report timeout of tag %0d", t));
      end else begin
        trace($sformatf("round %0d of tag %0d settled, parity %0d erased %0d", k, t, parity, erased
              ));
        if (erased) ops[id].unreliable = 1'b1;
        if (k == 0 || k == pairings[l][t].length) ops[id].remote = parity;
      end
      ops[id].rounds_settled++;
      maybe_close(id);
      if (k == pairings[l][t].length) begin
        last_epoch[l][t] = pairings[l][t].epoch;
        contexts[pairings[l][t].ctx].pairing_hold = 1'b0;
        pairings[l][t] = idle_pairing();
      end
    endfunction

    // Rounds settle in order and one a cycle, so a round waits for the
    // timeout of an older one. Each round times out with the LINK_TIMEOUT of
    // its own close. A broken pairing settles each round at its own close.
    function void settle_timeouts();
      if (!running) return;
      for (int l = 0; l < NumLinks; l++)
      for (int t = 0; t < NumLinkTags; t++) begin
        if (pairings[l][t].role != RoleOwner || pairings[l][t].step < PairStarted) continue;
        for (int k = 0; k <= pairings[l][t].length; k++) begin
          longint m, due;
          bit broken;
          if (pairings[l][t].role != RoleOwner) break;
          if (pairings[l][t].settled[k]) continue;
          m = k < pairings[l][t].length ? pairings[l][t].first + k : pairings[l][t].split_round;
          if (m == Never) break;
          broken = pairings[l][t].broken;
          due = broken ? close_cycle_of(m) : rounds.exists(m) ? rounds[m].timeout_cycle : Never;
          if (cycle < due || pairings[l][t].settle_cycle == cycle) break;
          owner_settle(l, t, k, 1'b0, 1'b0, 1'b1, !broken);
          break;
        end
      end
    endfunction

    // Marked instructions, cross-instance splits whose pairing is gone and
    // cancelled GOs leave one per cycle, outside phase 0, and a merge only in
    // its context and tag order
    function void retire_one();
      int heads[$];
      int chosen;
      instr_t instr;

      // Take the queue heads in push order, and open the window of every
      // owner's ID that may retire from now on
      for (int p = 0; p < NumPatches; p++)
      if (patch_queue[p].size() > 0 && patches[p].head_from <= cycle && instrs.exists(
              patch_queue[p][0]
          ))
        heads.push_back(patch_queue[p][0]);
      heads.sort();
      chosen = -1;
      foreach (heads[i]) begin
        int s;
        s = heads[i];
        instr = instrs[s];
        if (instr.role == RoleLocal || was_retired(s)) continue;
        if (instr.marked) begin
          if (instr.opcode != OpSplit && (older_names_context(
                  s, instr.ctx, 1'b1
              ) || older_names_tag(
                  s, instr.link, instr.tag
              )))
            continue;
        end else if (instr.opcode != OpSplit || !pairing_gone(s)) continue;
        if (instr.role == RoleOwner) open_retire(instr.id, instr.patch_a);
        if (chosen < 0) chosen = s;
      end

      // Cancelled GOs first, then one instruction a cycle, outside phase 0
      if (running && phase == 0) return;
      if (retire_ids.size() > 0) begin
        retire_id(retire_ids.pop_front());
        return;
      end
      if (chosen < 0) return;
      instr = instrs[chosen];
      trace($sformatf("instruction %0d retires", chosen));
      void'(patch_queue[instr.patch_a].pop_front());
      patches[instr.patch_a].head_from = cycle + 1;
      retired.push_back(chosen);
      if (instr.marked) marked_left--;
      if (instr.role == RoleOwner) retire_id(instr.id);
    endfunction

    // Open the window in which a retired ID must commit. It leaves the
    // scheduler, which names the round of its log entry, once the retires
    // still open have committed, each after up to RetireWaitMax cycles of
    // waiting, and a late head read may delay it further. It commits at most
    // RetireWaitMax + 1 edges after it leaves.
    function void open_retire(int id, int patch);
      int pending;
      longint late, request_last, last;
      if (retire_windows.exists(id) && !retire_windows[id].committed) return;
      pending = 1;
      foreach (retire_windows[other]) if (!retire_windows[other].committed) pending++;
      late = 0;
      for (int q = 0; q < NumPatches; q++)
      if (q != patch && queue_long_cycle[q] >= cycle - ArmWindow) late = ArmLateCycles;
      request_last = cycle + pending * (2 + RetireWaitMax) + late;
      last = cycle + RetireWindow + late;
      if (last > request_last + RetireWaitMax + 1) last = request_last + RetireWaitMax + 1;
      retire_windows[id] = '{
          first: cycle,
          last: last,
          request_last: request_last,
          committed: 1'b0,
          drop_used: 1'b0,
          maybe_dropped: 1'b0,
          pinned: 1'b0,
          leave: Never,
          outcome_before: {
            otab_unreliable[id], otab_outcome[id], otab_committed[id], otab_in_flight[id]
          }
      };
      trace($sformatf("ID %0d may retire from cycle %0d to %0d", id, cycle, retire_windows[id].last
            ));
    endfunction

    // An operation that is complete may wait for a retire that commits first.
    // A pinned retire takes only its own commit edge.
    function bit retire_busy();
      foreach (retire_windows[id])
      if (retire_windows[id].pinned ? retire_windows[id].last == cycle :
              retire_windows[id].first <= cycle
            && retire_windows[id].request_last + RetireWaitMax + 1 >= cycle)
        return 1'b1;
      return 1'b0;
    endfunction

    // cor_tready is low for one cycle after a cycle in which a retire waits
    // and a final record is accepted. The retire then left the scheduler two
    // cycles before the drop and commits at the edge after it. With one
    // retire that can have left then, the drop pins its round and commit.
    function bit retire_ready_drop();
      int candidates[$];
      longint leave;
      leave = cycle - 2;
      foreach (retire_windows[id])
      if (!retire_windows[id].drop_used && !retire_windows[id].pinned
            && retire_windows[id].first <= leave && retire_windows[id].request_last >= leave
            && retire_windows[id].last > cycle)
        candidates.push_back(id);
      if (candidates.size() == 0) return 1'b0;
      if (candidates.size() == 1 && !retire_windows[candidates[0]].maybe_dropped)
        pin_retire(candidates[0], leave);
      else if (candidates.size() == 1) retire_windows[candidates[0]].drop_used = 1'b1;
      else begin
        foreach (candidates[i]) retire_windows[candidates[i]].maybe_dropped = 1'b1;
        note($sformatf(
             "cor_tready drop in cycle %0d may belong to %0d retires", cycle, candidates.size()));
      end
      return 1'b1;
    endfunction

    function void pin_retire(int id, longint leave);
      note($sformatf(
           "ID %0d left the scheduler in cycle %0d and retires at the edge ending %0d",
           id,
           leave,
           cycle + 1
           ));
      retire_windows[id].drop_used = 1'b1;
      retire_windows[id].pinned = 1'b1;
      retire_windows[id].leave = leave;
      retire_windows[id].first = cycle;
      retire_windows[id].last = cycle + 1;
      retire_windows[id].request_last = leave;
      foreach (log_q[i])
      if (log_q[i].retire && log_q[i].id == id) begin
        log_q[i].round_known = is_running_at(leave);
        log_q[i].round = round_number(round_index_of(leave));
        log_q[i].round_late = log_q[i].round;
        log_q[i].commit_first = cycle + 1;
        log_q[i].commit_last = cycle + 1;
      end
    endfunction

    // A read in the cycle after the commit edge sees the retire
    function bit retire_open(int id);
      return retire_windows.exists(id) && retire_windows[id].first <= cycle &&
          retire_windows[id].last >= cycle;
    endfunction

    // The pairing of a cross-instance split is gone once the split has been
    // decided, or when a HELLO cancelled it or broke the partner's half. An
    // owner's split that the broken merge did without it is gone too.
    function bit pairing_gone(int seq);
      pairing_t pairing;
      pairing = pairings[instrs[seq].link][instrs[seq].tag];
      if (pairing.role != instrs[seq].role || pairing.seq != instrs[seq].merge_seq) return 1'b1;
      if (pairing.role == RoleOwner) return pairing.step >= PairSplit;
      return pairing.broken || pairing.step >= PairSplit;
    endfunction

    // Commit a retired ID with outcome 0 and unreliable
    function void retire_id(int id);
      op_t op;
      if (ops.exists(id)) op = ops[id];
      else begin
        op = '{default: 0};
        op.id = id;
        op.t0 = XformIdentity;
        op.final_cycle = Never;
      end
      op.raw = 1'b0;
      op.remote = 1'b0;
      op.flip = 1'b0;
      op.unreliable = 1'b1;
      ops[id] = op;
      if (!retire_windows.exists(id) || retire_windows[id].committed) open_retire(id, 0);
      commit(id, 1'b0, 1'b1);
      retire_windows[id].committed = 1'b1;
    endfunction

    //------------------------------------------------------------------------
    // Port rules
    //------------------------------------------------------------------------

    function void check_quiet_outputs(input port_sample_t sample, input string when);
      if (sample.ro_tready !== '0) report($sformatf("ro_tready is %b %s", sample.ro_tready, when));
      if (sample.cor_tready !== 1'b0)
        report($sformatf("cor_tready is %b %s", sample.cor_tready, when));
      if (sample.pready !== 1'b0) report($sformatf("pready is %b %s", sample.pready, when));
      if (sample.mask_tvalid !== 1'b0) report($sformatf("mask_tvalid is high %s", when));
      if (sample.iss_tvalid !== 1'b0) report($sformatf("iss_tvalid is high %s", when));
      if (sample.ev_tvalid !== 1'b0) report($sformatf("ev_tvalid is high %s", when));
      if (sample.link_tx_valid[LinkEast] !== 1'b0 || sample.link_tx_valid[LinkWest] !== 1'b0)
        report($sformatf("a link tx_valid is high %s", when));
      if (sample.pslverr !== 1'b0) report($sformatf("pslverr is high %s", when));
      if (sample.irq !== 1'b0) report($sformatf("irq is high %s", when));
    endfunction

    function void check_port_rules(input port_sample_t sample);
      if (sample.ro_tready !== '1)
        report($sformatf("ro_tready is %b outside reset", sample.ro_tready));
      if (sample.cor_tready !== 1'b1) begin
        if (ready_drop_cycle == cycle - 1) report("cor_tready is low in two cycles in a row");
        else if (final_accept_cycle != cycle - 1)
          report("cor_tready is low in a cycle that follows no accepted final record");
        else if (!retire_ready_drop())
          report("cor_tready is low outside reset with no retire waiting");
        ready_drop_cycle = cycle;
        ready_drops.push_back(cycle);
      end
      if (sample.psel === 1'b1 && sample.penable === 1'b1 && sample.pready !== 1'b1)
        report("APB access took a wait state");
      if ($isunknown(
              {
                sample.mask_tvalid,
                sample.iss_tvalid,
                sample.ev_tvalid,
                sample.irq,
                sample.link_tx_valid[LinkEast],
                sample.link_tx_valid[LinkWest]
              }
          ))
        report("a valid output or irq is unknown");
    endfunction

    //------------------------------------------------------------------------
    // APB reads
    //------------------------------------------------------------------------

    function bit address_listed(logic [11:0] address);
      logic [11:0] a;
      a = {address[11:2], 2'b00};
      if (a <= RegRecordTimeout) return 1'b1;
      if (a >= RegPatchRange && a < RegPatchRange + 12'h040) return 1'b1;
      if (a >= RegOutcome && a < RegOutcome + 12'h400) return 1'b1;
      if (a >= RegMap && a < RegMap + 12'h200) return 1'b1;
      return 1'b0;
    endfunction

    function void compare_read(string label, logic [31:0] seen, logic [31:0] expected,
                               logic [31:0] care);
      if (((seen ^ expected) & care) != 0 || $isunknown(seen & care))
        report($sformatf(
               "%s read %08h, expected %08h (bits %08h compared)", label, seen, expected, care));
    endfunction

    function void observe_apb_read(input port_sample_t sample);
      logic [11:0] a;
      logic [31:0] expected;
      if (!(sample.psel === 1'b1 && sample.penable === 1'b1 && sample.pready === 1'b1)) return;
      if (sample.pwrite === 1'b1) return;
      a = {sample.paddr[11:2], 2'b00};
      if (sample.pslverr !== !address_listed(a)) begin
        report($sformatf("read of %03h gave pslverr %b", a, sample.pslverr));
        return;
      end
      if (!address_listed(a)) return;

      // Popping read of the log
      if (a == RegLogData) begin
        read_log(sample.prdata);
        return;
      end
      if (!check_reads) return;

      if (a == RegId) compare_read("ID", sample.prdata, 32'h4C53_0001, '1);
      else if (a == RegCtrl)
        compare_read("CTRL", sample.prdata, {16'h0, ctrl[15:8], 6'h0, ctrl[1], running},
                     armed_sync ? 32'hFF02 : '1);
      else if (a == RegStatus) begin
        if (running) begin
          expected = {6'h0, swap_pending, 1'b1, 2'b0, 6'(phase), 16'(round_number(round_index))};
          compare_read("STATUS", sample.prdata, expected,
                       cycle - swap_request_cycle < 3 || cycle - swap_done_cycle < 3 ?
                           32'hFDFF_FFFF : 32'hFFFF_FFFF);
        end else begin
          compare_read("STATUS", sample.prdata, '0, 32'hFDC0_0000);
        end
      end else if (a == RegMapCtrl) begin
        if (cycle - swap_request_cycle > 2 && cycle - swap_done_cycle > 2)
          compare_read("MAP_CTRL", sample.prdata, {
                       30'h0, swap_conflict && swap_pending, swap_pending},
                       swap_pending ? '1 : 32'hFFFF_FFFD);
      end else if (a == RegQueue) begin
        if (cycle - refuse_changed > 2)
          compare_read("QUEUE.REFUSE", sample.prdata, {13'h0, 3'(refuse_reason), 16'h0},
                       32'h0007_0000);
      end else if (a == RegFrame) begin
        if (cycle > frame_uncertain_until && !timeout_settling() && !frame_loose) begin
          expected = '0;
          for (int p = 0; p < NumPatches; p++) begin
            expected[p]   = frame[p][1];
            expected[8+p] = frame[p][0];
          end
          compare_read("FRAME", sample.prdata, expected, '1);
        end
      end else if (a == RegXform) begin
        if (cycle > frame_uncertain_until && !timeout_settling()) begin
          for (int p = 0; p < NumPatches; p++) expected[4*p+:4] = xform[p];
          compare_read("XFORM", sample.prdata, expected, '1);
        end
      end else if (a == RegLogStatus) begin
        if (cycle > log_uncertain_until + 2 && !timeout_settling())
          compare_log_status(sample.prdata);
      end else if (a == RegIrqStatus) begin
        if (cycle - irq_changed > 4 && !timeout_settling())
          compare_read("IRQ_STATUS", sample.prdata, {25'h0, irq_status}, 32'h7F & ~32'(irq_loose));
      end else if (a == RegRecordTimeout) begin
        compare_read("RECORD_TIMEOUT", sample.prdata, 32'(record_timeout), '1);
      end else if (a >= RegCntMaskLate && a <= RegCntRecordTimeout) begin
        int which;
        which = int'((a - RegCntMaskLate) >> 2);
        if (cycle - counter_changed[which] > 4 && !(which == CntRecordTimeout && timeout_settling()))
          compare_counter(which, sample.prdata);
      end else if (a >= RegOutcome && a < RegOutcome + 12'h400) begin
        int id;
        id = int'((a - RegOutcome) >> 2);
        if (retire_windows.exists(
                id
            ) && retire_windows[id].pinned &&
                (retire_windows[id].last >= cycle || !retire_windows[id].committed)) begin
          logic [3:0] expected_bits;
          expected_bits = retire_windows[id].last >= cycle ? retire_windows[id].outcome_before :
              RetiredOutcome;
          if (sample.prdata[3:0] !== expected_bits)
            report($sformatf(
                   "OUTCOME[%0d] read %08h, expected %01h in bits 3:0 around its retire in cycle %0d",
                   id,
                   sample.prdata,
                   expected_bits,
                   retire_windows[id].last
                   ));
        end else if (retire_open(id)) begin
          if ($isunknown(
                  sample.prdata[3:0]
              ) || (sample.prdata[3:0] != retire_windows[id].outcome_before &&
                    sample.prdata[3:0] != RetiredOutcome))
            report($sformatf(
                   "OUTCOME[%0d] read %08h while it may retire, expected %01h or %01h in bits 3:0",
                   id,
                   sample.prdata,
                   retire_windows[id].outcome_before,
                   RetiredOutcome
                   ));
        end else if (cycle > otab_uncertain_until[id])
          compare_read($sformatf("OUTCOME[%0d]", id), sample.prdata, {
                       27'h0,
                       otab_owed[id],
                       otab_unreliable[id],
                       otab_outcome[id],
                       otab_committed[id],
                       otab_in_flight[id]
                       }, (cycle - owed_changed[id] > 2 ? 32'h1F : 32'hF) & ~32'(otab_loose[id]));
      end else if (a >= RegMap && a < RegMap + 12'h200) begin
        int k;
        k = int'((a - RegMap) >> 2);
        for (int i = 0; i < 8; i++) expected[4*i+:4] = {1'b0, map_shadow[8*k+i][2:0]};
        compare_read($sformatf("MAP[%0d]", k), sample.prdata, expected, '1);
      end
    endfunction

    // A counter may read above or below the model's count by the events
    // that the specification leaves free
    function void compare_counter(int which, logic [31:0] seen);
      int low, high;
      low  = counters[which] - counter_below[which];
      high = counters[which] + counter_above[which];
      if (low < 0) low = 0;
      if (high > 65535) high = 65535;
      if ($isunknown(seen) || seen[31:16] != 0 || int'(seen[15:0]) < low || int'(seen[15:0]) > high)
        report($sformatf("%s read %08h, expected %0d to %0d", counter_name(which), seen, low, high
               ));
    endfunction

    // The design commits the operations of a timeout by phase 48, so
    // registers that they change are not compared until then
    function bit timeout_settling();
      return cycle <= timeout_until + 4;
    endfunction

    function string counter_name(int which);
      string names[NumCounters] = '{
          "CNT_MASK_LATE",
          "CNT_BEAT_LATE",
          "CNT_BEAT_DUP",
          "CNT_BEAT_TAG",
          "CNT_ROUND_LOST",
          "CNT_DECODER_ERR",
          "CNT_SYNC_ERR",
          "CNT_PUSH_REFUSED",
          "CNT_MAP_CONFLICT",
          "CNT_LINK_ERR",
          "CNT_RECORD_TIMEOUT"
      };
      return names[which];
    endfunction

    // Entries visible to a read in this cycle. A retire counts as certain
    // once its window has passed and as possible from its first cycle on.
    function void log_levels(output int certain, output int possible);
      certain  = 0;
      possible = 0;
      foreach (log_q[i]) begin
        if (log_q[i].retire) begin
          if (log_q[i].commit_last < cycle) certain++;
          if (log_q[i].commit_first < cycle) possible++;
        end else if (log_q[i].commit_cycle < cycle) begin
          certain++;
          possible++;
        end
      end
      foreach (retire_windows[id])
      if (!retire_windows[id].committed && retire_windows[id].first < cycle) possible++;
    endfunction

    // The overflow bit is left out while a retire may still fill the log
    function void compare_log_status(logic [31:0] seen);
      int certain, possible, level;
      log_levels(certain, possible);
      if (possible > LogDepth) possible = LogDepth;
      level = int'(seen[5:0]);
      if ($isunknown(
              seen & 32'h33F
          ) || level < certain || level > possible || seen[8] != (level == 0) ||
              ((certain == possible || possible < LogDepth) && seen[9] != log_overflow))
        report($sformatf(
               "LOG_STATUS read %08h, expected a level of %0d to %0d and overflow %0d",
               seen,
               certain,
               possible,
               log_overflow
               ));
    endfunction

    function longint first_commit_of(log_entry_t entry);
      return entry.retire ? entry.commit_first : entry.commit_cycle;
    endfunction

    function longint last_commit_of(log_entry_t entry);
      return entry.retire ? entry.commit_last : entry.commit_cycle;
    endfunction

    function void read_log(logic [31:0] data);
      int found;
      if ($isunknown(data)) begin
        report($sformatf("LOG_DATA read %08h", data));
        return;
      end
      if (!data[15]) begin
        foreach (log_q[i])
        if ((log_q[i].exact || log_q[i].retire) && last_commit_of(log_q[i]) < cycle - 1)
          report($sformatf(
                 "LOG_DATA read empty, but ID %0d committed in cycle %0d",
                 log_q[i].id,
                 log_q[i].commit_cycle
                 ));
        if (data != 0) report($sformatf("LOG_DATA read %08h without the valid bit", data));
        return;
      end
      found = -1;
      foreach (log_q[i]) if (found < 0 && log_q[i].id == int'(data[7:0])) found = i;
      if (found < 0) begin
        report($sformatf("LOG_DATA gave ID %0d, which has no commit pending in the log", data[7:0]
               ));
        return;
      end
      for (int i = 0; i < found; i++)
      if ((log_q[i].exact || log_q[i].retire) && (log_q[found].exact || log_q[found].retire)
            && last_commit_of(
              log_q[i]
          ) < first_commit_of(
              log_q[found]
          ) - 1)
        report($sformatf(
               "LOG_DATA gave ID %0d before ID %0d, which committed earlier", data[7:0], log_q[i].id
               ));
      if ((log_q[found].exact || log_q[found].retire) && first_commit_of(log_q[found]) >= cycle)
        report($sformatf(
               "LOG_DATA gave ID %0d before its commit in cycle %0d",
               data[7:0],
               log_q[found].commit_cycle
               ));
      if ((data[8] !== log_q[found].outcome && !log_q[found].loose[2])
          || (data[9] !== log_q[found].unreliable && !log_q[found].loose[3])
          || (log_q[found].round_known && int'(data[31:16]) != log_q[found].round
              && int'(data[31:16]) != log_q[found].round_late)
          || data[14:10] != 0)
        report($sformatf(
               "LOG_DATA %08h for ID %0d, expected outcome %0d unreliable %0d round %0d",
               data,
               data[7:0],
               log_q[found].outcome,
               log_q[found].unreliable,
               log_q[found].round
               ));
      log_q.delete(found);
    endfunction

    //------------------------------------------------------------------------
    // APB writes
    //------------------------------------------------------------------------

    function logic [31:0] with_strobes(logic [31:0] old_value, logic [31:0] data,
                                       logic [3:0] strobes);
      logic [31:0] result;
      for (int b = 0; b < 4; b++) result[8*b+:8] = strobes[b] ? data[8*b+:8] : old_value[8*b+:8];
      return result;
    endfunction

    function void apb_write(input port_sample_t sample);
      logic [11:0] a;
      logic [31:0] value;
      bit error;
      if (!(sample.psel === 1'b1 && sample.penable === 1'b1 && sample.pready === 1'b1)) return;
      if (sample.pwrite !== 1'b1) return;
      a = {sample.paddr[11:2], 2'b00};
      error = 1'b0;

      if (!address_listed(a)) error = 1'b1;
      else if (a == RegId || a == RegStatus || a == RegQueue || a == RegFrame || a == RegXform
               || a == RegLogData || (a >= RegOutcome && a < RegOutcome + 12'h400))
        error = 1'b1;
      else if (a == RegCtrl) begin
        value = with_strobes(ctrl, sample.pwdata, sample.pstrb);
        ctrl[15:8] = value[15:8];
        ctrl[1] = value[1];
        if (value[0] && sample.pstrb[0] && !started && !armed_sync) begin
          if (value[1]) begin
            armed_sync  = 1'b1;
            armed_cycle = cycle;
          end else start_cadence(cycle + 1);
        end
      end else if (a == RegStartRound) begin
        value = with_strobes(32'(start_round_reg), sample.pwdata, sample.pstrb);
        start_round_reg = int'(value[15:0]);
      end else if (a == RegDeadline) begin
        value = with_strobes(32'(deadline_shadow), sample.pwdata, sample.pstrb);
        if (value[5:0] < 1 || value[5:0] > 60) error = 1'b1;
        else begin
          deadline_shadow = int'(value[5:0]);
          deadline_write_cycle = cycle;
          if (!running) deadline_active = deadline_shadow;
          else if (phase == 63 || phase == 0) note("DEADLINE written in phase 63 or 0");
        end
      end else if (a == RegLinkTimeout) begin
        value = with_strobes(32'(link_timeout), sample.pwdata, sample.pstrb);
        if (value[7:0] < 8) error = 1'b1;
        else begin
          link_timeout = int'(value[7:0]);
          link_timeout_write_cycle = cycle;
          if (!running) link_timeout_active = link_timeout;
        end
      end else if (a == RegInstrLo) begin
        instr_lo = with_strobes(instr_lo, sample.pwdata, sample.pstrb);
      end else if (a == RegInstrHi) begin
        instr_hi = with_strobes(instr_hi, sample.pwdata, sample.pstrb);
        error = !push({instr_hi, instr_lo});
      end else if (a == RegMapCtrl) begin
        if (sample.pwdata[0] && sample.pstrb[0]) request_swap();
      end else if (a == RegLogStatus) begin
        if (sample.pwdata[9] && sample.pstrb[1]) log_overflow = 1'b0;
      end else if (a == RegIrqStatus) begin
        if (sample.pstrb[0]) begin
          irq_status  = irq_status & ~sample.pwdata[6:0];
          irq_changed = cycle;
          if (!timeout_settling()) irq_loose = irq_loose & ~sample.pwdata[6:0];
        end
      end else if (a == RegIrqEnable) begin
        value = with_strobes({25'h0, irq_enable}, sample.pwdata, sample.pstrb);
        irq_enable = value[6:0];
        irq_changed = cycle;
      end else if (a >= RegCntMaskLate && a <= RegCntRecordTimeout) begin
        int which;
        which = int'((a - RegCntMaskLate) >> 2);
        counters[which] = 0;
        counter_changed[which] = cycle;
        counter_above[which] = 0;
        counter_below[which] = 0;
      end else if (a == RegRecordTimeout) begin
        value = with_strobes(32'(record_timeout), sample.pwdata, sample.pstrb);
        if (value[11:0] < 1) error = 1'b1;
        else begin
          record_timeout = int'(value[11:0]);
          record_timeout_write_cycle = cycle;
          if (value[31]) clear_owed();
        end
      end else if (a >= RegPatchRange && a < RegPatchRange + 12'h040) begin
        int p;
        p = int'((a - RegPatchRange) >> 3);
        if (a[2] == 1'b0) begin
          value = with_strobes(
              {
                5'h0, 11'(patch_count_shadow[p]), 6'h0, 10'(patch_base_shadow[p])
              },
              sample.pwdata,
              sample.pstrb
          );
          if (int'(value[9:0]) + int'(value[26:16]) > NumSlots) error = 1'b1;
          else begin
            patch_base_shadow[p]  = int'(value[9:0]);
            patch_count_shadow[p] = int'(value[26:16]);
          end
        end else begin
          value = with_strobes(
              {
                23'h0, patch_enable_shadow[p], 4'h0, 4'(patch_dist_shadow[p])
              },
              sample.pwdata,
              sample.pstrb
          );
          if (value[3:0] < 3) error = 1'b1;
          else begin
            patch_dist_shadow[p]   = int'(value[3:0]);
            patch_enable_shadow[p] = value[8];
          end
        end
        if (!error) begin
          patch_table_pending = 1'b1;
          patch_write_cycle   = cycle;
          if (!running) apply_patch_table();
          else if (phase == 63 || phase == 0) note("patch table written in phase 63 or 0");
        end
      end else if (a >= RegMap && a < RegMap + 12'h200) begin
        int k;
        logic [31:0] old_value;
        k = int'((a - RegMap) >> 2);
        for (int i = 0; i < 8; i++) old_value[4*i+:4] = map_shadow[8*k+i];
        value = with_strobes(old_value, sample.pwdata, sample.pstrb);
        for (int i = 0; i < 8; i++) map_shadow[8*k+i] = {1'b0, value[4*i+:3]};
        map_write_cycle = cycle;
      end

      if (sample.pslverr !== error)
        report($sformatf(
               "write of %08h to %03h gave pslverr %b, expected %b",
               sample.pwdata,
               a,
               sample.pslverr,
               error
               ));
    endfunction

    function void start_cadence(longint first_cycle);
      started = 1'b1;
      armed_sync = 1'b0;
      phase0_cycle = first_cycle;
      start_round = start_round_reg;
      session = int'(ctrl[15:8]);
      rounds[0] = empty_round();
      rounds[0].planned = 1'b1;
      $display("%s: cadence starts in cycle %0d at round %0d, session %0d", name, first_cycle,
               start_round, session);
    endfunction

    function round_t empty_round();
      round_t r;
      r.planned = 1'b0;
      r.actions = '0;
      r.mask = '0;
      r.expected = '0;
      r.active = '0;
      for (int c = 0; c < NumContexts; c++) begin
        r.parity_id[c] = -1;
        r.context_mask[c] = '0;
      end
      r.data = '0;
      r.written = '0;
      for (int c = 0; c < NumContexts; c++) begin
        r.seam_complete[c] = Never;
        r.partial[c] = 1'b0;
      end
      r.erased = '0;
      r.lost = 1'b0;
      r.skipped = 1'b0;
      r.mask_ready_cycles = 0;
      r.timeout_cycle = Never;
      return r;
    endfunction

    function void apply_patch_table();
      for (int p = 0; p < NumPatches; p++) begin
        patch_base[p]   = patch_base_shadow[p];
        patch_count[p]  = patch_count_shadow[p];
        patch_dist[p]   = patch_dist_shadow[p];
        patch_enable[p] = patch_enable_shadow[p];
        patch_slots[p]  = slot_range(patch_base[p], patch_count[p]);
      end
      patch_table_pending = 1'b0;
    endfunction

    // A request while one is pending changes nothing, so its conflict stays
    // set and counted
    function void request_swap();
      if (swap_pending) return;
      swap_pending = 1'b1;
      swap_conflict = 1'b0;
      swap_conflict_counted = 1'b0;
      swap_request_cycle = cycle;
      if (!running) begin
        copy_map();
        swap_request_cycle = cycle + 8;
      end
    endfunction

    function void copy_map();
      for (int i = 0; i < NumSlots; i++) map_active[i] = map_shadow[i];
      for (int c = 0; c < NumContexts; c++) context_slots[c] = '0;
      for (int i = 0; i < NumSlots; i++)
      if (map_active[i][2]) context_slots[map_active[i][1:0]][i] = 1'b1;
      swap_pending = 1'b0;
      swap_done_cycle = running ? cycle : cycle + 8;
      trace("map swapped");
    endfunction

    //------------------------------------------------------------------------
    // Instruction push
    //------------------------------------------------------------------------

    function int queued_instructions();
      int seen[int];
      for (int p = 0; p < NumPatches; p++)
      for (int i = 0; i < patch_queue[p].size(); i++) seen[patch_queue[p][i]] = 1;
      return seen.size();
    endfunction

    function int pending_conditionals();
      int n;
      n = 0;
      foreach (conds[s]) if (!conds[s].done) n++;
      return n;
    endfunction

    function int push_check(logic [63:0] word);
      int opcode, a, b, target, role;
      bit two_patch, crossing;
      opcode = int'(word[63:60]);
      a = int'(word[59:57]);
      b = int'(word[56:54]);
      target = int'(word[43:41]);
      role = int'(word[38:37]);
      two_patch = opcode == OpMergeZz || opcode == OpMergeXx || opcode == OpSplit;
      crossing = two_patch && role != RoleLocal;

      // Bad field. A cross-instance merge or split names patch A only, and
      // a partner's byproduct is ignored.
      if (opcode > OpCond) return RefuseBadField;
      if (two_patch && role == 3) return RefuseBadField;
      if (two_patch && !crossing) begin
        if (a == b) return RefuseBadField;
        if (target != a && target != b) return RefuseBadField;
      end
      if (crossing && role == RoleOwner && target != a) return RefuseBadField;
      if (opcode == OpMeasure && target != a) return RefuseBadField;
      if (opcode == OpIdle && word[15:0] == 0) return RefuseBadField;
      if (opcode == OpCond && !word[32] && word[31:28] == 0) return RefuseBadField;
      if (opcode == OpCond && word[35:33] == 3'd7) return RefuseBadField;

      // Sequence
      if (opcode == OpMergeZz || opcode == OpMergeXx) begin
        if (open_merge[a] || (!crossing && open_merge[b])) return RefuseSequence;
      end else if (opcode == OpSplit) begin
        if (!open_merge[a]) return RefuseSequence;
        if (open_merge_context[a] != int'(word[53:52])) return RefuseSequence;
        if (crossing != open_merge_cross[a]) return RefuseSequence;
        if (crossing && word[38:34] != open_merge_link[a]) return RefuseSequence;
        if (!crossing && !((open_merge_a[a] == a && open_merge_b[a] == b)
              || (open_merge_a[a] == b && open_merge_b[a] == a)))
          return RefuseSequence;
      end else if (open_merge[a]) return RefuseSequence;

      // Resources
      if (queued_instructions() >= QueueDepth) return RefuseQueueFull;
      if (opcode == OpCond && pending_conditionals() >= NumConds) return RefuseCondsFull;
      if ((two_patch && role != RolePartner) || opcode == OpMeasure) begin
        int id;
        id = int'(word[51:44]);
        if (otab_in_flight[id] || otab_owed[id] || commit_cycle_of[id] == cycle)
          return RefuseIdBusy;
      end
      if (opcode == OpCond) begin
        int condition;
        condition = int'(word[35:33]);
        if (condition_awaits(
                condition, 0
            ) && !otab_in_flight[int'(word[51:44])] && !otab_committed[int'(word[51:44])])
          return RefuseIdUnknown;
        if (condition_awaits(
                condition, 1
            ) && !otab_in_flight[int'(word[43:36])] && !otab_committed[int'(word[43:36])])
          return RefuseIdUnknown;
      end
      return 0;
    endfunction

    // Returns 1 when the push is accepted
    function bit push(logic [63:0] word);
      int reason;
      instr_t instr;
      reason = push_check(word);
      if (reason != 0) begin
        refuse_reason  = reason;
        refuse_changed = cycle;
        count(CntPushRefused);
        raise(IrqQueue);
        return 1'b0;
      end

      instr.seq = next_seq++;
      instr.word = word;
      instr.opcode = int'(word[63:60]);
      instr.role = instr.opcode inside {OpMergeZz, OpMergeXx, OpSplit} ? int'(word[38:37]) : 0;
      instr.link = int'(word[36]);
      instr.tag = int'(word[35:34]);
      instr.patch_a = int'(word[59:57]);
      instr.patch_b = instr.role == RoleLocal ? int'(word[56:54]) : instr.patch_a;
      instr.ctx = int'(word[53:52]);
      instr.id = int'(word[51:44]);
      instr.target = int'(word[43:41]);
      instr.pauli = word[40:39];
      instr.basis = int'(word[33]);
      instr.count = int'(word[15:0]);
      instr.push_cycle = cycle;
      instr.marked = 1'b0;
      instr.merge_seq = instr.opcode == OpSplit ? open_merge_seq[instr.patch_a] : -1;
      if (!running) instr.eligible_round = 0;
      else begin
        instr.eligible_round = round_index + 1;
        if (phase < 8 || phase > 55) begin
          note($sformatf(
               "instruction pushed in phase %0d, decision round taken as the later one", phase));
          if (phase > 55) instr.eligible_round = round_index + 2;
        end
      end
      instrs[instr.seq] = instr;
      trace($sformatf("push %0d: %016h", instr.seq, word));

      case (instr.opcode)
        OpMergeZz, OpMergeXx: begin
          open_merge[instr.patch_a] = 1'b1;
          open_merge[instr.patch_b] = 1'b1;
          open_merge_a[instr.patch_a] = instr.patch_a;
          open_merge_b[instr.patch_a] = instr.patch_b;
          open_merge_context[instr.patch_a] = instr.ctx;
          open_merge_a[instr.patch_b] = instr.patch_a;
          open_merge_b[instr.patch_b] = instr.patch_b;
          open_merge_context[instr.patch_b] = instr.ctx;
          open_merge_cross[instr.patch_a] = instr.role != RoleLocal;
          open_merge_link[instr.patch_a] = word[38:34];
          open_merge_seq[instr.patch_a] = instr.seq;
          open_merge_seq[instr.patch_b] = instr.seq;
        end
        OpSplit: begin
          open_merge[instr.patch_a] = 1'b0;
          open_merge[instr.patch_b] = 1'b0;
        end
        default: ;
      endcase
      if (instr.opcode == OpMeasure || (instr.opcode inside {OpMergeZz, OpMergeXx, OpSplit}
                                         && instr.role != RolePartner)) begin
        otab_in_flight[instr.id] = 1'b1;
        otab_committed[instr.id] = 1'b0;
        otab_changed[instr.id]   = cycle;
      end
      if (instr.opcode == OpCond) add_conditional(instr);

      patch_queue[instr.patch_a].push_back(instr.seq);
      if (instr.opcode inside {OpMergeZz, OpMergeXx, OpSplit} && instr.role == RoleLocal)
        patch_queue[instr.patch_b].push_back(instr.seq);
      return 1'b1;
    endfunction

    function void add_conditional(instr_t instr);
      cond_t c;
      logic [63:0] word;
      word = instr.word;
      c.seq = instr.seq;
      c.patch = instr.patch_a;
      c.id0 = int'(word[51:44]);
      c.id1 = int'(word[43:36]);
      c.condition = int'(word[35:33]);
      c.pauli_kind = word[32];
      c.gate = int'(word[31:28]);
      c.pauli = word[29:28];
      c.tag = int'(word[7:0]);
      c.need0 = condition_awaits(c.condition, 0);
      c.need1 = condition_awaits(c.condition, 1);
      c.known0 = 1'b0;
      c.known1 = 1'b0;
      c.outcome0 = 1'b0;
      c.outcome1 = 1'b0;
      c.unreliable0 = 1'b0;
      c.unreliable1 = 1'b0;
      if (c.need0 && !otab_in_flight[c.id0] && otab_committed[c.id0]) begin
        c.known0 = 1'b1;
        c.outcome0 = otab_outcome[c.id0];
        c.unreliable0 = otab_unreliable[c.id0];
      end
      if (c.need1 && !otab_in_flight[c.id1] && otab_committed[c.id1]) begin
        c.known1 = 1'b1;
        c.outcome1 = otab_outcome[c.id1];
        c.unreliable1 = otab_unreliable[c.id1];
      end
      c.armed = 1'b0;
      c.arm_cycle = Never;
      c.arm_slack = 0;
      c.t0 = XformIdentity;
      c.decided = 1'b0;
      c.decide_cycle = Never;
      c.decide_exact = 1'b1;
      c.retire_last = -1;
      c.record_cycle = -1;
      c.burst_index = 0;
      c.taken = 1'b0;
      c.issued = 1'b0;
      c.issue_cycle = Never;
      c.done = 1'b0;
      c.push_cycle = cycle;
      conds[c.seq] = c;
      try_decide(c.seq);
    endfunction

    function void try_decide(int seq);
      if (conds[seq].decided) return;
      if (conds[seq].need0 && !conds[seq].known0) return;
      if (conds[seq].need1 && !conds[seq].known1) return;
      conds[seq].decided = 1'b1;
      conds[seq].decide_cycle = cycle;
      conds[seq].taken =
          condition_taken(conds[seq].condition, conds[seq].outcome0, conds[seq].outcome1);
      finish_if_ready(seq);
    endfunction

    // Pauli conditionals update the frame, not-taken ones release their patch
    function void finish_if_ready(int seq);
      int p;
      if (!conds[seq].armed || !conds[seq].decided || conds[seq].done) return;
      p = conds[seq].patch;
      if (conds[seq].pauli_kind) begin
        if (conds[seq].taken) begin
          apply_pauli(p, conds[seq].pauli, conds[seq].t0);
          frame_uncertain_until = cycle + 4 + conds[seq].arm_slack;
        end
        conds[seq].done = 1'b1;
        retired.push_back(seq);
      end else if (!conds[seq].taken) begin
        patches[p].release_cycle = cycle + 1;
        conds[seq].done = 1'b1;
      end
    endfunction

    function void apply_pauli(int p, logic [1:0] pauli, logic [3:0] t0);
      frame[p] = frame[p] ^ pauli_times(pauli_times(pauli, xform_inverse(t0)), xform[p]);
      trace($sformatf(
            "frame of patch %0d takes Pauli %0d recorded under %b, now %0d under %b",
            p,
            pauli,
            t0,
            frame[p],
            xform[p]
            ));
    endfunction

    //------------------------------------------------------------------------
    // Conditionals at the heads of the patch queues
    //------------------------------------------------------------------------

    function bit patch_has_operation(int p);
      if (patches[p].merged) return 1'b1;
      if (!running) return 1'b0;
      return patches[p].last >= round_index;
    endfunction

    function void step_conditionals();
      for (int p = 0; p < NumPatches; p++) begin

        // Release a held patch
        if (patches[p].hold >= 0 && patches[p].release_cycle <= cycle) begin
          if (patch_queue[p].size() > 0 && patch_queue[p][0] == patches[p].hold)
            void'(patch_queue[p].pop_front());
          retired.push_back(patches[p].hold);
          patches[p].hold = -1;
          patches[p].release_cycle = Never;
        end

        // Arm the conditional that heads the queue, one per patch and cycle
        if (patch_queue[p].size() > 0 && conds.exists(
                patch_queue[p][0]
            ) && patches[p].hold < 0 && patches[p].head_from <= cycle) begin
          int seq;
          seq = patch_queue[p][0];
          if (conds[seq].pauli_kind) begin
            arm(p, seq);
            void'(patch_queue[p].pop_front());
            patches[p].head_from = cycle + 1;
            finish_if_ready(seq);
          end else if (patch_enable[p] && !patch_has_operation(p)) begin
            arm(p, seq);
            patches[p].hold = seq;
            patches[p].release_cycle = Never;
            finish_if_ready(seq);
          end
        end
      end

      // Note the patches with more instructions queued than their head registers
      for (int p = 0; p < NumPatches; p++)
      if (patch_queue[p].size() > HeadRegisters) queue_long_cycle[p] = cycle;
    endfunction

    // The arming cycle is exact while no other patch has had more than three
    // instructions queued in the last 24 cycles, else it may be up to 7 later
    function void arm(int p, int seq);
      conds[seq].armed = 1'b1;
      conds[seq].arm_cycle = cycle;
      conds[seq].t0 = xform[p];
      conds[seq].arm_slack = 0;
      for (int q = 0; q < NumPatches; q++)
      if (q != p && queue_long_cycle[q] >= cycle - ArmWindow) conds[seq].arm_slack = ArmLateCycles;
      trace($sformatf(
            "conditional tag %0d armed on patch %0d%s",
            conds[seq].tag,
            p,
            conds[seq].arm_slack > 0 ? ", up to 7 cycles late" : ""
            ));
    endfunction

    //------------------------------------------------------------------------
    // Round boundary
    //------------------------------------------------------------------------

    function bit was_retired(int seq);
      foreach (retired[i]) if (retired[i] == seq) return 1'b1;
      return 1'b0;
    endfunction

    function bit context_open(int c);
      return contexts[c].merge_open || (contexts[c].pairing_hold && !partner_released(c)) ||
          round_index < contexts[c].free_round;
    endfunction

    // A partner's context is free once its split round has closed, although
    // the split report leaves a cycle later. Any other pairing on the context
    // still holds it.
    function bit partner_released(int c);
      bit released;
      released = 1'b0;
      for (int l = 0; l < NumLinks; l++)
      for (int t = 0; t < NumLinkTags; t++) begin
        if (pairings[l][t].step == PairIdle || pairings[l][t].ctx != c) continue;
        if (pairings[l][t].role != RolePartner || pairings[l][t].step != PairSplit
            || cycle <= close_cycle_of(
                pairings[l][t].split_round
            ))
          return 1'b0;
        released = 1'b1;
      end
      return released;
    endfunction

    function bit context_paired(int c);
      for (int l = 0; l < NumLinks; l++)
      for (int t = 0; t < NumLinkTags; t++)
      if (pairings[l][t].step != PairIdle && pairings[l][t].ctx == c) return 1'b1;
      return 1'b0;
    endfunction

    // A merge or measure waits for an older queued merge or measure on its
    // context when either of the two is cross-instance
    function bit older_names_context(int seq, int c, bit crossing_self);
      foreach (instrs[s]) begin
        if (s >= seq) break;
        if (was_retired(s) || conds.exists(s)) continue;
        if (!(instrs[s].opcode inside {OpMergeZz, OpMergeXx, OpMeasure})) continue;
        if (!crossing_self && instrs[s].role == RoleLocal) continue;
        if (instrs[s].ctx == c) return 1'b1;
      end
      return 1'b0;
    endfunction

    // A cross-instance merge waits for an older one queued on its link tag
    function bit older_names_tag(int seq, int l, int t);
      foreach (instrs[s]) begin
        if (s >= seq) break;
        if (was_retired(s) || conds.exists(s)) continue;
        if (!(instrs[s].opcode inside {OpMergeZz, OpMergeXx}) || instrs[s].role == RoleLocal)
          continue;
        if (instrs[s].link == l && instrs[s].tag == t) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void boundary();
      longint k;
      k = round_index;
      if (!rounds.exists(k)) rounds[k] = empty_round();

      // Shadowed configuration
      if (deadline_write_cycle < cycle - 1) deadline_active = deadline_shadow;
      if (link_timeout_write_cycle < cycle - 1) link_timeout_active = link_timeout;
      if (record_timeout_write_cycle < cycle) record_timeout_active = record_timeout;
      if (patch_table_pending && patch_write_cycle < cycle - 1) begin
        // The table waits while the frame of this round was still being sent
        // in phase 63
        if (mask_busy_now() || (mask_done.exists(k) && mask_done[k] >= cycle - 1))
          note("patch table held back one round by a mask frame in flight");
        else apply_patch_table();
      end

      // Map swap
      if (swap_pending && swap_request_cycle != cycle) try_swap();

      // Lost round when the event frame three rounds back is still open
      if (k >= 3 && (!event_done.exists(k - 3) || event_done[k-3] >= cycle))
        mark_lost(k - 1, $sformatf(
                  "the event frame of round %0d was still open", round_number(k - 3)));

      decide(k);
      record_timeouts(k);

      // Drop old rounds
      if (rounds.exists(k - 8)) rounds.delete(k - 8);
      if (mask_done.exists(k - 8)) mask_done.delete(k - 8);
      if (event_done.exists(k - 8)) event_done.delete(k - 8);
    endfunction

    // A frame of this round or an earlier one still in flight
    function bit mask_busy_now();
      return mask_expect.size() > 0 && mask_expect[0].round <= round_index;
    endfunction

    function void try_swap();
      bit conflict;
      if (mask_busy_now()) return;
      if (map_write_cycle >= cycle - 8) note("map written in the 8 cycles before a swap boundary");
      conflict = 1'b0;
      for (int i = 0; i < NumSlots; i++) begin
        if (map_shadow[i] != map_active[i]) begin
          if (map_active[i][2] && context_open(int'(map_active[i][1:0]))) conflict = 1'b1;
          if (map_shadow[i][2] && context_open(int'(map_shadow[i][1:0]))) conflict = 1'b1;
        end
      end
      if (conflict) begin
        swap_conflict = 1'b1;
        if (!swap_conflict_counted) begin
          swap_conflict_counted = 1'b1;
          count(CntMapConflict);
          raise(IrqMapConflict);
        end
        return;
      end
      copy_map();
    endfunction

    function void mark_lost(longint k, string why);
      if (!rounds.exists(k)) rounds[k] = empty_round();
      if (rounds[k].lost) return;
      rounds[k].lost = 1'b1;
      rounds_lost++;
      count(CntRoundLost);
      raise(IrqLate);
      if (!allow_lost) report($sformatf("round %0d is lost because %s", round_number(k), why));
      else note($sformatf("round %0d is lost because %s", round_number(k), why));
    endfunction

    function bit patch_free(int p, longint k);
      if (!patch_enable[p]) return 1'b0;
      if (patches[p].hold >= 0) return 1'b0;
      if (patches[p].merged) return 1'b0;
      if (patches[p].cross_held || patches[p].cross_start != Never) return 1'b0;
      return patches[p].last <= k;
    endfunction

    function bit heads_all(int seq);
      instr_t instr;
      instr = instrs[seq];
      if (patch_queue[instr.patch_a].size() == 0 || patch_queue[instr.patch_a][0] != seq)
        return 1'b0;
      if (instr.opcode inside {OpMergeZz, OpMergeXx, OpSplit} && instr.role == RoleLocal)
        if (patch_queue[instr.patch_b].size() == 0 || patch_queue[instr.patch_b][0] != seq)
          return 1'b0;
      return 1'b1;
    endfunction

    function bit requests(int seq, longint k);
      instr_t instr;
      instr = instrs[seq];
      if (conds.exists(seq) || instr.marked) return 1'b0;
      if (instr.eligible_round > k) return 1'b0;
      if (!heads_all(seq)) return 1'b0;
      if (instr.role != RoleLocal) return cross_requests(instr, k);
      case (instr.opcode)
        OpMergeZz, OpMergeXx: return patch_free(instr.patch_a, k) && patch_free(instr.patch_b, k);
        OpSplit: begin
          for (int i = 0; i < 2; i++) begin
            int p;
            p = i == 0 ? instr.patch_a : instr.patch_b;
            if (!patch_enable[p] || !patches[p].merged) return 1'b0;
            if (patches[p].merge_context != instr.ctx) return 1'b0;
            if (patches[p].last > k) return 1'b0;
          end
          return 1'b1;
        end
        default: return patch_free(instr.patch_a, k);
      endcase
    endfunction

    function bit cross_requests(instr_t instr, longint k);
      pairing_t pairing;
      int p;
      pairing = pairings[instr.link][instr.tag];
      p = instr.patch_a;

      // A partner's split leaves with the pairing's split decision. A broken
      // owner's merge splits at the next decision.
      if (hello_now(instr.link)) return 1'b0;
      if (instr.role == RolePartner)
        return instr.opcode != OpSplit && pairing.step == PairIdle && patch_free(p, k);
      if (instr.opcode == OpSplit)
        return pairing.role == RoleOwner && pairing.step == PairStarted && pairing.patch == p
            && (pairing.broken || patches[p].last <= k + 1);
      if (pairing.step != PairIdle || !ready_valid[instr.link][instr.tag]) return 1'b0;
      if (!patch_enable[p] || patches[p].hold >= 0 || patches[p].merged || patches[p].cross_held
          || patches[p].cross_start != Never)
        return 1'b0;
      if (patches[p].last <= k) return 1'b1;
      return patches[p].last == k + 1 && patches[p].kind inside {KindRotate, KindWait};
    endfunction

    // No decision is taken on a link in the cycle that decodes its HELLO
    function bit hello_now(int l);
      return hello_decoded[l] == cycle;
    endfunction

    function int allocated_entries();
      return ops.size() + commits_this_cycle;
    endfunction

    function void decide(longint k);
      longint n;
      int candidates[$];
      n = k + 1;
      start_cross_rounds(n);
      free_entries = NumEntries - allocated_entries();
      for (int c = 0; c < NumContexts; c++) context_taken[c] = 1'b0;
      step_partners(n);

      // Requests, oldest first
      for (int p = 0; p < NumPatches; p++)
      if (patch_queue[p].size() > 0) begin
        int seq;
        bit listed;
        seq = patch_queue[p][0];
        listed = 1'b0;
        foreach (candidates[i]) if (candidates[i] == seq) listed = 1'b1;
        if (!listed && requests(seq, k)) candidates.push_back(seq);
      end
      add_own_splits(candidates);
      candidates.sort();

      // Grants
      foreach (candidates[i]) begin
        instr_t instr;
        if (own_splits.exists(candidates[i])) begin
          grant_own_split(own_splits[candidates[i]], n);
          continue;
        end
        instr = instrs[candidates[i]];
        if (instr.role != RoleLocal) begin
          grant_cross(instr, k);
          continue;
        end
        case (instr.opcode)
          OpMergeZz, OpMergeXx, OpMeasure: begin
            if (free_entries > 0 && !context_open(
                    instr.ctx
                ) && !context_taken[instr.ctx] && !older_names_context(
                    instr.seq, instr.ctx, 1'b0
                )) begin
              free_entries--;
              context_taken[instr.ctx] = 1'b1;
              if (instr.opcode == OpMeasure) grant_measure(instr, n);
              else grant_merge(instr, n);
            end
          end
          OpSplit: begin
            if (free_entries > 0) begin
              free_entries--;
              grant_split(instr, n);
            end
          end
          OpRotate: grant_rotate(instr, n);
          default:  grant_wait(instr, n);
        endcase
        trace($sformatf("request %016h %s", instr.word, was_retired(instr.seq) ? "granted" : "waits"
              ));
      end

      plan_round(n);
    endfunction

    // A broken owner merge with no split instruction requesting raises its own
    // split request, ordered by the merge's push
    function void add_own_splits(ref int candidates[$]);
      own_splits.delete();
      for (int l = 0; l < NumLinks; l++)
      for (int t = 0; t < NumLinkTags; t++) begin
        bit split_requests;
        if (pairings[l][t].role != RoleOwner || pairings[l][t].step != PairStarted) continue;
        if (!pairings[l][t].broken || hello_now(l)) continue;
        split_requests = 1'b0;
        foreach (candidates[i])
        if (instrs[candidates[i]].opcode == OpSplit && instrs[candidates[i]].role == RoleOwner
              && instrs[candidates[i]].link == l && instrs[candidates[i]].tag == t)
          split_requests = 1'b1;
        if (split_requests) continue;
        own_splits[pairings[l][t].seq] = l * NumLinkTags + t;
        candidates.push_back(pairings[l][t].seq);
      end
    endfunction

    // The split's commit entry carries no ID. It is held until the split
    // round has closed and settled, and then freed without a commit.
    function void grant_own_split(int pair, longint n);
      instr_t instr;
      int l, t;
      l = pair / NumLinkTags;
      t = pair % NumLinkTags;
      if (free_entries <= 0) begin
        trace($sformatf("split request of broken owner merge of tag %0d waits", t));
        return;
      end
      free_entries--;
      instr = '{default: 0};
      instr.seq = -1;
      instr.role = RoleOwner;
      instr.link = l;
      instr.tag = t;
      instr.patch_a = pairings[l][t].patch;
      instr.target = instr.patch_a;
      instr.id = own_split_key(l, t);
      split_broken_owner(instr, n);
    endfunction

    // Negative keys keep these entries out of the ID space
    function int own_split_key(int l, int t);
      return -2 - (l * NumLinkTags + t);
    endfunction

    // Free the entries of own splits that have closed
    function void free_own_splits();
      int keys[$];
      foreach (ops[id]) if (id < 0 && ops[id].closed) keys.push_back(id);
      foreach (keys[i]) begin
        trace($sformatf("commit entry of an own split freed in round %0d", round_number(round_index)
              ));
        ops.delete(keys[i]);
      end
    endfunction

    // Promised starts and splits of cross-instance merges
    function void start_cross_rounds(longint n);
      for (int p = 0; p < NumPatches; p++) begin
        if (patches[p].cross_start == n) begin
          patches[p].kind = KindMerge;
          patches[p].first = n;
          patches[p].last = n + patches[p].cross_length - 1;
          patches[p].merged = 1'b1;
          patches[p].merge_context = patches[p].cross_ctx;
          patches[p].merge_action = patches[p].cross_action;
          patches[p].cross_start = Never;
          for (int l = 0; l < NumLinks; l++)
          for (int t = 0; t < NumLinkTags; t++)
          if (pairings[l][t].role == RoleOwner && pairings[l][t].patch == p
                && pairings[l][t].step == PairGoSent)
            pairings[l][t].step = PairStarted;
        end
        if (patches[p].split_at == n) begin
          int c;
          c = patches[p].merge_context;
          split_patch(p, n);
          patches[p].split_at = Never;
          contexts[c].merge_open = 1'b0;
          end_context(c, n);
          for (int l = 0; l < NumLinks; l++)
          for (int t = 0; t < NumLinkTags; t++)
          if (pairings[l][t].role == RoleOwner && pairings[l][t].patch == p
                && pairings[l][t].step == PairSplitGo)
            pairings[l][t].step = PairSplit;
        end
      end
    endfunction

    // Partners repeat READY until GO, start after GO and split after SPLIT-GO
    function void step_partners(longint n);
      for (int l = 0; l < NumLinks; l++)
      for (int t = 0; t < NumLinkTags; t++) begin
        int p, c;
        if (pairings[l][t].role != RolePartner || hello_now(l)) continue;
        p = pairings[l][t].patch;
        c = pairings[l][t].ctx;

        // Leave a broken pairing with a split and no more reports
        if (pairings[l][t].broken) begin
          split_patch(p, n);
          end_context(c, n);
          contexts[c].pairing_hold = 1'b0;
          pairings[l][t] = idle_pairing();
          trace($sformatf("broken partner merge of tag %0d splits in round %0d", t, round_number(n)
                ));
          continue;
        end

        case (pairings[l][t].step)
          PairHeld: send_control(l, KindReady, t, link_epoch[l][t], patch_dist[p]);
          PairGoDecoded: begin
            patches[p].cross_held = 1'b0;
            patches[p].kind = KindMerge;
            patches[p].first = n;
            patches[p].last = n + pairings[l][t].length - 1;
            patches[p].merged = 1'b1;
            patches[p].merge_context = c;
            patches[p].merge_action = pairings[l][t].action;
            contexts[c].active_from = n;
            contexts[c].active_to = Never;
            pairings[l][t].step = PairStarted;
            pairings[l][t].first = n;
            trace($sformatf("partner merge of tag %0d starts in round %0d", t, round_number(n)));
          end
          PairSplitGo: begin
            split_patch(p, n);
            end_context(c, n);
            pairings[l][t].step = PairSplit;
            pairings[l][t].split_round = n;
            if (patch_queue[p].size() > 0 && instrs.exists(
                    patch_queue[p][0]
                ) && instrs[patch_queue[p][0]].opcode == OpSplit &&
                    instrs[patch_queue[p][0]].role == RolePartner) begin
              retired.push_back(patch_queue[p][0]);
              void'(patch_queue[p].pop_front());
            end
          end
          default:  ;
        endcase
      end
    endfunction

    function void grant_cross(instr_t instr, longint k);
      int l, t, p, c;
      longint n;
      l = instr.link;
      t = instr.tag;
      p = instr.patch_a;
      c = instr.ctx;
      n = k + 1;

      // Partner merge: READY, and the merge leaves the queue. An older merge
      // of the same tag may have taken it earlier in this decision.
      if (instr.role == RolePartner) begin
        if (pairings[l][t].step != PairIdle || context_open(
                c
            ) || context_taken[c] || older_names_context(
                instr.seq, c, 1'b1
            ) || older_names_tag(
                instr.seq, l, t
            ))
          return;
        context_taken[c] = 1'b1;
        contexts[c].pairing_hold = 1'b1;
        patches[p].cross_held = 1'b1;
        pairings[l][t] = idle_pairing();
        pairings[l][t].step = PairHeld;
        pairings[l][t].role = RolePartner;
        pairings[l][t].seq = instr.seq;
        pairings[l][t].patch = p;
        pairings[l][t].ctx = c;
        pairings[l][t].action = instr.opcode == OpMergeZz ? ActMergeZz : ActMergeXx;
        void'(patch_queue[p].pop_front());
        retired.push_back(instr.seq);
        send_control(l, KindReady, t, link_epoch[l][t], patch_dist[p]);
        return;
      end

      // Owner merge: GO, and the start in the round after next
      if (instr.opcode != OpSplit) begin
        int d;
        if (pairings[l][t].step != PairIdle || !ready_valid[l][t]) return;
        if (free_entries <= 0 || context_open(
                c
            ) || context_taken[c] || older_names_context(
                instr.seq, c, 1'b1
            ) || older_names_tag(
                instr.seq, l, t
            ))
          return;
        if (ready_cycle[l][t] >= cycle) begin
          note($sformatf("READY of tag %0d decoded in the decision cycle, taken as too late", t));
          return;
        end
        free_entries--;
        context_taken[c] = 1'b1;
        d = patch_dist[p] > ready_distance[l][t] ? patch_dist[p] : ready_distance[l][t];
        send_control(l, KindGo, t, link_epoch[l][t], d);
        pairings[l][t] = idle_pairing();
        pairings[l][t].step = PairGoSent;
        pairings[l][t].role = RoleOwner;
        pairings[l][t].seq = instr.seq;
        pairings[l][t].patch = p;
        pairings[l][t].ctx = c;
        pairings[l][t].action = instr.opcode == OpMergeZz ? ActMergeZz : ActMergeXx;
        pairings[l][t].epoch = link_epoch[l][t];
        pairings[l][t].length = d;
        pairings[l][t].first = k + 2;
        pairings[l][t].merge_id = instr.id;
        link_epoch[l][t] ^= 1'b1;
        ready_valid[l][t] = 1'b0;
        patches[p].cross_start = k + 2;
        patches[p].cross_length = d;
        patches[p].cross_action = pairings[l][t].action;
        patches[p].cross_ctx = c;
        void'(patch_queue[p].pop_front());
        retired.push_back(instr.seq);
        contexts[c].merge_open = 1'b1;
        contexts[c].pairing_hold = 1'b1;
        contexts[c].active_from = k + 2;
        contexts[c].active_to = Never;
        new_op(instr, KindMerge, k + 2, k + 1 + d);
        trace($sformatf("owner merge of tag %0d granted, length %0d", t, d));
        return;
      end

      if (free_entries <= 0) return;
      free_entries--;
      if (pairings[l][t].broken) begin
        split_broken_owner(instr, n);
        return;
      end

      // Owner split: SPLIT-GO, and the split in the round after next
      send_control(l, KindSplitGo, t, pairings[l][t].epoch, 0);
      patches[p].split_at = k + 2;
      void'(patch_queue[p].pop_front());
      retired.push_back(instr.seq);
      pairings[l][t].step = PairSplitGo;
      pairings[l][t].split_round = k + 2;
      pairings[l][t].split_id = instr.id;
      instr.ctx = pairings[l][t].ctx;
      new_op(instr, KindSplit, k + 2, k + 2);
    endfunction

    // A broken owner's merge splits in the next round without SPLIT-GO, with
    // or without its split instruction, and its active rounds end with the
    // last merge round that ran
    function void split_broken_owner(instr_t instr, longint n);
      int l, t, p, c, run, merge_id;
      l   = instr.link;
      t   = instr.tag;
      p   = instr.patch_a;
      c   = pairings[l][t].ctx;
      run = int'(n - pairings[l][t].first);
      if (run > pairings[l][t].length) run = pairings[l][t].length;
      merge_id = pairings[l][t].merge_id;
      if (ops.exists(merge_id)) begin
        ops[merge_id].last_active = pairings[l][t].first + run - 1;
        ops[merge_id].rounds_to_settle = run;
      end
      pairings[l][t].length = run;
      pairings[l][t].step = PairSplit;
      pairings[l][t].split_round = n;
      pairings[l][t].split_id = instr.id;
      split_patch(p, n);
      patches[p].split_at = Never;
      contexts[c].merge_open = 1'b0;
      end_context(c, n);
      if (instr.seq >= 0) begin
        void'(patch_queue[p].pop_front());
        retired.push_back(instr.seq);
      end
      instr.ctx = c;
      new_op(instr, KindSplit, n, n);
      trace($sformatf(
            "broken owner merge of tag %0d ran %0d rounds and splits in round %0d",
            t,
            run,
            round_number(
                n
            )
            ));
    endfunction

    function void new_op(instr_t instr, int kind, longint first, longint last);
      op_t op;
      op.id = instr.id;
      op.kind = kind;
      op.ctx = instr.ctx;
      op.target = instr.target;
      op.pauli = instr.pauli;
      op.t0 = xform[instr.target];
      op.first_active = first;
      op.last_active = last;
      op.parity_round = first;
      op.grant_cycle = cycle;
      op.raw = 1'b0;
      op.unreliable = 1'b0;
      op.closed = 1'b0;
      op.close_cycle = Never;
      op.flip = 1'b0;
      op.frame_x = 1'b0;
      op.frame_z = 1'b0;
      op.final_in = 1'b0;
      op.final_cycle = Never;
      op.commit_scheduled = 1'b0;
      op.own_closed = 1'b0;
      op.crossing = instr.role != RoleLocal;
      op.rounds_to_settle = kind == KindMerge ? last - first + 1 : 1;
      op.rounds_settled = 0;
      op.remote = 1'b0;
      op.timed_out = 1'b0;
      if (timeouts.exists(op.id)) timeouts.delete(op.id);
      if (ops.exists(op.id))
        report($sformatf("ID %0d granted while it holds a commit entry", op.id));
      ops[op.id] = op;
    endfunction

    function void grant_merge(instr_t instr, longint n);
      int d;
      retired.push_back(instr.seq);
      d = patch_dist[instr.patch_a] > patch_dist[instr.patch_b] ? patch_dist[instr.patch_a] :
          patch_dist[instr.patch_b];
      for (int i = 0; i < 2; i++) begin
        int p;
        p = i == 0 ? instr.patch_a : instr.patch_b;
        patches[p].kind = KindMerge;
        patches[p].first = n;
        patches[p].last = n + d - 1;
        patches[p].merged = 1'b1;
        patches[p].merge_context = instr.ctx;
        patches[p].merge_action = instr.opcode == OpMergeZz ? ActMergeZz : ActMergeXx;
        void'(patch_queue[p].pop_front());
      end
      contexts[instr.ctx].merge_open  = 1'b1;
      contexts[instr.ctx].active_from = n;
      contexts[instr.ctx].active_to   = Never;
      new_op(instr, KindMerge, n, n + d - 1);
    endfunction

    // Put a patch in its split round
    function void split_patch(int p, longint n);
      patches[p].kind   = KindSplit;
      patches[p].first  = n;
      patches[p].last   = n;
      patches[p].merged = 1'b0;
    endfunction

    // End a context's active rounds with round n and free it two rounds later
    function void end_context(int c, longint n);
      contexts[c].active_to  = n;
      contexts[c].free_round = n + 2;
    endfunction

    function void grant_split(instr_t instr, longint n);
      retired.push_back(instr.seq);
      for (int i = 0; i < 2; i++) begin
        int p;
        p = i == 0 ? instr.patch_a : instr.patch_b;
        split_patch(p, n);
        void'(patch_queue[p].pop_front());
      end
      contexts[instr.ctx].merge_open = 1'b0;
      end_context(instr.ctx, n);
      new_op(instr, KindSplit, n, n);
    endfunction

    function void grant_measure(instr_t instr, longint n);
      int p;
      retired.push_back(instr.seq);
      p = instr.patch_a;
      patches[p].kind = KindMeasure;
      patches[p].first = n;
      patches[p].last = n;
      patches[p].basis = instr.basis;
      void'(patch_queue[p].pop_front());
      contexts[instr.ctx].active_from = n;
      contexts[instr.ctx].active_to   = n;
      contexts[instr.ctx].free_round  = n + 2;
      new_op(instr, KindMeasure, n, n);
    endfunction

    function void grant_rotate(instr_t instr, longint n);
      int p;
      retired.push_back(instr.seq);
      p = instr.patch_a;
      patches[p].kind = KindRotate;
      patches[p].first = n;
      patches[p].last = n + patch_dist[p] - 1;
      void'(patch_queue[p].pop_front());
      frame[p] = pauli_times(frame[p], XformH);
      xform[p] = xform_times(xform[p], XformH);
      trace($sformatf("rotation of patch %0d, frame now %0d under %b", p, frame[p], xform[p]));
    endfunction

    function void grant_wait(instr_t instr, longint n);
      int p;
      retired.push_back(instr.seq);
      p = instr.patch_a;
      patches[p].kind = KindWait;
      patches[p].first = n;
      patches[p].last = n + instr.count - 1;
      void'(patch_queue[p].pop_front());
    endfunction

    function int action_of(int p, longint n);
      if (!patch_enable[p]) return ActOff;
      if (patches[p].kind != KindNone && patches[p].first <= n && n <= patches[p].last) begin
        case (patches[p].kind)
          KindMerge: return patches[p].merge_action;
          KindSplit: return ActSplit;
          KindMeasure: return patches[p].basis ? ActMeasureX : ActMeasureZ;
          KindRotate: return ActRotate;
          default: return ActIdle;
        endcase
      end
      if (patches[p].merged) return patches[p].merge_action;
      return ActIdle;
    endfunction

    function void plan_round(longint n);
      round_t r;
      frame_expect_t frame_expect;
      r = empty_round();
      r.planned = 1'b1;
      for (int p = 0; p < NumPatches; p++) begin
        int action;
        action = action_of(p, n);
        r.actions[4*p+:4] = 4'(action);
        if (action != ActOff && action != ActMeasureZ && action != ActMeasureX)
          r.mask |= patch_slots[p];
      end
      for (int c = 0; c < NumContexts; c++) begin
        r.context_mask[c] = context_slots[c];
        if (contexts[c].active_from <= n && n <= contexts[c].active_to) begin
          r.active[c] = 1'b1;
          r.mask |= context_slots[c];
        end
      end
      foreach (ops[id]) if (ops[id].parity_round == n) r.parity_id[ops[id].ctx] = id;

      // Partner reports due for this round
      for (int l = 0; l < NumLinks; l++)
      for (int t = 0; t < NumLinkTags; t++) begin
        pairing_t pairing;
        report_expect_t expected;
        pairing = pairings[l][t];
        if (pairing.role != RolePartner || pairing.step < PairStarted || pairing.broken) continue;
        if (!((n >= pairing.first && n < pairing.first + pairing.length) || n == pairing.split_round))
          continue;
        expected.round = n;
        expected.epoch = pairing.epoch;
        expected.split = n == pairing.split_round;
        expected.partial = n == pairing.first || n == pairing.split_round;
        expected.ctx = pairing.ctx;
        report_expect[l][t].push_back(expected);
        r.partial[pairing.ctx] = expected.partial;
      end
      r.expected = slot_words(r.mask);
      if (rounds.exists(n)) begin
        r.lost = rounds[n].lost;
        r.skipped = rounds[n].skipped;
      end
      rounds[n] = r;
      trace($sformatf(
            "plan of round %0d: actions %08h, active %b, %0d words expected",
            round_number(
                n
            ),
            r.actions,
            r.active,
            $countones(
                r.expected
            )
            ));

      // Expected mask frame
      frame_expect.round = n;
      frame_expect.count = MaskBeats;
      frame_expect.next = 0;
      frame_expect.earliest = cycle + 1;
      frame_expect.beats[0] = {16'h0, r.actions, 16'(round_number(n))};
      for (int b = 0; b < 16; b++) frame_expect.beats[b+1] = r.mask[64*b+:64];
      frame_expect.beats[17] = '0;
      mask_expect.push_back(frame_expect);
    endfunction

    // Plan of a round for the stimulus
    function void plan_of(input longint index, output round_plan_t plan);
      plan.planned = rounds.exists(index) && rounds[index].planned;
      if (!plan.planned) begin
        plan.lost = 1'b0;
        plan.expected = '0;
        plan.mask = '0;
        plan.active = '0;
        for (int c = 0; c < NumContexts; c++) begin
          plan.parity_id[c] = -1;
          plan.partial[c] = 1'b0;
          plan.context_mask[c] = '0;
        end
        return;
      end
      plan.lost = rounds[index].lost;
      plan.expected = rounds[index].expected;
      plan.mask = rounds[index].mask;
      plan.active = rounds[index].active;
      for (int c = 0; c < NumContexts; c++) begin
        plan.parity_id[c] = rounds[index].parity_id[c];
        plan.partial[c] = rounds[index].partial[c];
        plan.context_mask[c] = rounds[index].context_mask[c];
      end
    endfunction

    //------------------------------------------------------------------------
    // Mask frames
    //------------------------------------------------------------------------

    function void observe_mask(input port_sample_t sample);
      if (sample.mask_tvalid !== 1'b1) return;
      if (mask_expect.size() == 0) begin
        report("mask_tvalid high with no frame due");
        return;
      end
      if (mask_expect[0].next == 0 && cycle < mask_expect[0].earliest)
        report($sformatf(
               "mask frame of round %0d starts before phase 1", round_number(mask_expect[0].round)
               ));
      if (sample.mask_tready !== 1'b1) return;
      begin
        int b;
        logic [63:0] expected;
        b = mask_expect[0].next;
        expected = mask_expect[0].beats[b];
        if (sample.mask_tdata !== expected)
          report($sformatf(
                 "mask frame of round %0d beat %0d is %016h, expected %016h%s",
                 round_number(
                     mask_expect[0].round
                 ),
                 b,
                 sample.mask_tdata,
                 expected,
                 b == 0 ? header_difference(
                     sample.mask_tdata, expected
                 ) : ""
                 ));
        if (sample.mask_tlast !== (b == MaskBeats - 1))
          report($sformatf(
                 "mask_tlast is %b on beat %0d of round %0d",
                 sample.mask_tlast,
                 b,
                 round_number(
                     mask_expect[0].round
                 )
                 ));
        mask_expect[0].next++;
        if (mask_expect[0].next == MaskBeats) begin
          mask_done[mask_expect[0].round] = cycle;
          mask_frames_checked++;
          void'(mask_expect.pop_front());
        end
      end
    endfunction

    function string header_difference(logic [63:0] seen, logic [63:0] expected);
      string text;
      text = "";
      if (seen[15:0] != expected[15:0])
        text = {text, $sformatf(", round %0d not %0d", seen[15:0], expected[15:0])};
      for (int p = 0; p < NumPatches; p++)
      if (seen[16+4*p+:4] != expected[16+4*p+:4])
        text = {
          text, $sformatf(", patch %0d action %0d not %0d", p, seen[16+4*p+:4], expected[16+4*p+:4])
        };
      return text;
    endfunction

    // A frame of this round or an earlier one still open at phase 1 skips the
    // next one, at every boundary until it completes
    function void check_skip();
      longint k;
      k = round_index;
      if (k < 1 || mask_expect.size() == 0 || mask_expect[0].round > k) return;
      masks_skipped++;
      count(CntMaskLate);
      raise(IrqLate);
      if (!allow_late)
        report($sformatf(
               "mask frame of round %0d still open at phase 1, so the next is skipped",
               round_number(
                   mask_expect[0].round
               )
               ));
      for (int i = 0; i < mask_expect.size(); i++)
      if (mask_expect[i].round == k + 1) begin
        mask_expect.delete(i);
        break;
      end
      if (!rounds.exists(k + 1)) rounds[k+1] = empty_round();
      rounds[k+1].skipped = 1'b1;
      mark_lost(k + 1, "its mask frame was skipped");
    endfunction

    function void check_mask_late();
      longint n;
      n = round_index + 1;
      if (mask_done.exists(n)) return;
      foreach (mask_expect[i])
      if (mask_expect[i].round == n) begin
        masks_late++;
        count(CntMaskLate);
        raise(IrqLate);
        if (!allow_late)
          report($sformatf(
                 "mask frame of round %0d not accepted by phase 47 (%0d ready cycles)",
                 round_number(
                     n
                 ),
                 rounds[n].mask_ready_cycles
                 ));
      end
    endfunction

    //------------------------------------------------------------------------
    // Readout and round close
    //------------------------------------------------------------------------

    function void take_beats(input port_sample_t sample);
      bit wrote;
      wrote = 1'b0;
      for (int lane = 0; lane < NumReadoutLanes; lane++) begin
        logic [31:0] beat;
        int tag, w;
        if (!(sample.ro_tvalid[lane] === 1'b1 && sample.ro_tready[lane] === 1'b1)) continue;
        beat = sample.ro_tdata[lane];
        tag = int'(beat[31:24]);
        w = int'(beat[21:16]);
        if (!running || round_index < 1) begin
          count(CntBeatTag);
          continue;
        end
        if (tag == (round_number(round_index - 1) & 255)) begin
          if (phase >= deadline_active) begin
            trace($sformatf("late beat %08h on lane %0d", beat, lane));
            count(CntBeatLate);
            raise(IrqLate);
          end else if (rounds[round_index-1].lost) begin
            count(CntBeatTag);
          end else if (rounds[round_index-1].written[w]) begin
            count(CntBeatDup);
          end else begin
            rounds[round_index-1].written[w] = 1'b1;
            rounds[round_index-1].data[16*w+:16] = beat[15:0];
            wrote = 1'b1;
          end
        end else if (round_index >= 2 && tag == (round_number(
                round_index - 2
            ) & 255) && phase < deadline_active) begin
          count(CntBeatLate);
          raise(IrqLate);
        end else begin
          count(CntBeatTag);
        end
      end

      // Note the cycle in which each active seam has all its words
      if (wrote)
        for (int c = 0; c < NumContexts; c++) begin
          longint m;
          m = round_index - 1;
          if (!rounds[m].active[c] || rounds[m].seam_complete[c] != Never) continue;
          if ((slot_words(rounds[m].context_mask[c]) & ~rounds[m].written) == 0)
            rounds[m].seam_complete[c] = cycle;
        end
    endfunction

    function void close_round();
      longint m;
      round_t r;
      frame_expect_t frame_expect;
      logic [NumSlots-1:0] previous;
      logic [63:0] header;
      bit overflow;
      bit not_counted;
      int waiting;
      m = round_index - 1;
      if (m < 0) return;
      if (!rounds.exists(m)) rounds[m] = empty_round();
      r = rounds[m];
      // A round that finds 8 closed rounds still waiting for the decoder has
      // every word erased and no parity-round bits
      overflow = event_expect.size() >= EventQueueDepth;

      // Count the rounds that wait outside the queue, where a frame whose last
      // beat is on the stream has left it. A round that finds 16,383 waiting
      // gets no frame, and the frames of the waiting rounds are numbered on
      // from the first of them.
      waiting = event_expect.size() - EventQueueDepth;
      if (event_expect.size() > 0 && event_expect[0].next == EventBeats - 1) waiting--;
      if (!overflow || waiting <= 0) rounds_not_counted = 0;
      not_counted = overflow && waiting >= WaitingRoundsMax;
      if (not_counted) begin
        rounds_not_counted++;
        note($sformatf(
             "round %0d finds %0d rounds waiting and gets no event frame", round_number(m), waiting
             ));
      end
      if (overflow) begin
        note($sformatf("round %0d does not fit in the queue of closed rounds", round_number(m)));
        r.erased = '1;
        for (int c = 0; c < NumContexts; c++) r.parity_id[c] = -1;
      end else r.erased = r.lost ? r.expected : (r.expected & ~r.written);
      rounds[m].erased = r.erased;
      rounds[m].timeout_cycle = cycle + link_timeout_active;
      if (r.erased != 0)
        trace($sformatf(
              "round %0d closes with erased words %016h%s",
              round_number(
                  m
              ),
              r.erased,
              r.lost ? ", lost" : ""
              ));

      // Parities, erasures and the end of active rounds
      foreach (ops[id]) begin
        if (ops[id].first_active <= m && m <= ops[id].last_active) begin
          if ((r.erased & slot_words(r.context_mask[ops[id].ctx])) != 0) ops[id].unreliable = 1'b1;
          if (m == ops[id].parity_round) ops[id].raw = ^(r.data & r.context_mask[ops[id].ctx]);
          if (m == ops[id].last_active) begin
            ops[id].own_closed = 1'b1;
            maybe_close(id);
          end
        end
      end

      // Expected event frame
      if (not_counted) return;
      previous = '0;
      if (rounds.exists(m - 1) && !rounds[m-1].lost) previous = rounds[m-1].data;
      header = '0;
      header[15:0] = 16'(round_number(m) - rounds_not_counted);
      header[16] = r.lost;
      header[17] = |r.erased;
      for (int c = 0; c < NumContexts; c++)
      if (r.parity_id[c] >= 0) begin
        header[20+c] = 1'b1;
        header[24+8*c+:8] = 8'(r.parity_id[c]);
      end
      header[63:56] = 8'(session);
      frame_expect.round = m;
      frame_expect.count = EventBeats;
      frame_expect.next = 0;
      frame_expect.earliest = cycle + 1;
      frame_expect.beats[0] = header;
      frame_expect.beats[1] = r.erased;
      for (int b = 0; b < 16; b++)
      frame_expect.beats[b+2] = r.lost || overflow ? 64'h0 :
          (r.data[64*b+:64] ^ previous[64*b+:64]);
      event_expect.push_back(frame_expect);
    endfunction

    // An owner's operation also waits for the partner's rounds
    function void maybe_close(int id);
      if (ops[id].closed || !ops[id].own_closed) return;
      if (ops[id].crossing && ops[id].rounds_settled < ops[id].rounds_to_settle) return;
      ops[id].closed = 1'b1;
      ops[id].close_cycle = cycle;
      if (ops[id].final_in && !ops[id].commit_scheduled) schedule_commit(id, cycle + 1, 1'b0);
      if (ops[id].timed_out && timeout_until < cycle + 48) timeout_until = cycle + 48;
    endfunction

    function void observe_events(input port_sample_t sample);
      if (sample.ev_tvalid !== 1'b1) return;
      if (event_expect.size() == 0) begin
        report("ev_tvalid high with no event frame due");
        return;
      end
      if (event_expect[0].next == 0 && cycle < event_expect[0].earliest)
        report(
            $sformatf(
            "event frame of round %0d starts before phase D+4", round_number(event_expect[0].round)
            ));
      if (sample.ev_tready !== 1'b1) return;
      begin
        int b;
        logic [63:0] expected;
        b = event_expect[0].next;
        expected = event_expect[0].beats[b];
        if (sample.ev_tdata !== expected)
          report($sformatf(
                 "event frame of round %0d beat %0d is %016h, expected %016h",
                 round_number(
                     event_expect[0].round
                 ),
                 b,
                 sample.ev_tdata,
                 expected
                 ));
        if (sample.ev_tlast !== (b == EventBeats - 1))
          report($sformatf(
                 "ev_tlast is %b on beat %0d of round %0d",
                 sample.ev_tlast,
                 b,
                 round_number(
                     event_expect[0].round
                 )
                 ));
        event_expect[0].next++;
        if (event_expect[0].next == EventBeats) begin
          event_done[event_expect[0].round] = cycle;
          event_frames_checked++;
          void'(event_expect.pop_front());
        end
      end
    endfunction

    //------------------------------------------------------------------------
    // Correction records and commits
    //------------------------------------------------------------------------

    function void decoder_error(string why);
      count(CntDecoderErr);
      raise(IrqDecoder);
    endfunction

    function void take_record(input port_sample_t sample);
      logic [31:0] record;
      int id;
      if (!(sample.cor_tvalid === 1'b1 && sample.cor_tready === 1'b1)) return;
      record = sample.cor_tdata;
      id = int'(record[7:0]);
      if (int'(record[23:16]) != session || !started) begin
        decoder_error("session");
        return;
      end
      if (record[8] && otab_owed[id] && cycle >= owed_from[id]) begin
        note($sformatf("final record %08h clears the owed bit of ID %0d", record, id));
        otab_owed[id] = 1'b0;
        owed_changed[id] = cycle;
      end
      if (timeouts.exists(id) && timeouts[id].first <= cycle && cycle <= timeouts[id].last) begin
        record_at_timeout(id, record);
        return;
      end
      if (!ops.exists(id) || ops[id].grant_cycle >= cycle) begin
        decoder_error("no entry");
        return;
      end
      if (ops[id].final_in) begin
        decoder_error("second final");
        return;
      end
      trace($sformatf("record %08h", record));
      if (record[12]) ops[id].unreliable = 1'b1;
      ops[id].flip ^= record[9];
      ops[id].frame_x ^= record[10];
      ops[id].frame_z ^= record[11];
      if (record[8]) begin
        final_accept_cycle = cycle;
        ops[id].final_in = 1'b1;
        ops[id].final_cycle = cycle;
        if (ops[id].closed) schedule_commit(id, cycle + 1, 1'b1);
      end
    endfunction

    function void schedule_commit(int id, longint at_cycle, bit exact);
      commit_job_t job;
      job.id = id;
      job.cycle = at_cycle;
      job.exact = exact;
      ops[id].commit_scheduled = 1'b1;
      commit_jobs.push_back(job);
    endfunction

    // Commit every operation whose final record is still missing at phase 0
    // of round q+1+T or later. The model commits them all at once, ahead of
    // the design, which has until phase 48, and compares nothing that they
    // change until then.
    function void record_timeouts(longint k);
      int due[$];
      foreach (ops[id])
      if (!ops[id].final_in && !ops[id].timed_out && !retire_open(
              id
          ) && !(retire_windows.exists(
              id
          ) && !retire_windows[id].committed) &&
              k >= ops[id].last_active + 1 + record_timeout_active)
        due.push_back(id);
      foreach (due[i]) begin
        int id;
        id = due[i];
        if (total_timeouts < 64)
          note($sformatf(
               "ID %0d times out, last active round %0d, RECORD_TIMEOUT %0d",
               id,
               round_number(
                   ops[id].last_active
               ),
               record_timeout_active
               ));
        timeouts[id] = '{
            first: cycle,
            last: cycle + 48,
            reliable_otherwise: !ops[id].unreliable,
            target: ops[id].target,
            pauli: ops[id].pauli
        };
        ops[id].timed_out = 1'b1;
        ops[id].unreliable = 1'b1;
        ops[id].final_in = 1'b1;
        ops[id].final_cycle = cycle;
        otab_owed[id] = 1'b1;
        owed_from[id] = cycle;
        count(CntRecordTimeout);
        raise(IrqDecoder);
        total_timeouts++;
        if (timeout_until < cycle + 48) timeout_until = cycle + 48;
        if (ops[id].closed) begin
          commit(id, 1'b0);
          otab_uncertain_until[id] = cycle + 52;
        end
      end
    endfunction

    function void clear_owed();
      for (int i = 0; i < NumIds; i++)
      if (otab_owed[i]) begin
        otab_owed[i] = 1'b0;
        owed_changed[i] = cycle;
      end
    endfunction

    // A record for an operation that timed out, taken before the design's
    // commit or dropped, as the design chooses
    function void record_at_timeout(int id, logic [31:0] record);
      logic [3:0] loose;
      timeout_records++;
      note($sformatf("record %08h meets the timeout of ID %0d", record, id));
      counter_above[CntDecoderErr]++;
      irq_loose[IrqDecoder] = 1'b1;
      loose = '0;
      if (record[9]) loose[2] = 1'b1;
      if (record[8] && timeouts[id].reliable_otherwise && !record[12]) begin
        loose[3] = 1'b1;
        counter_below[CntRecordTimeout]++;
      end
      if (record[10] || record[11] || (record[9] && timeouts[id].pauli != PauliI)) begin
        if (!frame_loose) note("FRAME is no longer compared");
        frame_loose = 1'b1;
      end
      otab_loose[id] |= loose;
      foreach (log_q[i]) if (log_q[i].id == id) log_q[i].loose |= loose;
      if (loose[2])
        foreach (conds[s])
        if ((conds[s].need0 && conds[s].id0 == id) || (conds[s].need1 && conds[s].id1 == id))
          note($sformatf("conditional %0d waits on ID %0d, whose outcome is free", s, id));
    endfunction

    // One commit per cycle; jobs that meet in a cycle lose their exact timing
    function void run_commit_jobs();
      int index;
      index = -1;
      foreach (commit_jobs[i]) if (index < 0 && commit_jobs[i].cycle <= cycle) index = i;
      if (index < 0) return;
      begin
        commit_job_t job;
        int others;
        job = commit_jobs[index];
        commit_jobs.delete(index);
        others = 0;
        foreach (commit_jobs[i]) if (commit_jobs[i].cycle <= cycle) others++;
        if (others > 0) begin
          job.exact = 1'b0;
          foreach (commit_jobs[i]) commit_jobs[i].exact = 1'b0;
        end
        if (job.cycle < cycle || retire_busy()) job.exact = 1'b0;
        commit(job.id, job.exact);
      end
    endfunction

    function void commit(int id, bit exact, bit retire = 1'b0);
      int burst;
      op_t op;
      bit outcome;
      logic [1:0] pauli;
      log_entry_t entry;
      op = ops[id];
      outcome = op.raw ^ op.remote ^ op.flip;
      trace($sformatf(
            "commit ID %0d outcome %0d (raw %0d, partner %0d, flip %0d) unreliable %0d%s",
            id,
            outcome,
            op.raw,
            op.remote,
            op.flip,
            op.unreliable,
            exact ? "" : ", time not exact"
            ));
      ops.delete(id);
      commits_this_cycle++;
      total_commits++;

      // Outcome table
      otab_loose[id] = '0;
      otab_in_flight[id] = 1'b0;
      otab_committed[id] = 1'b1;
      otab_outcome[id] = outcome;
      otab_unreliable[id] = op.unreliable;
      otab_changed[id] = cycle;
      commit_cycle_of[id] = cycle;
      if (!exact) otab_uncertain_until[id] = cycle + 4;

      // Log
      entry.id = id;
      entry.outcome = outcome;
      entry.unreliable = op.unreliable;
      entry.round = round_number(op.parity_round);
      entry.round_late = entry.round;
      entry.round_known = 1'b1;
      entry.retire = retire;
      entry.commit_first = cycle;
      entry.commit_last = cycle;
      entry.loose = '0;

      // A retire carries the round of its request, which falls early in its
      // window, and commits anywhere in the window
      if (retire) begin
        longint early, late;
        early = round_index_of(
            retire_windows[id].pinned ? retire_windows[id].leave : retire_windows[id].first);
        late = round_index_of(retire_windows[id].request_last);
        entry.round_known = running && early >= 0;
        entry.round = round_number(early);
        entry.round_late = round_number(late);
        entry.commit_first = retire_windows[id].first;
        entry.commit_last = retire_windows[id].last;
      end
      entry.commit_cycle = cycle;
      entry.exact = exact;
      if (log_q.size() >= LogDepth) begin
        log_overflow = 1'b1;
        raise(IrqLogOverflow);
      end else log_q.push_back(entry);
      if (!exact && !retire) log_uncertain_until = cycle + 4;

      // Frame. A retire leaves it alone, also after records with frame flips,
      // so FRAME reads stay compared around it.
      if (!retire) begin
        pauli = {op.frame_x, op.frame_z};
        if (outcome) pauli ^= op.pauli;
        // The cycle in which FRAME shows a commit is not specified, so reads
        // in the next two cycles are not compared
        apply_pauli(op.target, pauli, op.t0);
        if (frame_uncertain_until < cycle + 2) frame_uncertain_until = cycle + 2;
        if (!exact) frame_uncertain_until = cycle + 4;
      end

      // Conditionals, numbered in push order within the burst of this commit
      burst = 0;
      foreach (conds[s]) begin
        if (conds[s].decided) continue;
        if (conds[s].need0 && !conds[s].known0 && conds[s].id0 == id) begin
          conds[s].known0 = 1'b1;
          conds[s].outcome0 = outcome;
          conds[s].unreliable0 = op.unreliable;
        end
        if (conds[s].need1 && !conds[s].known1 && conds[s].id1 == id) begin
          conds[s].known1 = 1'b1;
          conds[s].outcome1 = outcome;
          conds[s].unreliable1 = op.unreliable;
        end
        try_decide(s);
        if (conds[s].decided) begin
          conds[s].decide_exact = exact;
          conds[s].retire_last  = retire ? retire_windows[id].last : -1;
          conds[s].record_cycle = op.final_cycle;
          if (!conds[s].pauli_kind && conds[s].taken) conds[s].burst_index = burst++;
        end
      end
    endfunction

    //------------------------------------------------------------------------
    // Issue port
    //------------------------------------------------------------------------

    function void observe_issue(input port_sample_t sample);
      logic [31:0] beat;
      int found;
      if (sample.iss_tvalid !== 1'b1) begin
        if (issue_valid_seen) report("iss_tvalid dropped before its beat was taken");
        issue_valid_seen = 1'b0;
        issue_idle_cycle = cycle;
        return;
      end
      if (!issue_valid_seen) begin
        issue_valid_seen  = 1'b1;
        issue_valid_since = cycle;
        issue_first_data  = sample.iss_tdata;
      end else if (sample.iss_tdata !== issue_first_data)
        report($sformatf(
               "iss_tdata changed from %08h to %08h before the beat was taken",
               issue_first_data,
               sample.iss_tdata
               ));
      if (sample.iss_tready !== 1'b1) return;
      issue_valid_seen = 1'b0;
      beat = sample.iss_tdata;
      issues_seen++;

      // Match the oldest waiting conditional with this tag
      found = -1;
      foreach (conds[s])
      if (found < 0 && !conds[s].pauli_kind && !conds[s].issued && conds[s].tag == int'(beat[15:8])
            && conds[s].decided && conds[s].taken && conds[s].armed)
        found = s;
      if (found < 0) begin
        report($sformatf("issue beat %08h matches no armed, decided and taken conditional", beat));
        return;
      end
      begin
        cond_t c;
        logic [31:0] expected;
        c = conds[found];
        expected = '0;
        expected[2:0] = 3'(c.patch);
        expected[7:4] = 4'(c.gate);
        expected[15:8] = 8'(c.tag);
        expected[16] = (c.need0 && c.unreliable0) || (c.need1 && c.unreliable1);
        if (beat !== expected) report($sformatf("issue beat %08h, expected %08h", beat, expected));
        check_issue_timing(found, issue_valid_since);

        trace($sformatf("issue %08h", beat));
        conds[found].issued = 1'b1;
        conds[found].issue_cycle = cycle;
        conds[found].done = 1'b1;
        patches[c.patch].release_cycle = cycle + 1;
        if (c.gate == GateS || c.gate == GateSdg) begin
          frame[c.patch] = pauli_times(frame[c.patch], XformS);
          xform[c.patch] = xform_times(xform[c.patch], XformS);
        end
      end
    endfunction

    // First cycle in which a conditional's beat can be valid: the cycle after
    // edge 2, where edge 1 is the commit that decides it or the edge that
    // ends its first armed cycle. The specification names the cycle in which
    // a conditional is armed, not an edge, so arming is taken to count as
    // edge 1 like the commit, because the final record of a commit is
    // accepted one edge earlier.
    function longint issue_due(int s);
      return (conds[s].decide_cycle > conds[s].arm_cycle ? conds[s].decide_cycle :
          conds[s].arm_cycle) + 2;
    endfunction

    // Cycles by which a late arming may move the beat
    function int issue_slack(int s);
      return conds[s].arm_cycle >= conds[s].decide_cycle ? conds[s].arm_slack : 0;
    endfunction

    function bit issue_waiting(int s);
      return !conds[s].pauli_kind && !conds[s].issued && conds[s].decided && conds[s].taken
          && conds[s].armed;
    endfunction

    // The beat must be valid in its due cycle, or in the first cycle after
    // it in which the port is free of older beats, and never ahead of an older
    // conditional that is due
    function void check_issue_timing(int found, longint valid_from);
      cond_t c;
      longint due, edge0, target_edge0;
      int edges;
      c   = conds[found];
      due = issue_due(found);
      if (!c.decide_exact) inexact_issues++;
      else if (valid_from < due)
        report($sformatf(
               "issue of tag %0d valid in cycle %0d, before cycle %0d (armed %0d, decided %0d)",
               c.tag,
               valid_from,
               due,
               c.arm_cycle,
               c.decide_cycle
               ));
      else if (issue_idle_cycle >= due + issue_slack(found))
        report($sformatf(
               "issue of tag %0d valid in cycle %0d, expected in cycle %0d (armed %0d, decided %0d), the port was idle in cycle %0d",
               c.tag,
               valid_from,
               due,
               c.arm_cycle,
               c.decide_cycle,
               issue_idle_cycle
               ));
      foreach (conds[s])
      if (s < found && issue_waiting(
              s
          ) && conds[s].decide_exact && issue_due(
              s
          ) + issue_slack(
              s
          ) <= valid_from)
        report($sformatf(
               "issue of tag %0d (push %0d, valid from %0d) went ahead of the older tag %0d (push %0d, due in cycle %0d)",
               c.tag,
               found,
               valid_from,
               conds[s].tag,
               s,
               issue_due(
                   s
               )
               ));

      // A retire commits by the end of its window, so a conditional that it
      // decides is due by the cycle after edge 2 from there
      if (!c.decide_exact && c.retire_last >= 0) begin
        longint latest;
        latest = (c.retire_last > c.arm_cycle ? c.retire_last : c.arm_cycle) + 2;
        if (issue_idle_cycle >= latest + issue_slack(found))
          report($sformatf(
                 "issue of tag %0d valid in cycle %0d, due by cycle %0d because the retire that decides it commits by cycle %0d, the port was idle in cycle %0d",
                 c.tag,
                 valid_from,
                 latest,
                 c.retire_last,
                 issue_idle_cycle
                 ));
      end

      // Edges from the final record or from arming, whichever is later
      if (!c.decide_exact) return;
      edge0 = due - 3;
      edges = int'(valid_from - edge0 - 1);
      if (c.decide_cycle > c.arm_cycle) begin
        commit_latency_samples++;
        if (edges > worst_commit_latency) worst_commit_latency = edges;
      end else begin
        arm_latency_samples++;
        if (edges > worst_arm_latency) worst_arm_latency = edges;
      end
      target_edge0 = c.record_cycle > c.arm_cycle - 1 ? c.record_cycle : c.arm_cycle - 1;
      target_latency.push_back(int'(valid_from - target_edge0 - 1));
      target_burst.push_back(c.burst_index);
    endfunction

    //------------------------------------------------------------------------
    // Sync pulse and interrupt line
    //------------------------------------------------------------------------

    function void take_round_sync(input port_sample_t sample);
      if (sample.round_sync !== 1'b1) return;
      if (running) begin
        if (phase != 63) begin
          count(CntSyncErr);
          raise(IrqSync);
        end
      end else if (armed_sync && cycle != armed_cycle) start_cadence(cycle + 1);
    endfunction

    function void check_irq(input port_sample_t sample);
      bit expected;
      if (cycle - irq_changed <= 4 || timeout_settling()) return;
      if ((irq_loose & irq_enable) != 0) return;
      expected = |(irq_status & irq_enable);
      if (sample.irq !== expected)
        report($sformatf(
               "irq is %b, expected %b (status %b, enable %b)",
               sample.irq,
               expected,
               irq_status,
               irq_enable
               ));
    endfunction

    //------------------------------------------------------------------------
    // End of test
    //------------------------------------------------------------------------

    // Work still owed by the block
    function int operations_open();
      return ops.size();
    endfunction

    function int conditionals_open();
      int n;
      n = 0;
      foreach (conds[s]) if (!conds[s].done) n++;
      return n;
    endfunction

    function void report_summary();
      $display(
          "%s: %0d mask frames and %0d event frames checked, %0d commits, %0d issues, %0d late, %0d skipped, %0d lost, %0d notes, %0d mismatches",
          name, mask_frames_checked, event_frames_checked, total_commits, issues_seen, masks_late,
          masks_skipped, rounds_lost, notes, errors);
      if (commit_latency_samples > 0)
        $display(
            "%s: issue valid at most %0d edges after the deciding final record over %0d issues",
            name,
            worst_commit_latency,
            commit_latency_samples
        );
      if (arm_latency_samples > 0)
        $display(
            "%s: issue valid at most %0d edges after arming over %0d issues",
            name,
            worst_arm_latency,
            arm_latency_samples
        );
      if (total_timeouts > 0 || timeout_records > 0)
        $display(
            "%s: %0d operations timed out, %0d records met a timeout and were compared both ways",
            name,
            total_timeouts,
            timeout_records
        );
      if (inexact_issues > 0)
        $display(
            "%s: %0d issues were decided by commits that met in one cycle, so their timing was not compared",
            name,
            inexact_issues
        );
      $display(
          "%s: link beats sent east %0d and west %0d, %0d control beats and %0d reports checked",
          name, link_beats_seen[LinkEast], link_beats_seen[LinkWest], controls_checked,
          reports_checked);
      if (link_cycles_shared > 0)
        $display("%s: %0d cycles counted more than one link cause event", name, link_cycles_shared);
      if (report_latency_samples > 0)
        $display(
            "%s: partial reports decoded by the owner at most %0d edges after the last seam beat, over %0d reports",
            name,
            worst_report_latency,
            report_latency_samples
        );
    endfunction

  endclass

endpackage
