// APB4 master model
//
//   write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
//         output logic err)
//   read(input logic [11:0] addr, output logic [31:0] data, output logic err)
//
// Each access takes a setup and an access cycle. Callers from several processes
// are served one at a time.

module lsc_apb_bfm (
    input  logic        clk,
    output logic [11:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  bit busy;
  longint unsigned accesses;

  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Wait for the bus, then run one access
  task automatic access (input logic [11:0] addr, input bit is_write, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    while (busy) @(negedge clk);
    busy = 1'b1;
    @(negedge clk);
    paddr = addr;
    pwrite = is_write;
    pwdata = is_write ? wdata : '0;
    pstrb = is_write ? strb : '0;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (pready !== 1'b1);
    rdata = prdata;
    err   = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    accesses++;
    busy = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic err);
    logic [31:0] unused;
    access (addr, 1'b1, data, strb, unused, err);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic err);
    access (addr, 1'b0, '0, '0, data, err);
  endtask

endmodule
