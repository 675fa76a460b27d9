// Ferrite-LSC system testbench

module lsc_sys_tb;
  import lsc_dec_pkg::*;
  import lsc_dec_tb_pkg::*;
  import lsc_dec_graph_builder_pkg::*;
  import lsc_dec_errors_pkg::*;
  import lsc_dec_model_pkg::*;

  localparam int RoundCycles = lsc_tb_pkg::RoundCycles;
  localparam int ControllerWords = lsc_tb_pkg::NumWords;
  localparam int NumLanes = lsc_tb_pkg::NumReadoutLanes;

  // Clock and cycle count
  logic   clk;
  logic   ctl_rst_n;
  logic   dec_rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #7.8125 clk = !clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Controller ports
  logic                      round_sync;
  logic [        11:0]       ctl_paddr;
  logic                      ctl_psel;
  logic                      ctl_penable;
  logic                      ctl_pwrite;
  logic [        31:0]       ctl_pwdata;
  logic [         3:0]       ctl_pstrb;
  logic [         2:0]       ctl_pprot;
  logic [        31:0]       ctl_prdata;
  logic                      ctl_pready;
  logic                      ctl_pslverr;
  logic                      ctl_irq;
  logic [NumLanes-1:0]       ro_tvalid;
  logic [NumLanes-1:0]       ro_tready;
  logic [NumLanes-1:0][31:0] ro_tdata;
  logic                      mask_tvalid;
  logic                      mask_tready;
  logic [        63:0]       mask_tdata;
  logic                      mask_tlast;
  logic                      iss_tvalid;
  logic                      iss_tready;
  logic [        31:0]       iss_tdata;
  logic                      east_tx_valid;
  logic [        31:0]       east_tx_data;
  logic                      west_tx_valid;
  logic [        31:0]       west_tx_data;

  // Event and correction streams between the two blocks
  logic                      ev_tvalid;
  logic                      ev_tready;
  logic [        63:0]       ev_tdata;
  logic                      ev_tlast;
  logic                      rec_tvalid;
  logic                      rec_tready;
  logic [        31:0]       rec_tdata;

  // Decoder ports
  logic [        11:0]       dec_paddr;
  logic                      dec_psel;
  logic                      dec_penable;
  logic                      dec_pwrite;
  logic [        31:0]       dec_pwdata;
  logic [         3:0]       dec_pstrb;
  logic [         2:0]       dec_pprot;
  logic [        31:0]       dec_prdata;
  logic                      dec_pready;
  logic                      dec_pslverr;
  logic                      dec_irq;
  logic                      mask_valid;
  logic                      frm_tvalid;
  logic                      frm_tready;
  logic [        31:0]       frm_tdata;

  // The decoder sees the mask stream as the sequencer takes it
  assign mask_valid = mask_tvalid && mask_tready;

  lsc_top u_controller (
      .clk          (clk),
      .rst_n        (ctl_rst_n),
      .round_sync   (round_sync),
      .paddr        (ctl_paddr),
      .psel         (ctl_psel),
      .penable      (ctl_penable),
      .pwrite       (ctl_pwrite),
      .pwdata       (ctl_pwdata),
      .pstrb        (ctl_pstrb),
      .pprot        (ctl_pprot),
      .prdata       (ctl_prdata),
      .pready       (ctl_pready),
      .pslverr      (ctl_pslverr),
      .irq          (ctl_irq),
      .ro_tvalid    (ro_tvalid),
      .ro_tready    (ro_tready),
      .ro_tdata     (ro_tdata),
      .mask_tvalid  (mask_tvalid),
      .mask_tready  (mask_tready),
      .mask_tdata   (mask_tdata),
      .mask_tlast   (mask_tlast),
      .iss_tvalid   (iss_tvalid),
      .iss_tready   (iss_tready),
      .iss_tdata    (iss_tdata),
      .ev_tvalid    (ev_tvalid),
      .ev_tready    (ev_tready),
      .ev_tdata     (ev_tdata),
      .ev_tlast     (ev_tlast),
      .cor_tvalid   (rec_tvalid),
      .cor_tready   (rec_tready),
      .cor_tdata    (rec_tdata),
      .east_tx_valid(east_tx_valid),
      .east_tx_data (east_tx_data),
      .east_rx_valid(1'b0),
      .east_rx_data (32'h0),
      .west_tx_valid(west_tx_valid),
      .west_tx_data (west_tx_data),
      .west_rx_valid(1'b0),
      .west_rx_data (32'h0)
  );

  lsc_dec_top u_decoder (
      .clk       (clk),
      .rst_n     (dec_rst_n),
      .paddr     (dec_paddr),
      .psel      (dec_psel),
      .penable   (dec_penable),
      .pwrite    (dec_pwrite),
      .pwdata    (dec_pwdata),
      .pstrb     (dec_pstrb),
      .pprot     (dec_pprot),
      .prdata    (dec_prdata),
      .pready    (dec_pready),
      .pslverr   (dec_pslverr),
      .irq       (dec_irq),
      .mask_valid(mask_valid),
      .mask_data (mask_tdata),
      .mask_last (mask_tlast),
      .ev_tvalid (ev_tvalid),
      .ev_tready (ev_tready),
      .ev_tdata  (ev_tdata),
      .ev_tlast  (ev_tlast),
      .rec_tvalid(rec_tvalid),
      .rec_tready(rec_tready),
      .rec_tdata (rec_tdata),
      .frm_tvalid(frm_tvalid),
      .frm_tready(frm_tready),
      .frm_tdata (frm_tdata)
  );

  // Bus-functional models
  lsc_timebase timebase (
      .clk       (clk),
      .round_sync(round_sync)
  );

  lsc_apb_bfm ctl_apb (
      .clk    (clk),
      .paddr  (ctl_paddr),
      .psel   (ctl_psel),
      .penable(ctl_penable),
      .pwrite (ctl_pwrite),
      .pwdata (ctl_pwdata),
      .pstrb  (ctl_pstrb),
      .pprot  (ctl_pprot),
      .prdata (ctl_prdata),
      .pready (ctl_pready),
      .pslverr(ctl_pslverr)
  );

  lsc_apb_bfm dec_apb (
      .clk    (clk),
      .paddr  (dec_paddr),
      .psel   (dec_psel),
      .penable(dec_penable),
      .pwrite (dec_pwrite),
      .pwdata (dec_pwdata),
      .pstrb  (dec_pstrb),
      .pprot  (dec_pprot),
      .prdata (dec_prdata),
      .pready (dec_pready),
      .pslverr(dec_pslverr)
  );

  lsc_lane_bfm lanes (
      .clk   (clk),
      .cycle (cycle),
      .tvalid(ro_tvalid),
      .tready(ro_tready),
      .tdata (ro_tdata)
  );

  lsc_seq_bfm sequencer (
      .clk        (clk),
      .rst_n      (ctl_rst_n),
      .cycle      (cycle),
      .mask_tvalid(mask_tvalid),
      .mask_tready(mask_tready),
      .mask_tdata (mask_tdata),
      .mask_tlast (mask_tlast),
      .iss_tvalid (iss_tvalid),
      .iss_tready (iss_tready),
      .iss_tdata  (iss_tdata)
  );

  // Draws of the stimulus, the same in every simulator for a seed
  logic [63:0] draw_state;

  function automatic int draw(int limit);
    return lsc_tb_pkg::rng_below(draw_state, limit);
  endfunction

  // Frame beat sink, on a generator of its own
  int frame_backpressure;
  logic [63:0] frame_rng;

  initial frm_tready = 1'b0;

  always @(negedge clk)
    frm_tready = dec_rst_n === 1'b1 && !lsc_tb_pkg::rng_percent(
      frame_rng, frame_backpressure
    );

  //--------------------------------------------------------------------------
  // Test control
  //--------------------------------------------------------------------------

  string test_name;
  int seed;
  longint max_cycles;
  int tb_errors;
  bit finishing;

  task automatic fail(input string message);
    tb_errors++;
    $error("[%0d] %s: %s", cycle, test_name, message);
  endtask

  task automatic note(input string message);
    $display("[%0d] %s: %s", cycle, test_name, message);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic int simulator_errors();
`ifdef VERILATOR
    return $c32("Verilated::threadContextp()->errorCount()");
`else
    return 0;
`endif
  endfunction

  `include "lsc_sys_stimulus.svh"
  `include "lsc_sys_model.svh"

  // Reset the model with the decoder
  always @(negedge dec_rst_n) if (dec_model != null) model_reset();

  task automatic end_test();
    if (finishing) return;
    finishing = 1'b1;
    report_summary();
    $display("%s: %0d cycles, %0d testbench errors", test_name, cycle, tb_errors);
    if (tb_errors == 0 && simulator_errors() == 0) $display("PASS %s", test_name);
    else $display("FAIL %s", test_name);
    $finish;
  endtask

  // Cycle watchdog
  initial begin
    wait (max_cycles > 0);
    wait (cycle >= max_cycles);
    fail($sformatf("watchdog: no end after %0d cycles", max_cycles));
    note($sformatf(
         "at the watchdog: round %0d, %0d event frames, %0d records, %0d of %0d operations committed",
         round_now,
         event_frames_seen,
         records_seen,
         commits_seen,
         ops.size()
         ));
    end_test();
  end

  // Dispatch
  bit dispatch_ready = 1'b0;
  bit test_found = 1'b0;

  // Run every test in an initial block of its own, so that the C++ compiler
  // of the Verilator build meets many small functions
  `define LSC_SYS_TEST(NAME, BODY) \
  initial begin \
    wait (dispatch_ready); \
    if (test_name == NAME) begin \
      test_found = 1'b1; \
      note("start"); \
      BODY \
      end_test(); \
    end \
  end

  `include "sys_tests.svh"

  initial begin
`ifdef VERILATOR
    // Keep running after a mismatch so that the test reports every one of them
    $c("Verilated::threadContextp()->errorLimit(1000000);");
`endif
    ctl_rst_n = 1'b0;
    dec_rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sys_merge_zz";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    draw_state = 64'(seed) * 64'h2545_F491_4F6C_DD1D + 64'h0123;
    frame_rng = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'h0456;
    max_cycles = 200_000;
    frame_backpressure = 0;
    init_stimulus();
    model_init();
    $display("%s: seed %0d", test_name, seed);

    // Leave reset together
    repeat (8) @(negedge clk);
    ctl_rst_n = 1'b1;
    dec_rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Start the named test
    dispatch_ready = 1'b1;
    @(negedge clk);
    if (!test_found) begin
      fail($sformatf("no test is called %s", test_name));
      end_test();
    end
  end

endmodule
