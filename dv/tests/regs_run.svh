// Cadence tracking and traffic helpers

// Cadence of each instance in testbench cycles
longint regs_phase0_cycle[2];
int regs_first_round[2];
int regs_session[2];
int regs_deadline[2];

// Round index (rounds since the first) and phase of a cycle
function automatic longint regs_round_index(int inst, longint at_cycle);
  return (at_cycle - regs_phase0_cycle[inst]) / RoundCycles;
endfunction

function automatic int regs_phase(int inst, longint at_cycle);
  return int'((at_cycle - regs_phase0_cycle[inst]) % RoundCycles);
endfunction

function automatic int regs_round_number(int inst, longint index);
  return int'((longint'(regs_first_round[inst]) + index) % 65536);
endfunction

function automatic longint regs_index_of_round(int inst, int round_number);
  return longint'((round_number - regs_first_round[inst]) & 16'hFFFF);
endfunction

// Cycle of a phase of a round given by its index
function automatic longint regs_cycle_at(int inst, longint index, int phase);
  return regs_phase0_cycle[inst] + RoundCycles * index + phase;
endfunction

// Wait until the testbench is inside a cycle, at its falling edge
task automatic regs_wait_until(longint at_cycle);
  while (cycle < at_cycle) @(negedge clk);
endtask

task automatic regs_wait_phase(int inst, longint index, int phase);
  regs_wait_until(regs_cycle_at(inst, index, phase));
endtask

// Round index of the current cycle
function automatic longint regs_now_index(int inst);
  return regs_round_index(inst, cycle);
endfunction

// Configure and start the cadence on the timebase pulse
task automatic regs_start(int inst, int first_round, int session, int deadline);
  longint seen;
  regs_set(inst, RegAddrDeadline, 32'(deadline));
  regs_set(inst, RegAddrStartRound, 32'(first_round));
  regs_set(inst, RegAddrCtrl, {16'b0, 8'(session), 8'b0000_0010});

  // Arm well away from the pulse, so that the next pulse starts the cadence
  while (timebase.phase < 8 || timebase.phase > 40) @(negedge clk);
  regs_set(inst, RegAddrCtrl, {16'b0, 8'(session), 8'b0000_0011});
  do begin
    @(posedge clk);
    seen = cycle;
  end while (round_sync !== 1'b1);
  regs_phase0_cycle[inst] = seen + 1;
  regs_first_round[inst] = first_round;
  regs_session[inst] = session;
  regs_deadline[inst] = deadline;
  regs_note($sformatf(
            "instance %s runs from round %0d at cycle %0d, session 0x%02h, deadline %0d",
            regs_inst_name(
                inst
            ),
            first_round,
            regs_phase0_cycle[inst],
            session,
            deadline
            ));
endtask

// Enable patches with their slot ranges and distances
task automatic regs_patch(int inst, int patch, int base, int count, int distance, bit enable);
  regs_set(inst, RegAddrPatchRange + 12'(8 * patch), {5'b0, 11'(count), 6'b0, 10'(base)});
  regs_set(inst, RegAddrPatchCfg + 12'(8 * patch), {23'b0, enable, 4'b0, 4'(distance)});
endtask

// Write one shadow map entry, keeping the rest of its word
task automatic regs_map_entry(int inst, int slot, int context_index, bit valid);
  bit [31:0] word;
  bit [11:0] addr = RegAddrMap + 12'(4 * (slot / 8));
  regs_get(inst, addr, word);
  word[4*(slot%8)+:4] = {1'b0, valid, 2'(context_index)};
  regs_set(inst, addr, word);
endtask

// Request a map swap with the cadence stopped and wait for it
task automatic regs_swap_stopped(int inst);
  regs_set(inst, RegAddrMapCtrl, 32'h1);
  wait_cycles(10);
  regs_expect(inst, RegAddrMapCtrl, 32'h0, 32'h1, "map swap with the cadence stopped");
endtask

// Push and expect acceptance
task automatic regs_push(int inst, logic [63:0] instr, string what);
  bit err;
  push_raw(inst, instr, err);
  if (err) regs_fail($sformatf("push of %s (0x%016h) was refused", what, instr));
endtask

// Send one correction record and return the cycle that accepted it
task automatic regs_send_record(int inst, logic [31:0] record, output longint accepted);
  int earlier;
  if (inst == 0) begin
    earlier = dec_a.records_sent.size();
    dec_a.send_record(record);
    do @(posedge clk); while (dec_a.records_sent.size() <= earlier);
    accepted = dec_a.record_cycle[earlier];
  end else begin
    earlier = dec_b.records_sent.size();
    dec_b.send_record(record);
    do @(posedge clk); while (dec_b.records_sent.size() <= earlier);
    accepted = dec_b.record_cycle[earlier];
  end
endtask

// Event frame header of a round, if the frame has arrived
function automatic bit regs_event_header(int inst, int round_number, output logic [63:0] header);
  int frames = inst == 0 ? dec_a.event_frames.size() : dec_b.event_frames.size();
  for (int index = frames - 1; index >= 0; index--) begin
    logic [63:0] beat = inst == 0 ? dec_a.event_frames[index][0] : dec_b.event_frames[index][0];
    if (beat[15:0] == 16'(round_number)) begin
      header = beat;
      return 1;
    end
  end
  header = '0;
  return 0;
endfunction

// Mask frame of a round, if it has arrived
function automatic bit regs_mask_frame(int inst, int round_number, output logic [63:0] beats[17]);
  int frames = inst == 0 ? seq_a.mask_frames.size() : seq_b.mask_frames.size();
  for (int index = frames - 1; index >= 0; index--) begin
    logic [63:0] beat = inst == 0 ? seq_a.mask_frames[index][0] : seq_b.mask_frames[index][0];
    if (beat[15:0] == 16'(round_number)) begin
      for (int k = 0; k < MaskBeats; k++)
      beats[k] = inst == 0 ? seq_a.mask_frames[index][k] : seq_b.mask_frames[index][k];
      return 1;
    end
  end
  foreach (beats[k]) beats[k] = '0;
  return 0;
endfunction

// Background traffic: readout for every expected word and a final record for
// every operation whose parity round an event frame announces
bit regs_traffic_on[2];
int regs_traffic_erase_percent[2];
int regs_traffic_flip_percent[2];
bit regs_traffic_records_on[2] = '{1'b1, 1'b1};
int regs_traffic_drop_round[2] = '{-1, -1};
int regs_traffic_drop_word[2];

// Answer each mask frame with the readout of its round
task automatic regs_traffic_readout(int inst);
  int next_frame;
  next_frame = 0;
  forever begin
    logic [63:0] beats[17];
    logic [63:0] words;
    logic [15:0] results[NumWords];
    longint index;
    int frames;
    @(negedge clk);
    frames = inst == 0 ? seq_a.mask_frames.size() : seq_b.mask_frames.size();
    if (!regs_traffic_on[inst]) begin
      next_frame = frames;
      continue;
    end
    if (next_frame >= frames) continue;
    for (int k = 0; k < MaskBeats; k++)
    beats[k] = inst == 0 ? seq_a.mask_frames[next_frame][k] : seq_b.mask_frames[next_frame][k];
    next_frame++;
    words = '0;
    for (int k = 1; k < MaskBeats; k++)
    for (int quarter = 0; quarter < 4; quarter++)
    if (|beats[k][16*quarter+:16] && $urandom_range(99, 0) >= regs_traffic_erase_percent[inst])
      words[4*(k-1)+quarter] = 1'b1;
    if (int'(beats[0][15:0]) == regs_traffic_drop_round[inst])
      words[regs_traffic_drop_word[inst]] = 1'b0;
    foreach (results[w]) results[w] = 16'($urandom);
    index = regs_index_of_round(inst, int'(beats[0][15:0]));
    regs_wait_phase(inst, index + 1, 1);
    if (!regs_traffic_on[inst]) continue;
    if (inst == 0) lanes_a.send_words(int'(beats[0][7:0]), words, results);
    else lanes_b.send_words(int'(beats[0][7:0]), words, results);
  end
endtask

// Answer each event frame with the final records of its operations
task automatic regs_traffic_records(int inst);
  int next_frame;
  next_frame = 0;
  forever begin
    logic [63:0] header;
    int frames;
    @(negedge clk);
    frames = inst == 0 ? dec_a.event_frames.size() : dec_b.event_frames.size();
    if (!regs_traffic_on[inst] || !regs_traffic_records_on[inst]) begin
      next_frame = frames;
      continue;
    end
    if (next_frame >= frames) continue;
    header = inst == 0 ? dec_a.event_frames[next_frame][0] : dec_b.event_frames[next_frame][0];
    next_frame++;
    for (int c = 0; c < NumContexts; c++) begin
      if (header[20+c]) begin
        bit flip;
        logic [31:0] record;
        flip   = $urandom_range(99, 0) < regs_traffic_flip_percent[inst];
        record = correction(int'(header[24+8*c+:8]), 1'b1, flip, 1'b0, 1'b0, int'(header[63:56]));
        if (inst == 0) dec_a.send_record(record);
        else dec_b.send_record(record);
      end
    end
  end
endtask

// Sample the ports that must be quiet in reset
function automatic string regs_quiet_violations(int inst);
  string seen = "";
  if (ro_tready[inst] !== '0) seen = {seen, $sformatf(" ro_tready=%b", ro_tready[inst])};
  if (cor_tready[inst] !== 1'b0) seen = {seen, " cor_tready"};
  if (pready[inst] !== 1'b0) seen = {seen, " pready"};
  if (pslverr[inst] !== 1'b0) seen = {seen, " pslverr"};
  if (irq[inst] !== 1'b0) seen = {seen, " irq"};
  if (mask_tvalid[inst] !== 1'b0) seen = {seen, " mask_tvalid"};
  if (iss_tvalid[inst] !== 1'b0) seen = {seen, " iss_tvalid"};
  if (ev_tvalid[inst] !== 1'b0) seen = {seen, " ev_tvalid"};
  if (east_tx_valid[inst] !== 1'b0) seen = {seen, " east_tx_valid"};
  if (west_tx_valid[inst] !== 1'b0) seen = {seen, " west_tx_valid"};
  return seen;
endfunction

// Run a register access beside a correction record, with the record taken
// offset cycles after the access phase, and return both cycles
task automatic regs_access_beside_record(int inst, bit write, bit [11:0] addr, bit [31:0] wdata,
                                         logic [31:0] record, int offset, output logic [31:0] rdata,
                                         output bit err, output longint access_cycle,
                                         output longint record_cycle);
  longint start = cycle + 4;
  fork
    begin
      regs_wait_until(start);
      regs_bus(inst, write, addr, wdata, 4'hF, rdata, err);
    end
    begin
      // The bus model sets up in the next cycle and ends the access one later
      regs_wait_until(start + 1 + offset);
      @(posedge clk);
      regs_send_record(inst, record, record_cycle);
    end
  join
  access_cycle = regs_bus_cycle[inst];
endtask
