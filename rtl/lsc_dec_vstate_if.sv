// Vertex state RAM port inside the engine

interface lsc_dec_vstate_if;
  import lsc_dec_engine_pkg::*;

  // Data one cycle after a read
  logic       en;
  logic       we;
  vram_addr_t addr;
  vram_row_t  wdata;
  vram_row_t  wmask;
  vram_row_t  rdata;

  modport client(output en, output we, output addr, output wdata, output wmask, input rdata);
  modport ram(input en, input we, input addr, input wdata, input wmask, output rdata);
endinterface
