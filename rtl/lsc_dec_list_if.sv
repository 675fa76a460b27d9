// Member and order list port inside the engine

interface lsc_dec_list_if #(
    parameter int unsigned Width = 1
);
  import lsc_dec_engine_pkg::*;

  // Data one cycle after a read
  logic                en;
  logic                we;
  member_t             addr;
  logic    [Width-1:0] wdata;
  logic    [Width-1:0] rdata;

  modport client(output en, output we, output addr, output wdata, input rdata);
  modport ram(input en, input we, input addr, input wdata, output rdata);
endinterface
