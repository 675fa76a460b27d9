// Flow control and reset of the handshake outputs

// Reset with a record and a frame beat offered to stalled outputs and irq
// high from a malformed frame. The outputs are checked just after rst_n
// falls, before any edge has sampled it.
task automatic reset_with_beats_waiting();
  int tries;
  surgeries.push_back(make_surgery(0, 'h48, 'h4C, 0, 30, 31));
  stream_setup(4, 4, 40);
  reg_write(RegIrqEnable, 32'h1F);
  plan[4].event_beats = 2;
  plan[4].event_last  = 1;
  rec_sink.stall(1'b1);
  frm_sink.stall(1'b1);
  stream_plan(0, 24);
  tries = 0;
  while (!(rec_tvalid === 1'b1 && frm_tvalid === 1'b1 && irq === 1'b1) && tries < 20000) begin
    @(posedge clk);
    tries++;
  end
  if (tries == 20000) fail("no record and frame beat waiting with irq high to test the reset with");
  note("a record and a frame beat wait and irq is high, resetting the decoder");
  @(negedge clk);
  rst_n = 1'b0;
  model_reset();
  #1;
  if (rec_tvalid !== 1'b0) fail("rec_tvalid is not low in the first cycle with rst_n low");
  if (frm_tvalid !== 1'b0) fail("frm_tvalid is not low in the first cycle with rst_n low");
  if (ev_tready !== 1'b0) fail("ev_tready is not low in the first cycle with rst_n low");
  if (pready !== 1'b0 || pslverr !== 1'b0)
    fail("pready or pslverr is not low in the first cycle with rst_n low");
  if (irq !== 1'b0) fail("irq is not low in the first cycle with rst_n low");
  repeat (2) @(negedge clk);
  rst_n = 1'b1;
  rec_sink.stall(1'b0);
  frm_sink.stall(1'b0);
  wait_cycles(256);
  if (rec_sink.taken != 0 || frm_sink.taken != 0)
    fail($sformatf(
         "%0d records and %0d frame beats came out of queues that the reset emptied",
         rec_sink.taken,
         frm_sink.taken
         ));
endtask

`LSC_DEC_TEST("reset_with_beats_waiting",
              begin
  reset_with_beats_waiting();
end)

// Cycles in which a header was offered and held, and the longest hold
bit watch_holds;
int header_holds;
int hold_run;
int longest_hold;

always @(posedge clk) begin
  if (watch_holds && rst_n === 1'b1 && ev_tvalid === 1'b1 && ev_tready !== 1'b1) begin
    header_holds++;
    hold_run++;
    if (hold_run > longest_hold) longest_hold = hold_run;
  end else hold_run = 0;
end

// Fewer than 64 frames are sent in all, so the store never holds 64 layers
// and no header may be held
task automatic header_hold_run();
  logic [31:0] status;
  stream_setup(4, 4, 56);
  stream_plan(0, 6);
  watch_holds = 1'b1;
  note("24 two-beat frames back to back with no mask frame");
  for (int index = 6; index < 30; index++) put_event_frame(plan[index].frame, 2, 1);
  event_bfm.wait_idle();

  note("8 whole frames behind them, each after its mask frame, so they wait paired");
  for (int index = 30; index < 38; index++) begin
    put_mask_frame(plan[index].mask);
    mask_bfm.wait_idle();
    put_event_frame(plan[index].frame, EventFrameBeats, EventFrameBeats - 1);
    event_bfm.wait_idle();
  end
  reg_read(RegStatus, status);
  note($sformatf("%0d layers stored once the last of them is in", status[6:0]));

  note("12 two-beat frames, each after the mask frame of its round");
  for (int index = 38; index < 50; index++) begin
    put_mask_frame(plan[index].mask);
    mask_bfm.wait_idle();
    put_event_frame(plan[index].frame, 2, 1);
  end
  event_bfm.wait_idle();
  note("whole frames every round");
  stream_plan(50);
  watch_holds = 1'b0;
  note($sformatf(
       "%0d cycles with a header held, the longest hold %0d cycles", header_holds, longest_hold));
  if (header_holds > 0)
    fail($sformatf(
         "ev_tready held a header for %0d cycles with fewer than 64 frames sent", header_holds));
  finish_run();
  expect_counter(RegCntMalformed, 36);
  expect_counter(RegCntNoMask, 24);
endtask

`LSC_DEC_TEST("decoder_header_hold",
              begin
  header_hold_run();
end)
