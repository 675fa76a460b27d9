// Ferrite-LSC top-level testbench

module tb;
  import lsc_tb_pkg::*;
  import lsc_model_pkg::*;

  localparam int NumBlocks = 2;

  // Clock and cycle count
  logic   clk;
  longint cycle;

  initial clk = 1'b0;
  always #7.8125 clk = !clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Resets and timebase
  logic rst_n_a;
  logic rst_n_b;
  logic round_sync;

  // Block ports, index 0 for dut_a and 1 for dut_b
  logic [11:0] paddr[NumBlocks];
  logic psel[NumBlocks];
  logic penable[NumBlocks];
  logic pwrite[NumBlocks];
  logic [31:0] pwdata[NumBlocks];
  logic [3:0] pstrb[NumBlocks];
  logic [2:0] pprot[NumBlocks];
  logic [31:0] prdata[NumBlocks];
  logic pready[NumBlocks];
  logic pslverr[NumBlocks];
  logic irq[NumBlocks];
  logic [NumReadoutLanes-1:0] ro_tvalid[NumBlocks];
  logic [NumReadoutLanes-1:0] ro_tready[NumBlocks];
  logic [NumReadoutLanes-1:0][31:0] ro_tdata[NumBlocks];
  logic mask_tvalid[NumBlocks];
  logic mask_tready[NumBlocks];
  logic [63:0] mask_tdata[NumBlocks];
  logic mask_tlast[NumBlocks];
  logic iss_tvalid[NumBlocks];
  logic iss_tready[NumBlocks];
  logic [31:0] iss_tdata[NumBlocks];
  logic ev_tvalid[NumBlocks];
  logic ev_tready[NumBlocks];
  logic [63:0] ev_tdata[NumBlocks];
  logic ev_tlast[NumBlocks];
  logic cor_tvalid[NumBlocks];
  logic cor_tready[NumBlocks];
  logic [31:0] cor_tdata[NumBlocks];
  logic east_tx_valid[NumBlocks];
  logic [31:0] east_tx_data[NumBlocks];
  logic east_rx_valid[NumBlocks];
  logic [31:0] east_rx_data[NumBlocks];
  logic west_tx_valid[NumBlocks];
  logic [31:0] west_tx_data[NumBlocks];
  logic west_rx_valid[NumBlocks];
  logic [31:0] west_rx_data[NumBlocks];

  // The blocks are chained with dut_a to the west of dut_b. The outer ends,
  // dut_a's west link and dut_b's east link, face neighbor models.
  assign east_rx_valid[0] = west_tx_valid[1];
  assign east_rx_data[0]  = west_tx_data[1];
  assign west_rx_valid[1] = east_tx_valid[0];
  assign west_rx_data[1]  = east_tx_data[0];

  // Blocks
  lsc_top dut_a (
      .clk          (clk),
      .rst_n        (rst_n_a),
      .round_sync   (round_sync),
      .paddr        (paddr[0]),
      .psel         (psel[0]),
      .penable      (penable[0]),
      .pwrite       (pwrite[0]),
      .pwdata       (pwdata[0]),
      .pstrb        (pstrb[0]),
      .pprot        (pprot[0]),
      .prdata       (prdata[0]),
      .pready       (pready[0]),
      .pslverr      (pslverr[0]),
      .irq          (irq[0]),
      .ro_tvalid    (ro_tvalid[0]),
      .ro_tready    (ro_tready[0]),
      .ro_tdata     (ro_tdata[0]),
      .mask_tvalid  (mask_tvalid[0]),
      .mask_tready  (mask_tready[0]),
      .mask_tdata   (mask_tdata[0]),
      .mask_tlast   (mask_tlast[0]),
      .iss_tvalid   (iss_tvalid[0]),
      .iss_tready   (iss_tready[0]),
      .iss_tdata    (iss_tdata[0]),
      .ev_tvalid    (ev_tvalid[0]),
      .ev_tready    (ev_tready[0]),
      .ev_tdata     (ev_tdata[0]),
      .ev_tlast     (ev_tlast[0]),
      .cor_tvalid   (cor_tvalid[0]),
      .cor_tready   (cor_tready[0]),
      .cor_tdata    (cor_tdata[0]),
      .east_tx_valid(east_tx_valid[0]),
      .east_tx_data (east_tx_data[0]),
      .east_rx_valid(east_rx_valid[0]),
      .east_rx_data (east_rx_data[0]),
      .west_tx_valid(west_tx_valid[0]),
      .west_tx_data (west_tx_data[0]),
      .west_rx_valid(west_rx_valid[0]),
      .west_rx_data (west_rx_data[0])
  );

  lsc_top dut_b (
      .clk          (clk),
      .rst_n        (rst_n_b),
      .round_sync   (round_sync),
      .paddr        (paddr[1]),
      .psel         (psel[1]),
      .penable      (penable[1]),
      .pwrite       (pwrite[1]),
      .pwdata       (pwdata[1]),
      .pstrb        (pstrb[1]),
      .pprot        (pprot[1]),
      .prdata       (prdata[1]),
      .pready       (pready[1]),
      .pslverr      (pslverr[1]),
      .irq          (irq[1]),
      .ro_tvalid    (ro_tvalid[1]),
      .ro_tready    (ro_tready[1]),
      .ro_tdata     (ro_tdata[1]),
      .mask_tvalid  (mask_tvalid[1]),
      .mask_tready  (mask_tready[1]),
      .mask_tdata   (mask_tdata[1]),
      .mask_tlast   (mask_tlast[1]),
      .iss_tvalid   (iss_tvalid[1]),
      .iss_tready   (iss_tready[1]),
      .iss_tdata    (iss_tdata[1]),
      .ev_tvalid    (ev_tvalid[1]),
      .ev_tready    (ev_tready[1]),
      .ev_tdata     (ev_tdata[1]),
      .ev_tlast     (ev_tlast[1]),
      .cor_tvalid   (cor_tvalid[1]),
      .cor_tready   (cor_tready[1]),
      .cor_tdata    (cor_tdata[1]),
      .east_tx_valid(east_tx_valid[1]),
      .east_tx_data (east_tx_data[1]),
      .east_rx_valid(east_rx_valid[1]),
      .east_rx_data (east_rx_data[1]),
      .west_tx_valid(west_tx_valid[1]),
      .west_tx_data (west_tx_data[1]),
      .west_rx_valid(west_rx_valid[1]),
      .west_rx_data (west_rx_data[1])
  );

  // Bus-functional models
  lsc_timebase timebase (
      .clk       (clk),
      .round_sync(round_sync)
  );

  lsc_neighbor_bfm neighbor_w (
      .clk     (clk),
      .cycle   (cycle),
      .rx_valid(west_tx_valid[0]),
      .rx_data (west_tx_data[0]),
      .tx_valid(west_rx_valid[0]),
      .tx_data (west_rx_data[0])
  );

  lsc_neighbor_bfm neighbor_e (
      .clk     (clk),
      .cycle   (cycle),
      .rx_valid(east_tx_valid[1]),
      .rx_data (east_tx_data[1]),
      .tx_valid(east_rx_valid[1]),
      .tx_data (east_rx_data[1])
  );

  lsc_apb_bfm apb_a (
      .clk    (clk),
      .paddr  (paddr[0]),
      .psel   (psel[0]),
      .penable(penable[0]),
      .pwrite (pwrite[0]),
      .pwdata (pwdata[0]),
      .pstrb  (pstrb[0]),
      .pprot  (pprot[0]),
      .prdata (prdata[0]),
      .pready (pready[0]),
      .pslverr(pslverr[0])
  );

  lsc_apb_bfm apb_b (
      .clk    (clk),
      .paddr  (paddr[1]),
      .psel   (psel[1]),
      .penable(penable[1]),
      .pwrite (pwrite[1]),
      .pwdata (pwdata[1]),
      .pstrb  (pstrb[1]),
      .pprot  (pprot[1]),
      .prdata (prdata[1]),
      .pready (pready[1]),
      .pslverr(pslverr[1])
  );

  lsc_lane_bfm lanes_a (
      .clk   (clk),
      .cycle (cycle),
      .tvalid(ro_tvalid[0]),
      .tready(ro_tready[0]),
      .tdata (ro_tdata[0])
  );

  lsc_lane_bfm lanes_b (
      .clk   (clk),
      .cycle (cycle),
      .tvalid(ro_tvalid[1]),
      .tready(ro_tready[1]),
      .tdata (ro_tdata[1])
  );

  lsc_seq_bfm seq_a (
      .clk        (clk),
      .rst_n      (rst_n_a),
      .cycle      (cycle),
      .mask_tvalid(mask_tvalid[0]),
      .mask_tready(mask_tready[0]),
      .mask_tdata (mask_tdata[0]),
      .mask_tlast (mask_tlast[0]),
      .iss_tvalid (iss_tvalid[0]),
      .iss_tready (iss_tready[0]),
      .iss_tdata  (iss_tdata[0])
  );

  lsc_seq_bfm seq_b (
      .clk        (clk),
      .rst_n      (rst_n_b),
      .cycle      (cycle),
      .mask_tvalid(mask_tvalid[1]),
      .mask_tready(mask_tready[1]),
      .mask_tdata (mask_tdata[1]),
      .mask_tlast (mask_tlast[1]),
      .iss_tvalid (iss_tvalid[1]),
      .iss_tready (iss_tready[1]),
      .iss_tdata  (iss_tdata[1])
  );

  lsc_dec_bfm dec_a (
      .clk       (clk),
      .rst_n     (rst_n_a),
      .cycle     (cycle),
      .ev_tvalid (ev_tvalid[0]),
      .ev_tready (ev_tready[0]),
      .ev_tdata  (ev_tdata[0]),
      .ev_tlast  (ev_tlast[0]),
      .cor_tvalid(cor_tvalid[0]),
      .cor_tready(cor_tready[0]),
      .cor_tdata (cor_tdata[0])
  );

  lsc_dec_bfm dec_b (
      .clk       (clk),
      .rst_n     (rst_n_b),
      .cycle     (cycle),
      .ev_tvalid (ev_tvalid[1]),
      .ev_tready (ev_tready[1]),
      .ev_tdata  (ev_tdata[1]),
      .ev_tlast  (ev_tlast[1]),
      .cor_tvalid(cor_tvalid[1]),
      .cor_tready(cor_tready[1]),
      .cor_tdata (cor_tdata[1])
  );

  // Cross-boundary parity monitors, fed by the parity checker of each block
  bind lsc_top lsc_seam_monitor seam_monitor (
      .clk           (clk),
      .rst_n         (rst_n),
      .ro_tvalid     (ro_tvalid),
      .ro_tready     (ro_tready),
      .ro_tdata      (ro_tdata),
      .east_tx_valid (east_tx_valid),
      .east_tx_data  (east_tx_data),
      .west_tx_valid (west_tx_valid),
      .west_tx_data  (west_tx_data),
      .boundary      (u_parity.u_parity_checker.boundary),
      .seam_beat     (u_parity.u_parity_checker.seam_beat),
      .pair_busy     (u_parity.u_parity_checker.x_busy),
      .pair_owner    (u_parity.u_parity_checker.x_owner),
      .pair_west     (u_parity.u_parity_checker.x_west),
      .pair_tag      (u_parity.u_parity_checker.x_tag),
      .partial_sent  (u_parity.u_parity_checker.partial_sent),
      .partial_erased(u_parity.u_parity_checker.partial_erased),
      .joint_parity  (u_parity.u_parity_checker.joint_parity),
      .joint_erased  (u_parity.u_parity_checker.par_erased)
  );

  initial begin
    dut_a.seam_monitor.position = 0;
    dut_b.seam_monitor.position = 1;
  end

  // Reference models, one per block
  lsc_model model[NumBlocks];

  // Deadline in force in each block, for the link monitors
  int deadline_in_force[NumBlocks];

  // Link protocol monitors between the blocks and at both outer ends
  lsc_link_monitor link_monitor_ab (
      .clk          (clk),
      .cycle        (cycle),
      .round_sync   (round_sync),
      .west_rst_n   (rst_n_a),
      .west_deadline(deadline_in_force[0]),
      .west_valid   (east_tx_valid[0]),
      .west_data    (east_tx_data[0]),
      .east_rst_n   (rst_n_b),
      .east_deadline(deadline_in_force[1]),
      .east_valid   (west_tx_valid[1]),
      .east_data    (west_tx_data[1])
  );

  lsc_link_monitor #(
      .CheckWest(1'b0)
  ) link_monitor_w (
      .clk          (clk),
      .cycle        (cycle),
      .round_sync   (round_sync),
      .west_rst_n   (1'b1),
      .west_deadline(deadline_in_force[0]),
      .west_valid   (west_rx_valid[0]),
      .west_data    (west_rx_data[0]),
      .east_rst_n   (rst_n_a),
      .east_deadline(deadline_in_force[0]),
      .east_valid   (west_tx_valid[0]),
      .east_data    (west_tx_data[0])
  );

  lsc_link_monitor #(
      .CheckEast(1'b0)
  ) link_monitor_e (
      .clk          (clk),
      .cycle        (cycle),
      .round_sync   (round_sync),
      .west_rst_n   (rst_n_b),
      .west_deadline(deadline_in_force[1]),
      .west_valid   (east_tx_valid[1]),
      .west_data    (east_tx_data[1]),
      .east_rst_n   (1'b1),
      .east_deadline(deadline_in_force[1]),
      .east_valid   (east_rx_valid[1]),
      .east_data    (east_rx_data[1])
  );

  function automatic port_sample_t sample_of(int side);
    port_sample_t sample;
    sample.rst_n = side == 0 ? rst_n_a : rst_n_b;
    sample.round_sync = round_sync;
    sample.paddr = paddr[side];
    sample.psel = psel[side];
    sample.penable = penable[side];
    sample.pwrite = pwrite[side];
    sample.pwdata = pwdata[side];
    sample.pstrb = pstrb[side];
    sample.prdata = prdata[side];
    sample.pready = pready[side];
    sample.pslverr = pslverr[side];
    sample.irq = irq[side];
    sample.ro_tvalid = ro_tvalid[side];
    sample.ro_tready = ro_tready[side];
    for (int lane = 0; lane < NumReadoutLanes; lane++) sample.ro_tdata[lane] = ro_tdata[side][lane];
    sample.mask_tvalid = mask_tvalid[side];
    sample.mask_tready = mask_tready[side];
    sample.mask_tlast = mask_tlast[side];
    sample.mask_tdata = mask_tdata[side];
    sample.iss_tvalid = iss_tvalid[side];
    sample.iss_tready = iss_tready[side];
    sample.iss_tdata = iss_tdata[side];
    sample.ev_tvalid = ev_tvalid[side];
    sample.ev_tready = ev_tready[side];
    sample.ev_tlast = ev_tlast[side];
    sample.ev_tdata = ev_tdata[side];
    sample.cor_tvalid = cor_tvalid[side];
    sample.cor_tready = cor_tready[side];
    sample.cor_tdata = cor_tdata[side];
    sample.link_tx_valid[LinkEast] = east_tx_valid[side];
    sample.link_tx_data[LinkEast] = east_tx_data[side];
    sample.link_rx_valid[LinkEast] = east_rx_valid[side];
    sample.link_rx_data[LinkEast] = east_rx_data[side];
    sample.link_tx_valid[LinkWest] = west_tx_valid[side];
    sample.link_tx_data[LinkWest] = west_tx_data[side];
    sample.link_rx_valid[LinkWest] = west_rx_valid[side];
    sample.link_rx_data[LinkWest] = west_rx_data[side];
    return sample;
  endfunction

  // Feed the models every edge. Take the deadline copy here, one cycle late,
  // because a process of its own would shift the random seeds of the tests.
  always @(posedge clk) begin
    for (int side = 0; side < NumBlocks; side++)
    if (model[side] != null) begin
      model[side].step(sample_of(side), cycle);
      deadline_in_force[side] <= model[side].deadline_active;
    end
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
    $error("%s: %s", test_name, message);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_a(input int cycles);
    @(negedge clk);
    rst_n_a = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n_a = 1'b1;
  endtask

  task automatic reset_b(input int cycles);
    @(negedge clk);
    rst_n_b = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n_b = 1'b1;
  endtask

  task automatic reset_side(input int side, input int cycles);
    if (side == 0) reset_a(cycles);
    else reset_b(cycles);
  endtask

  function automatic int simulator_errors();
`ifdef VERILATOR
    return $c32("Verilated::threadContextp()->errorCount()");
`else
    return 0;
`endif
  endfunction

  task automatic end_test();
    int mismatches;
    int link_errors;
    if (finishing) return;
    finishing = 1'b1;
    for (int side = 0; side < NumBlocks; side++) model[side].report_summary();

    // Seam parity latency, local from the design's checkers, across the
    // boundary from the monitors
    $display(
        "dut_a: seam parity closed at most %0d edges after its last seam beat, over %0d parities",
        dut_a.u_parity.u_parity_checker.worst_latency,
        dut_a.u_parity.u_parity_checker.latency_count);
    $display(
        "dut_b: seam parity closed at most %0d edges after its last seam beat, over %0d parities",
        dut_b.u_parity.u_parity_checker.worst_latency,
        dut_b.u_parity.u_parity_checker.latency_count);
    if (dut_a.u_parity.u_parity_checker.worst_latency > 4
        || dut_b.u_parity.u_parity_checker.worst_latency > 4)
      fail("a local seam parity closed later than 4 edges after its last seam beat");
    $display(
        "dut_a as owner: joint seam parity reached the commit unit at most %0d edges after the later half's last seam beat, over %0d parities, %0d untimed",
        dut_a.seam_monitor.joint_worst, dut_a.seam_monitor.joint_samples,
        dut_a.seam_monitor.joint_untimed);
    $display(
        "dut_b as owner: joint seam parity reached the commit unit at most %0d edges after the later half's last seam beat, over %0d parities, %0d untimed",
        dut_b.seam_monitor.joint_worst, dut_b.seam_monitor.joint_samples,
        dut_b.seam_monitor.joint_untimed);
    if (dut_a.seam_monitor.joint_late > 0 || dut_b.seam_monitor.joint_late > 0)
      fail(
          "a joint seam parity reached the commit unit later than 7 edges after its last seam beat");
    $display(
        "dut_a as partner: owner decoded its partial at most %0d edges after its last seam beat, over %0d partials, %0d erased",
        dut_a.seam_monitor.worst, dut_a.seam_monitor.samples, dut_a.seam_monitor.erased_reports);
    $display(
        "dut_b as partner: owner decoded its partial at most %0d edges after its last seam beat, over %0d partials, %0d erased",
        dut_b.seam_monitor.worst, dut_b.seam_monitor.samples, dut_b.seam_monitor.erased_reports);
    if (dut_a.seam_monitor.worst > 7 || dut_b.seam_monitor.worst > 7)
      fail("a cross-boundary seam parity closed later than 7 edges after its last seam beat");
    link_errors = link_monitor_ab.errors + link_monitor_w.errors + link_monitor_e.errors;
    mismatches  = tb_errors + model[0].errors + model[1].errors + link_errors;
    $display("%s: %0d cycles, %0d testbench errors, %0d model mismatches, %0d link protocol errors",
             test_name, cycle, tb_errors, model[0].errors + model[1].errors, link_errors);
    if (mismatches == 0 && simulator_errors() == 0) $display("PASS %s", test_name);
    else $display("FAIL %s", test_name);
    $finish;
  endtask

  // Cycle watchdog
  initial begin
    wait (max_cycles > 0);
    wait (cycle >= max_cycles);
    fail($sformatf("watchdog: no end after %0d cycles", max_cycles));
    end_test();
  end

  // Dispatch
  bit dispatch_ready = 1'b0;
  bit test_found = 1'b0;

  // Run every test in an initial block of its own, so that the C++ compiler
  // of the Verilator build meets many small functions. One function holding
  // every test took over 20 minutes to compile.
  `define LSC_TEST(NAME, BODY) \
  initial begin \
    wait (dispatch_ready); \
    if (test_name == NAME) begin \
      test_found = 1'b1; \
      BODY \
      end_test(); \
    end \
  end

  `include "tb_stimulus.svh"
  `include "flow_tests.svh"
  `include "regs_tests.svh"
  `include "cross_tests.svh"
  `include "link_tests.svh"
  `include "sched_tests.svh"
  `include "mutant_tests.svh"
  `include "coverage_tests.svh"
  `include "retire_tests.svh"
  `include "repair_tests.svh"
  `include "record_tests.svh"
  `include "reset_sched_tests.svh"
  `include "map_swap_tests.svh"

  initial begin
`ifdef VERILATOR
    // Keep running after a mismatch so that the test reports every one of them
    $c("Verilated::threadContextp()->errorLimit(1000000);");
`endif
    model[0] = new("dut_a");
    model[1] = new("dut_b");
    rst_n_a  = 1'b0;
    rst_n_b  = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "merge_zz";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    max_cycles = 400_000;
    if ($test$plusargs("verbose")) begin
      model[0].verbose = 1'b1;
      model[1].verbose = 1'b1;
    end
    init_stimulus();
    $display("%s: seed %0d", test_name, seed);

    // Leave reset together
    repeat (8) @(negedge clk);
    rst_n_a = 1'b1;
    rst_n_b = 1'b1;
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
