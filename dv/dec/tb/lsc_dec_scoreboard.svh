// Output scoreboard

// Predicted beats in order, and the beats taken but not yet compared
logic [31:0] expected_records[$];
logic [31:0] expected_frames[$];
logic [31:0] taken_records[$];
longint taken_record_cycles[$];
logic [31:0] taken_frames[$];
longint taken_frame_cycles[$];

// Every beat taken since the start of the test
logic [31:0] record_log[$];
longint record_log_cycle[$];
logic [31:0] frame_log[$];
longint frame_log_cycle[$];

int records_compared;
int frames_compared;
int record_mismatches;
int frame_mismatches;
int records_dropped_by_reset;
int frames_dropped_by_reset;

// Target figures measured by the test, printed at the end
string target_lines[$];

function automatic string record_text(logic [31:0] record);
  return $sformatf(
      "op %0d session %0d flip %0d not decoded %0d (raw %08h)",
      record[7:0],
      record[23:16],
      record[RecFlipBit],
      record[RecNotDecodedBit],
      record
  );
endfunction

function automatic string frame_text(logic [31:0] beat);
  return $sformatf("round %0d flips %04h (raw %08h)", beat[15:0], beat[31:16], beat);
endfunction

// Compare what has been both taken and predicted
task automatic scoreboard_compare();
  while (taken_records.size() > 0 && expected_records.size() > 0) begin
    logic [31:0] seen;
    logic [31:0] wanted;
    longint when;
    seen   = taken_records.pop_front();
    when   = taken_record_cycles.pop_front();
    wanted = expected_records.pop_front();
    records_compared++;
    if (seen !== wanted) begin
      record_mismatches++;
      fail($sformatf(
           "record %0d: seen %s, expected %s",
           records_compared,
           record_text(
               seen
           ),
           record_text(
               wanted
           )
           ));
    end
  end
  while (taken_frames.size() > 0 && expected_frames.size() > 0) begin
    logic [31:0] seen;
    logic [31:0] wanted;
    seen = taken_frames.pop_front();
    void'(taken_frame_cycles.pop_front());
    wanted = expected_frames.pop_front();
    frames_compared++;
    if (seen !== wanted) begin
      frame_mismatches++;
      fail($sformatf(
           "frame beat %0d: seen %s, expected %s",
           frames_compared,
           frame_text(
               seen
           ),
           frame_text(
               wanted
           )
           ));
    end
  end
endtask

// Move taken beats over from the sinks, half a cycle after they were taken
always @(negedge clk) begin
  logic [31:0] data;
  longint when;
  while (rec_sink.pop(
      data, when
  )) begin
    record_log.push_back(data);
    record_log_cycle.push_back(when);
    taken_records.push_back(data);
    taken_record_cycles.push_back(when);
  end
  while (frm_sink.pop(
      data, when
  )) begin
    frame_log.push_back(data);
    frame_log_cycle.push_back(when);
    taken_frames.push_back(data);
    taken_frame_cycles.push_back(when);
  end
  scoreboard_compare();
end

// A reset drops every prediction that the decoder had not sent
task automatic scoreboard_reset();
  scoreboard_compare();
  if (taken_records.size() > 0 || taken_frames.size() > 0)
    fail($sformatf(
         "%0d records and %0d frame beats were sent that the model did not predict",
         taken_records.size(),
         taken_frames.size()
         ));
  records_dropped_by_reset += expected_records.size();
  frames_dropped_by_reset += expected_frames.size();
  expected_records.delete();
  expected_frames.delete();
  taken_records.delete();
  taken_record_cycles.delete();
  taken_frames.delete();
  taken_frame_cycles.delete();
endtask

// Wait until every predicted beat has been taken, for as long as the decoder
// keeps sending: limit_cycles without a new beat ends the wait
task automatic drain_outputs(input int limit_cycles = 600000);
  int waited;
  int idle;
  longint taken_before;
  waited = 0;
  idle = 0;
  taken_before = rec_sink.taken + frm_sink.taken;
  while ((expected_records.size() > taken_records.size()
          || expected_frames.size() > taken_frames.size()) && idle < limit_cycles) begin
    @(posedge clk);
    waited++;
    if (rec_sink.taken + frm_sink.taken != taken_before) begin
      taken_before = rec_sink.taken + frm_sink.taken;
      idle = 0;
    end else idle++;
  end
  repeat (4) @(posedge clk);
  scoreboard_compare();
  if (expected_records.size() > 0 || expected_frames.size() > 0) begin
    logic [31:0] status;
    fail($sformatf(
         "after %0d cycles, the last %0d without a beat, %0d records and %0d frame beats predicted are still missing",
         waited,
         idle,
         expected_records.size(),
         expected_frames.size()
         ));
    reg_read(AddrStatus, status);
    note($sformatf(
         "STATUS %08h: %0d layers stored, window running %b, flush pending %b",
         status,
         status[6:0],
         status[8],
         status[9]
         ));
  end
endtask

task automatic scoreboard_final();
  scoreboard_compare();
  if (taken_records.size() > 0)
    fail($sformatf(
         "%0d records were sent beyond the %0d predicted, first %s",
         taken_records.size(),
         records_compared,
         record_text(
             taken_records[0]
         )
         ));
  if (taken_frames.size() > 0)
    fail($sformatf(
         "%0d frame beats were sent beyond the %0d predicted, first %s",
         taken_frames.size(),
         frames_compared,
         frame_text(
             taken_frames[0]
         )
         ));
  if (expected_records.size() > 0)
    fail($sformatf(
         "%0d predicted records were never sent, first %s",
         expected_records.size(),
         record_text(
             expected_records[0]
         )
         ));
  if (expected_frames.size() > 0)
    fail($sformatf(
         "%0d predicted frame beats were never sent, first %s",
         expected_frames.size(),
         frame_text(
             expected_frames[0]
         )
         ));
  $display("%s: %0d records and %0d frame beats compared, %0d and %0d mismatched", test_name,
           records_compared, frames_compared, record_mismatches, frame_mismatches);
  if (records_dropped_by_reset > 0 || frames_dropped_by_reset > 0)
    $display(
        "%s: %0d records and %0d frame beats predicted were dropped by a reset",
        test_name,
        records_dropped_by_reset,
        frames_dropped_by_reset
    );
endtask

task automatic report_targets();
  foreach (target_lines[index]) $display("%s", target_lines[index]);
endtask

// Reference model, fed from the ports
lsc_dec_model model;

task automatic pull_predictions();
  record_t record;
  frame_beat_t beat;
  while (model.next_record(record)) expected_records.push_back(record);
  while (model.next_frame(beat)) expected_frames.push_back(beat);
endtask

// Mask frames as the monitor delimits them. The model itself drops the beats
// up to the first mask_last after a reset.
beat_t mask_beats[$];
int mask_frames_seen;

// Event frames as the event input delimits them
beat_t event_beats[$];
int event_frames_seen;
bit flush_deferred;
longint event_header_cycle[$];
round_t event_header_round[$];

// Cycle at which the swap check of the latest request ends
longint swap_check_end;

// Register shadows for the model
logic [31:0] shadow_ctrl;
logic [31:0] shadow_graph_addr;
logic [31:0] shadow_graph_data0;
logic [31:0] shadow_graph_data1;
logic [31:0] shadow_op_addr;
logic [31:0] shadow_graph_data2;
logic [31:0] shadow_graph_swap;
logic [31:0] shadow_op_data;
logic [31:0] shadow_irq_enable;
int model_disagreements;

function automatic logic [31:0] strobe_merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
  logic [31:0] merged;
  merged = old;
  for (int lane = 0; lane < 4; lane++) if (strb[lane]) merged[8*lane+:8] = data[8*lane+:8];
  return merged;
endfunction

task automatic model_reset();
  model.reset();
  scoreboard_reset();
  mask_beats.delete();
  event_beats.delete();
  flush_deferred = 1'b0;
  swap_check_end = -1;
  shadow_ctrl = 32'h0000_0404;
  shadow_graph_addr = 0;
  shadow_graph_data0 = 0;
  shadow_graph_data1 = 0;
  shadow_op_addr = 0;
  shadow_graph_data2 = 0;
  shadow_graph_swap = 0;
  shadow_op_data = 0;
  shadow_irq_enable = 0;
endtask

// Writes that the model needs, in the order that they complete
task automatic model_apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, bit err);
  logic [31:0] merged;
  case (addr)
    AddrCtrl: begin
      bit refused;
      merged  = strobe_merge(shadow_ctrl, data, strb);
      refused = model.ctrl_write(32'(merged[4:0]), 32'(merged[12:8]));
      if (refused != err) begin
        model_disagreements++;
        fail($sformatf("CTRL write %08h: pslverr %0d, the model expected %0d", merged, err, refused
             ));
      end
      if (!err) begin
        shadow_ctrl = merged & 32'h0000_1F1F;
        if (merged[16]) begin
          if (event_beats.size() > 0) flush_deferred = 1'b1;
          else begin
            model.flush();
            pull_predictions();
          end
        end
      end
    end
    AddrIrqStatus: if (!err) model.clear_causes(cause_vec_t'(strobe_merge(0, data, strb)));
    AddrIrqEnable: if (!err) shadow_irq_enable = strobe_merge(shadow_irq_enable, data, strb);
    AddrGraphAddr: if (!err) shadow_graph_addr = strobe_merge(shadow_graph_addr, data, strb);
    AddrGraphData0: if (!err) shadow_graph_data0 = strobe_merge(shadow_graph_data0, data, strb);
    AddrGraphData1: if (!err) shadow_graph_data1 = strobe_merge(shadow_graph_data1, data, strb);
    AddrGraphData2: begin
      bit refused;
      graph_entry_t entry;
      merged = strobe_merge(shadow_graph_data2, data, strb);
      if (!err) shadow_graph_data2 = merged;
      entry   = graph_entry(shadow_graph_data0, shadow_graph_data1, merged);
      refused = model.graph_write(shadow_graph_addr[10], shadow_graph_addr[9:0], entry);
      if (refused != err) begin
        model_disagreements++;
        fail($sformatf(
             "GRAPH_DATA2 write to bank %0d slot %0d: pslverr %0d, the model expected %0d",
             shadow_graph_addr[10],
             shadow_graph_addr[9:0],
             err,
             refused
             ));
      end
      if (!err) shadow_graph_addr[9:0] = shadow_graph_addr[9:0] + 10'd1;
    end
    AddrGraphSwap: begin
      merged = strobe_merge(shadow_graph_swap, data, strb);
      if (!err) shadow_graph_swap = merged & 32'h0001_FFFF;
      if (!err) begin
        model.graph_swap(merged[16], merged[15:0], 1'b1);
        swap_check_end = cycle + SwapCheckCycles;
      end
    end
    AddrOpAddr: if (!err) shadow_op_addr = strobe_merge(shadow_op_addr, data, strb) & 32'hFF;
    AddrOpData: begin
      merged = strobe_merge(shadow_op_data, data, strb);
      if (!err) shadow_op_data = merged & 32'h0000_011F;
      if (!err) begin
        model.op_write(shadow_op_addr[7:0], merged[4:0], merged[8]);
        shadow_op_addr = (shadow_op_addr + 1) & 32'hFF;
      end
    end
    default: ;
  endcase
endtask

// Feed the model from the stream ports
always @(posedge clk) begin
`ifdef LSC_DEC_TRACE
  // Print the design's windows and correction edges beside the model's. It
  // reaches into the design's unit interfaces, so it is for debugging only,
  // and it sits in this block so that the random draws stay the same.
  if (rst_n === 1'b1) begin
    if (dut.win.start === 1'b1)
      note($sformatf(
           "design: window base %0d, %0d layers, %0d committed",
           dut.win.base,
           dut.win.layers,
           dut.win.commit_layers
           ));
    if (dut.corr.valid === 1'b1 && dut.corr.ready === 1'b1)
      note($sformatf(
           "design:   correction layer %0d seam %0d/%0d seam %0d/%0d label %0d/%0d carry %0d/%0d",
           dut.corr.layer,
           dut.corr.seam_a_valid,
           dut.corr.seam_a,
           dut.corr.seam_b_valid,
           dut.corr.seam_b,
           dut.corr.label.present,
           dut.corr.label.obs,
           dut.corr.carry_valid,
           dut.corr.carry_slot
           ));
    if (dut.win.done === 1'b1)
      note($sformatf("design: window done, overflow %b", dut.win.overflow));
  end
`endif
  if (rst_n === 1'b1 && model != null) begin
    bit mask_done;
    bit event_done;
    mask_frame_t frame;
    mask_done  = 1'b0;
    event_done = 1'b0;
    if (mask_valid === 1'b1) begin
      mask_beats.push_back(mask_data);
      if (mask_last === 1'b1) begin
        frame.round = mask_beats[0][15:0];
        frame.mask  = '0;
        for (int word = 0; word < NumWords && word + 1 < mask_beats.size(); word++)
        frame.mask[WordBits*word+:WordBits] = mask_beats[word+1];
        frame.beats = mask_beats.size();
        mask_done   = 1'b1;
        mask_frames_seen++;
        mask_beats.delete();
      end
    end
    if (swap_check_end >= 0 && cycle >= swap_check_end) begin
      model.swap_check_ended();
      swap_check_end = -1;
    end

    // The input may hold off a header only, never a beat inside a frame
    if (event_beats.size() > 0 && rst_n_last === 1'b1 && ev_tready !== 1'b1)
      fail($sformatf("ev_tready is low after beat %0d of an event frame", event_beats.size()));
    if (ev_tvalid === 1'b1 && ev_tready === 1'b1) begin
      if (event_beats.size() == 0) begin
        event_header_cycle.push_back(cycle);
        event_header_round.push_back(ev_tdata[15:0]);
      end
      event_beats.push_back(ev_tdata);
      event_done = ev_tlast === 1'b1 || event_beats.size() == EventFrameBeats;
    end

    // A mask frame that ends in the cycle of an event frame's last beat is
    // kept against the frames kept before that cycle, and the event frame
    // neither pairs nor releases it. So a mask frame that finds 4 kept goes
    // to the model first, to be dropped, and any other goes after the event
    // frame.
    if (mask_done && (!event_done || model.kept_masks.size() >= MaskKeep)) begin
      model.mask_frame(frame);
      mask_done = 1'b0;
    end
    if (event_done) begin
      model.event_frame(event_frame_decode(event_beats, ev_tlast === 1'b1));
      event_frames_seen++;
      event_beats.delete();
      if (flush_deferred) begin
        model.flush();
        flush_deferred = 1'b0;
      end
    end
    if (mask_done) model.mask_frame(frame);
    if (mask_valid === 1'b1 || event_done) pull_predictions();
  end
end

// Compare the counters and causes with the model
// Mid-run, only the counters of the input side are compared, because the
// decoder may still be working on windows that the model has finished
task automatic check_counters(bit inputs_only = 0);
  logic [31:0] data;
  for (int index = 0; index < NumCounters; index++) begin
    if (inputs_only && index inside {CntWindows, CntOverflow, CntNoSeam}) continue;
    reg_read(AddrCounterBase + 12'(4 * index), data);
    if (data !== model.counters[index])
      fail($sformatf(
           "%s reads %0d, the model counts %0d", counter_name(index), data, model.counters[index]));
  end
  if (inputs_only) return;
  reg_read(AddrIrqStatus, data);
  if (data[NumCauses-1:0] !== model.causes)
    fail($sformatf("IRQ_STATUS reads %02h, the model has %02h", data, model.causes));
  @(negedge clk);
  if (irq !== |(model.causes & shadow_irq_enable[NumCauses-1:0]))
    fail($sformatf(
         "irq is %b with causes %02h and IRQ_ENABLE %02h",
         irq,
         model.causes,
         shadow_irq_enable[NumCauses-1:0]
         ));
endtask
