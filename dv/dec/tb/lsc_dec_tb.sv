// Decoder top-level testbench

module lsc_dec_tb;
  import lsc_dec_pkg::*;
  import lsc_dec_tb_pkg::*;
  import lsc_dec_model_pkg::*;
  import lsc_dec_graph_builder_pkg::*;
  import lsc_dec_errors_pkg::*;

  // Clock and cycle count
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #7.8125 clk = !clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Decoder ports
  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
  logic        mask_valid;
  logic [63:0] mask_data;
  logic        mask_last;
  logic        ev_tvalid;
  logic        ev_tready;
  logic [63:0] ev_tdata;
  logic        ev_tlast;
  logic        rec_tvalid;
  logic        rec_tready;
  logic [31:0] rec_tdata;
  logic        frm_tvalid;
  logic        frm_tready;
  logic [31:0] frm_tdata;

  lsc_dec_top dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .paddr     (paddr),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .irq       (irq),
      .mask_valid(mask_valid),
      .mask_data (mask_data),
      .mask_last (mask_last),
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
  lsc_apb_bfm apb (
      .clk    (clk),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  lsc_dec_mask_bfm mask_bfm (
      .clk       (clk),
      .mask_valid(mask_valid),
      .mask_data (mask_data),
      .mask_last (mask_last)
  );

  lsc_dec_event_bfm event_bfm (
      .clk      (clk),
      .ev_tready(ev_tready),
      .ev_tvalid(ev_tvalid),
      .ev_tdata (ev_tdata),
      .ev_tlast (ev_tlast)
  );

  lsc_dec_sink_bfm rec_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(rec_tvalid),
      .tready(rec_tready),
      .tdata (rec_tdata)
  );

  lsc_dec_sink_bfm frm_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .tvalid(frm_tvalid),
      .tready(frm_tready),
      .tdata (frm_tdata)
  );

  initial begin
    rec_sink.name = "record sink";
    frm_sink.name = "frame sink";
  end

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

  // Outputs held low in reset and in the cycle that leaves it. The first edge
  // is left out, because a synchronous reset has not yet acted before it.
  logic rst_n_last;
  always @(posedge clk) begin
    if (cycle > 0 && (rst_n !== 1'b1 || rst_n_last !== 1'b1)) begin
      if (ev_tready !== 1'b0) fail("ev_tready is not low in reset or in the cycle that leaves it");
      if (rec_tvalid !== 1'b0)
        fail("rec_tvalid is not low in reset or in the cycle that leaves it");
      if (frm_tvalid !== 1'b0)
        fail("frm_tvalid is not low in reset or in the cycle that leaves it");
      if (pready !== 1'b0) fail("pready is not low in reset or in the cycle that leaves it");
      if (pslverr !== 1'b0) fail("pslverr is not low in reset or in the cycle that leaves it");
      if (irq !== 1'b0) fail("irq is not low in reset or in the cycle that leaves it");
    end
    rst_n_last <= rst_n;
  end

  // Outputs known outside reset
  always @(posedge clk) begin
    if (rst_n === 1'b1 && rst_n_last === 1'b1) begin
      if ($isunknown({ev_tready, rec_tvalid, frm_tvalid, pready, pslverr, irq}))
        fail("a handshake or interrupt output is unknown");
      if (rec_tvalid === 1'b1 && $isunknown(rec_tdata)) fail("rec_tdata is unknown while valid");
      if (frm_tvalid === 1'b1 && $isunknown(frm_tdata)) fail("frm_tdata is unknown while valid");
      if (psel && penable && pready === 1'b1 && !pwrite && $isunknown(prdata))
        fail("prdata is unknown at the end of a read");
    end
  end

  `include "lsc_dec_scoreboard.svh"



  task automatic end_test();
    int errors;
    if (finishing) return;
    finishing = 1'b1;
    scoreboard_final();
    report_targets();
    errors = tb_errors + rec_sink.protocol_errors + frm_sink.protocol_errors;
    $display("%s: %0d cycles, %0d records and %0d frame beats taken, %0d testbench errors",
             test_name, cycle, rec_sink.taken, frm_sink.taken, errors);
    report_streams();
    if (errors == 0 && simulator_errors() == 0) $display("PASS %s", test_name);
    else $display("FAIL %s", test_name);
    $finish;
  endtask

  // Cycle watchdog
  initial begin
    wait (max_cycles > 0);
    wait (cycle >= max_cycles);
    fail($sformatf("watchdog: no end after %0d cycles", max_cycles));
    note($sformatf(
         "at the watchdog: %0d event beats waiting, ev_tready %b, %0d event and %0d mask frames taken, rec_tvalid %b, frm_tvalid %b",
         event_bfm.queued(),
         ev_tready,
         event_frames_seen,
         mask_frames_seen,
         rec_tvalid,
         frm_tvalid
         ));
    end_test();
  end

  // Dispatch
  bit dispatch_ready = 1'b0;
  bit test_found = 1'b0;

  // Run every test in an initial block of its own, so that the C++ compiler
  // of the Verilator build meets many small functions
  `define LSC_DEC_TEST(NAME, BODY) \
  initial begin \
    wait (dispatch_ready); \
    if (test_name == NAME) begin \
      test_found = 1'b1; \
      note("start"); \
      BODY \
      end_test(); \
    end \
  end

  `include "stimulus.svh"
  `include "regs_tests.svh"
  `include "graph_tests.svh"
  `include "memory_tests.svh"
  `include "surgery_tests.svh"
  `include "stream_tests.svh"
  `include "review_tests.svh"
  `include "target_tests.svh"
  `include "closure_tests.svh"
  `include "ingest_rule_tests.svh"
  `include "erasure_tests.svh"
  // Add new tests at the end. Every process takes its random seed in the
  // order of declaration, so a test placed earlier changes the stimulus of
  // every test after it.
  `include "flow_tests.svh"
  `include "repair_tests.svh"
  `include "boundary_tests.svh"
  `include "input_edge_tests.svh"

  initial begin
`ifdef VERILATOR
    // Keep running after a mismatch so that the test reports every one of them
    $c("Verilated::threadContextp()->errorLimit(1000000);");
`endif
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs_reset_values";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    max_cycles = 200_000;
    $display("%s: seed %0d", test_name, seed);
    model = new();
    if ($test$plusargs("verbose")) model.verbose = 1'b1;
    model_reset();
    init_stimulus();

    // Leave reset
    repeat (8) @(negedge clk);
    rst_n = 1'b1;

    // Start the named test in the first cycle after reset
    dispatch_ready = 1'b1;
    @(negedge clk);
    @(negedge clk);
    if (!test_found) begin
      fail($sformatf("no test is called %s", test_name));
      end_test();
    end
  end

endmodule
