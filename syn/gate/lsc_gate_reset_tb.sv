// Netlist reset check

module lsc_gate_reset_tb;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic clk;
  logic rst_n;
  int errors;
  int cycle;

  // Inputs, idle
  logic round_sync;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [3:0] ro_tvalid;
  logic [127:0] ro_tdata;
  logic mask_tready;
  logic iss_tready;
  logic ev_tready;
  logic cor_tvalid;
  logic [31:0] cor_tdata;
  logic east_rx_valid;
  logic [31:0] east_rx_data;
  logic west_rx_valid;
  logic [31:0] west_rx_data;

  // Outputs
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic [3:0] ro_tready;
  logic mask_tvalid;
  logic [63:0] mask_tdata;
  logic mask_tlast;
  logic iss_tvalid;
  logic [31:0] iss_tdata;
  logic ev_tvalid;
  logic [63:0] ev_tdata;
  logic ev_tlast;
  logic cor_tready;
  logic east_tx_valid;
  logic [31:0] east_tx_data;
  logic west_tx_valid;
  logic [31:0] west_tx_data;

  initial clk = 1'b0;
  always #7.8125 clk = !clk;

  lsc_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .round_sync   (round_sync),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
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
      .cor_tvalid   (cor_tvalid),
      .cor_tready   (cor_tready),
      .cor_tdata    (cor_tdata),
      .east_tx_valid(east_tx_valid),
      .east_tx_data (east_tx_data),
      .east_rx_valid(east_rx_valid),
      .east_rx_data (east_rx_data),
      .west_tx_valid(west_tx_valid),
      .west_tx_data (west_tx_data),
      .west_rx_valid(west_rx_valid),
      .west_rx_data (west_rx_data)
  );

  // Control outputs, packed for the checks
  logic [12:0] control;
  assign control = {
    pready,
    pslverr,
    irq,
    ro_tready,
    mask_tvalid,
    iss_tvalid,
    ev_tvalid,
    cor_tready,
    east_tx_valid,
    west_tx_valid
  };

  function automatic int unknown_count(logic [12:0] bits);
    int count = 0;
    foreach (bits[index]) if ($isunknown(bits[index])) count++;
    return count;
  endfunction

  task automatic expect_known(string phase);
    if ($isunknown(control)) begin
      errors++;
      $display("ERROR: cycle %0d (%s): control outputs not known, %b", cycle, phase, control);
    end
  endtask

  task automatic expect_reset_values(string phase);
    if (pready !== 1'b0 || ro_tready !== '0 || cor_tready !== 1'b0 || mask_tvalid !== 1'b0 ||
        iss_tvalid !== 1'b0 || ev_tvalid !== 1'b0 || east_tx_valid !== 1'b0 ||
        west_tx_valid !== 1'b0 || pslverr !== 1'b0 || irq !== 1'b0) begin
      errors++;
      $display("ERROR: cycle %0d (%s): control outputs not at their reset values, %b", cycle,
               phase, control);
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    round_sync = 1'b0;
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    ro_tvalid = '0;
    ro_tdata = '0;
    mask_tready = 1'b1;
    iss_tready = 1'b1;
    ev_tready = 1'b1;
    cor_tvalid = 1'b0;
    cor_tdata = '0;
    east_rx_valid = 1'b0;
    east_rx_data = '0;
    west_rx_valid = 1'b0;
    west_rx_data = '0;
    $display("reset check: every register starts unknown, reset held for %0d cycles", ResetCycles);

    // Show the unknown start before the first edge
    #1;
    $display("reset check: before the first edge, %0d of %0d control output bits unknown",
             unknown_count(control), $bits(control));

    // Hold reset, then check the last reset cycle
    repeat (ResetCycles) begin
      @(negedge clk);
      cycle++;
    end
    expect_known("in reset");
    expect_reset_values("in reset");

    // Release and check the cycle of the release
    rst_n = 1'b1;
    #1;
    expect_known("release");
    expect_reset_values("release");

    // Run idle and check every cycle
    repeat (CheckCycles) begin
      @(negedge clk);
      cycle++;
      expect_known("after reset");
    end

    $display("reset check: %0d cycles after the release, %0d errors", CheckCycles, errors);
    if (errors == 0) $display("PASS reset_known");
    else $display("FAIL reset_known");
    $finish;
  end

endmodule
