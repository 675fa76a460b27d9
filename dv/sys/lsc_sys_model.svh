// Decoder reference model beside the system

lsc_dec_model dec_model;

// Beats as the decoder's ports take them
beat_t model_mask_beats[$];
beat_t model_event_beats[$];
bit flush_deferred;

// Register shadows of the decoder
logic [31:0] shadow_graph_addr;
logic [31:0] shadow_graph_data0;
logic [31:0] shadow_graph_data1;
logic [7:0] shadow_op_addr;

// Predicted and taken beats, compared in order
logic [31:0] predicted_records[$];
logic [31:0] predicted_frames[$];
logic [31:0] sent_records[$];
logic [31:0] sent_frames[$];
int model_records_compared;
int model_frames_compared;
int model_mismatches;

task automatic model_init();
  dec_model = new();
  shadow_graph_addr = '0;
  shadow_graph_data0 = '0;
  shadow_graph_data1 = '0;
  shadow_op_addr = '0;
endtask

task automatic pull_predictions();
  record_t record;
  frame_beat_t beat;
  while (dec_model.next_record(record)) predicted_records.push_back(record);
  while (dec_model.next_frame(beat)) predicted_frames.push_back(beat);
endtask

// Apply a completed decoder register write to the model
task automatic model_write(input logic [11:0] addr, input logic [31:0] data);
  case (addr)
    DecCtrl: begin
      void'(dec_model.ctrl_write(32'(data[4:0]), 32'(data[12:8])));
      if (data[16]) begin
        if (model_event_beats.size() > 0) flush_deferred = 1'b1;
        else dec_model.flush();
      end
    end
    DecGraphAddr: shadow_graph_addr = data & 32'h7FF;
    DecGraphData0: shadow_graph_data0 = data;
    DecGraphData1: shadow_graph_data1 = data;
    DecGraphData2: begin
      void'(dec_model.graph_write(
          shadow_graph_addr[10],
          shadow_graph_addr[9:0],
          graph_entry(
              shadow_graph_data0, shadow_graph_data1, data)
      ));
      shadow_graph_addr[9:0] = shadow_graph_addr[9:0] + 10'd1;
    end
    DecGraphSwap: dec_model.graph_swap(data[16], data[15:0]);
    DecOpAddr: shadow_op_addr = data[7:0];
    DecOpData: begin
      dec_model.op_write(shadow_op_addr, data[4:0], data[8]);
      shadow_op_addr = shadow_op_addr + 8'd1;
    end
    default: ;
  endcase
  pull_predictions();
endtask

// Drop what the decoder held when it is reset
task automatic model_reset();
  model_compare();
  if (sent_records.size() > 0 || sent_frames.size() > 0)
    fail($sformatf(
         "%0d records and %0d frame beats that the model did not predict",
         sent_records.size(),
         sent_frames.size()
         ));
  note($sformatf(
       "the decoder's reset drops %0d predicted records and %0d frame beats",
       predicted_records.size(),
       predicted_frames.size()
       ));
  predicted_records.delete();
  predicted_frames.delete();
  sent_records.delete();
  sent_frames.delete();
  model_mask_beats.delete();
  model_event_beats.delete();
  flush_deferred = 1'b0;
  dec_model.reset();
  shadow_graph_addr = '0;
  shadow_graph_data0 = '0;
  shadow_graph_data1 = '0;
  shadow_op_addr = '0;
endtask

task automatic model_compare();
  while (sent_records.size() > 0 && predicted_records.size() > 0) begin
    logic [31:0] seen, wanted;
    seen   = sent_records.pop_front();
    wanted = predicted_records.pop_front();
    model_records_compared++;
    if (seen !== wanted) begin
      model_mismatches++;
      fail($sformatf(
           "record %0d is %08h, the decoder model gives %08h", model_records_compared, seen, wanted
           ));
    end
  end
  while (sent_frames.size() > 0 && predicted_frames.size() > 0) begin
    logic [31:0] seen, wanted;
    seen   = sent_frames.pop_front();
    wanted = predicted_frames.pop_front();
    model_frames_compared++;
    if (seen !== wanted) begin
      model_mismatches++;
      fail($sformatf(
           "frame beat %0d is %08h, the decoder model gives %08h",
           model_frames_compared,
           seen,
           wanted
           ));
    end
  end
endtask

// Feed the model the frames that the decoder's ports take
always @(posedge clk) begin
  if (dec_rst_n === 1'b1 && dec_model != null) begin
    if (mask_valid === 1'b1) begin
      model_mask_beats.push_back(mask_tdata);
      if (mask_tlast === 1'b1) begin
        mask_frame_t frame;
        frame = '{default: 0};
        frame.beats = model_mask_beats.size();
        frame.round = model_mask_beats[0][15:0];
        for (int k = 1; k < model_mask_beats.size() && k <= NumWords; k++)
        frame.mask[WordBits*(k-1)+:WordBits] = model_mask_beats[k];
        dec_model.mask_frame(frame);
        model_mask_beats.delete();
      end
    end
    if (ev_tvalid === 1'b1 && ev_tready === 1'b1) begin
      model_event_beats.push_back(ev_tdata);
      if (ev_tlast === 1'b1 || model_event_beats.size() == EventFrameBeats) begin
        dec_model.event_frame(event_frame_decode(model_event_beats, ev_tlast === 1'b1));
        model_event_beats.delete();
        if (flush_deferred) begin
          dec_model.flush();
          flush_deferred = 1'b0;
        end
      end
    end
    if (rec_tvalid === 1'b1 && rec_tready === 1'b1) sent_records.push_back(rec_tdata);
    if (frm_tvalid === 1'b1 && frm_tready === 1'b1) sent_frames.push_back(frm_tdata);
    pull_predictions();
  end
end

always @(negedge clk) model_compare();

// Every beat sent was predicted, and every beat predicted was sent, apart
// from the frame beat of a window that may still run, because the event
// frames go on
task automatic model_final();
  longint limit;
  limit = cycle + 200 * RoundCycles;
  while ((predicted_records.size() > 0 || predicted_frames.size() > 1) && cycle < limit)
    @(posedge clk);
  model_compare();
  if (sent_records.size() > 0 || sent_frames.size() > 0)
    fail($sformatf(
         "%0d records and %0d frame beats beyond the decoder model's",
         sent_records.size(),
         sent_frames.size()
         ));
  if (predicted_records.size() > 0 || predicted_frames.size() > 1)
    fail($sformatf(
         "%0d records and %0d frame beats that the decoder model predicts were not sent",
         predicted_records.size(),
         predicted_frames.size()
         ));
  note($sformatf(
       "%0d records and %0d frame beats compared with the decoder model, %0d mismatched",
       model_records_compared,
       model_frames_compared,
       model_mismatches
       ));
endtask

// Record timeout of the controller

// Operations expected to commit by the timeout
function automatic int timed_out_ops();
  int count;
  count = 0;
  foreach (ops[i]) if (ops[i].record_dropped && ops[i].run == run_index) count++;
  return count;
endfunction

// Round in which an operation whose final record never comes commits: its
// last active round q (the last of a merge's d rounds) closes in round q + 1,
// and it times out at phase 0 of round q + 1 + RECORD_TIMEOUT
function automatic int timeout_round(int index);
  int last_active;
  last_active = ops[index].parity_round;
  if (ops[index].kind == lsc_tb_pkg::OpMergeZz || ops[index].kind == lsc_tb_pkg::OpMergeXx)
    last_active += distance - 1;
  return (last_active + 1 + record_timeout) & 'hFFFF;
endfunction

// Check that the log shows a timed-out operation in the round of its timeout
// or the next, because the log is read at phase 20 and the commit may come
// up to phase 32
task automatic check_timeout_commit(int index);
  int due;
  due = timeout_round(index);
  if (round_now != due && round_now != ((due + 1) & 'hFFFF))
    fail($sformatf(
         "ID %0d of round %04h committed by the record timeout in the log of round %04h, expected in round %04h",
         ops[index].id,
         ops[index].parity_round,
         round_now,
         due
         ));
  else
    note($sformatf(
         "ID %0d of round %04h committed unreliable by the record timeout in round %04h",
         ops[index].id,
         ops[index].parity_round,
         due
         ));
endtask
