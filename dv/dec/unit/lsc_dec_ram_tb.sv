// RAM wrapper testbench

module lsc_dec_ram_tb;

  localparam int unsigned Depth = 2048;
  localparam int unsigned Width = 40;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned Cycles = 20000;

  logic                    clk;
  logic                    wr_en;
  logic        [AddrW-1:0] wr_addr;
  logic        [Width-1:0] wr_data;
  logic        [Width-1:0] wr_mask;
  logic                    rd_en;
  logic        [AddrW-1:0] rd_addr;
  logic        [Width-1:0] rd_data;
  logic                    en;
  logic                    we;
  logic        [Width-1:0] rdata;

  logic        [Width-1:0] model_2p  [Depth];
  logic        [Width-1:0] model_1p  [Depth];
  logic        [Width-1:0] expect_2p;
  logic        [Width-1:0] expect_1p;
  int unsigned             errors;

  lsc_dec_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram_1r1w (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  lsc_dec_ram_1p #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram_1p (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (wr_addr),
      .wdata(wr_data),
      .wmask(wr_mask),
      .rdata(rdata)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Pick an address from a few words in two tiles, so collisions are common
  function automatic logic [AddrW-1:0] pick();
    logic [AddrW-1:0] addr;
    addr = AddrW'($urandom_range(0, 3));
    if ($urandom_range(0, 1) == 1) begin
      addr = addr + AddrW'(Depth / 2);
    end
    return addr;
  endfunction

  initial begin
    errors = 0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    en = 1'b0;
    we = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    wr_mask = '0;

    // Fill the words in use
    for (int word = 0; word < 8; word++) begin
      @(negedge clk);
      wr_en = 1'b1;
      en = 1'b1;
      we = 1'b1;
      wr_addr = AddrW'(word % 4) + ((word >= 4) ? AddrW'(Depth / 2) : '0);
      wr_data = {$urandom, $urandom};
      wr_mask = '1;
      model_2p[wr_addr] = wr_data;
      model_1p[wr_addr] = wr_data;
    end

    // Random traffic
    $display("ram_tb: %0d random cycles", Cycles);
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle > 0 && rd_data !== expect_2p) begin
        errors++;
        if (errors < 10) $error("1r1w cycle %0d: read %h, expected %h", cycle, rd_data, expect_2p);
      end
      if (cycle > 0 && rdata !== expect_1p) begin
        errors++;
        if (errors < 10) $error("1p cycle %0d: read %h, expected %h", cycle, rdata, expect_1p);
      end
      wr_en = $urandom_range(0, 3) != 0;
      rd_en = $urandom_range(0, 3) != 0;
      wr_addr = pick();
      rd_addr = pick();
      wr_data = {$urandom, $urandom};
      wr_mask = {$urandom, $urandom};
      en = $urandom_range(0, 3) != 0;
      we = $urandom_range(0, 1) == 1;
      if (rd_en) expect_2p = model_2p[rd_addr];
      if (wr_en) model_2p[wr_addr] = (model_2p[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      if (en && !we) expect_1p = model_1p[wr_addr];
      if (en && we) model_1p[wr_addr] = (model_1p[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end

    if (errors == 0) begin
      $display("PASS lsc_dec_ram_tb");
    end else begin
      $error("ram_tb: %0d mismatches", errors);
      $display("FAIL lsc_dec_ram_tb");
    end
    $finish;
  end

endmodule
