// Decoder model, event sink and correction source
//
//   set_event_backpressure(input int percent)
//   set_record_gap(input int percent)
//   set_seed(input logic [63:0] seed)
//   stall_events(input bit on)
//   send_record(input logic [31:0] record)      queue one record, return at once
//   wait_records()                              return when the queue is empty
//   withhold(id, on, which)                     drop records of an ID unsent
//   mark_not_decoded(id, on, which)             set bit 12 in records of an ID
//                                               (which: RecordsAll, RecordsFinal
//                                               or RecordsNotFinal)
//   event_frames[$], event_frame_end[$]          frames of 18 beats, cycle of the last
//   records_sent[$], record_cycle[$]            accepted records and their cycles
//   records_withheld[$]                         records dropped unsent
//
// Records leave in queue order, one per cycle at most.

module lsc_dec_bfm
  import lsc_tb_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  longint        cycle,
    input  logic          ev_tvalid,
    output logic          ev_tready,
    input  logic   [63:0] ev_tdata,
    input  logic          ev_tlast,
    output logic          cor_tvalid,
    input  logic          cor_tready,
    output logic   [31:0] cor_tdata
);

  typedef logic [63:0] frame_t[$];

  int event_backpressure;
  int record_gap;
  bit events_stalled;
  logic [63:0] rng;

  logic [63:0] current[$];
  frame_t event_frames[$];
  longint event_frame_end[$];
  logic [31:0] outgoing[$];
  logic [31:0] records_sent[$];
  longint record_cycle[$];
  logic [31:0] records_withheld[$];
  int withheld_ids[int];
  int not_decoded_ids[int];
  bit presented;

  initial begin
    ev_tready = 1'b0;
    cor_tvalid = 1'b0;
    cor_tdata = '0;
    rng = 64'hDEC0_0000_0000_0001;
  end

  task automatic set_event_backpressure(input int percent);
    event_backpressure = percent;
  endtask

  task automatic set_record_gap(input int percent);
    record_gap = percent;
  endtask

  task automatic set_seed(input logic [63:0] seed);
    rng = seed;
  endtask

  task automatic stall_events(input bit on);
    events_stalled = on;
  endtask

  task automatic send_record(input logic [31:0] record);
    outgoing.push_back(record);
  endtask

  task automatic wait_records();
    while (outgoing.size() > 0) @(posedge clk);
  endtask

  task automatic withhold(input int id, input bit on, input int which = RecordsAll);
    if (on) withheld_ids[id] = which;
    else if (withheld_ids.exists(id)) withheld_ids.delete(id);
  endtask

  task automatic mark_not_decoded(input int id, input bit on, input int which = RecordsAll);
    if (on) not_decoded_ids[id] = which;
    else if (not_decoded_ids.exists(id)) not_decoded_ids.delete(id);
  endtask

  function automatic bit record_chosen(bit withheld, logic [31:0] record);
    int id, which;
    id = int'(record[7:0]);
    if (withheld ? !withheld_ids.exists(id) : !not_decoded_ids.exists(id)) return 1'b0;
    which = withheld ? withheld_ids[id] : not_decoded_ids[id];
    if (which == RecordsFinal) return record[8];
    if (which == RecordsNotFinal) return !record[8];
    return 1'b1;
  endfunction

  // Drive the ready line and the next record
  always @(negedge clk) begin
    ev_tready = !events_stalled && !rng_percent(rng, event_backpressure);
    if (!presented) begin
      // Drop withheld records before they are presented
      while (outgoing.size() > 0) begin
        if (!record_chosen(1'b1, outgoing[0])) break;
        records_withheld.push_back(outgoing.pop_front());
      end
      if (outgoing.size() > 0 && !rng_percent(rng, record_gap)) begin
        if (record_chosen(1'b0, outgoing[0])) outgoing[0][12] = 1'b1;
        cor_tvalid = 1'b1;
        cor_tdata  = outgoing[0];
        presented  = 1'b1;
      end else begin
        cor_tvalid = 1'b0;
        cor_tdata  = '0;
      end
    end
  end

  // Record transfers, and drop a frame cut short by reset
  always @(posedge clk) begin
    if (rst_n !== 1'b1) current.delete();
    else if (ev_tvalid === 1'b1 && ev_tready === 1'b1) begin
      current.push_back(ev_tdata);
      if (ev_tlast === 1'b1) begin
        event_frames.push_back(current);
        event_frame_end.push_back(cycle);
        current.delete();
      end
    end
    if (cor_tvalid === 1'b1 && cor_tready === 1'b1) begin
      records_sent.push_back(cor_tdata);
      record_cycle.push_back(cycle);
      void'(outgoing.pop_front());
      presented = 1'b0;
    end
  end

endmodule
