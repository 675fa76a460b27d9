// Register unit testbench

module lsc_dec_regs_tb;
  import lsc_dec_pkg::*;

  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrIrqStatus = 12'h00C;
  localparam logic [11:0] AddrIrqEnable = 12'h010;
  localparam logic [11:0] AddrGraphAddr = 12'h014;
  localparam logic [11:0] AddrGraphData0 = 12'h018;
  localparam logic [11:0] AddrGraphData1 = 12'h01C;
  localparam logic [11:0] AddrGraphData2 = 12'h020;
  localparam logic [11:0] AddrGraphSwap = 12'h024;
  localparam logic [11:0] AddrOpAddr = 12'h028;
  localparam logic [11:0] AddrOpData = 12'h02C;
  localparam logic [11:0] AddrCntLayers = 12'h040;
  localparam logic [11:0] AddrCntGraphRefused = 12'h05C;
  localparam logic [11:0] AddrCntAsym = 12'h064;
  localparam logic [11:0] AddrMaxDecode = 12'h068;

  logic                clk;
  logic                rst_n;
  logic         [11:0] paddr;
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic         [31:0] pwdata;
  logic         [ 3:0] pstrb;
  logic         [31:0] prdata;
  logic                pready;
  logic                pslverr;
  logic                irq;
  int                  errors;
  int                  graph_writes;
  int                  flushes;
  graph_entry_t        last_entry;
  slot_t               last_slot;

  lsc_dec_cfg_if cfg ();
  lsc_dec_gwr_if gwr ();
  lsc_dec_optab_if #(.Ports(NumCtx)) optab_ingest ();
  lsc_dec_optab_if #(.Ports(NumCtx)) optab_commit ();
  lsc_dec_event_if events ();

  lsc_dec_regs u_regs (
      .clk         (clk),
      .rst_n       (rst_n),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (3'b000),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq),
      .cfg         (cfg.regs),
      .gwr         (gwr.regs),
      .optab_ingest(optab_ingest.table_side),
      .optab_commit(optab_commit.table_side),
      .events      (events.regs)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Note the entries written into the graph
  always @(posedge clk) begin
    if (gwr.wr_valid) begin
      graph_writes <= graph_writes + 1;
      last_entry   <= gwr.wr_entry;
      last_slot    <= gwr.wr_slot;
    end
  end

  // Count the flushes that CTRL writes start
  always @(posedge clk) begin
    if (cfg.flush) flushes <= flushes + 1;
  end

  task automatic fail(input string text);
    errors++;
    $display("ERROR: %s", text);
  endtask

  task automatic access (input logic write, input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strobe, output logic [31:0] read_data,
                         output logic error);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= strobe;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    read_data = prdata;
    error = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input logic expect_error = 1'b0, input logic [3:0] strobe = 4'hF);
    logic [31:0] unused_data;
    logic        error;
    access (1'b1, addr, data, strobe, unused_data, error);
    if (error !== expect_error) begin
      fail($sformatf(
           "write of %08h to %03h: pslverr %b, expected %b", data, addr, error, expect_error));
    end
  endtask

  task automatic check_reg(input logic [11:0] addr, input logic [31:0] expected,
                           input logic expect_error = 1'b0);
    logic [31:0] data;
    logic        error;
    access (1'b0, addr, '0, '0, data, error);
    if (error !== expect_error || (!error && data !== expected)) begin
      fail($sformatf(
           "read of %03h: %08h pslverr %b, expected %08h pslverr %b",
           addr,
           data,
           error,
           expected,
           expect_error
           ));
    end
  endtask

  initial begin
    errors = 0;
    graph_writes = 0;
    flushes = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    gwr.bank_in_use = '0;
    gwr.swap_pending = 1'b0;
    gwr.active_valid = 1'b0;
    gwr.active_bank = 1'b0;
    gwr.asym = 1'b0;
    events.layer_stored = 1'b0;
    events.mask_drop = 1'b0;
    events.no_mask = 1'b0;
    events.malformed = 1'b0;
    events.flush = 1'b0;
    events.window_done = 1'b0;
    events.overflow = 1'b0;
    events.no_seam = 1'b0;
    events.decode_cycles = '0;
    events.window_busy = 1'b0;
    events.flush_pending = 1'b0;
    events.stored_layers = '0;
    for (int p = 0; p < NumCtx; p++) begin
      optab_ingest.id[p] = '0;
      optab_commit.id[p] = '0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    if (pready || irq) fail("pready or irq high in reset");
    rst_n <= 1'b1;
    #1;
    if (pready) fail("pready high in the cycle reset ends");
    @(posedge clk);

    // Read the reset values
    $display("regs: reset values");
    check_reg(AddrId, 32'h4C44_0001);
    check_reg(AddrCtrl, 32'h0000_0404);
    check_reg(AddrStatus, 32'h0);
    check_reg(AddrGraphSwap, 32'h0);
    check_reg(AddrCntAsym, 32'h0);
    check_reg(AddrMaxDecode, 32'h0);
    check_reg(12'h030, 32'h0, 1'b1);
    check_reg(12'h006, 32'h0, 1'b1);
    write_reg(AddrId, 32'h1, 1'b1);
    write_reg(AddrCntLayers, 32'h1, 1'b1);

    // Range checks of CTRL
    $display("regs: CTRL ranges");
    write_reg(AddrCtrl, 32'h0000_1010);
    check_reg(AddrCtrl, 32'h0000_1010);
    if (cfg.commit_layers != 16 || cfg.buffer_layers != 16) fail("C and B not passed on");
    write_reg(AddrCtrl, 32'h0000_1011, 1'b1);
    write_reg(AddrCtrl, 32'h0000_0000, 1'b1);
    write_reg(AddrCtrl, 32'h0000_1110, 1'b1);
    write_reg(AddrCtrl, 32'h0000_0004, 1'b1);
    write_reg(AddrCtrl, 32'h0001_0000, 1'b1, 4'b0110);
    if (flushes != 0) fail("a refused CTRL write started a flush");
    check_reg(AddrCtrl, 32'h0000_1010);
    write_reg(AddrCtrl, 32'h0000_0001, 1'b0, 4'b0001);
    check_reg(AddrCtrl, 32'h0000_1001);
    write_reg(AddrCtrl, 32'h0001_0000, 1'b0, 4'b0100);
    check_reg(AddrCtrl, 32'h0000_1001);
    if (flushes != 1) fail("a CTRL write with FLUSH did not start exactly one flush");

    // Graph window with auto-increment and byte strobes
    $display("regs: graph window");
    write_reg(AddrGraphAddr, 32'h0000_07FF);
    check_reg(AddrGraphAddr, 32'h0000_07FF);
    write_reg(AddrGraphData0, 32'hFFFF_FFFF);
    check_reg(AddrGraphData0, 32'h0000_1FFF);
    write_reg(AddrGraphData1, 32'h8421_C3A5);
    write_reg(AddrGraphData2, 32'h1234_5678);
    @(posedge clk);
    if (graph_writes != 1 || last_slot != 10'h3FF) fail("graph entry not written");
    if (last_entry.neighbor[0].slot != 10'h3A5 || last_entry.neighbor[0].present != 1'b0
        || last_entry.neighbor[0].label != 5'h18 || last_entry.neighbor[1].slot != 10'h021
        || last_entry.neighbor[1].present != 1'b1 || last_entry.neighbor[1].label != 5'h10
        || last_entry.neighbor[2].slot != 10'h278 || last_entry.neighbor[3].slot != 10'h234
        || last_entry.seam != 5'h1F || last_entry.bnd_label != 5'h1F) begin
      fail("graph entry fields placed wrongly");
    end
    check_reg(AddrGraphAddr, 32'h0000_0400);
    gwr.bank_in_use = 2'b10;
    write_reg(AddrGraphData2, 32'h0, 1'b1);
    check_reg(AddrGraphAddr, 32'h0000_0400);
    check_reg(AddrGraphData2, 32'h1234_5678);
    check_reg(AddrCntGraphRefused, 32'h1);
    check_reg(AddrIrqStatus, 32'h8);
    write_reg(AddrIrqStatus, 32'h8, 1'b0, 4'b0010);
    check_reg(AddrIrqStatus, 32'h8);
    write_reg(AddrIrqStatus, 32'h8);
    check_reg(AddrIrqStatus, 32'h0);
    gwr.bank_in_use = 2'b00;

    // Swap request
    $display("regs: swap request");
    write_reg(AddrGraphSwap, 32'h0001_1234);
    gwr.swap_pending = 1'b1;
    check_reg(AddrGraphSwap, 32'h8001_1234);
    gwr.swap_pending = 1'b0;

    // Operation table with auto-increment
    $display("regs: operation table");
    write_reg(AddrOpAddr, 32'h0000_00FF);
    write_reg(AddrOpData, 32'h0000_0115);
    write_reg(AddrOpData, 32'h0000_0003);
    check_reg(AddrOpAddr, 32'h0000_0001);
    optab_ingest.id[2] = 8'hFF;
    optab_commit.id[3] = 8'h00;
    #1;
    if (optab_ingest.entry[2] != 6'h35 || optab_commit.entry[3] != 6'h03) fail("table ports");
    write_reg(AddrOpAddr, 32'h0000_00FF);
    check_reg(AddrOpData, 32'h0000_0115);
    write_reg(AddrOpData, 32'h0000_0000, 1'b0, 4'b0010);
    write_reg(AddrOpAddr, 32'h0000_00FF);
    check_reg(AddrOpData, 32'h0000_0015);

    // Counters, MAX_DECODE and the interrupt one cycle behind IRQ_STATUS
    $display("regs: counters and interrupt");
    write_reg(AddrIrqEnable, 32'h0000_0010);
    @(posedge clk);
    events.no_seam <= 1'b1;
    events.window_done <= 1'b1;
    events.decode_cycles <= 32'd700;
    @(posedge clk);
    events.no_seam <= 1'b0;
    events.decode_cycles <= 32'd500;
    #1;
    if (irq) fail("irq raised in the cycle the cause was set");
    @(posedge clk);
    events.window_done <= 1'b0;
    #1;
    if (!irq) fail("irq not raised a cycle after the cause");
    check_reg(AddrMaxDecode, 32'd700);
    check_reg(12'h044, 32'd2);
    check_reg(12'h060, 32'd1);

    // Reset clears the table and the counters
    $display("regs: reset");
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check_reg(AddrCntGraphRefused, 32'h0);
    write_reg(AddrOpAddr, 32'h0000_00FF);
    check_reg(AddrOpData, 32'h0);

    if (errors == 0) begin
      $display("PASS lsc_dec_regs_tb");
    end else begin
      $error("regs: %0d errors", errors);
      $display("FAIL lsc_dec_regs_tb");
    end
    $finish;
  end

endmodule
